# Synthesis constraints: the layout constraints, without timing on the reset input

source syn/lk_ifu.sdc

# Reset reaches every register unbuffered until placement builds its tree, so synthesis
# times the data pins only. The layout flow times reset with lk_ifu.sdc alone.
set_false_path -from [get_ports i_rst_n]
