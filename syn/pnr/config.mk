# Layout settings for one unit of the IFU on ASAP7, read by the stock flow

PNR_HOME := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(PNR_HOME)unit.sdc
export UNIT_BUDGETS = $(PNR_HOME)budgets.tcl

# Every shape the RAM and register-file wrappers can pick; a unit places only
# those it uses
LK_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 \
  fakeram_256x128 fakeram_256x64 fakeram_32x46 fakeram_512x8 fakeram_64x20 fakeram_64x22 \
  fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(LK_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# The repair may swap a cell for its low-threshold twin of the same footprint
export ASAP7_USE_VT = RVT LVT

# Corners: WC for the single-corner steps, both for timing and repair
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60

# Macros: a 10 um halo, and rows that stop 2 um short of each macro. The
# macro placer stacks the macros of one cluster with gaps of 0.3 to 7 um (as
# seen in icache) and keeps the halo around the cluster, so the halo sets the
# channel between clusters and to the core edge, not between two macros.
export MACRO_PLACE_HALO ?= 10 10
export MACRO_ROWS_HALO_X ?= 2
export MACRO_ROWS_HALO_Y ?= 2

# Pins on M4 and M5 over every side, one track apart because several units
# have over 3,000 port bits
export IO_PLACER_H = M4
export IO_PLACER_V = M5
export PLACE_PINS_ARGS ?= -min_distance 1 -min_distance_in_tracks

# Clock arrival. The assembled IFU has no clock tree above the units, so every unit delays its clock
# at the root after clock tree synthesis (clock_root.tcl) until the register that its port
# times count from sees this arrival at WC. The deepest tree sets it, and a unit whose tree is
# deeper fails. lk_btb's tree, the deepest, reaches its registers at 450 to 465 ps with its
# macros placed by hand (lk_btb.mk). The same figure holds in every unit, so no unit's settings
# may change it.
export CLOCK_ARRIVAL_TARGET = 500
# The chain is built of the first cell and then sized from the whole list
export CLOCK_DELAY_CELLS = BUFx12_ASAP7_75t_R BUFx2_ASAP7_75t_R BUFx4_ASAP7_75t_R \
  BUFx6f_ASAP7_75t_R BUFx10_ASAP7_75t_R BUFx16f_ASAP7_75t_R BUFx24_ASAP7_75t_R
export POST_CTS_TCL = $(PNR_HOME)clock_root.tcl

# Repair
export HOLD_SLACK_MARGIN ?= 20
export SETUP_SLACK_MARGIN ?= 0
export TNS_END_PERCENT ?= 100

# Settings of one unit, where it has its own
-include $(PNR_HOME)$(DESIGN_NAME).mk
