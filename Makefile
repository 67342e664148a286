# langkawi-ifu build and test entry points
BUILD ?= build
export BUILD

DESIGN_TOP := lk_ifu
DESIGN_LIST := rtl/lk_ifu.f
LINT_WAIVERS := rtl/lint/verilator.vlt

.PHONY: all ci lint lint-verilator lint-slang test elab synth budgets pnr pnr-ifu gls equiv clean help

all: ci

help:
	@echo "make lint | test | elab | ci | run PROG=sw/NAME.c | run-TEST | top-tests | rates | loopset | spike PROG=sw/NAME.c | soak"
	@echo "make coverage | formal | mutants | test-bugs | synth | budgets | pnr | pnr-ifu | gls | equiv"

ci: lint test elab

include tools/tools.mk
-include sw/sw.mk
-include dv/dv.mk
-include dv/tests/cases/cases.mk
-include dv/coverage/coverage.mk
-include dv/formal/formal.mk
-include dv/mutants/mutants.mk

# Lint
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module $(DESIGN_TOP) $(LINT_WAIVERS) -f $(DESIGN_LIST) -f rtl/macros_sim.f

lint-slang:
	slang --top $(DESIGN_TOP) -f $(DESIGN_LIST) -f rtl/macros_sim.f

# Elaboration check: no latch, loop, undriven or multiply driven net
elab:
	$(MAKE) --no-print-directory tools-elab TOP=$(DESIGN_TOP) FILELIST=$(DESIGN_LIST)

# Self-checking tests: unit testbenches, kernel and directed runs, then mutants, coverage and formal
test:
	bash dv/scripts/run_tests.sh dv/tests/tests.list

# Full-size synthesis and the layout flow
synth:
	$(MAKE) --no-print-directory tools-synth TOP=$(DESIGN_TOP) FILELIST=$(DESIGN_LIST) SDC_FILE=syn/lk_ifu_synth.sdc

# Port budgets of the unit layouts, from static timing of the whole IFU synthesized with its
# units kept. The table syn/pnr/budgets.tcl is written again and committed.
BUDGET_DIR = $(BUILD)/budget
BUDGET_UNITS := u_hist=lk_hist u_btb=lk_btb u_bp_dir=lk_bp_dir u_ras_ind=lk_ras_ind \
  u_bp_sel=lk_bp_sel u_ftq=lk_ftq u_itlb=lk_itlb u_icache=lk_icache u_align=lk_align u_dec=lk_dec
BUDGET_PERIOD := 2500
BUDGET_IFU_INPUT := 1000
BUDGET_MARGIN := $(shell awk '$$1 == "set_clock_uncertainty" && $$2 == "-setup" { print $$3 }' \
  syn/lk_ifu_synth.sdc)

budgets: tools-synth-hier
	@test -n "$(BUDGET_MARGIN)" || { echo "no setup uncertainty in syn/lk_ifu_synth.sdc"; exit 1; }
	mkdir -p $(BUDGET_DIR)
	NETLIST=$(EQ_HIER_NETLIST) LIBS="$(SYNTH_LIBS)" SDC=syn/lk_ifu_synth.sdc TOP=$(DESIGN_TOP) \
	  UNITS="$(foreach unit,$(BUDGET_UNITS),$(firstword $(subst =, ,$(unit))))" \
	  sta -no_splash -exit syn/budget/ports.tcl > $(BUDGET_DIR)/ports.txt 2> $(BUDGET_DIR)/sta.log
	python3 syn/budget/budgets.py $(BUDGET_DIR)/ports.txt $(BUDGET_PERIOD) $(BUDGET_MARGIN) \
	  $(BUDGET_IFU_INPUT) syn/pnr/budgets.tcl \
	  $(BUDGET_DIR)/budgets.txt $(BUDGET_DIR)/crossings.txt $(BUDGET_UNITS)
	head -2 $(BUDGET_DIR)/budgets.txt

# Layout unit by unit, because the whole IFU is far past the flow's size, then the IFU assembled
# from the routed units is timed whatever the units gave
pnr:
	@$(MAKE) --no-print-directory tools-pnr FILELIST=$(DESIGN_LIST) PNR_BUILD=$(BUILD)/pnr; \
	  status=$$?; \
	  $(MAKE) --no-print-directory pnr-ifu || status=1; \
	  exit $$status

# Timing of lk_ifu from the ten routed unit netlists and their extracted parasitics, with ideal
# wires between the units, at both corners against the IFU's own constraints
PNR_IFU_DIR = $(BUILD)/pnr/lk_ifu
PNR_IFU_UNITS = $(foreach unit,$(BUDGET_UNITS),\
  $(firstword $(subst =, ,$(unit)))=$(BUILD)/pnr/$(lastword $(subst =, ,$(unit)))/results/asap7/$(lastword $(subst =, ,$(unit)))/base)

# The units' repair may use the low-threshold cells as well
PNR_IFU_STD_LIBS = $(STD_LIBS_SS) $(subst _RVT_,_LVT_,$(STD_LIBS_SS))

pnr-ifu: $(EQ_HIER_NETLIST)
	rm -rf $(PNR_IFU_DIR)
	mkdir -p $(PNR_IFU_DIR)
	awk '/^module /{ keep = ($$2 == "$(DESIGN_TOP)" || index($$2, "$(DESIGN_TOP)(") == 1) } \
	  keep { print } /^endmodule/ { keep = 0 }' $(EQ_HIER_NETLIST) > $(PNR_IFU_DIR)/top.v
	TOP_NETLIST=$(PNR_IFU_DIR)/top.v UNITS="$(PNR_IFU_UNITS)" SDC=syn/lk_ifu.sdc \
	  WC_LIBS="$(PNR_IFU_STD_LIBS) $(MACRO_LIBS)" BC_LIBS="$(subst _SS_,_FF_,$(PNR_IFU_STD_LIBS)) $(MACRO_LIBS)" \
	  REPORT_DIR=$(PNR_IFU_DIR) sta -no_splash -exit syn/ifu_timing.tcl > $(PNR_IFU_DIR)/sta.log 2>&1 || \
	  { grep -E '^Error' $(PNR_IFU_DIR)/sta.log | head -5; echo "assembled IFU not timed"; exit 1; }
	@cat $(PNR_IFU_DIR)/summary.txt
	@awk '$$1 ~ /_wns$$/ { seen++; if ($$2 < 0) bad++ } \
	  END { if (seen != 4) { print "assembled IFU: " seen + 0 " of 4 slacks reported"; exit 1 } \
	        if (bad) { print "assembled IFU: negative slack"; exit 1 } }' $(PNR_IFU_DIR)/summary.txt

# Gate-level runs of the synthesized netlist from unknown values
gls:
	$(MAKE) --no-print-directory tools-gls

# The IFU synthesized with its units kept: every unit module against its RTL and the top with the
# units as boxes, in one run
equiv:
	$(MAKE) --no-print-directory tools-equiv

clean:
	rm -rf $(BUILD)
