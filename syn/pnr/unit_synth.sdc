# Unit constraints for synthesis: the layout constraints with reset untimed

source [file join [file dirname [info script]] unit.sdc]

# Reset reaches every register unbuffered until placement builds its tree, so
# synthesis times the data pins only.
set_false_path -from [get_ports i_rst_n]
