# langkawi-ifu build and test entry points
BUILD ?= build
export BUILD

DESIGN_TOP := lk_ifu
DESIGN_LIST := rtl/lk_ifu.f
LINT_WAIVERS := rtl/lint/verilator.vlt

.PHONY: all ci lint lint-verilator lint-slang test elab synth pnr gls equiv clean help

all: ci

help:
	@echo "make lint | test | elab | ci | run PROG=sw/NAME.c | rates | spike PROG=sw/NAME.c | synth | pnr | gls | equiv"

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

# Self-checking tests: unit testbenches and short kernel runs
test:
	bash dv/scripts/run_tests.sh dv/tests/tests.list

# Full-size synthesis and the layout flow
synth:
	$(MAKE) --no-print-directory tools-synth TOP=$(DESIGN_TOP) FILELIST=$(DESIGN_LIST) SDC_FILE=syn/lk_ifu_synth.sdc

# Layout unit by unit, because the whole IFU is far past the flow's size
pnr:
	$(MAKE) --no-print-directory tools-pnr FILELIST=$(DESIGN_LIST) PNR_BUILD=$(BUILD)/pnr

# Gate-level runs of the synthesized netlist, and its equivalence to the RTL
gls:
	$(MAKE) --no-print-directory tools-gls

# Each unit synthesized alone, then the whole IFU by composition of its units
equiv:
	@$(MAKE) --no-print-directory tools-eqcheck-units; units=$$?; \
	$(MAKE) --no-print-directory tools-eqcheck-hier; whole=$$?; \
	[ $$units -eq 0 ] && [ $$whole -eq 0 ]

clean:
	rm -rf $(BUILD)
