# Synthesis constraints: the layout constraints, without timing on the reset input

source syn/lk_ifu.sdc

# Reset reaches every register unbuffered until placement builds its tree, so synthesis
# times the data pins only. The layout flow times reset with lk_ifu.sdc alone.
set_false_path -from [get_ports i_rst_n]

# Synthesis keeps no margin of its own and spends any slack on area, so the layout's share is
# asked for here: a layout parts from the estimate by up to 3% of the period.
set_clock_uncertainty -setup 75 [get_clocks core_clk]
