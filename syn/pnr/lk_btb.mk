# Layout settings of the target array

# The 32 macros are placed by hand, each way in a column pair around its own channel, copy 0 in
# the lower band and copy 1 in the upper. Every macro is turned so that its address and enable
# pins face the middle of the die, where the P0 lookup pins are put, because the lookup addresses
# arrive late and must reach all 32 macros in the same cycle.
export MACRO_PLACEMENT_TCL = $(PNR_HOME)lk_btb_macros.tcl
export IO_CONSTRAINTS = $(PNR_HOME)lk_btb_io.tcl
