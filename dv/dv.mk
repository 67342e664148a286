# Top-level testbench runs, directed cases and the figures of merit

BUILD ?= build
PROG ?= sw/interp.c
SEED ?= 1
STALL ?= 0
RESOLVE ?= 14
ITLB_LAT ?= 10
L2_LAT ?= 20
IRQ_EVERY ?= 0
MAX_CYCLES ?= 2000000
WARMUP ?= 2000
RUN_ARGS ?=
RUN_NAME ?=
# LONG=1 runs the long build of a kernel and measures from its marker
LONG ?=

TB_TOP := tb_ifu
TB_LIST := dv/tb.f
TB_OUT := $(BUILD)/tb
TB_PROG = $(basename $(notdir $(PROG)))$(if $(filter 1,$(LONG)),_long)
TB_LOG = $(TB_OUT)/$(if $(RUN_NAME),$(RUN_NAME),$(TB_PROG)_s$(SEED)).log
TB_ELF = $(BUILD)/sw/$(TB_PROG).elf
TB_IRQ_HANDLER = $(shell riscv64-unknown-elf-nm $(TB_ELF) 2>/dev/null | awk '$$3 == "lk_irq_entry" {print $$1}')
TB_MARKER_SYMBOL = $(call sw_marker,$(basename $(notdir $(PROG))))
TB_MARKER = $(shell riscv64-unknown-elf-nm $(TB_ELF) 2>/dev/null | awk '$$3 == "$(TB_MARKER_SYMBOL)" {print $$1}')
TB_RATE_ARGS = $(if $(filter 1,$(LONG)),+RATE_MARKER=$(or $(TB_MARKER),missing) +RATE_MIN=$(SW_RATE_MIN))

# Directed programs, built like the kernels
CASES := $(basename $(notdir $(wildcard dv/tests/cases/*.S)))
CASE_HEADERS := $(wildcard dv/tests/cases/*.h)
CASE_SYMBOL = $(shell riscv64-unknown-elf-nm $(BUILD)/sw/$(1).elf | awk '$$3 == "$(2)" {print $$1}')

$(BUILD)/sw/%.elf: dv/tests/cases/%.S $(CASE_HEADERS) $(SW_COMMON) sw/lib.h sw/link.ld
	@mkdir -p $(@D)
	$(SW_CC) $(SW_CFLAGS) $(SW_LDFLAGS) -o $@ $(SW_COMMON) $< -lgcc

.PRECIOUS: $(BUILD)/sw/%.elf

.PHONY: run rates top-tests soak

run: TOP = $(TB_TOP)
run: FILELIST = $(TB_LIST)
run: $(BUILD)/sw/$(TB_PROG).hex $(BUILD)/golden/$(TB_PROG).trace
	@mkdir -p $(TB_OUT)
	@echo "simulating $(TB_PROG) seed $(SEED) into $(TB_LOG)"
	@$(SIM_CMD) +PROG=$(TB_PROG) \
	  +TRACE=$(BUILD)/golden/$(TB_PROG).trace +IMAGE=$(BUILD)/sw/$(TB_PROG).hex \
	  +SEED=$(SEED) +AXI_SEED=$(SEED) +TLB_SEED=$(SEED) +STALL=$(STALL) +RESOLVE=$(RESOLVE) \
	  +ITLB_LAT=$(ITLB_LAT) +L2_LAT=$(L2_LAT) +IRQ_EVERY=$(IRQ_EVERY) \
	  $(if $(TB_IRQ_HANDLER),+IRQ_HANDLER=$(TB_IRQ_HANDLER)) \
	  +MAX_CYCLES=$(MAX_CYCLES) +WARMUP=$(WARMUP) $(TB_RATE_ARGS) $(call CASE_FAULT_ARGS,$(TB_PROG)) $(RUN_ARGS) \
	  > $(TB_LOG) 2>&1; \
	  status=$$?; \
	  grep -E '^tb_ifu: (PASS|FAIL|RATE|COVER|MEET|PRED|AXI|PARITY|LOOP|DISPATCH|MISPREDICT|RESTART|RECOVER|reset)' $(TB_LOG); \
	  if [ $$status -ne 0 ]; then \
	    echo "$(TB_PROG) seed $(SEED): simulator exit $$status, first errors:"; \
	    grep -m 5 -E '^(ERROR|FATAL)' $(TB_LOG); \
	  fi; \
	  exit $$status

# The long build of every kernel with the back end never stalling, RATE_JOBS runs at a time,
# the slowest kernels first
RATE_KERNELS ?= $(SW_KERNELS)
RATE_JOBS ?= 3
RATE_SLOW := selfmod sort ptrchase vm_sv39 interp
RATE_ORDER = $(filter $(RATE_KERNELS),$(RATE_SLOW)) $(filter-out $(RATE_SLOW),$(RATE_KERNELS))

rates:
	@mkdir -p $(TB_OUT)
	@rm -f $(RATE_KERNELS:%=$(TB_OUT)/rates_%.status)
	@$(MAKE) --no-print-directory -j$(RATE_JOBS) $(RATE_ORDER:%=rate-%)
	@for kernel in $(RATE_KERNELS); do \
	  cat $(TB_OUT)/rates_$$kernel.status 2>/dev/null || echo "$$kernel 1"; \
	done > $(TB_OUT)/rates_status.txt
	@python3 dv/tb/rates.py $(TB_OUT) $(TB_OUT)/rates_status.txt

rate-%:
	@$(MAKE) --no-print-directory run PROG=sw/$*.c LONG=1 SEED=1 STALL=0 RESOLVE=14 IRQ_EVERY=0 \
	  RUN_NAME=rates_$* > $(TB_OUT)/rates_$*.make.log 2>&1; \
	  echo "$* $$?" > $(TB_OUT)/rates_$*.status

# Random seeds and settings over every kernel and directed program, SOAK_JOBS runs at a time.
# Images and traces are made first, so that no two runs make the same one.
SOAK_RUNS ?= 40
SOAK_SEED ?= 1
SOAK_JOBS ?= 2
# soak, ranges or extreme, and 1 to add the directed programs the default draws leave out
SOAK_DRAW ?= soak
SOAK_MORE_CASES ?=
SOAK_PROGS := $(SW_KERNELS) $(CASES) sv39_top_straddle bare_high_alias

soak: $(SOAK_PROGS:%=$(BUILD)/sw/%.hex) $(SOAK_PROGS:%=$(BUILD)/golden/%.trace)
	python3 dv/tb/soak.py --build $(BUILD) --runs $(SOAK_RUNS) --seed $(SOAK_SEED) --jobs $(SOAK_JOBS) \
	  --draw $(SOAK_DRAW) $(if $(filter 1,$(SOAK_MORE_CASES)),--more-cases)

# Short fixed-seed runs for CI, each called as make run-NAME
TOP_TESTS := \
  top_loops top_loops_dense top_straight top_interp top_recurse top_ptrchase top_sort top_selfmod top_vm_sv39 \
  top_loops_stall top_interp_irq top_recurse_irq_stall top_vm_sv39_lat top_sort_lat1 \
  top_random_init top_random_init_recurse top_reset_mid top_reset_first top_reset_decoy top_reset_traffic \
  top_reset_traffic_one top_reset_traffic_late top_reset_traffic_long top_reset_traffic_walk top_fence_full top_sfence_full top_rlast_redirect \
  top_callret top_straddle top_straddle_axi_fault top_straddle_tlb_fault \
  top_parity_loops top_parity_interp top_parity_selfmod top_parity_sv39 top_parity_redirect \
  top_parity_fence top_parity_fence_cycle top_parity_multi

run-top_loops: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/loops_bits.c SEED=1
run-top_loops_dense: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/loops.c SEED=9
run-top_straight: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/straight.c SEED=2
run-top_interp: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/interp.c SEED=3 STALL=10
run-top_recurse: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/recurse.c SEED=4
run-top_ptrchase: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/ptrchase.c SEED=5 RESOLVE=6
run-top_sort: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/sort.c SEED=6
run-top_selfmod: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/selfmod.c SEED=7
run-top_vm_sv39: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/vm_sv39.c SEED=8
run-top_loops_stall: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/loops_bits.c SEED=11 STALL=25 RESOLVE=14
run-top_interp_irq: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/interp.c SEED=12 IRQ_EVERY=997
run-top_recurse_irq_stall: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/recurse.c SEED=13 IRQ_EVERY=501 STALL=40 RESOLVE=3
run-top_vm_sv39_lat: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/vm_sv39.c SEED=14 ITLB_LAT=40 L2_LAT=60 IRQ_EVERY=1500
run-top_sort_lat1: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/sort.c SEED=15 ITLB_LAT=1 L2_LAT=1 STALL=15 RESOLVE=1
run-top_random_init: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/straight.c SEED=16 RANDOM_INIT_MODULE=lk_ifu
run-top_random_init_recurse: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/recurse.c SEED=27186 RANDOM_INIT_MODULE=lk_ifu
run-top_reset_mid: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/interp.c SEED=17 L2_LAT=40 \
  RUN_ARGS="+RESET_AT=1060 +REQUIRE_RESET_OUTSTANDING +BOOT_REDIRECT +BOOT_PC=80070100"
run-top_reset_first: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/interp.c SEED=25 L2_LAT=40 \
  RUN_ARGS="+RESET_AT=1060 +REQUIRE_RESET_OUTSTANDING +BOOT_REDIRECT +BOOT_PC=80070100 \
  +RESET_CSR_ADDR=7c0 +RESET_CSR_DATA=1 +EXPECT_PRED_OFF"
run-top_reset_decoy: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/interp.c SEED=26 L2_LAT=40 \
  RUN_ARGS="+RESET_AT=1060 +REQUIRE_RESET_OUTSTANDING +RESET_DECOY"
run-top_reset_traffic: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/interp.c SEED=27 L2_LAT=40 \
  RUN_ARGS="+RESET_AT=1060 +REQUIRE_RESET_OUTSTANDING +RESET_LEN=6 +AXI_AR_STALL=95 \
  +RESET_TRAFFIC +REQUIRE_RESET_AR"
run-top_reset_traffic_one: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/interp.c SEED=28 L2_LAT=40 \
  RUN_ARGS="+RESET_AT=1200 +REQUIRE_RESET_OUTSTANDING +RESET_LEN=1 +AXI_AR_STALL=95 \
  +RESET_ON_AR +RESET_TRAFFIC +RESET_STRAY_R +REQUIRE_RESET_AR"
run-top_reset_traffic_late: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/selfmod.c SEED=29 L2_LAT=40 \
  RUN_ARGS="+RESET_AT=6000 +REQUIRE_RESET_OUTSTANDING +RESET_LEN=2 +AXI_AR_STALL=95 \
  +RESET_ON_AR +RESET_TRAFFIC +RESET_STRAY_R +REQUIRE_RESET_AR"
run-top_reset_traffic_long: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/recurse.c SEED=30 L2_LAT=40 \
  RUN_ARGS="+RESET_AT=1100 +REQUIRE_RESET_OUTSTANDING +RESET_LEN=40 +AXI_AR_STALL=95 \
  +RESET_ON_AR +RESET_TRAFFIC +RESET_STRAY_R +REQUIRE_RESET_AR"
run-top_reset_traffic_walk: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/vm_sv39.c SEED=31 ITLB_LAT=60 L2_LAT=40 \
  RUN_ARGS="+RESET_AT=3000 +RESET_ON_WALK +REQUIRE_RESET_OUTSTANDING +RESET_LEN=3 +AXI_AR_STALL=95 \
  +RESET_ON_AR +RESET_TRAFFIC +RESET_STRAY_R +REQUIRE_RESET_AR"
run-top_fence_full: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/selfmod.c SEED=18 L2_LAT=150 \
  RUN_ARGS="+FENCE_HOLD=100 +FENCE_HOLD_COUNT=40 +REQUIRE_FENCE_FULL +REQUIRE_FENCE_FILL"
run-top_sfence_full: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/vm_sv39.c SEED=19 L2_LAT=60 \
  RUN_ARGS="+FENCE_HOLD=120 +REQUIRE_FENCE_FULL"
run-top_rlast_redirect: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/ptrchase.c SEED=20 L2_LAT=30 \
  RUN_ARGS="+SYNC_RLAST +REQUIRE_RLAST_REDIRECT +REQUIRE_RLAST_SQUASHED"
run-top_callret: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=dv/tests/cases/callret.S SEED=21 IRQ_EVERY=700 \
  RUN_ARGS="+REQUIRE_CALL_RET_ADJACENT +REQUIRE_POP_PUSH"
run-top_straddle: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=dv/tests/cases/straddle.S SEED=22 STALL=20 \
  RUN_ARGS="+REQUIRE_STRADDLE_BLOCK +REQUIRE_STRADDLE_LINE +REQUIRE_STRADDLE_PAGE"
run-top_straddle_axi_fault: $(BUILD)/sw/straddle.elf
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=dv/tests/cases/straddle.S SEED=23 \
	  RUN_ARGS="+FAULT_PC=$(call CASE_SYMBOL,straddle,straddle_fault) +FAULT_CAUSE=1 +FAULT_UPPER=1 \
	  +AXI_ERR=$(call CASE_SYMBOL,straddle,straddle_fault_line)"
run-top_straddle_tlb_fault: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/vm_sv39.c SEED=24 \
  RUN_ARGS="+FAULT_PC=40600ffe +FAULT_CAUSE=12 +FAULT_UPPER=1 +TLB_FAULT_VPN=40601"
run-top_parity_loops: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/loops_bits.c SEED=41 \
  RUN_ARGS="+PARITY_EVERY=300 +PARITY_SEED=41"
run-top_parity_interp: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/interp.c SEED=42 STALL=25 \
  RUN_ARGS="+PARITY_EVERY=400 +PARITY_SEED=42"
run-top_parity_selfmod: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/selfmod.c SEED=43 \
  RUN_ARGS="+PARITY_EVERY=250 +PARITY_SEED=43"
run-top_parity_sv39: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/vm_sv39.c SEED=44 \
  RUN_ARGS="+PARITY_EVERY=300 +PARITY_SEED=44 +PARITY_SV39"
run-top_parity_redirect: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/loops_bits.c SEED=45 \
  RESOLVE=8 RUN_ARGS="+PARITY_EVERY=100 +PARITY_SEED=45 +PARITY_MODE=redirect"
run-top_parity_fence: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=dv/tests/cases/parity_fence.S \
  SEED=46 RESOLVE=30 L2_LAT=100 RUN_ARGS="+PARITY_EVERY=50 +PARITY_SEED=46 +PARITY_MODE=fence"
run-top_parity_fence_cycle: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) \
  PROG=dv/tests/cases/parity_fence_cycle.S SEED=46 RESOLVE=20 \
  RUN_ARGS="+PARITY_EVERY=50 +PARITY_SEED=46 +PARITY_MODE=fence_cycle +FENCE_LEAD"
run-top_parity_multi: ; @$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=dv/tests/cases/multi_hit.S \
  SEED=47 RUN_ARGS="+PARITY_EVERY=300 +PARITY_SEED=47 +PARITY_MODE=multi"

.PHONY: $(addprefix run-,$(TOP_TESTS))

top-tests:
	@for test in $(TOP_TESTS); do echo "$$test run-$$test"; done
