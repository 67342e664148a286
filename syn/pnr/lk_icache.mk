# Pins of the restart valid and the two ready outputs it closes, side by side
export PRE_IO_PLACEMENT_TCL = $(PNR_HOME)lk_icache_pins.tcl
