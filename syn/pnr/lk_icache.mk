# Layout settings of the instruction cache

# The 36 RAMs are placed by hand around a middle channel with the restart pins at its foot,
# because the late restart row address must reach all of them in one cycle
export MACRO_PLACEMENT_TCL = $(PNR_HOME)lk_icache_macros.tcl
export PRE_IO_PLACEMENT_TCL = $(PNR_HOME)lk_icache_pins.tcl
