# Layout settings for the stock OpenROAD flow on ASAP7

SYN_HOME := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME ?= lk_ifu
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE ?= $(SYN_HOME)lk_ifu.sdc

# RAM macros that the wrappers pick for the IFU's arrays
LK_MACROS ?= fakeram_256x128 fakeram_256x64 fakeram_512x8 fakeram7_256x256 fakeram7_64x256
export ADDITIONAL_LEFS = $(foreach macro,$(LK_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for repair, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2
