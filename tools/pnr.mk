# Layout of the IFU unit by unit under the stock flow, included by tools.mk

PNR_UNITS ?= lk_bp_dir lk_bp_sel lk_dec lk_ras_ind lk_itlb lk_btb lk_icache lk_align lk_hist lk_ftq
PNR_BUILD ?= build/pnr
PNR_CORES ?= 4
PNR_LIMIT_S ?= 2400
EQ_DIR ?= $(PNR_BUILD)/$(TOP)/eq

# The clock tree is built with a skew limit of 30 ps. Without one the tree is timing-driven and
# clocked the RAMs 80 to 300 ps ahead of the registers, which the input paths into them lost,
# because port times count from a register's clock.
PNR_CTS_ARGS ?= -max_skew 30

# The repair may swap cells to LVT where a unit's settings allow it
EQ_ROUTED_LIBS = $(SYNTH_LIBS) $(subst _RVT_,_LVT_,$(STD_LIBS_SS))

.PHONY: tools-pnr tools-pnr-unit tools-pnr-table tools-eqcheck-routed

# Every unit runs, whatever the one before it did, and the table tells
tools-pnr:
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory tools-pnr-unit TOP=$$unit || true; \
	done
	@$(MAKE) --no-print-directory tools-pnr-table

# PNR_STEPS=layout stops before the proof, which PNR_STEPS=eq then runs alone
PNR_STEPS ?= all
PNR_EQ_THREADS ?= 2

tools-pnr-unit:
	@test -n "$(TOP)" || { echo "TOP is not set"; exit 1; }
	PNR_CORES=$(PNR_CORES) PNR_LIMIT_S=$(PNR_LIMIT_S) FLOW_HOME=$(FLOW_HOME) LAYPNR=$(LAYPNR) \
	  PNR_EQ_THREADS=$(PNR_EQ_THREADS) PNR_CTS_ARGS="$(PNR_CTS_ARGS)" bash tools/pnr/unit.sh $(TOP) $(PNR_BUILD) $(PNR_STEPS)

tools-pnr-table:
	@python3 tools/pnr/table.py $(foreach unit,$(PNR_UNITS),$(PNR_BUILD)/$(unit)/summary.txt)

# The routed netlist against the RTL, in the real path of EQ_DIR with inputs in in/
tools-eqcheck-routed: tools-check-vars
	test -f $(EQ_DIR)/in/routed.v
	$(GATESYN) ref --top $(TOP) $(PARAMS) \
	  $(foreach lib,$(MACRO_LIBS),--lib $(lib)) \
	  --findings $(EQ_DIR)/in/findings.txt \
	  -o $(EQ_DIR)/in/ref.v \
	  -f $(FILELIST) > $(EQ_DIR)/ref.log 2>&1 || { cat $(EQ_DIR)/ref.log; exit 1; }
	rm -rf $(EQ_DIR)/in/st
	cp -r $(SYN_DIR)/out/st $(EQ_DIR)/in/st
	printf '%s\n' \
	  "input_paths:" \
	  "  - ['in/ref.v', 'in/ref.v.boxes']" \
	  "  - ['in/routed.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: '$(TOP)'" \
	  "verilog_design2_top: '$(TOP)'" \
	  "liberty_files: [$(call quoted_list,$(EQ_ROUTED_LIBS))]" \
	  "mode: replace" \
	  "golden_x: free" \
	  "coarse_cells: true" \
	  "clock: [$(call quoted_list,$(EQ_CLOCKS))]" \
	  "hints: ['in/st']" \
	  "budget_wall_s: $(EQ_WALL_S)" \
	  "threads: $(EQ_THREADS)" \
	  "report_json: 'eq_report.json'" \
	  > $(EQ_DIR)/eq.yaml
	cd $$(realpath $(EQ_DIR)) && $(EQCHECK) --config eq.yaml > eq.log 2>&1; \
	  status=$$?; tail -3 eq.log; \
	  if [ $$status -ne 0 ]; then echo "equivalence not proved (exit $$status)"; exit 1; fi
