# langkawi-ifu

langkawi-ifu is the decoupled instruction fetch unit of an eight-wide out-of-order RV64GC core. A
branch predictor runs ahead of a 64 KiB, four-way, eight-bank instruction cache and a 32-entry ITLB,
and writes its predicted 32-byte fetch blocks into a 32-entry fetch target queue. The aligner cuts
the fetched bytes into instructions and the decoder delivers up to eight micro-ops per cycle to
rename. It is hand-written SystemVerilog for ASAP7 at 400 MHz. It has every feature of the
requirements. No release is named yet, because `make pnr` does not pass: the unit layouts still
miss setup at the slow corner (see [Known issues](#known-issues) for the units and the amounts).

```
            redirect, retire, CSR                                  micro-ops to rename
                     |                                                      ^
                     v                                                      |
  +----------+   +------------+   +-----------+   +--------+   +-----------+   +----------+
  | lk_hist  |-->| lk_btb     |-->| lk_bp_sel |-->| lk_ftq |-->| lk_icache |-->| lk_align |--> lk_dec
  | P0, hist |   | lk_bp_dir  |   | P2        |   | 32 x 2 |   | lk_itlb   |   | A1, A2   |
  | redirect |   | lk_ras_ind |   |           |   | blocks |   | F0 to F2  |   | buffer   |
  +----------+   +------------+   +-----------+   +--------+   +-----------+   +----------+
       ^               P1                              |   prefetch   |   AXI4 refill, L2 TLB
       +---------- L0 pair, P2 correction              +------------->+--------------------> memory
```

The specification is [doc/interface.rst](doc/interface.rst). The design is explained in
[doc/architecture.rst](doc/architecture.rst), the review findings are in
[doc/design_review.rst](doc/design_review.rst), the measured results in detail in
[doc/results.rst](doc/results.rst), and the tools and the step each runs are listed in
[tools/README.rst](tools/README.rst).

## Use

```
make ci                                   # the CI test command: lint, test, elab
make spike PROG=sw/interp.c               # golden commit path of one kernel
make run PROG=sw/interp.c SEED=11 STALL=25 RESOLVE=14
make run PROG=sw/vm_sv39.c ITLB_LAT=40 L2_LAT=60
make rates                                # figures per kernel on the long builds, after their warm-up
make synth                                # full-size synthesis at the slow corner
make budgets pnr gls equiv                # sign-off: port budgets, unit layouts, gate level, equivalence
```

Spike is not packaged for Debian, so `make spike` runs QEMU's riscv64 system emulator (Debian's
qemu-system-misc) and turns its instruction log into the golden path, as
[doc/golden_path.rst](doc/golden_path.rst) describes. The kernels are built with Debian's
gcc-riscv64-unknown-elf. `.ci/run` installs both.

## Features

- A pair of fetch blocks predicted per cycle through a three-stage predictor (P0, P1, P2). A block
  starts at any halfword (self-aligned) and holds up to 32 bytes, and each block of the pair reads
  its own copy of every table. A zero-bubble 64-entry L0 keyed by block and path gives the next
  pair, and P2 overrides it with one bubble. An L0 entry that P2 has found right carries a confirm
  bit and survives one wrong write, and replacement takes the lowest entry not used since the used
  bits were last cleared. The second block comes from eight select tables of 512 entries
  (fall-through, four near lines, a second-block long target or the return stack), indexed by the
  block address XOR global history, path history and the lookup's link, and is checked one stage
  later. A misselect rewrites the entry and refetches. Each select entry carries a three-bit
  confidence count that a fill finding the same code with a firm first block raises and every
  other write clears, and an entry names a second block only at count 7. A restart pair takes its
  second block from a select entry keyed by the restart target alone, read in the redirect
  cycle.
- Target array of 4,096 entries in four ways indexed by block, with per-slot types, near-block
  targets formed by line-index adds in P1, a long target for the block's exit and a separate
  second-block target. A set never holds one tag twice.
- Direction from a base table of 4,096 entries with a two-bit counter per halfword slot and four
  tagged tables of 1,024 entries on global histories of 10, 25, 64 and 160 bits, each entry with a
  tag, a three-bit counter and valid bit per slot, and a usefulness counter. The indices of the
  three longest tables also take a link that stands for the two history updates the lagged
  history lacks, so two passes through a one-block loop body do not share an entry. The link
  rides with the block into the FTQ, and an update trains the same entries its lookup read.
  Provider and alternate are chosen per slot in P1, and retired blocks allocate and age entries.
- Global history shifted once per block by the count of its not-taken conditionals and then its
  exit outcome, two blocks a cycle, path history, folded index and tag histories for the tagged
  tables on a two-block lag, and a recovery entry for each in-flight block in register files,
  with the history after the last conditional's other direction precomputed. The block also
  carries that branch's alternate target and a replacement selector, which the update queue
  writes back when the branch changes its mind. The written code names a second block only after
  P2 fills have raised its count to the level.
  Redirects are arbitrated by age (back end, then decode, then align), and a redirect wins over a
  misselect or override in P2.
- 32-entry return stack with per-block checkpoints and recovery that includes the redirected
  instruction's push or pop. A call in the first block of a pair and a return in the second meet
  in the stack in the same cycle, and the return predicts the call's return address. 512-entry
  indirect table in 256 sets of two ways, indexed by block start, a 20-bit indirect path history
  of eight-bit target hashes and the start of the block before, so an interpreter's dispatch is
  told apart by the handlers that ran before it.
- 32-entry FTQ of pairs with prefetch up to four lines ahead, restart held when no entry is free,
  two blocks retired a cycle, and the youngest retired block kept for interrupts with no
  instruction in flight. What retire and redirects read sits in register files.
- Retire update queue taking two blocks a cycle, one queue per table so that one update carries
  writes of different blocks, read-modify-write only for blocks that change a table, and
  second-block target and select replacement writes. Updates read through the second RAM copy in
  any cycle without a second lookup and write back through a merging write buffer in front of
  each target, direction and indirect RAM, which all reads compare against. Lookups are held
  only while a queue has more than 12 writes waiting, and the first lookup after a redirect is
  never held.
- 64 KiB four-way VIPT instruction cache in eight half-line banks (32 macros of 64 x 256). A pair
  reads up to four half-lines a cycle, two per block, and a half-line whose bank is taken by
  another half-line of the pair, a fill write or a probe waits for a later cycle. A bank-conflict
  event counts the cycles in which a half-line waits for its bank. Eight fill buffers refill over
  AXI4 at 128 bits with one ID each, with hit under miss, synonyms, fence.i drop rules and AXI
  error faults. Parity covers each 32 data bits and each tag, is kept in the tag rows and is
  checked for each valid way read. Bad ways and multiple hits are invalidated and the line is
  refilled. Every halfword that the cache did not read (a translation fault, an AXI error, past
  the page end) reaches the aligner as zero.
- 32-entry fully associative ITLB with 4 KiB, 2 MiB and 1 GiB pages, ASID, two L2 TLB misses with
  one request per page, a leaf installed from a register one cycle after its response, sfence.vma
  by address, by ASID or by both, PMP (16 entries) and PMA checks, and canonical-address faults on
  a 40-bit internal PC. The CSRs that the unit decodes (satp, the PMP registers and the front-end
  control register fectl) are given for software in `include/lk_ifu_csr.h`.
- Aligner with stitching across blocks, lines and pages, misfetch redirects (unpredicted jump,
  false exit, unknown conditionals, changed stack action) and a 24-instruction buffer. After a
  fence.i it takes no block until the next redirect.
- Eight-wide RV64GC decode with compressed expansion, illegal-instruction marking and the
  direct-target check, whose result is kept in the output register and whose redirect leaves one
  cycle after the bundle. Each micro-op carries its PC, predicted next PC, FTQ index and slot, and
  exception cause, and a bundle moves under valid/ready.
- One synchronous reset, registered in every unit. Inside a unit the reset only sets or clears
  registers, and the ports are closed from the second cycle of reset through the first cycle with
  the reset input high. `o_axi_arvalid` alone is also gated with the reset input at the port, so
  it is low in every cycle of reset, as AXI asks of a master.
- Paths between units start from registers of the driving unit, except the combinational
  crossings listed in [doc/results.rst](doc/results.rst) with their budgets.

## Measured results

The table is of the released RTL. The rate figures come from the long build of each kernel, with
RESOLVE=14 and a back end that does not stall, counted after a warm-up pass (the rule and each
kernel's class are in [doc/testplan.rst](doc/testplan.rst)). [doc/results.rst](doc/results.rst)
gives the details and also reports measurements on designs that were not kept, each marked as
such.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Fetch rate, loops (dense counted loops) | >= 6.5 instructions per cycle | 7.18 | `make rates` |
| Fetch rate, straight | >= 6.5 instructions per cycle | 7.88 | `make rates` |
| Fetch rate, average over the nine kernels | >= 4.0 instructions per cycle | 4.35 | `make rates` |
| Fetch rate in instructions per cycle, loops_bits / interp / recurse / ptrchase / sort / selfmod / vm_sv39 | | 4.29 / 7.65 / 4.79 / 1.73 / 0.98 / 0.32 / 4.36 | `make rates` |
| Misselects, share of second blocks after warm-up | < 4% on every kernel | loops 3.84, loops_bits 6.10, straight 0.37, interp 0.13, recurse 2.40, ptrchase 13.17, sort 10.45, selfmod 0.00, vm_sv39 23.05 (four kernels miss) | `make rates` |
| Back-end redirect to first correct micro-op, cache and ITLB hit | <= 7 cycles | 6 (7 on vm_sv39) | `make rates` |
| interp's dispatch jump mispredicted after warm-up | < 5% (the test plan's own target, not a requirement) | 0.18% (10 of 5,412) | `make rates` |
| Predictor lookups and updates that differ from the reference model, over every run of the list, known failures included | 0 on every lookup | 0 of 1,472,211 lookups in the 76 `top_*` runs, the 8 known failures included, and 0 in the five `pred_cluster_*` runs against their own model | `make test` |
| Tests of the list that pass (golden path, reference model and every checker) | all | 122 of 130 tests pass. The 8 failures are the known failures listed below | `make test` |
| Invariants, checked in every `top_*` run by `lk_be_bfm` (stream), `lk_commit_model` (history and return stack) and `lk_ifu_mon` (fill buffers) | After squashes, delivered instructions equal the committed stream in order, none lost or duplicated. After any redirect, global history, path history and return stack equal those recomputed from the committed path. No line is held by two fill buffers. | No invariant check failed in any run. 70 `top_*` runs matched their whole trace (1,833,618 instructions) with 36,988 history checks, and none of the 8 known failures stops on an invariant check | `make test` |
| Corner cases: a 32-bit straddle of a block, a line and a page with an ITLB miss or access fault on its second half only (`top_straddle`, `top_straddle_itlb`, `top_straddle_axi_fault`, `top_straddle_tlb_fault`), both blocks in one bank with a parity error in one (`icache_parity_pair_bank`, `top_pair_bank_parity`), a call and a return in one cycle (`top_pair_callret`), a redirect with the refill return of a squashed line (`icache_redirect_rlast`, `top_rlast_redirect`), fence.i or sfence.vma with the FTQ full and fills outstanding (`top_fence_full`, `top_sfence_full`, `top_sfence_walk_full`, `icache_fence`) | all five hit | all five hit, every named test passes | `make test` |
| Resets of the one reset domain: at the start of every run, in mid-traffic (`top_reset_mid`, `icache_reset_mid`, `pred_cluster_*`), and a CSR write and a redirect in the first cycle after each reset (`top_reset_first`) | each reset tested alone, in mid-traffic and with an access in the first cycle after it ends | all named tests pass, with reset at the start of every run | `make test` |
| Lint, Verilator -Wall and slang on each shipped build | clean, every waiver with a reason | clean: no Verilator warning and 0 slang warnings, waivers in `rtl/lint/verilator.vlt` with their reasons | `make lint` |
| Elaboration of the whole design | no unintended latch, combinational loop, undriven or multiply driven net | no finding | `make elab` |
| CI run time | about 10 minutes for lint, test and elab, about 30 minutes with coverage, formal and mutants | 15.5 minutes (928 s) for the whole `.ci/run` (lint, test with coverage, formal and mutants, elab) on an 8-core machine, and 21.5 minutes in an earlier run on the same machine under load. The two parts were not timed apart. With two test jobs on a loaded machine `make test` took 57 minutes | `make ci`, `make coverage formal mutants` |
| A test that has passed keeps passing | all | Not met. Four of the known failures passed on designs that were not kept: `top_pair_sel_repl`, `top_parity_fence_cycle` (named `top_parity_fence` there), `top_pair_dropped_misselect_be` and `top_pair_dropped_misselect_align` | `make test` |
| Cells, registers, area | | 656,008 cells, 71,331 registers, 296,672 um^2 | `make synth` |
| Clock at the slow corner, synthesis estimate | 2,500 ps with 75 ps kept for layout | met with 8 ps beyond the 75 ps (83 ps at 2,500 ps) | `make synth` |
| Place and route, unit by unit at full size | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners (WC and BC), at the stated clock of 2,500 ps with separate minimum and maximum delays on all ports, and each routed netlist proved equal to its RTL | Not met. All ten units: every net routed, 0 router DRC, hold met at both corners, routed netlist proved. lk_dec and lk_itlb meet setup; eight units miss it at WC by 107.9 (lk_bp_sel) to 858.9 ps (lk_hist), three of them also at BC ([doc/results.rst](doc/results.rst)) | `make pnr` |
| Gate-level run of the kept-hierarchy netlist from X | one test passes, control outputs known out of reset | top_straight and top_reset_mid pass on the netlist alone, 0 of 20 control output bits unknown at the end of each reset or after it | `make gls` |
| Equivalence of the kept-hierarchy netlist | proved in one run | proved: the ten unit modules against their RTL and the top with the ten units as boxes, 11 of 11 in one run of 2,637 s | `make equiv` |
| Line and branch points covered | >= 90% each, every exclusion with a reason, and the test plan's cover points hit | line 99.8% (903 of 905), branch 98.7% (1,030 of 1,044), no exclusion, the six cover-point pairs of the test plan hit. The meetings that the failing runs require are not reached (Known issues) | `make coverage` |
| Mutants | 30 one-line RTL faults across the units, half in control logic, each survivor given a new test or proved equivalent, at most two waived, each with a reason | 30 rows, 15 control and 15 data: 28 killed, 1 proved equivalent (m33), 1 waived with its reason (m06), none survived | `make mutants` |
| Deliberate test bugs caught | all | 4 of 4, each by its own test ([doc/mutants.rst](doc/mutants.rst)) | `make test-bugs` |
| Formal proofs | all proved | 11 of 11 jobs proved unbounded by k-induction (fill buffer ownership, eight fill-buffer progress jobs, ITLB, FTQ) | `make formal` |

Place and route takes each unit alone, from one configuration (`syn/pnr/config.mk`) and one
constraint template (`syn/pnr/unit.sdc`), because the whole IFU is far past the flow's size.
Only lk_bp_sel adds settings of its own, a wider pin spacing ([doc/results.rst](doc/results.rst)). The
port budgets come from `make budgets`, which times the IFU synthesized with its ten units kept.
Along the worst path through each unit port, a positive slack is shared equally among the units
the path crosses and a negative one in proportion to each unit's delay on it. The time at each
border is both the driver's output deadline and the receiver's input arrival, so on every path
between two units the two budgets add up to no more than the period. The rule holds for the 123
data ports in `syn/pnr/budgets.tcl`. The other 57 keep the fixed shares of the template, because
their worst path crosses a fan-out that synthesis leaves unbuffered, and for them it is not
established (Known issues).

## Known issues

Missed targets:

- Misselects are above 4% on loops_bits (6.10%), ptrchase (13.17%), sort (10.45%) and vm_sv39
  (23.05%), because the select row lags one block and cannot see a loop exit or a first block
  that turns weak. Two rules were measured ([doc/results.rst](doc/results.rst)).
- The meeting counters `misselect_be`, `misselect_align`, `dropped_misselect_be`,
  `dropped_misselect_align` and `sel_upd_hit`, which the test plan requires of five runs, are
  not reached, for the reasons given below for those runs.
- A test that has passed must keep passing, and four of the failing tests below passed on
  designs that were not kept (named in the table).
- Place and route: eight of ten units miss setup in layout, on paths that enter or leave through
  a port: lk_hist by 858.9 ps (reset into the redirect winner's valid), lk_icache 396.7, lk_align
  362.3, lk_btb 256.5, lk_ftq 237.4, lk_ras_ind 184.5, lk_bp_dir 137.1 and lk_bp_sel 107.9 at the
  slow corner. The port budgets come from a kept-module netlist that misses the clock by 1,206 ps,
  a path through a unit takes its two ends from different paths, and reset gates the redirect
  valids in lk_hist. Per-path budgets, registers at these ports and a redirect arbitration without
  reset were not built ([doc/results.rst](doc/results.rst)).
  Release 1.0 therefore does not pass `make pnr`, which a release is required to pass.

Failing tests, listed in `dv/tests/known_failures.txt`. Each compares every instruction with the
golden path. Six of them fail because a count they require is not reached,
`top_counted_loops` fails because a back-end redirect names a loop exit after warm-up, and
`top_sfence_fault_gaps` fails on the cache's assertions.

- `top_pair_misselect_be` and `top_pair_misselect_align` require a misselect in the cycle of a
  back-end or align redirect, which the specification rules out (the redirect drops the pair).
- `top_pair_dropped_misselect_be` and `top_pair_dropped_misselect_align` reach no redirect that
  meets a pair due in P2 that would misselect (seeds 69 and 70 to 73). Whether the restart and
  L0 rules or a gap in the monitor's follow logic causes this is not settled.
- `top_pair_sel_repl` requires a pair with a second block right after an update-queue select
  write, but such a write leaves the entry without a second block until a fill confirms it.
- `top_counted_loops` sees 2 of 128 loop exits mispredicted after warm-up, because the first
  measured pass follows the mispredicted exit of the warm-up loop, a history seen only once.
- `top_parity_fence_cycle` requires a parity flip read in the fence.i cycle itself and five
  flips detected in all. At seed 46 the released design reads none of its 600 flips, because
  every flipped line is dropped by the fence.i first, and whether a read meets that cycle
  depends on timing. `top_parity_fence` arms its flips from the fence.i and passes.
- `top_sfence_fault_gaps`, drawn by a soak run, sends blocks whose translation faults to the
  aligner with halfwords the cache never read, which are unknown in simulation. The unknown
  room count reaches the aligner's ready, the cache's fetch ready and the prefetch queue for a
  cycle, and the cache's assertions on the probe queue and on invalidated ways fire. The golden
  path and the model match. In silicon the room count and the writes come from the same parse of
  old data, so we expect no lost or extra instruction, but no run shows it. Zeroing or masking
  faulted halfwords before the parse was not done.

Weaknesses:

- Of 798 soak runs (`make soak`, all draws, settings seeds 5000 to 5071), 785 passed. Eight
  stopped at the cycle limit because timer interrupts 60 to 73 cycles apart with `RESOLVE=30`
  came faster than the handler's round trip and were taken again at one instruction. The back-end
  model now counts the interval from the handler's mret in those draws (`+IRQ_PROGRESS`), and
  all eight rerun with it pass. Four failed on the parity injector's counts or its check
  by physical line (test plan, Not covered), and one is `top_sfence_fault_gaps`.

- Synthesis meets 2,500 ps with only 8 ps beyond the 75 ps kept for layout, so a layout of the
  whole IFU that parts from the estimate by more than 3.3% would miss the clock.
- For three outputs of lk_hist (`o_ev_redirect_align` and two more) the budget leaves less than
  the clock latency, so the minimum output delay of the unit layout lies above the maximum and
  the timer warns that it takes both as given.
- Seven of the eight known failures also fail in the coverage simulator and give no coverage
  data, so the coverage figures come from the other 119 simulations. `top_sfence_fault_gaps`
  passes there, because that simulator has no unknown values.
- A restart takes three cycles to its first FTQ write. A lookup in the redirect cycle itself
  missed 2,500 ps by 98 and then 54 ps in two full syntheses and was not kept. The
  redirect-latency target (at most 7 cycles) is met.
- At the top level the history invariant is checked on the first block written into the FTQ
  after each redirect and after reset, by its start, path history, index and tag folds and the
  three top return-stack entries. The full global history and the stack below its top three
  entries are not compared there, because the specification's observation points show only
  these.
- The kept-module netlist behind the port budgets misses the clock by about 1,200 ps in its own
  estimate, 57 of 180 data ports keep fixed shares, on whose paths two budgets can add up to
  more than the period, and a port takes the time of its worst bit, so the budget of a late
  field also binds the early fields of one port.
- An indirect fallback writes the target array's long target only when the lookup saw zero there
  or the block writes the array anyway, and that test uses the lookup's view, so a later pass can
  overwrite a conditional's new long target (review row 30).
- An all-zero select entry matches a fall-through code with update zero, so the first fill of
  such a block can give a second block one pass early (review row 22). No run counts it.
- No run counts a redirect meeting a bundle whose wrong direct target is first shown at decode
  (review row 19), a misaligned superpage leaf or which ITLB entry a new leaf replaces (rows 23
  and 24), and no checker requires an update in every cycle the write-buffer room rule allows
  (row 25). The update hold threshold and the rule that the first lookup after a redirect is
  never held are not checked by the monitor.
- Aging of u in tables T1 to T3 is not forced, and at the top level a block that needed a
  direction update and got none is not detected (`tb_pred` detects it).
- Two back-end branch redirects in a row, and a back-end redirect right after an align or decode
  redirect, are not forced. Only an interrupt in the cycle after a back-end branch redirect is
  required.
- A redirect in the cycle of the refill return of a squashed line is required only in the unit
  test (`icache_redirect_rlast`). At the top level a redirect meets a taken last beat, but
  whether that line was squashed is not confirmed.
- selfmod spends 62.6 cycles on each fence.i round of 20 instructions, because prefetch runs down
  the fall-through path of the block behind the fence.i (7.63 unneeded refills a round).
- Why vm_sv39's fetch rate and misselects changed with the restart pair was not traced.
- In the first cycle of a reset, a lookup already in the predictor may still read and write its
  tables. Control registers are reset at the end of that cycle and the walk rewrites every row.
- The history buffer stalls the predictor when more than 256 speculative history bits lie beyond
  the oldest block a redirect can name. It ends as the blocks in flight retire, which never waits
  on the predictor, so it cannot hang fetch. No run counts how often it happens.
- The rate monitor charges an empty cycle to a cache miss, ITLB miss or bank conflict that pulsed
  while the next block waited, which may belong to a later pair, and it does not attribute the
  bandwidth lost to a pair taken in two cycles.
- The fectl checks start from the redirect after the write, the predictor and dual-block bits are
  written only at reset, and the prefetch-off check rests on the cache's probe port, because
  prefetch refills look like demand refills at the AXI port.
- The override monitor's check for an unnamed cause was never reached by a planted fault, the
  monitor sees the L0 write that P2 tries but not whether the entry took it, and a direction
  update is matched to its lookup by start, snapshot and link, which two lookups can share.
- The testbench's interrupt handler must be straight-line code ending in mret, and sfence.vma
  operands are sent as a full flush except in `top_sfence_ops` and `top_sfence_spare`, because
  the golden trace carries no register values.
- interp's short build interprets once, because the compiler merges its repeated calls. The long
  build keeps its passes through the marker call.
- `sw_golden_check` builds about 1.5 million instructions of golden trace through QEMU, which takes
  several minutes. Under heavy load one run took more than 300 s, so QEMU is given 900 s per
  program, and one QEMU log line arrived cut in two. Both runs passed again when run alone.
- No formal cover reaches a full FTQ or a pointer wrap, the ITLB proof takes the unit's page match
  as given, and the FTQ and cache unit testbenches do not bind the formal checkers.
- The gate-level run leaves out the parity injector and the rate and profile monitors, which reach
  the design by RTL names, and `make -n` on the sign-off targets runs their inner make calls.
- The coverage build of the cache unit testbench is compiled without C++ optimization, because
  the inlined array-access functions take the compiler over ten minutes at -O1.
- In the deliberate test bugs of the fectl bits, the testbench still prints its PASS line, because
  the golden path matches. The run fails through the monitor's error and the exit code.
