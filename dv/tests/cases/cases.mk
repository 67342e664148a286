# Directed top-level runs on the programs in dv/tests/cases, each called as make run-NAME

BUILD ?= build

CASE_TESTS := top_sv39_top top_sv39_top_straddle top_bare_high top_bare_high_alias top_false_half \
  top_two_exits top_jump_to_call top_irq_empty top_pmp_straddle top_fence_stale top_sfence_walk \
  top_sfence_walk_full top_rlast_squash top_rlast_squash_sv39 top_synonym top_straddle_itlb top_redirect_meet \
  top_redirect_meet_dec top_random_init_rams top_pair_callret top_pair_bank_parity \
  top_pair_misselect_be top_pair_misselect_align top_pair_misselect_full top_pair_pos1 \
  top_pair_sel_repl top_pair_sel_repl_one_key top_pair_two_exits top_pair_two_exits_settle top_pair_pos1_evict \
  top_tlb_reorder top_axi_backpressure top_fectl_dual_off \
  top_fectl_pred_off top_sfence_ops top_sfence_fault_gaps top_traps top_counted_loops \
  top_pair_dropped_misselect_be top_pair_dropped_misselect_align top_fectl_mid_l0 top_fectl_mid_prefetch top_sfence_spare \
  top_dispatch_pairs top_restart_pairs top_redirect_follows top_sort_follows top_be_then_older \
  top_be_after_align top_be_after_dec top_redirect_meet_target top_sel_history top_restart_contexts \
  top_ind_fallback top_bad_restart_walk top_bad_restarts top_self_fall top_nested_loops \
  top_counted_exits top_counted_slots top_counted_long

CASE_DIR := dv/tests/cases
CASE_LOG = $(TB_OUT)/$(1).log

# Expected fetch faults
#
# A fetch that traps never commits, so QEMU's trace runs from the instruction before it
# straight into the handler, which checks mcause and mepc under QEMU and fails the program
# otherwise. The trace the testbench reads is QEMU's, cut where the handler starts, with the
# faulting fetch added as an I line. Its encoding is a placeholder because no instruction
# is fetched whole there, and the testbench does not compare the encoding of an expected fault.
CASE_FAULTS := sv39_top sv39_top_straddle bare_high bare_high_alias pmp_straddle
CASE_FAULT_PC_sv39_top := 0000004000000000
CASE_FAULT_PRIV_sv39_top := S
CASE_FAULT_CAUSE_sv39_top := 12
CASE_FAULT_UPPER_sv39_top := 0
CASE_FAULT_PC_sv39_top_straddle := 0000003ffffffffe
CASE_FAULT_PRIV_sv39_top_straddle := S
CASE_FAULT_CAUSE_sv39_top_straddle := 12
CASE_FAULT_UPPER_sv39_top_straddle := 1
CASE_FAULT_PC_bare_high := 0000008000000000
CASE_FAULT_PRIV_bare_high := M
CASE_FAULT_CAUSE_bare_high := 1
CASE_FAULT_UPPER_bare_high := 0
CASE_FAULT_PC_bare_high_alias := 0000010080000000
CASE_FAULT_PRIV_bare_high_alias := M
CASE_FAULT_CAUSE_bare_high_alias := 1
CASE_FAULT_UPPER_bare_high_alias := 0
CASE_FAULT_PC_pmp_straddle := 0000000080032ffe
CASE_FAULT_PRIV_pmp_straddle := S
CASE_FAULT_CAUSE_pmp_straddle := 1
CASE_FAULT_UPPER_pmp_straddle := 1
CASE_FAULT_QUIET := 1000

$(CASE_FAULTS:%=$(BUILD)/golden/%.qemu): $(BUILD)/golden/%.qemu: $(BUILD)/sw/%.elf dv/scripts/golden.py
	@mkdir -p $(@D)
	$(SW_GOLDEN) trace $< $@

$(CASE_FAULTS:%=$(BUILD)/golden/%.trace): $(BUILD)/golden/%.trace: $(BUILD)/golden/%.qemu $(CASE_DIR)/cases.mk
	@awk -v handler=$(call CASE_SYMBOL,$*,case_fault_trap) -v after=$(call CASE_SYMBOL,$*,case_fault_after) \
	  -v fault=$(CASE_FAULT_PC_$*) -v priv=$(CASE_FAULT_PRIV_$*) -v cause=$(CASE_FAULT_CAUSE_$*) ' \
	  /^I / && $$2 == handler { \
	    if (previous != after) { \
	      print "$@: the handler follows " previous ", not " after > "/dev/stderr"; exit 1 \
	    } \
	    print "# fetch at " fault " traps with cause " cause " under QEMU, placeholder encoding"; \
	    print "I " fault " 0000 " priv; \
	    print "E"; \
	    found = 1; \
	    exit 0 \
	  } \
	  /^I / { previous = $$2 } \
	  /^E/ { exit 1 } \
	  { print } \
	  END { if (!found) exit 1 }' $< > $@.tmp || { rm -f $@.tmp; echo "$@: no fault found in $<"; exit 1; }
	@mv $@.tmp $@
	@echo "$@: expected fault at $(CASE_FAULT_PC_$*), cause $(CASE_FAULT_CAUSE_$*)"

# The page ends in the lower half of a 32-bit instruction, whose upper half is at 2^38
$(BUILD)/sw/sv39_top_straddle.elf: $(CASE_DIR)/sv39_top.S $(CASE_HEADERS) $(SW_COMMON) sw/lib.h sw/link.ld
	@mkdir -p $(@D)
	$(SW_CC) $(SW_CFLAGS) $(SW_LDFLAGS) -DSTRADDLE -o $@ $(SW_COMMON) $< -lgcc

# The same chunks in S-mode under Sv39
$(BUILD)/sw/rlast_squash_sv39.elf: $(CASE_DIR)/rlast_squash.S $(CASE_HEADERS) $(SW_COMMON) sw/lib.h sw/link.ld
	@mkdir -p $(@D)
	$(SW_CC) $(SW_CFLAGS) $(SW_LDFLAGS) -DSV39 -o $@ $(SW_COMMON) $< -lgcc

# The alias target keeps bits 38:0 equal to the RAM base, so a PC cut to 39 or 40 bits
# would fetch real code instead of faulting
$(BUILD)/sw/bare_high_alias.elf: $(CASE_DIR)/bare_high.S $(CASE_HEADERS) $(SW_COMMON) sw/lib.h sw/link.ld
	@mkdir -p $(@D)
	$(SW_CC) $(SW_CFLAGS) $(SW_LDFLAGS) -DHIGH_TARGET=0x$(CASE_FAULT_PC_bare_high_alias) -o $@ \
	  $(SW_COMMON) $< -lgcc

# make run adds the expected fault of these programs itself
CASE_FAULT_ARGS = $(if $(filter $(1),$(CASE_FAULTS)),+FAULT_PC=$(CASE_FAULT_PC_$(1)) \
  +FAULT_CAUSE=$(CASE_FAULT_CAUSE_$(1)) +FAULT_UPPER=$(CASE_FAULT_UPPER_$(1)) \
  +FAULT_QUIET=$(CASE_FAULT_QUIET))

CASE_FAULT_RUN = $(MAKE) --no-print-directory run RUN_NAME=$(1) PROG=$(CASE_DIR)/$(2).S SEED=$(3) $(4)

# Addresses of the jal instructions that call a symbol
CASE_CALL_TO = $(shell riscv64-unknown-elf-objdump -d $(BUILD)/sw/$(1).elf | \
  awk '$$3 == "jal" && $$NF == "<$(2)>" {sub(":", "", $$1); printf "%s%s", sep, $$1; sep = ","}')

# Patched code must show up as P lines, or the patch never reached the golden path
CASE_PATCHED = $(SW_GOLDEN) check $(BUILD)/golden/$(1).trace --patch

# Interrupts with after set must be seen, at least this many
CASE_IRQ_AFTER_MIN := 20

run-top_sv39_top: $(BUILD)/golden/sv39_top.trace
	@$(call CASE_FAULT_RUN,top_sv39_top,sv39_top,31,ITLB_LAT=30 STALL=10)

run-top_sv39_top_straddle: $(BUILD)/golden/sv39_top_straddle.trace
	@$(call CASE_FAULT_RUN,top_sv39_top_straddle,sv39_top_straddle,38,ITLB_LAT=30 STALL=10)

run-top_bare_high: $(BUILD)/golden/bare_high.trace
	@$(call CASE_FAULT_RUN,top_bare_high,bare_high,32,STALL=10)

run-top_bare_high_alias: $(BUILD)/golden/bare_high_alias.trace
	@$(call CASE_FAULT_RUN,top_bare_high_alias,bare_high_alias,33,STALL=10)

run-top_false_half: $(BUILD)/golden/false_half.trace
	@$(call CASE_PATCHED,false_half)
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/false_half.S SEED=34 \
	  STALL=10 RESOLVE=10 RUN_ARGS="+REQUIRE_FALSE_EXIT_WIDE"

run-top_two_exits:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/two_exits.S SEED=35 \
	  STALL=15 RESOLVE=12 RUN_ARGS="+REQUIRE_TWO_EXITS_SEEN"

run-top_jump_to_call: $(BUILD)/golden/jump_to_call.trace
	@$(call CASE_PATCHED,jump_to_call)
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/jump_to_call.S SEED=36 \
	  STALL=10 RESOLVE=10 RUN_ARGS="+REQUIRE_JUMP_TO_CALL +REQUIRE_CALL_TO_JUMP"

run-top_irq_empty:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/irq_empty.S SEED=37 \
	  L2_LAT=200 IRQ_EVERY=40 RESOLVE=8
	@after=$$(sed -n 's/^tb_ifu: PASS .* interrupts (\([0-9]*\) after).*/\1/p' \
	  $(call CASE_LOG,top_irq_empty)); \
	if [ -z "$$after" ] || [ "$$after" -lt $(CASE_IRQ_AFTER_MIN) ]; then \
	  echo "top_irq_empty: FAIL $${after:-no} interrupts with after set, fewer than $(CASE_IRQ_AFTER_MIN)"; \
	  exit 1; \
	fi; \
	echo "top_irq_empty: $$after interrupts with after set"

.PHONY: $(addprefix run-,$(CASE_TESTS))

run-top_pmp_straddle: $(BUILD)/golden/pmp_straddle.trace
	@$(call CASE_FAULT_RUN,top_pmp_straddle,pmp_straddle,49,STALL=10)

run-top_fence_stale: $(BUILD)/golden/fence_stale.trace
	@$(call CASE_PATCHED,fence_stale)
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/fence_stale.S SEED=41 \
	  L2_LAT=40 RESOLVE=4 RUN_ARGS="+SYNC_RLAST +REQUIRE_RLAST_REDIRECT +REQUIRE_FENCE_RLAST_BEHIND"

run-top_sfence_walk:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/sfence_walk.S SEED=53 \
	  ITLB_LAT=60 RESOLVE=20 RUN_ARGS="+REQUIRE_SFENCE_WALK +REQUIRE_SATP_WALK"

run-top_sfence_walk_full:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/sfence_walk.S SEED=45 \
	  ITLB_LAT=30 L2_LAT=150 RUN_ARGS="+FENCE_HOLD=100 +REQUIRE_FENCE_FULL +REQUIRE_FENCE_FILL"

run-top_rlast_squash:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/rlast_squash.S SEED=46 \
	  L2_LAT=30 RESOLVE=3 RUN_ARGS="+SYNC_RLAST +REQUIRE_RLAST_REDIRECT +REQUIRE_REDIRECT_ONTO_FILL"

# The same meeting while translating: refills of lines that a redirect squashed, met by a
# redirect held for their last beat, with short walks so that fetch runs ahead across pages
run-top_rlast_squash_sv39:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/rlast_squash_sv39.S SEED=55 \
	  ITLB_LAT=20 L2_LAT=30 RESOLVE=3 RUN_ARGS="+SYNC_RLAST +REQUIRE_RLAST_REDIRECT \
	  +REQUIRE_SV39_RLAST_SQUASHED"

run-top_synonym:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/synonym.S SEED=47 \
	  L2_LAT=60 RESOLVE=8 STALL=10 RUN_ARGS="+REQUIRE_REFILL_AGAIN"

run-top_straddle_itlb:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/straddle_itlb.S SEED=48 \
	  ITLB_LAT=60 STALL=20 RESOLVE=9 IRQ_EVERY=900 RUN_ARGS="+REQUIRE_ITLB_UPPER +REQUIRE_STRADDLE_PAGE"

run-top_redirect_meet:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/redirect_meet.S SEED=50 \
	  RESOLVE=4 RUN_ARGS="+REQUIRE_BE_ALIGN_MEET"

run-top_redirect_meet_dec: $(BUILD)/golden/redirect_meet_dec.trace
	@$(call CASE_PATCHED,redirect_meet_dec)
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/redirect_meet_dec.S SEED=52 \
	  RESOLVE=1 STALL=30 RUN_ARGS="+REQUIRE_BE_DEC_MEET"

# Random state before reset, on a seed whose state enabled a RAM read and write together
run-top_random_init_rams:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/rlast_squash.S SEED=40506 \
	  RANDOM_INIT_MODULE=lk_ifu

# Pairs of blocks, each run counting the meeting it is written for
run-top_pair_callret:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/pair_callret.S SEED=61 \
	  STALL=10 RUN_ARGS="+REQUIRE_PAIR_CALL_RET"

run-top_pair_bank_parity:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/pair_bank.S SEED=62 \
	  RUN_ARGS="+PARITY_EVERY=100 +PARITY_SEED=62 +PARITY_MODE=pair"

# A misselect meets a back-end or align redirect. The redirect wins and drops the pair, so these
# require that outcome, on the settings of the earlier runs that asked for the misselect itself.
# The back end aims its redirects at pairs entering P2 whose first block misselected before.
run-top_pair_misselect_be:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/pair_mix.S SEED=63 \
	  RESOLVE=8 RUN_ARGS="+AIM_MISSELECT=20 +REQUIRE_DROPPED_MISSELECT_BE"

run-top_pair_misselect_align:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/pair_drop_align.S SEED=64 \
	  RUN_ARGS="+REQUIRE_DROPPED_MISSELECT_ALIGN"

# A pair in P2 that would have misselected, dropped by a back-end redirect (branches resolved
# after one cycle, interrupts aimed at pairs entering P2) and by an align redirect, with nothing
# of it written
run-top_pair_dropped_misselect_be:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/pair_mix.S SEED=69 \
	  RESOLVE=1 RUN_ARGS="+AIM_MISSELECT=20 +REQUIRE_DROPPED_MISSELECT_BE"

run-top_pair_dropped_misselect_align:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/pair_drop_align.S SEED=70 \
	  RESOLVE=8 RUN_ARGS="+REQUIRE_DROPPED_MISSELECT_ALIGN"

# Retire naming held 450 of every 460 cycles. Each redirect in a hold keeps the entries older
# than its block, so the FTQ creeps up to the stall level, and in many holds one redirect leaves
# a single entry free for its restart pair. A hold of 300 of 310 cycles met a misselect there
# only three times.
run-top_pair_misselect_full:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/misselect_full.S SEED=65 \
	  RUN_ARGS="+RETIRE_HOLD=450 +RETIRE_HOLD_EVERY=460 +REQUIRE_MISSELECT_THEN_STALL=2"

# The chain evicts the jump of the second block of X's pair every fourth pass. An interrupt
# follows every fourth branch redirect, so those of random branches in a second block name it
# with after set.
run-top_pair_pos1:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/pair_pos1.S SEED=66 \
	  STALL=10 IRQ_EVERY=400 RUN_ARGS="+FOLLOW_EVERY=4 +REQUIRE_BE_POS1 +REQUIRE_ALIGN_POS1 \
	  +REQUIRE_IRQ_AFTER_POS1"

# An interrupt at block A in every pass makes A a restart block. Its select key then does not
# follow what the branch did, so the whole phase reads the entry that the replacement went to.
run-top_pair_sel_repl: $(BUILD)/sw/sel_phase.elf
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/sel_phase.S SEED=67 \
	  RUN_ARGS="+IRQ_AT_PC=$(call CASE_SYMBOL,sel_phase,pass) +REQUIRE_SEL_UPD_HIT"

# The same branch with block A on one select key whatever the branch did, so the replacement is
# written to the entry that the following passes read and raise to the level
run-top_pair_sel_repl_one_key:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/sel_washed.S SEED=71 \
	  RUN_ARGS="+REQUIRE_SEL_UPD_HIT"

# An interrupt at the call to shape_long in every pass, so that the pair through shape_long
# is predicted from the call's block as a restart block
run-top_pair_two_exits: $(BUILD)/sw/two_exits_long.elf
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/two_exits_long.S SEED=68 \
	  RUN_ARGS="+IRQ_AT_PC=$(call CASE_CALL_TO,two_exits_long,shape_long) +REQUIRE_MISSELECT_SAME_START"

# The pair settles on one exit for fifteen passes before the other exit to the same target
run-top_pair_two_exits_settle:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/two_exits_settle.S SEED=71 \
	  RUN_ARGS="+REQUIRE_MISSELECT_SAME_START"

# A settled second block whose jump the chain evicted from the target array
run-top_pair_pos1_evict:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/pos1_evict.S SEED=72 \
	  RUN_ARGS="+REQUIRE_ALIGN_POS1"

# Slave side of the ports: walks returning out of request order, with the request ready held
# low, while sfence.vma and satp switches meet walks in flight
run-top_tlb_reorder:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/sfence_walk.S SEED=73 \
	  ITLB_LAT=80 RUN_ARGS="+TLB_JITTER=120 +TLB_REQ_STALL=30 +REQUIRE_TLB_RESP_REORDERED \
	  +REQUIRE_TLB_REQ_STALLED +REQUIRE_SFENCE_WALK"

# arready low 60% of cycles and gaps between beats, on cold lines under interrupts
run-top_axi_backpressure:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/irq_empty.S SEED=54 \
	  L2_LAT=40 IRQ_EVERY=40 RESOLVE=8 RUN_ARGS="+AXI_AR_STALL=60 +AXI_R_GAP=40 +REQUIRE_AR_STALLED \
	  +REQUIRE_R_INTERLEAVED"

# fectl written in the first cycle after reset: L0 and dual-block off, then everything off
run-top_fectl_dual_off:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/loops_bits.c SEED=81 \
	  RUN_ARGS="+RESET_CSR_ADDR=7c0 +RESET_CSR_DATA=6 +REQUIRE_DUAL_OFF_BLOCKS"

run-top_fectl_pred_off:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/interp.c SEED=82 STALL=10 \
	  RUN_ARGS="+RESET_CSR_ADDR=7c0 +RESET_CSR_DATA=f +EXPECT_PRED_OFF +REQUIRE_PRED_OFF_BLOCKS \
	  +REQUIRE_DUAL_OFF_BLOCKS"

# Selective sfence.vma after each satp switch: a stale page 1 would fetch the other root's code
run-top_sfence_ops:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/sfence_ops.S SEED=91 \
	  ITLB_LAT=20 RUN_ARGS="+SFENCE_RS1=40601000 +SFENCE_RS2=5 +REQUIRE_SFENCE_BY_VA \
	  +REQUIRE_SFENCE_BY_ASID +REQUIRE_SFENCE_BY_BOTH"

# The same program with gaps between R beats and a back end that resolves in one cycle, where
# blocks whose translation faults reach the aligner
run-top_sfence_fault_gaps:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/sfence_ops.S \
	  SEED=51041 STALL=25 RESOLVE=1 ITLB_LAT=5 L2_LAT=10 IRQ_EVERY=1499 \
	  RUN_ARGS="+SFENCE_RS1=40601000 +SFENCE_RS2=5 +AXI_R_GAP=50"

# Traps taken and resumed in rounds, with backpressure
run-top_traps:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/traps.S SEED=95 STALL=10 \
	  RESOLVE=8

# Counted loops after warm-up: no back-end branch redirect may name a loop-exit branch once
# counted_window has been accepted
CASE_LOOP_EXITS = $(shell riscv64-unknown-elf-nm $(BUILD)/sw/$(1).elf | \
  awk '$$3 ~ /^counted_exit_/ {printf "%s%s", sep, $$1; sep = ","}')

run-top_counted_loops: $(BUILD)/sw/counted_loops.elf
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/counted_loops.S SEED=92 \
	  RUN_ARGS="+LOOP_WINDOW=$(call CASE_SYMBOL,counted_loops,counted_window) \
	  +LOOP_EXITS=$(call CASE_LOOP_EXITS,counted_loops) +REQUIRE_LOOP_EXITS"

# fectl written by the back end at fectl_first and cleared at fectl_second, each write followed
# by a redirect: first the L0 bit, then the prefetch bit
CASE_FECTL_PCS = $(call CASE_SYMBOL,fectl_mid,fectl_first),$(call CASE_SYMBOL,fectl_mid,fectl_second)

run-top_fectl_mid_l0: $(BUILD)/sw/fectl_mid.elf
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/fectl_mid.S SEED=93 \
	  RUN_ARGS="+FECTL_PCS=$(CASE_FECTL_PCS) +FECTL_VALUES=2,0 +REQUIRE_L0_OFF_PAIRS \
	  +REQUIRE_L0_HITS_RESTORED"

run-top_fectl_mid_prefetch: $(BUILD)/sw/fectl_mid.elf
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/fectl_mid.S SEED=94 \
	  L2_LAT=40 RUN_ARGS="+FECTL_PCS=$(CASE_FECTL_PCS) +FECTL_VALUES=8,0 +REQUIRE_PREFETCH_OFF_MISSES \
	  +REQUIRE_PROBES_RESTORED"

# sfence.vma naming page 2 by address, ASID 6, and both, while page 1 runs: the ITLB entry of
# page 1 must keep hitting, with no new L2 TLB request for it
run-top_sfence_spare:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/sfence_spare.S SEED=95 \
	  ITLB_LAT=20 RUN_ARGS="+SFENCE_RS1=40602000 +SFENCE_RS2=6 +REQUIRE_SPARED_BY_VA \
	  +REQUIRE_SPARED_BY_ASID +REQUIRE_SPARED_BY_BOTH"

# One jr over a fixed program of twelve handlers and a wrap handler: after the 24 warm-up passes
# no back-end redirect may name the jump, and the 16 measured passes retire 400 dispatches
run-top_dispatch_pairs: $(BUILD)/sw/dispatch_pairs.elf
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/dispatch_pairs.S SEED=96 \
	  RUN_ARGS="+DISPATCH_WINDOW=$(call CASE_SYMBOL,dispatch_pairs,dispatch_window) +DISPATCH_WINDOW_AT=24 \
	  +DISPATCH_PCS=$(call CASE_SYMBOL,dispatch_pairs,dispatch_jump) +DISPATCH_MIN=384"

# Restarts at the same few targets: at least 150 restart pairs with a second block, each checked
# against the golden path and the reference model
run-top_restart_pairs:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/restart_pairs.S SEED=97 \
	  RUN_ARGS="+REQUIRE_RESTART_PAIR=150"

# An interrupt in the cycle after every second branch redirect, so the first restart pair is
# dropped: at least 100 redirects in the cycle after a redirect
run-top_redirect_follows:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/restart_pairs.S SEED=98 \
	  RUN_ARGS="+FOLLOW_EVERY=2 +FOLLOW_GAP=1 +REQUIRE_REDIRECT_FOLLOWS=100 +REQUIRE_RESTART_PAIR=20"

# The same on sort, whose data-dependent branches redirect often
run-top_sort_follows:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=sw/sort.c SEED=99 \
	  RUN_ARGS="+FOLLOW_EVERY=2 +FOLLOW_GAP=1 +REQUIRE_REDIRECT_FOLLOWS=100"

# A back-end redirect of the youngest wrong-path micro-op to a target of the back end's own,
# then the older branch's redirect in the next cycle, on every second branch redirect
run-top_be_then_older:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/pair_mix.S SEED=74 \
	  RESOLVE=8 RUN_ARGS="+DECOY_EVERY=2 +REQUIRE_BE_THEN_OLDER=100"

# A back-end redirect in the cycle after an align redirect (every third) or a decode redirect
# (every one) that won
run-top_be_after_align:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/pair_mix.S SEED=75 \
	  RESOLVE=8 RUN_ARGS="+AFTER_INTERNAL=3 +REQUIRE_BE_AFTER_ALIGN=100"

run-top_be_after_dec: $(BUILD)/golden/redirect_meet_dec.trace
	@$(call CASE_PATCHED,redirect_meet_dec)
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/redirect_meet_dec.S SEED=76 \
	  RESOLVE=4 RUN_ARGS="+AFTER_INTERNAL=1 +REQUIRE_BE_AFTER_DEC=100"

# A back-end redirect in the cycle a bundle with a wrong direct target first shows, aimed at
# every such bundle, and an align redirect in that cycle from the wrong path the program places
# behind the stale jump
run-top_redirect_meet_target: $(BUILD)/golden/redirect_meet_target.trace
	@$(call CASE_PATCHED,redirect_meet_target)
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/redirect_meet_target.S \
	  SEED=53 RESOLVE=4 STALL=20 \
	  RUN_ARGS="+AT_WRONG_TARGET=1 +REQUIRE_BE_ON_WRONG_TARGET=100 +REQUIRE_DEC_AFTER_ALIGN=10"

# X's select row cannot see the history bit that decides the first block's exit, so its entry
# must not name a second block it cannot tell: misselects after the 600 warm-up passes must
# stay below 4% of second blocks
run-top_sel_history: $(BUILD)/sw/sel_history.elf
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/sel_history.S SEED=101 \
	  RUN_ARGS="+RATE_MARKER=$(call CASE_SYMBOL,sel_history,sel_history_window) +MISSELECT_BELOW=4 \
	  +SEL_WATCH_PC=$(call CASE_SYMBOL,sel_history,block_x)"

# Restarts at one target from two contexts whose next blocks differ: no restart pair there may
# misselect once eight restarts in a row have found one code, which takes the restart select
# entry's count from 0 to the restart level of 7
run-top_restart_contexts: $(BUILD)/sw/restart_contexts.elf
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/restart_contexts.S SEED=102 \
	  RUN_ARGS="+RESTART_SETTLE_PC=$(call CASE_SYMBOL,restart_contexts,restart_target) \
	  +RESTART_SETTLE=8 +REQUIRE_RESTART_PAIR=50"

# A long conditional at slot 1 and an indirect jump at slot 5 of one block, whose first pass is
# cut by an interrupt just before the jump. Retire is held for 150 of every 200 cycles, so that
# the next three passes (jump, conditional, jump) are looked up before the first of them
# updates and all see the zero long target. In at least one of the 32 sites the third pass's
# indirect fallback write must replace the conditional's target that the second wrote. The run
# also requires a fill that matched an all-zero select entry, which every cold start gives.
CASE_IND_CUTS = $(shell riscv64-unknown-elf-nm $(BUILD)/sw/$(1).elf | \
  awk '$$3 ~ /^ind_fallback_cut_/ {printf "%s%s", sep, $$1; sep = ","}')

run-top_ind_fallback: $(BUILD)/sw/ind_fallback.elf
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/ind_fallback.S SEED=103 \
	  RESOLVE=4 RUN_ARGS="+IRQ_AT_PC=$(call CASE_IND_CUTS,ind_fallback) +IRQ_AT_ONCE \
	  +RETIRE_HOLD=150 +RETIRE_HOLD_EVERY=200 +REQUIRE_IND_OVER_COND +REQUIRE_ZERO_SEL_FILLS"

# A redirect in the reset walk to 0x80_001d_979a, not canonical in Bare mode, and 15 cycles after
# its fault micro-op a trap naming it back to the boot address. Nothing has executed, so the
# state the trap recovers must be that of reset.
run-top_bad_restart_walk:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/callret.S SEED=104 \
	  RUN_ARGS="+BAD_RESTART_WALK=100 +BAD_TARGET=80001d979a +FAULT_TRAP_GAP=15 +REQUIRE_FAULT_TRAPS=1"

# Interrupts every 200 cycles whose vector is not canonical, each followed by a trap at its
# fault micro-op back to the interrupted instruction, through calls, returns and recursion past
# the stack. At least 15 traps, each followed by the whole-state check.
run-top_bad_restarts:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/callret.S SEED=105 \
	  RUN_ARGS="+BAD_RESTART_EVERY=200 +REQUIRE_FAULT_TRAPS=15"

# In each of 24 sites a round holds jalr, jal and conditionals whose target is their own
# fall-through, behind a random branch. The back end redirects at every one of them, and the run
# requires at least 300 such redirects each at a jal, a jalr and a conditional whose pred_next
# was the fall-through, which the recovered-state check follows.
run-top_self_fall:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/self_fall.S SEED=104 \
	  STALL=10 RUN_ARGS="+REQUIRE_SELF_FALL=300"

# Dense counted loops with a back end that never stalls: after 238,000 warm-up instructions (34
# of the 60 passes, about 30,000 cycles at a fetch rate of 7.9) misselects must stay below 4% of
# second blocks
run-top_nested_loops:
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/nested_loops.S SEED=104 \
	  STALL=0 RESOLVE=14 WARMUP=238000 RUN_ARGS="+MISSELECT_BELOW=4"

# The back edges of counted_exits.S as address, mnemonic and target. The image is refused unless
# they are the only branches and jumps from counted_top, which must sit at 0x80010000.
CASE_EXIT_EDGES := 8001002a:bne:80010000 8001005c:c.bnez:8001002e 8001005e:bne:80010000 \
  80010080:bne:80010062 8001009e:c.bnez:80010084 800100a0:bne:80010062 \
  800100ca:bne:800100a4 800100e0:c.bnez:800100ce 800100e2:bne:800100a4 \
  80010116:c.bnez:800100e6 8001012a:c.bnez:80010118 8001012c:bne:800100e6 80010130:jal:80010000

$(BUILD)/sw/counted_exits.elf: $(CASE_DIR)/counted_exits.S $(CASE_HEADERS) $(SW_COMMON) sw/lib.h sw/link.ld \
  $(CASE_DIR)/cases.mk
	@mkdir -p $(@D)
	$(SW_CC) $(SW_CFLAGS) $(SW_LDFLAGS) -o $@.tmp $(SW_COMMON) $< -lgcc
	@riscv64-unknown-elf-objdump -d -M no-aliases $@.tmp | awk -v edges="$(CASE_EXIT_EDGES)" ' \
	  BEGIN { \
	    count = split(edges, list, " "); \
	    for (i = 1; i <= count; i++) { split(list[i], field, ":"); want[field[1]] = field[2] " " field[3] } \
	  } \
	  /<counted_top>:$$/ { top = $$1 } \
	  $$1 ~ /^[0-9a-f]+:$$/ { \
	    pc = substr($$1, 1, length($$1) - 1); \
	    if (length(pc) != 8 || pc < "80010000" || pc >= "80010134" || $$3 !~ /^(c\.)?[bj]/) next; \
	    target = $$4; sub(/.*,/, "", target); \
	    if (want[pc] != $$3 " " target) { print "$@: " pc " holds " $$3 " " $$4; bad = 1 } \
	    found++ \
	  } \
	  END { \
	    if (top != "0000000080010000") { print "$@: counted_top at " top ", not 0x80010000"; bad = 1 } \
	    if (found != count) { print "$@: " found " branches and jumps in the loops, not " count; bad = 1 } \
	    exit bad \
	  }' || { rm -f $@.tmp; exit 1; }
	@mv $@.tmp $@

# The same dense loops with the back edges of the requirement's kernel. WARMUP is the start-up code
# and 27 of the 49 passes, about 30,000 cycles, which leaves 22 passes, over 16,000 cycles, to
# measure. Misselects must stay below 4% of second blocks.
run-top_counted_exits: $(BUILD)/sw/counted_exits.elf
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/counted_exits.S SEED=106 \
	  STALL=0 RESOLVE=14 WARMUP=205330 RUN_ARGS="+MISSELECT_BELOW=4"

# The back edges of counted_slots.S (the requirement's kernel A) as address, mnemonic, target and
# trips, the closing jal last. The build refuses an image with other branches or jumps from
# slots_top, and the golden trace is refused unless every loop ran exactly its trips in each pass.
CASE_LOOP_CHECK := python3 dv/scripts/loop_check.py
CASE_SLOT_EDGES := 8001001c:bne:80010000:17 80010038:c.bnez:80010020:25 8001003a:bne:80010000:3 \
  80010052:bne:8001003e:15 8001006c:c.bnez:80010056:13 8001006e:bne:8001003e:3 \
  80010088:bne:80010072:33 800100c0:c.bnez:8001008c:26 800100c2:bne:80010072:3 \
  800100d6:c.bnez:800100c6:11 800100ee:bne:800100d8:29 800100f2:bne:800100c6:3 800100f6:jal:80010000
CASE_SLOT_PASSES = $(shell sed -n 's/^\#define PASSES \([0-9]*\)$$/\1/p' $(CASE_DIR)/counted_slots.S)

$(BUILD)/sw/counted_slots.elf: $(CASE_DIR)/counted_slots.S $(CASE_HEADERS) $(SW_COMMON) sw/lib.h sw/link.ld \
  $(CASE_DIR)/cases.mk dv/scripts/loop_check.py
	@mkdir -p $(@D)
	$(SW_CC) $(SW_CFLAGS) $(SW_LDFLAGS) -o $@.tmp $(SW_COMMON) $< -lgcc
	@$(CASE_LOOP_CHECK) layout $@.tmp --top slots_top --edges "$(CASE_SLOT_EDGES)" || { rm -f $@.tmp; exit 1; }
	@mv $@.tmp $@

$(BUILD)/golden/counted_slots.trace: $(BUILD)/sw/counted_slots.elf dv/scripts/golden.py dv/scripts/loop_check.py
	@mkdir -p $(@D)
	$(SW_GOLDEN) trace $< $@.tmp
	@$(CASE_LOOP_CHECK) trips $@.tmp --edges "$(CASE_SLOT_EDGES)" --passes $(CASE_SLOT_PASSES) || \
	  { rm -f $@.tmp; exit 1; }
	@mv $@.tmp $@

# WARMUP is the start-up code and 43 of the 72 passes, about 30,000 cycles, which leaves 29 passes,
# over 16,000 cycles, to measure. Misselects must stay below 4% of second blocks.
run-top_counted_slots: $(BUILD)/sw/counted_slots.elf
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/counted_slots.S SEED=107 \
	  STALL=0 RESOLVE=14 WARMUP=210878 RUN_ARGS="+MISSELECT_BELOW=4"

# The back edges and never-taken branches of counted_long.S as address, mnemonic, target and
# trips. Every inner loop is one block of 22 to 43 passes, and each pass shifts three history
# bits, so its last passes see the history of its earlier ones.
CASE_LONG_EDGES := 8001001c:c.bnez:80010000:22 8001003c:c.bnez:8001001e:40 8001003e:bne:80010000:3 \
  8001005e:c.bnez:80010042:33 8001007a:bne:80010060:30 8001007e:bne:80010042:3 \
  8001009a:bne:80010082:32 800100ba:c.bnez:8001009e:35 800100bc:bne:80010082:3 \
  800100dc:bne:800100c0:25 800100fc:c.bnez:800100e0:43 800100fe:bne:800100c0:3 80010102:jal:80010000
CASE_LONG_NOT_TAKEN := 80010004:c.beqz:8001000a 8001000a:c.beqz:8001000e 80010022:beq:80010028 \
  80010028:c.beqz:8001002c 80010046:beq:8001004c 8001004c:c.beqz:80010050 80010064:beq:8001006c \
  8001006c:c.beqz:80010072 80010084:c.beqz:8001008a 8001008a:beq:80010090 800100a0:c.beqz:800100a6 \
  800100a6:beq:800100ac 800100c4:beq:800100ca 800100ca:c.beqz:800100d0 800100e2:beq:800100e8 \
  800100e8:beq:800100f0
CASE_LONG_PASSES = $(shell sed -n 's/^\#define PASSES \([0-9]*\)$$/\1/p' $(CASE_DIR)/counted_long.S)
CASE_LONG_WARM_PASSES := 36

$(BUILD)/sw/counted_long.elf: $(CASE_DIR)/counted_long.S $(CASE_HEADERS) $(SW_COMMON) sw/lib.h sw/link.ld \
  $(CASE_DIR)/cases.mk dv/scripts/loop_check.py
	@mkdir -p $(@D)
	$(SW_CC) $(SW_CFLAGS) $(SW_LDFLAGS) -o $@.tmp $(SW_COMMON) $< -lgcc
	@$(CASE_LOOP_CHECK) layout $@.tmp --top long_top --edges "$(CASE_LONG_EDGES)" \
	  --not-taken "$(CASE_LONG_NOT_TAKEN)" || { rm -f $@.tmp; exit 1; }
	@mv $@.tmp $@

$(BUILD)/golden/counted_long.trace $(BUILD)/golden/counted_long.warmup: $(BUILD)/sw/counted_long.elf \
  dv/scripts/golden.py dv/scripts/loop_check.py
	@mkdir -p $(@D)
	$(SW_GOLDEN) trace $< $(BUILD)/golden/counted_long.trace.tmp
	@$(CASE_LOOP_CHECK) trips $(BUILD)/golden/counted_long.trace.tmp --edges "$(CASE_LONG_EDGES)" \
	  --not-taken "$(CASE_LONG_NOT_TAKEN)" --passes $(CASE_LONG_PASSES) --warm-passes $(CASE_LONG_WARM_PASSES) \
	  --warmup-out $(BUILD)/golden/counted_long.warmup || { rm -f $(BUILD)/golden/counted_long.trace.tmp; exit 1; }
	@mv $(BUILD)/golden/counted_long.trace.tmp $(BUILD)/golden/counted_long.trace

# The warm-up is the start-up code and 36 of the 53 passes of 8,155 instructions, about 40,000
# cycles, which leaves 17 passes, over 16,000 cycles, to measure. The memory answers in 8 cycles,
# but the code is in the cache long before the window. Misselects must stay below 4% of second
# blocks.
run-top_counted_long: $(BUILD)/sw/counted_long.elf $(BUILD)/golden/counted_long.warmup
	@$(MAKE) --no-print-directory run RUN_NAME=$(@:run-%=%) PROG=$(CASE_DIR)/counted_long.S SEED=109 \
	  STALL=0 RESOLVE=14 L2_LAT=8 WARMUP=$$(cat $(BUILD)/golden/counted_long.warmup) \
	  RUN_ARGS="+MISSELECT_BELOW=4"

# Generated kernels of kernel A's class, each run like top_counted_slots. A measurement outside
# make test: LOOPSET_COUNT kernels from LOOPSET_SEED, LOOPSET_JOBS runs at a time. With
# LOOPSET_CONDS above 0 every inner loop also holds that many never-taken branches, and the kernels
# are named loopset_c<CONDS>_<SEED>_NN.
LOOPSET_COUNT ?= 48
LOOPSET_SEED ?= 1
LOOPSET_CONDS ?= 0
LOOPSET_JOBS ?= 3
LOOPSET_SIM_SEED ?= 108
LOOPSET_DIR = $(BUILD)/loopset
LOOPSET_PREFIX = loopset_$(if $(filter-out 0,$(LOOPSET_CONDS)),c$(LOOPSET_CONDS)_)$(LOOPSET_SEED)
LOOPSET_NAMES = $(shell seq -f '$(LOOPSET_PREFIX)_%02g' 0 $$(($(LOOPSET_COUNT) - 1)))

.PHONY: loopset
.PRECIOUS: $(BUILD)/sw/loopset_%.elf $(BUILD)/golden/loopset_%.warmup

loopset:
	@mkdir -p $(LOOPSET_DIR) $(TB_OUT)
	@python3 dv/scripts/gen_counted_loops.py --seed $(LOOPSET_SEED) --conds $(LOOPSET_CONDS) \
	  --count $(LOOPSET_COUNT) --out $(LOOPSET_DIR) > /dev/null
	@rm -f $(LOOPSET_NAMES:%=$(LOOPSET_DIR)/%.status)
	@$(MAKE) --no-print-directory -k -j$(LOOPSET_JOBS) $(LOOPSET_NAMES:%=loopset-run-%)
	@python3 dv/scripts/loopset_table.py --build $(BUILD) $(LOOPSET_NAMES)

$(BUILD)/sw/loopset_%.elf: $(LOOPSET_DIR)/loopset_%.S $(SW_COMMON) sw/lib.h sw/link.ld dv/scripts/loop_check.py
	@mkdir -p $(@D)
	$(SW_CC) $(SW_CFLAGS) $(SW_LDFLAGS) -o $@.tmp $(SW_COMMON) $< -lgcc
	@$(CASE_LOOP_CHECK) layout $@.tmp --top loopset_$*_top --spec $< || { rm -f $@.tmp; exit 1; }
	@mv $@.tmp $@

# The warm-up is the start-up code and the whole passes that the generator chose, counted on the
# golden trace, and ends at a pass boundary as in top_counted_slots
$(BUILD)/golden/loopset_%.trace $(BUILD)/golden/loopset_%.warmup: $(BUILD)/sw/loopset_%.elf \
  dv/scripts/golden.py dv/scripts/loop_check.py
	@mkdir -p $(@D)
	$(SW_GOLDEN) trace $< $(BUILD)/golden/loopset_$*.trace.tmp
	@$(CASE_LOOP_CHECK) trips $(BUILD)/golden/loopset_$*.trace.tmp --spec $(LOOPSET_DIR)/loopset_$*.S \
	  --warmup-out $(BUILD)/golden/loopset_$*.warmup || { rm -f $(BUILD)/golden/loopset_$*.trace.tmp; exit 1; }
	@mv $(BUILD)/golden/loopset_$*.trace.tmp $(BUILD)/golden/loopset_$*.trace

# Each run leaves NAME exit-status seconds in its status file for the table
loopset-run-%:
	@start=$$(date +%s); \
	{ $(MAKE) --no-print-directory $(BUILD)/sw/$*.hex $(BUILD)/golden/$*.trace && \
	  $(MAKE) --no-print-directory run RUN_NAME=$* PROG=$(LOOPSET_DIR)/$*.S SEED=$(LOOPSET_SIM_SEED) \
	    STALL=0 RESOLVE=14 WARMUP=$$(cat $(BUILD)/golden/$*.warmup) RUN_ARGS="+MISSELECT_BELOW=4"; \
	} > $(LOOPSET_DIR)/$*.make.log 2>&1; \
	status=$$?; \
	echo "$* $$status $$(( $$(date +%s) - start ))" > $(LOOPSET_DIR)/$*.status; \
	echo "$*: exit $$status after $$(( $$(date +%s) - start )) s"
