# Vendor tool commands, included by the top Makefile.
#
# Variables: TOP, FILELIST, PARAMS (-G NAME=VALUE ...), SEED, RANDOM_INIT_MODULE,
#   POPPY_SIM, SIM_SEED_OPTS, SIM_RANDOM_INIT_OPTS, GATESYN, LAYPNR, EQCHECK,
#   ELAB_CMD, SYNTH_CMD, SYN_DIR, SDC_FILE.
# Targets (each reads TOP and FILELIST):
#   tools-sim      simulate, exit 1 on $error or a failed assertion
#   tools-sim-build  compile and elaborate only
#   tools-elab     refuse latches, loops, undriven and multiply driven nets
#   tools-synth    synthesis at the slow corner into $(SYN_DIR)/out/net.v, worst paths in paths.txt,
#                  and with SYNTH_THROUGH=1 every input-to-output port pair in through.txt
#   tools-eqcheck  prove $(SYN_DIR)/out/net.v equal to the RTL
#   tools-pnr      each unit through synthesis, layout and equivalence (pnr.mk)
#   tools-versions print the version of each tool

FLOW_HOME ?= /opt/orfs/flow
ASAP7_DIR := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_DIR)/lib/NLDM
NPROC := $(shell nproc)

TOP ?=
FILELIST ?=
PARAMS ?=
SEED ?= 1
RANDOM_INIT_MODULE ?=

GATESYN ?= gatesyn
LAYPNR ?= $(shell command -v laypnr)
EQCHECK ?= eqcheck
POPPY ?= poppy

# Simulation
POPPY_SIM := $(POPPY) sim
SIM_SEED_OPTS = --seed $(SEED)
SIM_RANDOM_INIT_OPTS = $(if $(RANDOM_INIT_MODULE),--two-state=random:$(SEED) --two-state-module $(RANDOM_INIT_MODULE))
SIM_CMD = $(POPPY_SIM) -f $(FILELIST) --top $(TOP) $(PARAMS) $(SIM_SEED_OPTS) $(SIM_RANDOM_INIT_OPTS)

# Macro models are trusted, not judged, by the elaboration check
MACRO_MODEL_LIST ?= rtl/macros_sim.f
MACRO_MODELS = $(shell cat $(MACRO_MODEL_LIST))
ELAB_BLACKBOXES ?=
ELAB_CMD = $(GATESYN) lint --top $(TOP) $(PARAMS) --rules chip --no-latches \
  $(foreach model,$(MACRO_MODELS),--ours $(model)) \
  $(foreach box,$(ELAB_BLACKBOXES),--blackbox $(box)) \
  -f $(FILELIST)

# Slow-corner libraries, standard cells first because the first sets the time unit
STD_LIBS_SS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
MACRO_LIBS := $(sort $(wildcard $(ASAP7_LIB_DIR)/fakeram*.lib $(ASAP7_LIB_DIR)/fakeregfile*.lib))
SYNTH_LIBS := $(STD_LIBS_SS) $(MACRO_LIBS)
DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SDC_FILE ?= syn/lk_ifu.sdc
SYN_DIR ?= $(BUILD)/syn/$(TOP)
SYNTH_THREADS ?= $(NPROC)

# The script takes the options of the flag form (--same-polarity included) and writes the same
# netlist, and adds the worst paths in paths.txt
SYNTH_CMD = $(GATESYN) tools/synth.tcl top=$(TOP) 'param=$(PARAMS)' \
  'lib=$(SYNTH_LIBS)' \
  sdc=$(SDC_FILE) sdc_dir=$(dir $(SDC_FILE)) \
  'dont_use=$(DONT_USE)' \
  threads=$(SYNTH_THREADS) \
  stages=$(SYN_DIR)/out/st \
  stat=$(SYN_DIR)/stat.txt \
  paths=$(SYN_DIR)/paths.txt \
  $(if $(SYNTH_THROUGH),through=$(SYN_DIR)/through.txt) \
  netlist=$(SYN_DIR)/out/net.v \
  filelist=$(FILELIST)

REF_CMD = $(GATESYN) ref --top $(TOP) $(PARAMS) $(EQ_REF_OPTS) \
  $(foreach lib,$(MACRO_LIBS),--lib $(lib)) \
  $(foreach box,$(EQ_BLACKBOXES),--blackbox $(box)) \
  --findings $(SYN_DIR)/out/findings.txt \
  -o $(SYN_DIR)/out/ref.v \
  -f $(FILELIST)

EQ_CLOCKS ?= i_clk
EQ_WALL_S ?= 1800
EQ_THREADS ?= 2
EQ_REF_OPTS ?=
EQ_BLACKBOXES ?=
comma := ,
empty :=
space := $(empty) $(empty)
quoted_list = $(subst $(space),$(comma)$(space),$(foreach word,$(1),'$(word)'))

.PHONY: tools-check-vars tools-sim tools-sim-build tools-elab tools-synth tools-eqcheck tools-prove \
  tools-versions

tools-check-vars:
	@test -n "$(TOP)" || { echo "TOP is not set"; exit 1; }
	@test -f "$(FILELIST)" || { echo "FILELIST '$(FILELIST)' not found"; exit 1; }

tools-sim: tools-check-vars
	$(SIM_CMD)

# Compile and elaborate a testbench without running it
tools-sim-build: tools-check-vars
	$(POPPY) elab -f $(FILELIST) --top $(TOP) $(PARAMS)

tools-elab: tools-check-vars
	$(ELAB_CMD)

tools-synth: tools-check-vars
	rm -rf $(SYN_DIR)/out
	mkdir -p $(SYN_DIR)/out
	$(SYNTH_CMD) > $(SYN_DIR)/synth.log 2>&1; \
	  status=$$?; grep -E 'ERROR|Warning|FLOW-04[06]' $(SYN_DIR)/synth.log; \
	  if grep -qE 'SDC-002|no path is timed' $(SYN_DIR)/synth.log; then \
	    echo "constraints not fully read: timing was not checked"; exit 1; fi; \
	  exit $$status

# The neutral name that files outside tools/ call
tools-prove: tools-eqcheck

# The checker wants its inputs one folder below its working folder, not behind a link
tools-eqcheck: tools-check-vars
	test -f $(SYN_DIR)/out/net.v
	$(REF_CMD) > $(SYN_DIR)/ref.log 2>&1 || { cat $(SYN_DIR)/ref.log; exit 1; }
	printf '%s\n' \
	  "input_paths:" \
	  "  - ['out/ref.v', 'out/ref.v.boxes']" \
	  "  - ['out/net.v', 'out/ref.v.boxes']" \
	  "verilog_design1_top: '$(TOP)'" \
	  "verilog_design2_top: '$(TOP)'" \
	  "liberty_files: [$(call quoted_list,$(SYNTH_LIBS))]" \
	  "mode: replace" \
	  "golden_x: free" \
	  "coarse_cells: true" \
	  "clock: [$(call quoted_list,$(EQ_CLOCKS))]" \
	  "hints: ['out/st']" \
	  "budget_wall_s: $(EQ_WALL_S)" \
	  "threads: $(EQ_THREADS)" \
	  "report_json: 'eq_report.json'" \
	  > $(SYN_DIR)/eq.yaml
	cd $$(realpath $(SYN_DIR)) && $(EQCHECK) --config eq.yaml > eq.log 2>&1; \
	  status=$$?; tail -3 eq.log; \
	  if [ $$status -ne 0 ]; then echo "equivalence not proved (exit $$status)"; exit 1; fi

tools-versions:
	@$(GATESYN) --version | head -1
	@$(LAYPNR) --version | head -1
	@$(POPPY) --version | head -1
	@$(EQCHECK) --version | head -1

include tools/pnr.mk
include tools/gls.mk
