# Unit constraints for synthesis: the layout constraints with reset untimed

source [file join [file dirname [info script]] unit.sdc]

# Reset reaches every register unbuffered until placement builds its tree, so
# synthesis times the data pins only.
set_false_path -from [get_ports i_rst_n]

# Synthesis keeps the margin that the budgets leave for layout, the same as the whole IFU's
# synthesis, because a layout parts from the estimate by up to 3% of the period
set_clock_uncertainty -setup $budget_margin [get_clocks core_clk]
