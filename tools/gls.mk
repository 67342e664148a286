# Gate-level runs of the synthesized netlist and the equivalence proofs, included after tools.mk

GLS_TOP := lk_ifu
GLS_THREADS ?= 2
GLS_TESTS ?= top_straight top_reset_mid
GLS_OUT = $(BUILD)/gls
GLS_TB_TOP := tb_ifu_gate

EQ_RESET ?= i_rst_n
EQ_RESET_CYCLES ?= 1
EQ_UNITS := lk_bp_dir lk_bp_sel lk_btb lk_ras_ind lk_hist lk_ftq lk_itlb lk_icache lk_align lk_dec
EQ_UNIT_DIR = $(BUILD)/eq
EQ_UNIT_SDC ?= syn/lk_ifu_synth.sdc
EQ_HIER_DIR = $(BUILD)/eq_hier
EQ_HIER_NETLIST = $(EQ_HIER_DIR)/syn/out/net.v
# Largest units first, so that the two lanes end close together
EQ_HIER_MODULES ?= lk_btb lk_hist lk_icache lk_bp_sel lk_ftq lk_bp_dir lk_align lk_itlb lk_ras_ind lk_dec $(GLS_TOP)
EQ_JOBS ?= 2

# The gate-level run simulates the kept-hierarchy netlist, the one that tools-eqcheck-hier proves,
# so the unit ports that the predictor checks read are nets of the netlist.
GLS_NETLIST = $(EQ_HIER_NETLIST)

.PHONY: tools-gls tools-gls-list tools-equiv tools-eqcheck-units tools-eqcheck-top tools-eqcheck-reset \
  tools-eqcheck-verdict tools-eqcheck-hier tools-synth-hier

# Synthesized again whenever the RTL or its constraints are newer than the netlist
GLS_SOURCES := $(wildcard rtl/*.f rtl/*/*.sv) syn/lk_ifu.sdc syn/lk_ifu_synth.sdc

# Zero-delay cell models: the specify blocks are switched off, and nothing asks for a random or
# zero start, so every flip-flop, latch and macro word of the netlist starts as X.
GLS_CELL_MODELS := $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))
GLS_SIM_OPTS = -nospecify --timescale 1ns/1ps --threads $(GLS_THREADS)

# Package files of the design, in the order of its list, for the testbench's types
expand_list = $(foreach word,$(shell cat $(1)),\
  $(if $(filter -f -F,$(word)),,$(if $(filter %.f,$(word)),$(call expand_list,$(word)),$(word))))
GLS_PACKAGES = $(filter %_pkg.sv,$(call expand_list,$(DESIGN_LIST)))

# The simulation list: design packages, macro models, the testbench side of dv/gls, the netlist,
# the cell models and the start-state checker generated from the netlist. No RTL module of the
# design is on it.
tools-gls-list: $(GLS_NETLIST)
	@test -n "$(GLS_CELL_MODELS)" || { echo "no cell models in $(ASAP7_DIR)/verilog/stdcell"; exit 1; }
	@mkdir -p $(GLS_OUT)
	python3 dv/gls/start_state.py $(GLS_NETLIST) $(MACRO_MODEL_LIST) $(GLS_TOP) $(GLS_TB_TOP).u_dut \
	  $(GLS_OUT)/lk_gate_start.sv
	@printf '%s\n' $(GLS_PACKAGES) "-f $(MACRO_MODEL_LIST)" "-f dv/gls/gls.f" $(GLS_NETLIST) \
	  $(GLS_CELL_MODELS) $(GLS_OUT)/lk_gate_start.sv > $(GLS_OUT)/gls.f
	@if grep -qx 'rtl/top/lk_ifu.sv' $(GLS_OUT)/gls.f; then echo "RTL of lk_ifu on the gate-level list"; exit 1; fi

# Each test of GLS_TESTS runs as make run-NAME does, with its own program, seed and plusargs, but
# with the gate-level testbench and list, and the logs go to GLS_OUT.
tools-gls: tools-gls-list
	@echo "netlist $(GLS_NETLIST): $$(grep -c '^module ' $(GLS_NETLIST)) modules"
	@failed=0; \
	for test in $(GLS_TESTS); do \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory run-$$test TOP=$(GLS_TB_TOP) FILELIST=$(GLS_OUT)/gls.f \
	    PARAMS="$(GLS_SIM_OPTS)" TB_OUT=$(GLS_OUT); \
	  status=$$?; \
	  log=$(GLS_OUT)/$$test.log; \
	  grep -E '^tb_ifu: GATE' $$log || { echo "no gate-level summary in $$log"; status=1; }; \
	  for line in 'GATE [0-9]* register outputs' 'GATE [0-9]* of [0-9]* control output bits unknown' \
	    'GATE [0-9]* resets ended' 'PASS' 'PRED [0-9]* lookups'; do \
	    grep -qE "^tb_ifu: $$line" $$log || { echo "no '$$line' line in $$log"; status=1; }; \
	  done; \
	  grep -m 5 -E '^(ERROR|FATAL)' $$log; \
	  echo "$$test gate-level run: exit $$status after $$(( $$(date +%s) - start )) s"; \
	  [ $$status -eq 0 ] || failed=$$((failed + 1)); \
	done; \
	echo "$$failed of $(words $(GLS_TESTS)) gate-level runs failed"; \
	[ $$failed -eq 0 ]

# The flat netlist of make synth, proved in one job
FLAT_SYN_DIR ?= $(BUILD)/syn/$(GLS_TOP)
FLAT_NETLIST = $(FLAT_SYN_DIR)/out/net.v

$(FLAT_NETLIST): $(GLS_SOURCES)
	$(MAKE) --no-print-directory tools-synth TOP=$(GLS_TOP) FILELIST=$(DESIGN_LIST) \
	  SDC_FILE=syn/lk_ifu_synth.sdc SYN_DIR=$(FLAT_SYN_DIR) SYNTH_THREADS=$(EQ_THREADS)

tools-eqcheck-top: $(FLAT_NETLIST)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory tools-eqcheck TOP=$(GLS_TOP) FILELIST=$(DESIGN_LIST) SYN_DIR=$(FLAT_SYN_DIR); \
	  status=$$?; \
	  verdict=$$(grep -o 'Verdict: [A-Z-]* (exit [0-9])' $(FLAT_SYN_DIR)/eq.log | tail -1); \
	  echo "$(GLS_TOP) $$(awk '/ cells$$/ {print $$1; exit}' $(FLAT_SYN_DIR)/stat.txt) cells: $${verdict:-no verdict} after $$(( $$(date +%s) - start )) s"; \
	  exit $$status

# The job of tools-eqcheck again, with the reset held low for EQ_RESET_CYCLES first. This proves
# less (equal once reset, not from any power-up), so it is tried only after the plain job ends
# without an answer, and the result keeps both verdicts.
tools-eqcheck-reset: tools-check-vars
	test -f $(SYN_DIR)/eq.yaml
	sed "s/^report_json:.*/report_json: 'eq_reset_report.json'/" $(SYN_DIR)/eq.yaml > $(SYN_DIR)/eq_reset.yaml
	printf '%s\n' "reset: {$(EQ_RESET): 0}" "reset_cycles: $(EQ_RESET_CYCLES)" >> $(SYN_DIR)/eq_reset.yaml
	cd $$(realpath $(SYN_DIR)) && $(EQCHECK) --config eq_reset.yaml > eq_reset.log 2>&1; \
	  status=$$?; tail -1 eq_reset.log; \
	  if [ $$status -ne 0 ]; then echo "equivalence after reset not proved (exit $$status)"; exit 1; fi

# Proves the netlist in SYN_DIR and writes one line to SYN_DIR/result.txt that starts with proved
# or FAIL. The netlist must already be there.
tools-eqcheck-verdict: tools-check-vars
	@rm -f $(SYN_DIR)/result.txt $(SYN_DIR)/eq.log
	@$(MAKE) --no-print-directory tools-eqcheck > $(SYN_DIR)/eq.out 2>&1; \
	eq_status=$$?; \
	verdict=$$(grep -o 'Verdict: [A-Z-]* (exit [0-9])' $(SYN_DIR)/eq.log 2>/dev/null | tail -1); \
	if [ $$eq_status -eq 0 ]; then \
	  result=proved; \
	elif echo "$$verdict" | grep -q 'exit 2' && \
	  $(MAKE) --no-print-directory tools-eqcheck-reset > $(SYN_DIR)/eq_reset.out 2>&1; then \
	  result="proved after a $(EQ_RESET_CYCLES)-cycle reset; from power-up $$verdict"; \
	else \
	  result="FAIL ($${verdict:-no verdict, make exit $$eq_status})"; \
	fi; \
	echo "$$result" > $(SYN_DIR)/result.txt

# One line a unit: cells, synthesis and proof times, and the result
tools-eqcheck-units:
	@mkdir -p $(EQ_UNIT_DIR)
	@printf '%-11s %8s %8s %8s %s\n' unit cells synth_s eq_s result > $(EQ_UNIT_DIR)/summary.txt
	@failed=0; \
	for unit in $(EQ_UNITS); do \
	  dir=$(EQ_UNIT_DIR)/$$unit; \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory tools-synth TOP=$$unit FILELIST=$(DESIGN_LIST) SDC_FILE=$(EQ_UNIT_SDC) \
	    SYN_DIR=$$dir SYNTH_THREADS=$(GLS_THREADS) > $$dir.synth.out 2>&1; \
	  synth_status=$$?; \
	  middle=$$(date +%s); \
	  if [ $$synth_status -eq 0 ]; then \
	    $(MAKE) --no-print-directory tools-eqcheck-verdict TOP=$$unit FILELIST=$(DESIGN_LIST) SYN_DIR=$$dir; \
	    result=$$(cat $$dir/result.txt 2>/dev/null); \
	  else \
	    result="FAIL (synthesis exit $$synth_status)"; \
	  fi; \
	  end=$$(date +%s); \
	  cells=$$(awk '/ cells$$/ {print $$1; exit}' $$dir/stat.txt 2>/dev/null); \
	  printf '%-11s %8s %8s %8s %s\n' $$unit "$${cells:-none}" $$((middle - start)) $$((end - middle)) \
	    "$${result:-FAIL (no result)}" | tee -a $(EQ_UNIT_DIR)/summary.txt; \
	  case "$$result" in proved*) ;; *) failed=$$((failed + 1)) ;; esac; \
	done; \
	echo "$$failed of $(words $(EQ_UNITS)) units not proved; table in $(EQ_UNIT_DIR)/summary.txt"; \
	[ $$failed -eq 0 ]

# The whole lk_ifu with the ten units kept as modules under the names and ports of the RTL.
# Nothing is optimised across their borders, so each unit module can be proved alone.
# Trees of buffers are built for every signal read by four or more register or macro data pins
# and kept in the netlist (pin_trees, hand_over), because the port budgets time this netlist
# in OpenSTA, which sees a net left for layout to buffer as one stage of several ns.
HIER_FIGURES ?= pin_trees 4 hand_over 0
HIER_THREADS ?= $(GLS_THREADS)
HIER_SYNTH_CMD = $(GATESYN) --top $(GLS_TOP) \
  $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) \
  $(foreach pattern,$(DONT_USE),--dont-use '$(pattern)') \
  --sdc syn/lk_ifu_synth.sdc --sdc-dir syn \
  --same-polarity --modules-apart --in-place \
  $(foreach unit,$(EQ_UNITS),--keep $(unit)) \
  --figures '$(HIER_FIGURES)' \
  --threads $(HIER_THREADS) \
  --stages $(EQ_HIER_DIR)/syn/out/st \
  -o $(EQ_HIER_NETLIST) \
  -f $(DESIGN_LIST)

$(EQ_HIER_NETLIST): $(GLS_SOURCES)
	rm -rf $(EQ_HIER_DIR)/syn
	mkdir -p $(EQ_HIER_DIR)/syn/out
	$(HIER_SYNTH_CMD) > $(EQ_HIER_DIR)/syn/synth.log 2>&1 || \
	  { tail -20 $(EQ_HIER_DIR)/syn/synth.log; rm -f $@; exit 1; }
	grep -E 'ERROR|Warning|FLOW-04[06]|FLOW-08[56]|SV-014' $(EQ_HIER_DIR)/syn/synth.log || true

tools-synth-hier: $(EQ_HIER_NETLIST)

tools-equiv: tools-eqcheck-hier

# Proof of the kept-hierarchy netlist in one run: each unit module against its RTL and the top
# module with the ten units as black boxes on both sides, EQ_JOBS proofs at a time. The module list
# of the netlist must be exactly lk_ifu and the ten units, so that no unit was written in variants,
# and the top proof must compare exactly ten boxes. The run passes only if every proof does.
tools-eqcheck-hier: $(EQ_HIER_NETLIST)
	@start=$$(date +%s); \
	modules=$$(sed -n 's/^module \([A-Za-z0-9_$$\\]*\).*/\1/p' $(EQ_HIER_NETLIST) | sort | tr '\n' ' '); \
	expected=$$(echo $(GLS_TOP) $(EQ_UNITS) | tr ' ' '\n' | sort | tr '\n' ' '); \
	if [ "$$modules" != "$$expected" ]; then \
	  echo "modules of $(EQ_HIER_NETLIST): $$modules"; echo "expected: $$expected"; exit 1; fi; \
	rm -f $(EQ_HIER_MODULES:%=$(EQ_HIER_DIR)/%/result.txt); \
	$(MAKE) --no-print-directory -j$(EQ_JOBS) $(EQ_HIER_MODULES:%=tools-eqcheck-module-%); \
	printf '%-11s %8s %8s %s\n' module cells seconds result > $(EQ_HIER_DIR)/summary.txt; \
	failed=0; \
	for module in $(EQ_HIER_MODULES); do \
	  result=$$(cat $(EQ_HIER_DIR)/$$module/result.txt 2>/dev/null); \
	  printf '%-11s %8s %8s %s\n' $$module "$$(cat $(EQ_HIER_DIR)/$$module/cells.txt 2>/dev/null)" \
	    "$$(cat $(EQ_HIER_DIR)/$$module/seconds.txt 2>/dev/null)" "$${result:-FAIL (no result)}" \
	    >> $(EQ_HIER_DIR)/summary.txt; \
	  case "$$result" in proved*) ;; *) failed=$$((failed + 1)) ;; esac; \
	done; \
	$(if $(filter $(GLS_TOP),$(EQ_HIER_MODULES)),\
	boxes=$$(grep -o 'boxes, compared at their pins alone: [0-9]*' $(EQ_HIER_DIR)/$(GLS_TOP)/eq.log | tail -1); \
	echo "top proof: $${boxes:-no box count}" >> $(EQ_HIER_DIR)/summary.txt; \
	[ "$${boxes##*: }" = "$(words $(EQ_UNITS))" ] || { echo "FAIL: the top proof must compare $(words $(EQ_UNITS)) boxes" \
	  >> $(EQ_HIER_DIR)/summary.txt; failed=$$((failed + 1)); }; \
	) \
	echo "$$failed of $(words $(EQ_HIER_MODULES)) proofs failed after $$(( $$(date +%s) - start )) s" \
	  >> $(EQ_HIER_DIR)/summary.txt; \
	cat $(EQ_HIER_DIR)/summary.txt; \
	[ $$failed -eq 0 ]

# One module of the kept-hierarchy netlist, cut out into its own folder. The checker reads no stage
# of the whole run for a unit proof (the design is over its size limit and has other ports), so a
# unit takes the stages of its own synthesis in EQ_UNIT_DIR as hints, made again here if they are
# missing or older than the sources. Hints only guide the search.
tools-eqcheck-module-%: $(EQ_HIER_NETLIST)
	@module=$*; dir=$(EQ_HIER_DIR)/$$module; \
	rm -rf $$dir; mkdir -p $$dir/out; \
	awk -v name=$$module '/^module /{ keep = ($$2 == name || index($$2, name "(") == 1) } \
	  keep { print } /^endmodule/ { keep = 0 }' $(EQ_HIER_NETLIST) > $$dir/out/net.v; \
	grep -cE '^ *[A-Za-z][A-Za-z0-9_]* +[^ ]+ +\($$' $$dir/out/net.v > $$dir/cells.txt; \
	begin=$$(date +%s); \
	if [ $$module = $(GLS_TOP) ]; then \
	  boxes="$(EQ_UNITS)"; hints=$(EQ_HIER_DIR)/syn; \
	else \
	  boxes=; hints=$(EQ_UNIT_DIR)/$$module; \
	  if [ ! -f $$hints/out/net.v ] || [ -n "$$(find $(GLS_SOURCES) -newer $$hints/out/net.v | head -1)" ]; then \
	    mkdir -p $(EQ_UNIT_DIR); \
	    $(MAKE) --no-print-directory tools-synth TOP=$$module FILELIST=$(DESIGN_LIST) SDC_FILE=$(EQ_UNIT_SDC) \
	      SYN_DIR=$$hints SYNTH_THREADS=$(EQ_THREADS) > $$hints.synth.out 2>&1; \
	  fi; \
	fi; \
	if [ ! -d $$hints/out/st ]; then \
	  echo "FAIL (no synthesis stages in $$hints/out/st)" > $$dir/result.txt; \
	elif [ $$(grep -c '^module ' $$dir/out/net.v) -ne 1 ]; then \
	  echo "FAIL (module not found once in the netlist)" > $$dir/result.txt; \
	else \
	  cp -al $$hints/out/st $$dir/out/st; \
	  $(MAKE) --no-print-directory tools-eqcheck-verdict TOP=$$module FILELIST=$(DESIGN_LIST) SYN_DIR=$$dir \
	    EQ_REF_OPTS=--modules-apart EQ_BLACKBOXES="$$boxes"; \
	fi; \
	echo $$(( $$(date +%s) - begin )) > $$dir/seconds.txt; \
	echo "$$module $$(cat $$dir/seconds.txt) s: $$(cat $$dir/result.txt 2>/dev/null || echo 'FAIL (no result)')"
