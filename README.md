# langkawi-ifu

langkawi-ifu is the decoupled instruction fetch unit of an eight-wide out-of-order RV64GC core. A
branch predictor runs ahead of a 64 KiB, four-way, eight-bank instruction cache and a 32-entry ITLB,
and writes its predicted 32-byte fetch blocks into a 32-entry fetch target queue. The aligner cuts
the fetched bytes into instructions and the decoder delivers up to eight micro-ops per cycle to
rename. It is hand-written SystemVerilog for ASAP7 at 400 MHz. It has every feature of the
requirements and meets its fetch-rate, redirect-latency and misselect targets. No release is named
yet, because `make pnr` does not pass: three of the ten unit layouts miss setup at WC, by 10.8 to
51.8 ps, while the IFU assembled from the routed units meets every check (see [Known
issues](#known-issues)). `make equiv` also leaves one module of the kept-hierarchy netlist
undecided.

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
make loopset                              # misselects on 48 generated kernels of kernel A's class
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
  block address XOR the 64-bit global history folded to ten bits, path history and the lookup's
  link, so the passes of a counted loop within the history's reach have keys of their own, and is
  checked one stage later. A misselect rewrites the entry and refetches. Each select entry carries
  a three-bit confidence count that a fill finding the same code with a firm first block raises
  and every other write clears, and an entry names a second block only at count 7. An entry also
  carries a five-bit tag. A block's own tag hashes its start with the history update of its own
  exit (its not-taken count and direction), and the shared tag of an exit is that exit's term
  alone. An entry serves a block leaving by an exit when it carries the block's own tag or that
  exit's shared tag. A fill that confirms the code over an entry without the writer's own tag
  writes the shared tag of the writer's exit, so blocks that need one code after the same kind of
  exit share the entry while their other exits stay apart, and a block that shares a row with a
  busy loop block lowers the loop block's count instead of taking its code. A restart pair takes
  its second block from a select entry keyed by the restart target alone, read in the redirect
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
  instruction's push or pop. The empty block of a bad restart gets the stack its redirect
  recovered as its checkpoint, so a trap at its fault micro-op restores the committed stack. A
  call in the first block of a pair and a return in the second meet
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

The table is of the RTL at the head of this branch. The rate figures come from the long build of
each kernel, with RESOLVE=14
and a back end that does not stall, counted after a warm-up pass (the rule and each kernel's class
are in [doc/testplan.rst](doc/testplan.rst)). [doc/results.rst](doc/results.rst) gives the details.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Fetch rate, loops (dense counted loops) | >= 6.5 instructions per cycle | 6.57 | `make rates` |
| Fetch rate, straight | >= 6.5 instructions per cycle | 7.83 | `make rates` |
| Fetch rate, average over the nine kernels | >= 4.0 instructions per cycle | 4.25 | `make rates` |
| Fetch rate in instructions per cycle, loops_bits / interp / recurse / ptrchase / sort / selfmod / vm_sv39 | | 4.05 / 7.61 / 4.37 / 1.66 / 0.99 / 0.32 / 4.83 | `make rates` |
| Misselects, share of second blocks after warm-up | < 4% on every kernel | loops 0.18, loops_bits 0.75, straight 0.22, interp 0.06, recurse 0.57, ptrchase 0.20, sort 0.83, selfmod 0.00, vm_sv39 0.12, each split by cause | `make rates` |
| Misselects on the dense counted-loop programs after warm-up: `counted_slots.S` (the requirement's kernel A) after 210,878 instructions, `counted_exits.S` (the back edges of the requirement's kernel) after 205,330, `nested_loops.S` after 238,000, `counted_long.S` (one-block loops of 22 to 43 passes at the addresses of a dense counted-loop kernel, bare M mode) after 36 of its 53 passes | < 4% | 0.01% (1 of 7,045 second blocks), 0.18% (18 of 9,952), 0.18% (16 of 9,121) and 3.95% (250 of 6,324) | `make test` (`top_counted_slots`, `top_counted_exits`, `top_nested_loops`, `top_counted_long`) |
| Misselects on 48 generated kernels of kernel A's class (seed 1), 30,000 cycles of warm-up and at least 16,000 measured | < 4% on every kernel | 0 of 48 at or above 4%, the worst 0.79% (loopset_1_18), fetch rates 6.59 to 7.96. With one or two never-taken branches in every loop body (24 kernels each, seeds 3 and 2): worst 0.83% and 1.09%, lowest fetch rates 6.80 and 5.84. Measured on commit e64bb3d, whose select rule is the present one; the later changes keep every unit's port behaviour, and `make rates` gives the same figures on both | `make loopset` (`LOOPSET_CONDS=1`, `=2`) |
| Back-end redirect to first correct micro-op, cache and ITLB hit | <= 7 cycles | 6 (7 on selfmod and vm_sv39) | `make rates` |
| interp's dispatch jump mispredicted after warm-up | < 5% (the test plan's own target, not a requirement) | 0.18% (10 of 5,412) | `make rates` |
| Predictor lookups that differ from the reference model, over every run of the list, known failures included | 0 on every lookup | 0 of 2,838,094 lookups in the 100 `top_*` runs, and 0 in the six `pred_cluster_*` runs against their own model | `make test` |
| Tests of the list that pass (golden path, reference model and every checker) | all | 156 of 158 pass, mutants, coverage and formal apart (see their rows). The 2 failures are the known failures listed below | `make test` |
| Invariants, checked in every `top_*` run by `lk_be_bfm` (stream), `lk_recover_mon` with `lk_commit_model` (whole recovered history and return stack) and `lk_ifu_mon` (fill buffers) | After squashes, delivered instructions equal the committed stream in order, none lost or duplicated. After any redirect, global history, path history and return stack equal those recomputed from the committed path. No line is held by two fill buffers. | No invariant check failed in any run. 98 `top_*` runs matched their whole trace (4,502,798 instructions). The whole-state check ran after 95,175 back-end redirects, among them every trap at the fault micro-op of a bad restart, and 29,836 align or decode redirects | `make test` |
| Corner cases: a 32-bit straddle of a block, a line and a page with an ITLB miss or access fault on its second half only, both blocks in one bank with a parity error in one, a call and a return in one cycle, a redirect with the refill return of a squashed line, fence.i or sfence.vma with the FTQ full and fills outstanding | all five hit | all five hit, every named test passes (`top_straddle`, `top_straddle_itlb`, `top_straddle_axi_fault`, `top_straddle_tlb_fault`, `icache_parity_pair_bank`, `top_pair_bank_parity`, `top_pair_callret`, `icache_redirect_rlast`, `top_rlast_redirect` with `rlast_squashed`, `top_rlast_squash_sv39` with `sv39_rlast_squashed`, `top_fence_full`, `top_sfence_full`, `top_sfence_walk_full`, `icache_fence`) | `make test` |
| Resets: at the start of every run, in mid-traffic, an access in the first cycle after each reset, and traffic offered on every input during a reset | each reset alone, in mid-traffic and with an access in the first cycle after it | all pass (`top_reset_mid`, `top_reset_first`, `top_reset_decoy`, `top_reset_traffic` and its variants `_one`, `_late`, `_long` and `_walk` with other reset lengths and points, `icache_reset_mid`, `pred_cluster_*`) | `make test` |
| Lint, Verilator -Wall and slang | clean, every waiver with a reason | clean: no Verilator warning and 0 slang warnings, waivers in `rtl/lint/verilator.vlt` with their reasons | `make lint` |
| Elaboration of the whole design | no unintended latch, combinational loop, undriven or multiply driven net | no finding | `make elab` |
| CI run time | about 10 minutes for lint, test and elab, about 30 minutes with coverage, formal and mutants | 35 minutes for the whole `.ci/run` (lint, test with coverage, formal and mutants, elab) on a clean clone of 224bc0a with an empty HOME, with three tests at a time (`TEST_JOBS=3`) on an 8-core machine that was also running the assembled timing and other work. Within it, mutants took 505 s, coverage 820 s and formal 438 s | `.ci/run` |
| A test that has passed keeps passing | all | met: every test of the list that has passed passes. Five directed runs whose programs relied on the nine-bit select key no longer reached their required meetings with the 64-bit key, and their stimulus was re-aimed so that the program reaches the meeting by construction, with no required count lowered (`top_pair_pos1`, `top_pair_misselect_full`, `top_pair_sel_repl_one_key`, `top_pair_two_exits`, `top_pair_two_exits_settle`; [doc/testplan.rst](doc/testplan.rst)). With the shared tag of one exit, `top_pair_sel_repl_one_key` lost its meeting again, and its jumps were moved off the rows of the restart keys, so it reaches it 44 times at seed 71 | `make test` |
| Cells, registers, area | | 647,299 cells, 71,684 registers, 298,430 um^2 | `make synth` |
| Clock at the slow corner, synthesis estimate | 2,500 ps with 75 ps kept for layout | met with 14 ps beyond the 75 ps kept (89 ps at 2,500 ps). The latest path runs from lk_icache's F1 start register (`u_queue.f1_start_r`) into its event counter. This is the flat netlist, which is not laid out; the unit netlists that are laid out miss the margin (Known issues) | `make synth` |
| Place and route, unit by unit at full size | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners (WC and BC), and each routed netlist proved equal to its RTL | Not met. All ten units have every net routed, no router DRC violation, hold met at both corners and the routed netlist proved. Seven pass. lk_dec, lk_hist and lk_icache miss setup at WC by 10.8, 51.8 and 27.8 ps | `make pnr` |
| The IFU assembled from the ten routed units, wires between units ideal | setup met at WC, hold met at WC and BC | met. Setup WC +11.8 ps, setup BC +309.5 ps, hold WC +33.6 ps and hold BC +9.8 ps, and on paths out of a unit output +91.9 ps (WC) and +39.4 ps (BC) (table below) | `make pnr` (`pnr-ifu`) |
| Gate-level run of the kept-hierarchy netlist from X | one test passes, control outputs known out of reset | top_straight and top_reset_mid pass on the netlist alone (73,308 register outputs and 228 macro read ports start unknown), with 0 of 11,784 predictor lookups differing from the reference model. 0 of 20 control output bits are unknown at the end of either reset or in any cycle out of reset (7,711 cycles in top_straight, 10,394 in top_reset_mid) | `make gls` |
| Equivalence of the kept-hierarchy netlist | proved in one run | Not met. The run on the present RTL, with the default proof budget of 1,800 s (`EQ_WALL_S`), proved 10 of the 11 modules (every unit but lk_align, and the top with ten boxes) in 4,132 s. lk_align ended without an answer (exit 2) both from power-up and after a reset, where the budget ran out, and that counts as a failure | `make equiv` |
| Line and branch points covered | >= 90% each, every exclusion with a reason, and the test plan's cover points hit | line 100.0% (1,078 of 1,078), branch 99.0% (1,216 of 1,228), no exclusion, the six cover-point pairs of the test plan hit. The two known failures give no data | `make coverage` |
| Mutants | 30 one-line RTL faults across the units, half in control logic, each survivor given a new test or proved equivalent, at most two waived, each with a reason | 30 rows, 15 control and 15 data, over eight of the ten units (none in lk_btb or lk_bp_dir): 28 killed, 1 proved equivalent (m33), 1 waived with its reason (m06), none survived. The figures are of `make mutants` in the CI run of the present RTL (505 s) | `make mutants` |
| Deliberate test bugs caught | all | 20 of 20 in one run on the present RTL (196 s): every test first passed on an unchanged copy and then failed on its bug, each through its named test (t05 and t06 in top_callret, t07 and t08 in top_reset_traffic, t09 to t15 in itlb_seed1, t16 and t17 in top_redirect_meet_target, t18 to t20 in pred_cluster_s1). t01 to t08 are faults in the RTL, t09 to t20 faults in the testbench, its stimulus or a checker ([doc/mutants.rst](doc/mutants.rst)) | `make test-bugs` |
| Formal proofs | all proved | 12 of 12 proofs unbounded by k-induction (fill buffer ownership, eight fill-buffer progress jobs, ITLB requests, ITLB page match, FTQ), and 12 of 12 FTQ covers reached in three cover jobs, among them a full queue, a full queue across the end of the entries and a wrap of each of the five queue pointers. 438 s in the CI run of the present RTL, on a machine shared with other work | `make formal` |

Place and route takes each unit alone, because the whole IFU is far past the flow's size. The port
budgets come from `make budgets`, which times the IFU synthesized with its ten units kept, in
static timing without wires. The committed table, which the layouts use, is that of the RTL before
the present select changes (commit d8bede0, see [doc/results.rst](doc/results.rst)), because no
port changed, and `make budgets` was not run on the present RTL. On every
path between two units the two budgets add up to no more than the period in layout and keep the
75 ps margin in the units' synthesis, and hold is checked against one figure (32 ps) on both sides
of every net between units. [doc/results.rst](doc/results.rst) describes the method, the port bits
that fall back to fixed shares and the combinational crossings between units.

| Unit | Cells | Macros | Setup WC (ps) | Hold WC | Setup BC | Hold BC | Synthesis estimate against 2,425 ps | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| lk_dec | 15,488 | 0 | -10.8 | 22.4 | 83.0 | 0.7 | missed by 12 ps | miss |
| lk_itlb | 38,372 | 0 | 38.1 | 44.1 | 163.4 | 23.7 | met, 3 ps to spare | pass |
| lk_align | 155,991 | 0 | 26.8 | 30.1 | 116.8 | 18.0 | missed by 1 ps | pass |
| lk_ras_ind | 34,379 | 6 | 16.7 | 24.8 | 94.3 | 11.8 | missed by 2 ps | pass |
| lk_hist | 162,209 | 18 | -51.8 | 0.4 | 36.1 | 1.0 | missed by 123 ps | miss |
| lk_ftq | 94,712 | 64 | 2.9 | 23.2 | 95.0 | 11.7 | missed by 75 ps | pass |
| lk_bp_sel | 49,899 | 48 | 12.3 | 14.3 | 52.9 | 20.8 | missed by 27 ps | pass |
| lk_bp_dir | 38,628 | 24 | 10.8 | 30.2 | 64.9 | 23.3 | missed by 101 ps | pass |
| lk_icache | 108,052 | 36 | -27.8 | 22.7 | 28.6 | 2.6 | missed by 81 ps | miss |
| lk_btb | 75,255 | 32 | 30.9 | 26.2 | 96.4 | 24.9 | missed by 179 ps | pass |

All figures of the two tables come from the unit runs of `make pnr` (`make tools-pnr-unit` for each
unit, four at a time) and from `make pnr-ifu`, on the present RTL and settings. They are a new run
of every unit, not an ECO, and the tree holds no ECO or metal-change script. Every unit has every
net routed, no router DRC violation and its routed netlist proved equal to its RTL. The synthesis
column is the synthesis estimate of the netlist that the layout starts from, against 2,500 ps with
the 75 ps margin kept, and only lk_itlb meets it. The repair may use LVT cells. The clock tree of
each unit is built with a skew limit of 30 ps, and a chain of buffers in front of it brings the
clock to the register that the unit's port times count from at 500 ps at WC in every unit, so the
units' registers sit at one clock arrival as on a balanced top-level tree. Ports that lk_ifu wires
to its own ports are timed from the unit's clock port, as the IFU's constraints time them. The
assembled run (`make pnr-ifu`, the last step of `make pnr`) times lk_ifu from the ten routed
netlists with their extracted parasitics, at both corners against the IFU's own constraints. The
wires between the units are taken as ideal, and the clock is ideal up to each unit's clock port.
[doc/results.rst](doc/results.rst) gives each unit's settings and the worst paths.

| Check | Worst slack (ps) | Worst path |
| --- | --- | --- |
| Setup WC | +11.8 | the IFU input `i_retire_ftq` into lk_ftq's retire pointer register `u_retire.ret_end_r` |
| Setup BC | +309.5 | the IFU input `i_l2tlb_req_ready` to the IFU output `o_events` |
| Hold WC | +33.6 | the IFU input `i_rst_n` into lk_ifu's own reset register |
| Hold BC | +9.8 | lk_ifu's redirect event registers to the IFU output `o_events` |
| Hold WC, out of a unit output | +91.9 | lk_btb's `p1_start_r` into lk_bp_sel's `btb_r` |
| Hold BC, out of a unit output | +39.4 | lk_bp_sel's `dir_r` into a register file of lk_ftq |

The assembled IFU meets every check, so `make pnr-ifu` passes on its own. The mean register clock of
the units is 422 to 493 ps at WC and 224 to 253 ps at BC. It also passes the paths on which lk_dec
and lk_hist miss their own checks, because on each such path the two units' budgets together
leave less time than the assembled IFU has.

## Known issues

Missed targets:

- Place and route does not pass, so no release is named. Three of ten units miss setup at WC in
  layout (see the table above). lk_dec (-10.8 ps, `i_uop_ready` to `o_inst_ready`) and lk_hist
  (-51.8 ps, `i_be_redirect` to `o_redirect`) miss on paths that enter from an IFU input and
  leave for another unit in the same cycle. Such a path needs about 250 ps of hold delay at BC,
  because its receiving registers sit at the common clock arrival while the IFU input may change
  32 ps after the ideal clock, and the same buffers take about 550 ps at WC, more than the budgets
  leave it. lk_icache (-27.8 ps) misses on the late bits of the restart address into the row
  address of its data RAMs, and on `i_restart` to `o_fetch_ready` (-15.1 ps).
- The unit netlists that the layouts start from are synthesized with 75 ps kept for layout, and
  their synthesis estimates miss that margin in nine of ten units, by up to 179 ps (see the table
  above). Only lk_itlb meets it.
- `make equiv` does not decide lk_align in the kept-hierarchy netlist. On the present RTL its
  proof ended without an answer (exit 2) from power-up, where 1,173 of its registers found no
  partner, and again after a reset, where the budget of 1,800 s ran out. That counts as a
  failure. The other ten proofs passed, and the routed lk_align netlist of `make pnr`, synthesized
  from the unit alone, was proved.
- Restart pairs misselect when one restart target is reached from several contexts
  (`top_restart_contexts`), because the restart select key holds no history.

Failing tests, listed in `dv/tests/known_failures.txt`. Each compares every instruction with the
golden path and the reference model, and neither differs.

- `top_counted_loops` sees 2 of 128 loop exits mispredicted after warm-up, because the first
  measured pass follows the warm-up loop's exit, a history that occurs once per run, so every
  tagged table misses and the base counter mispredicts.
- `top_restart_contexts` requires no restart pair misselect once the entry's count has settled.
  At seed 102, 23 of 416 restart pairs at one target misselect: a context keeps the target for
  about eight restarts, long enough to raise the count to the restart level of 7, and the first
  restart pair of the next context then misselects. The run also reaches a restart pair with a
  second block only 43 times, fewer than the 50 it requires. That count fell when the select key
  took the 64-bit history, and the cause was not traced.

Weaknesses:

- The select key sees a loop's passes only within its 64 history bits, that is 64/p passes when a
  pass shifts in p bits (one for its taken back edge and one for each conditional it passes
  over). The last passes of a longer loop share one key, and where the last pass is the block
  after X the pair misselects once per run of the loop. This cause is not mended. On
  `counted_long.S` (one-block loops of 22 to 43 passes that shift three bits each)
  `top_counted_long` stays below 4% by only 0.05 points (3.95%, 250 of 6,324 second blocks), and
  its monitor classes 182 of the 250 as a changed exit whose 160-bit history differs. The row folded from T4's 160-bit history removed them (0.00% on
  that program), but loops then fetched 6.28 instructions per cycle, below its target of 6.5
  (`make rates`), because every context of the longer history needs its own seven fills, and
  directed runs built on the 64-bit reach lost their required meetings, so the row keeps the 64-bit fold. The fold
  XORs the history in 10-bit chunks and the row drops the fold's bit 9, so while the ones of one
  loop enter the window as those of an earlier loop leave it, passes ten bits apart can meet in
  one row. For example, a 40-pass loop after a 17-pass one puts its last pass in the row of
  passes 9, 19 and 29, whose entry then never reaches the level and gives B1 alone with an
  override. That case was worked through the specification and not measured.
- The 64-bit key needs seven fills for each of its contexts, so a loop that runs only a few times,
  or code whose history does not repeat, gives B1 alone more often. loops keeps only 0.07 above
  its fetch-rate target (6.57), against 6.97 with the nine-bit key and the tag of that time
  (commit 614157f).
- A shared tag is an exit term, so a shared entry serves every block at its key that leaves by
  an exit of that shape. It also serves a block whose own tag for its exit happens to equal the
  entry's shared tag (the own tag of 0x8001_001e for the update {2, 1} is 0x10, the shared tag of
  {0, 1}), and a block whose start hashes to 0 has own tags equal to its exits' shared tags. 68
  of the 250 misselects of `top_counted_long` are such aliases. The restart read matches the
  shared tag 0, which zeroed entries and entries shared by the exit {0, 0} carry.
- Because an own tag can equal another exit's shared tag of the same block, for about one block
  start in 32 a loop's back-edge code, stored under the own tag, also serves the pass that falls
  out of the loop, which then misselects in every run (review row 66). Two blocks with one code
  but different exits at one row keep rewriting it with their own shared tags and both give B1
  alone (row 67), and a zeroed entry read as a fall-through can be made shared by a single block
  (row 68). A bit that marks an entry as shared would separate own and shared tags; it was not
  built. No run counts these cases.
- Two exits of one block can share a select tag: 16 not-taken conditionals and a fall-through
  give the same exit term as a taken first conditional, and the map of a hash of 0 to 31 joins
  two exits whose terms differ by 31. The restart pair's zero update gives the tag of its target
  falling through with no conditional, and right after reset, when the history is zero, such a
  target's own key is its restart key.
- An update-queue select replacement takes A's actual history update. When A was cut by an
  interrupt or a refetch, that update matches none of A's later full lookups, so the write only
  clears A's entry in that context, which then gives B1 alone until fills restore its count.
  This was worked through the specification and not measured.
- At a loop exit in the second position of a pair, the fill after the override overwrites the
  loop's confirmed L0 pair, so the next run of the loop starts with one override (review row 57).
  No run counts it.
- The bound of four buffered select writes at a restart read or restart pair comes from a search
  over one bank's states (`dv/scripts/sel_hold_bound.py`) under the hold rules as read from the
  RTL, not from a proof on the RTL. While the select tables hold, the update queue keeps its
  select writes, and retirement waits once that queue lacks room for two; no run counts those
  waits at the top level.
- `top_pair_sel_repl` reaches its meeting through an interrupt aimed at one instruction in every
  pass (`+IRQ_AT_PC`), which makes the first block a restart block. The meeting does not come
  from the program's own phases, and the aimed interrupt retires the older held instructions
  before their resolve time. `top_pair_two_exits` aims the same interrupt so that the block
  before its pair is a restart block, and it reaches its meeting 30 times at seed 68 (15 without
  the interrupts).
- The directed runs added for the meetings and resets run one pattern at one seed each.
- The whole-state recovery check compares the align and decode recoveries only where the restart
  block retires, and a redirect aimed at a pair is chosen by its start.
- The reset traffic runs (`top_reset_traffic` and its `_one`, `_late`, `_long` and `_walk`
  variants) see a kept redirect, retire or L2 TLB leaf only through the golden path. In the first
  reset cycle they send only a redirect and a retire within the port rules, and that retire names
  a block already retired, so no R beat or L2 TLB response is sent there. `top_reset_traffic`
  depends on a 95% `arready` stall to meet an AR waiting before the reset, while the others aim
  the reset at one. None runs at gate level.
- The design's assertions and the bound property checkers start only after the first reset in
  simulation, and the units' own checks also wait while the reset input is low. The coverage
  simulator judges `disable iff` on the values before the clock edge and randomizes the units'
  reset registers, so without that guard it would judge the random power-up state.
- A unit's reset register powers up unknown, so in the first cycle of the first reset a unit can
  act on its random state. Its ports are only closed from the second cycle of reset.
- `rlast_target` and `redirect_onto_fill` compare the redirect target's virtual line with physical
  AXI lines, so they count only while translation is off. `top_rlast_squash_sv39` requires
  `sv39_rlast_squashed` at least once (71 at seed 55), and a monitor late by one cycle would still
  meet that minimum (3 counted on such a deliberate test bug).
- `top_pair_misselect_be` and `top_pair_misselect_align` require the specification's outcome, a
  redirect that drops the pair, so despite their names they make no misselect in a redirect cycle.
- Synthesis meets the clock with 34 ps beyond the 75 ps kept, and the estimate of nearly the
  same logic has moved by up to 38 ps between runs, so the margin can come and go. The
  kept-hierarchy netlist (`make equiv`, `make gls`, 646,382 cells) misses the 75 ps by 25 ps in
  the same estimate, its latest path running from `i_redirect_valid` into the select write
  buffer. That netlist is not laid out; the layouts start from the units' own synthesis.
- The history buffer's hold when more than 256 speculative bits lie beyond the oldest block a
  redirect can name is not counted by any run.
- In the BC library some XOR, XNOR and half-adder cells lack timing arcs that the WC library has,
  so BC timing of those cells may be incomplete. The assembled run reports 6,236 drivers with no
  parasitics, which were not shown to be only the ideal wires between units.
- An indirect fallback writes the target array's long target only when the lookup saw zero there
  or the block writes the array anyway, so a later pass can overwrite a conditional's new long
  target (review row 30). An all-zero select entry matches a fall-through code with update zero
  (review row 22). `top_ind_fallback` counts both from the reference model and requires each
  (16 and 869 at seed 103).
- Aging of u in tables T1 to T3 is forced only by `pred_cluster_aging`, not at the top level.
- The update queue is held to the units' room outputs in every cycle, but a room output is
  judged only where a two-row buffer surely holds two rows (review row 25). The specification
  lets a buffered row reach the RAM in any later free cycle, so no run can require room of a
  unit, and the four-row direction buffers are never judged full.
- A conditional branch whose target is its own fall-through address is sent to the front end as
  not taken in every run, whatever it did, because the golden trace gives no direction for it. No
  run checks that the front end applies the actual direction of such a branch, and the pattern
  branch of `sel_history.S` is one, so `top_sel_history` never puts its pass-count bit into the
  history.
- In `top_redirect_meet_target` the back end aims its redirect at the wrong-target bundle, but
  the align redirect in that cycle (`dec_after_align`, 46 at seed 53) comes from where the program
  places the wrong path, so a change of pipeline timing can take it away. Its deliberate test bugs
  (t16, t17) are faults in the stimulus. No decoder fault has been run against the two checks.
- selfmod spends 62.6 cycles on each fence.i round of 20 instructions, because prefetch runs down
  the fall-through path of the block behind the fence.i (7.62 unneeded refills a round).
- The rate monitor charges an empty cycle to a cache miss, ITLB miss or bank conflict that pulsed
  while the next block waited, which may belong to a later pair.
- The testbench's interrupt handler must be straight-line code ending in mret, and sfence.vma
  operands are sent as a full flush except in `top_sfence_ops` and `top_sfence_spare`, because
  the golden trace carries no register values.
- The formal covers reach a full FTQ and the pointer wraps only along a steered path, with no
  redirect, pair or bad restart near them.
- The FTQ keeps each block's alternate outcome with a replacement selector whose five-bit tag is
  always zero, because the update queue sets the tag from the block retired before. The bits were
  not taken out.
- The reference model expects the update queue's select replacements in retirement order, and it
  takes a replacement's tag from the start and the actual history update of the block retired
  before, which it follows from the retire port. A replacement that no retired pair asked for
  fails the run.
- No directed run places two blocks of one code on one select row, so the shared select entry is
  counted only through the reference model's counts in `pred_cluster_*` and through `make rates`.
- The predictor cluster testbench's back end redirects at a transfer to its own fall-through only
  when a random redirect falls there, not at every one as the specification asks of a back end.
- The gate-level run leaves out the parity injector and the rate and profile monitors, which reach
  the design by RTL names.
