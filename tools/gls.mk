# Gate-level run of the synthesized netlist and the equivalence proofs, included after tools.mk

GLS_TOP := lk_ifu
GLS_SYN_DIR ?= $(BUILD)/syn/$(GLS_TOP)
GLS_NETLIST = $(GLS_SYN_DIR)/out/net.v
GLS_THREADS ?= 3
GLS_PROG ?= sw/straight.c
GLS_SEED ?= 2
GLS_RUN_NAME ?= gls_$(basename $(notdir $(GLS_PROG)))_s$(GLS_SEED)
GLS_LOG = $(BUILD)/tb/$(GLS_RUN_NAME).log

# Zero-delay cell models: the specify blocks are switched off, and the netlist starts from X
# because no random or zero start is asked for.
GLS_CELL_MODELS := $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))
GLS_SIM_OPTS = -work gate $(GLS_NETLIST) $(GLS_CELL_MODELS) -nospecify \
  --timescale 1ns/1ps --threads $(GLS_THREADS)

EQ_RESET ?= i_rst_n
EQ_RESET_CYCLES ?= 1
EQ_UNITS := lk_bp_dir lk_bp_sel lk_btb lk_ras_ind lk_hist lk_ftq lk_itlb lk_icache lk_align lk_dec
EQ_UNIT_DIR = $(BUILD)/eq
EQ_UNIT_SDC ?= syn/lk_ifu_synth.sdc

.PHONY: tools-gls tools-eqcheck-units tools-eqcheck-top tools-eqcheck-reset

# Synthesized again whenever the RTL or its constraints are newer than the netlist
GLS_SOURCES := $(wildcard rtl/*.f rtl/*/*.sv) syn/lk_ifu.sdc syn/lk_ifu_synth.sdc

$(GLS_NETLIST): $(GLS_SOURCES)
	$(MAKE) --no-print-directory tools-synth TOP=$(GLS_TOP) FILELIST=$(DESIGN_LIST) \
	  SDC_FILE=syn/lk_ifu_synth.sdc SYN_DIR=$(GLS_SYN_DIR) SYNTH_THREADS=$(GLS_THREADS)

# The netlist replaces the RTL through gls_config, so make run's plusargs and golden trace are reused
tools-gls: $(GLS_NETLIST)
	@test -n "$(GLS_CELL_MODELS)" || { echo "no cell models in $(ASAP7_DIR)/verilog/stdcell"; exit 1; }
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory run PROG=$(GLS_PROG) SEED=$(GLS_SEED) RUN_NAME=$(GLS_RUN_NAME) \
	  TOP=gls_config FILELIST=dv/gls/gls.f PARAMS="$(GLS_SIM_OPTS)"; \
	  status=$$?; \
	  grep -E '^tb_ifu: GLS' $(GLS_LOG) || { echo "no gate-level summary in $(GLS_LOG)"; status=1; }; \
	  grep -m 3 -E 'lk_ifu_gls: ' $(GLS_LOG); \
	  echo "gate-level run: exit $$status after $$(( $$(date +%s) - start )) s"; \
	  exit $$status

tools-eqcheck-top: $(GLS_NETLIST)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory tools-eqcheck TOP=$(GLS_TOP) FILELIST=$(DESIGN_LIST) SYN_DIR=$(GLS_SYN_DIR); \
	  status=$$?; \
	  verdict=$$(grep -o 'Verdict: [A-Z-]* (exit [0-9])' $(GLS_SYN_DIR)/eq.log | tail -1); \
	  echo "$(GLS_TOP) $$(awk '/ cells$$/ {print $$1; exit}' $(GLS_SYN_DIR)/stat.txt) cells: $${verdict:-no verdict} after $$(( $$(date +%s) - start )) s"; \
	  exit $$status

# The job of tools-eqcheck again, with the reset held low for EQ_RESET_CYCLES first. This proves
# less (equal once reset, not from any power-up), so the unit loop tries it only after the plain
# job ends without an answer, and its summary line keeps both verdicts.
tools-eqcheck-reset: tools-check-vars
	test -f $(SYN_DIR)/eq.yaml
	sed "s/^report_json:.*/report_json: 'eq_reset_report.json'/" $(SYN_DIR)/eq.yaml > $(SYN_DIR)/eq_reset.yaml
	printf '%s\n' "reset: {$(EQ_RESET): 0}" "reset_cycles: $(EQ_RESET_CYCLES)" >> $(SYN_DIR)/eq_reset.yaml
	cd $$(realpath $(SYN_DIR)) && $(EQCHECK) --config eq_reset.yaml > eq_reset.log 2>&1; \
	  status=$$?; tail -1 eq_reset.log; \
	  if [ $$status -ne 0 ]; then echo "equivalence after reset not proved (exit $$status)"; exit 1; fi

# One line a unit: cells, synthesis and proof times, and the checker's exit status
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
	    $(MAKE) --no-print-directory tools-eqcheck TOP=$$unit FILELIST=$(DESIGN_LIST) SYN_DIR=$$dir > $$dir.eq.out 2>&1; \
	    eq_status=$$?; \
	    verdict=$$(grep -o 'Verdict: [A-Z-]* (exit [0-9])' $$dir/eq.log | tail -1); \
	    if [ $$eq_status -eq 0 ]; then \
	      result=proved; \
	    elif echo "$$verdict" | grep -q 'exit 2' && \
	      $(MAKE) --no-print-directory tools-eqcheck-reset TOP=$$unit FILELIST=$(DESIGN_LIST) SYN_DIR=$$dir \
	        > $$dir.eq_reset.out 2>&1; then \
	      result="proved after a $(EQ_RESET_CYCLES)-cycle reset; from power-up $$verdict"; \
	    else \
	      result="FAIL ($${verdict:-no verdict, make exit $$eq_status})"; \
	    fi; \
	  else \
	    result="FAIL (synthesis exit $$synth_status)"; \
	  fi; \
	  end=$$(date +%s); \
	  cells=$$(awk '/ cells$$/ {print $$1; exit}' $$dir/stat.txt 2>/dev/null); \
	  printf '%-11s %8s %8s %8s %s\n' $$unit "$${cells:-none}" $$((middle - start)) $$((end - middle)) "$$result" \
	    | tee -a $(EQ_UNIT_DIR)/summary.txt; \
	  case "$$result" in proved*) ;; *) failed=$$((failed + 1)) ;; esac; \
	done; \
	echo "$$failed of $(words $(EQ_UNITS)) units not proved; table in $(EQ_UNIT_DIR)/summary.txt"; \
	[ $$failed -eq 0 ]
