# langkawi-ifu

langkawi-ifu is the decoupled instruction fetch unit of an eight-wide out-of-order RV64GC core. A
branch predictor runs ahead of a 64 KiB, four-way, eight-bank instruction cache and a 32-entry ITLB,
and writes its predicted 32-byte fetch blocks into a 32-entry fetch target queue. The aligner cuts the
fetched bytes into instructions and the decoder delivers up to eight micro-ops per cycle to rename.
It is hand-written SystemVerilog for ASAP7 at 400 MHz.

```
             redirect, retire, CSR                                micro-ops to rename
                      |                                                    ^
                      v                                                    |
  +---------+   +-----------+   +-----------+   +--------+   +--------+   +--------+
  | lk_hist |-->| lk_btb    |-->| lk_bp_sel |-->| lk_ftq |-->|  F0-F2 |-->| lk_align|--> lk_dec
  | P0, hist|   | lk_bp_dir |   |  P2       |   | 32 x 2 |   |lk_icache|  | A1, A2 |
  | redirect|   | lk_ras_ind|   |           |   | blocks |   |lk_itlb |   | buffer |
  +---------+   +-----------+   +-----------+   +--------+   +--------+   +--------+
       ^              P1                              |  prefetch  |   AXI4 refill, L2 TLB
       +---------- L0 pair, P2 correction             +----------->+-------------------> memory
```

The specification is [doc/interface.rst](doc/interface.rst). The design is explained in
[doc/architecture.rst](doc/architecture.rst), the review findings are in
[doc/design_review.rst](doc/design_review.rst), and the tools and the step each runs are listed in
[tools/README.rst](tools/README.rst).

## Use

```
make ci                                   # the CI test command: lint, test, elab
make spike PROG=sw/interp.c               # golden commit path of one kernel
make run PROG=sw/interp.c SEED=11 STALL=25 RESOLVE=14
make run PROG=sw/vm_sv39.c ITLB_LAT=40 L2_LAT=60
make rates                                # figures per kernel on the long builds, after their warm-up
make synth                                # full-size synthesis at the slow corner
```

Spike is served by no package registry these machines reach, so `make spike` runs QEMU's riscv64
system emulator (Debian's qemu-system-misc) and turns its instruction log into the golden path, as
[doc/golden_path.rst](doc/golden_path.rst) describes. The kernels are built with Debian's
gcc-riscv64-unknown-elf. `.ci/run` installs both.

## Features

- A pair of fetch blocks of up to 32 bytes each predicted per cycle through a three-stage predictor
  (P0, P1, P2), each block on its own copy of every table, with a zero-bubble 64-entry L0 keyed by
  block and path and a one-bubble P2 override. An L0 entry that P2 has found right carries a
  confirm bit and survives one wrong write, and replacement takes the lowest entry not used since
  the used bits were last cleared. The second block comes from eight select tables of 512 entries
  (fall-through, four near lines, a second-block long target or the return stack), indexed by the
  block address XOR global and path history, and is checked one stage later: a misselect rewrites
  the entry and refetches. A changed select code names a second block only after a second pass
  confirms it.
- Target array of 4,096 entries in four ways with per-slot types, near-block targets formed by
  line-index adds in P1, and long targets. A set never holds one tag twice.
- Direction from a base table of 4,096 entries with a two-bit counter per halfword slot and four
  tagged tables of 1,024 entries on global histories of 10, 25, 64 and 160 bits, each entry with a
  tag, a three-bit counter and valid bit per slot, and a usefulness counter. The indices of the
  three longest tables also take a link that stands for the two history updates the lagged
  history lacks, so two passes through a one-block loop body no longer share an entry. Provider
  and alternate are chosen per slot in P1, and retired blocks allocate and age entries.
- Global history shifted once per block, two blocks a cycle, path history, folded index and tag
  histories for the tagged tables on a two-block lag, and a recovery entry for every in-flight
  block in register files, with the history after the last conditional's other direction
  precomputed and a replacement selector written back when that branch changes its mind.
- 32-entry return stack with per-block checkpoints and exact recovery, including the redirected
  instruction's own push or pop. 512-entry indirect table indexed by block start and path history.
- 32-entry FTQ of pairs with prefetch up to four lines ahead, restart held when no entry is free,
  two blocks retired a cycle, and the youngest retired block kept for interrupts with no
  instruction in flight. What retire and redirects read sits in register files.
- Retire update queue taking two blocks a cycle, one queue per table so that one update carries
  writes of different blocks, read-modify-write only for blocks that change a table, and
  second-block target and select replacement writes. Updates read through the second RAM copy in
  any cycle without a second lookup and write back through a merging write buffer in front of
  every target, direction and indirect RAM, which all reads compare against. Lookups are held
  only while a queue has more than 12 writes waiting, and the first lookup after a redirect is
  never held.
- 64 KiB four-way VIPT instruction cache in eight half-line banks (32 macros of 64 x 256), eight
  fill buffers on AXI4 with one ID each, hit under miss, synonyms, fence.i drop rules and AXI
  error faults. Parity over every 32 data bits and every tag, kept in the tag rows and checked
  for every valid way read: bad ways and multiple hits are invalidated and the line is refilled.
  A bank-conflict event counts the cycles in which a half-line waits for its bank.
- 32-entry ITLB with 4 KiB, 2 MiB and 1 GiB pages, ASID, two L2 TLB misses with one request per
  page, a leaf installed from a register one cycle after its response, sfence.vma, PMP (16
  entries) and PMA checks, and canonical-address faults on a 40-bit internal PC.
- Aligner with stitching across blocks, lines and pages, misfetch redirects (unpredicted jump,
  false exit, unknown conditionals, changed stack action) and a 24-instruction buffer.
- Eight-wide RV64GC decode with compressed expansion, illegal-instruction marking and the
  direct-target check, whose result is kept in the output register and whose redirect leaves one
  cycle after the bundle.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Fetch rate, loops (dense counted loops) | >= 6.5 | 7.19 | `make rates` |
| Fetch rate, straight | >= 6.5 | 7.88 | `make rates` |
| Fetch rate, average over the nine kernels | >= 4.0 | 3.64 | `make rates` |
| Fetch rate, loops_bits / interp / recurse / ptrchase / sort / selfmod / vm_sv39 | | 4.35 / 2.35 / 4.77 / 1.35 / 0.98 / 0.31 / 3.54 | `make rates` |
| Misselects, share of second blocks after warm-up, over the set | < 4% | 2.87% (10,462 of 364,682) | `make rates` |
| Misselects per kernel | < 4% | loops 3.88, loops_bits 6.35, straight 0.41, interp 0.03, recurse 2.68, ptrchase 6.59, sort 10.77, selfmod 0.00, vm_sv39 13.98 | `make rates` |
| Back-end redirect to first correct micro-op, cache and ITLB hit | <= 7 cycles | 6 (7 on vm_sv39) | `make rates` |
| Predictor cycles lost to table updates after warm-up (table_update) | | loops 306 of 14,967, recurse 671 of 21,468, vm_sv39 531 of 32,268, sort 334, loops_bits 13, others 0 | `make rates` |
| Predictor lookups that differ from the reference model | 0 | 0 in every predictor-cluster and top-level run that passes | `make test` |
| Kernels and directed programs matching the golden path to the end | all | every kernel in its short build (`make test`) and long build (`make rates`), and every top-level run but the six listed in the known issues | `make test` |
| Cells, registers, area | | 643,574 cells, 70,177 registers, 294,823 um^2 | `make synth` |
| Clock at the slow corner, synthesis estimate | 2,500 ps with 75 ps kept for layout | met with 21 ps beyond the 75 ps kept for layout, so 96 ps at 2,500 ps (latest path from the recovery register of lk_hist into its history buffer) | `make synth` |
| RAM and register-file macros | | 48 of 256 x 256, 36 of 64 x 256, 8 of 256 x 128, 4 of 256 x 64, 32 of 512 x 8, 78 register files of 32 x 46 | `make synth` |
| Place and route, unit by unit at full size | no open net, no router DRC, no negative slack at WC and BC | lk_itlb on the present RTL with derived port budgets, the other nine rows on earlier RTL (table below) | `make pnr` |
| Gate-level run of the synthesized netlist from X | passes one test, control outputs known out of reset | not run on the present design; the last run was on the design before the predictor and timing changes (see the known issues) | `make gls` |
| Equivalence of the synthesized netlists | proved | not run on the present design; lk_itlb's routed netlist is proved (see the known issues) | `make equiv` |
| Line points covered | >= 90% | 99.8% (881 of 883) | `make coverage` |
| Branch points covered | >= 90% | 98.6% (1,006 of 1,020) | `make coverage` |
| Mutants killed | 30, at most two waived | 28 killed, 1 waived, 1 proved equivalent | `make mutants` |
| Formal proofs | all | fill-buffer ownership and progress, ITLB miss tracking and FTQ ordering of pairs, all proved unbounded by k-induction | `make formal` |

The rate figures come from the long build of each kernel, with RESOLVE=14 and a back end that
never stalls. Each kernel repeats its work in passes, and the figures count from a marker called
after the first pass, over at least 100,000 instructions (the rule and each kernel's class are in
[doc/testplan.rst](doc/testplan.rst)). The dense loops kernel holds counted loops only. The
earlier loops program, with its data-dependent bit count, runs as loops_bits and counts in the
average. `make rates` also prints, per kernel, where the cycles without a micro-op and the cycles
without a predicted block go, the bank conflicts, the P2 overrides by cause and the cost of each
restart.

Place and route runs each unit through the stock flow from one configuration and one constraint
template (`syn/pnr/`), because the whole IFU is far past the flow's size. The port budgets of each
unit come from `make budgets`, which synthesizes the IFU with its ten units kept as modules, times
that netlist at the slow corner and takes the worst path through every unit port. The slack of
that path is shared equally among the units it crosses, and the time at each border becomes the
arrival of the receiving unit's input and the deadline of the driving unit's output, so on such a
path the two budgets add up to no more than the period. The table is `syn/pnr/budgets.tcl`. Ports
whose worst path crosses a fan-out that synthesis leaves unbuffered (76 of 175 data ports) keep
fixed shares, and the rule is not established for their paths. Slack is in ps, at 2,500 ps, and
every row has no open net and no router DRC violation (`make pnr`):

| Unit | Routed cells | Macros | Setup WC | Hold WC | Setup BC | Hold BC | Routed netlist | Minutes | RTL |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| lk_itlb | 38,530 | 0 | 76 | 89 | 364 | 44 | proved | 4 | present, derived budgets |
| lk_bp_dir | 21,912 | 24 | 205 | 95 | 868 | 43 | proved | 4 | earlier |
| lk_bp_sel | 40,906 | 32 | 12 | 100 | 499 | 49 | proved | 10 | earlier |
| lk_dec | 20,304 | 0 | 71 | 62 | 373 | 35 | proved | 3 | earlier |
| lk_ras_ind | 36,105 | 4 | 378 | 63 | 966 | 41 | proved | 8 | earlier |
| lk_btb | 74,737 | 32 | 121 | 70 | 572 | 38 | proved | 5 | earlier |
| lk_icache | 107,035 | 36 | 132 | 71 | 657 | 36 | proved | 41 | earlier |
| lk_align | 144,200 | 0 | 36 | 65 | 299 | 33 | proved | 48 | earlier |
| lk_hist | 142,992 | 16 | 100 | 50 | 566 | 33 | proved | 10 | earlier |
| lk_ftq | 106,072 | 62 | 102 | 41 | 557 | 36 | proved | 58 | unit files unchanged, shared package changed, fixed budgets |

Each row comes from that unit's own run, not from one pass of `make pnr` over all ten. Rows
marked earlier ran on the RTL before the update write buffers, the direction link, the L0 and
select rules, the decode and ITLB timing changes and the bank-conflict event, with fixed port
budgets, and are kept only as a record until they are run again. lk_itlb now meets with RVT cells
alone, where its earlier run needed low-threshold cells on about 28% of its cells. With the old
fixed shares and no low-threshold cells it missed setup by 237 ps at WC, and it meets with the
derived budgets because the lookup input now arrives at 256 ps instead of 750 ps. lk_bp_sel
needs its input pins two tracks apart (`syn/pnr/lk_bp_sel.mk`).

## Known issues

- Fetch rate misses its target on average (3.64 against 4.0 over the nine kernels). interp
  (2.35), ptrchase (1.35), sort (0.98) and selfmod (0.31) hold it down. On these, most cycles
  without a micro-op wait for back-end redirects of mispredicted branches, resolved 14 cycles
  after rename, or for the predictor, whose idle cycles go mostly to P2 overrides (15,852 on
  ptrchase and 19,028 on sort, mostly a wrong next start from an L0 that keeps only the last
  successor) and, on selfmod, to a full FTQ behind the fence.i of every round (112,036 of
  388,517 cycles). On ptrchase, 19,733 of 83,462 cycles follow a wrong-path micro-op with a fetch
  fault, after which decode waits for the back end, and where the faulting target comes from was
  not traced.
- interp fell from 2.69 to 2.35 with the update write buffers: its dispatch jump is mispredicted
  about a third more often and the indirect table takes about as many more updates. Delaying
  updates to cycles without lookups, holding lookups after each update, and keeping updates out of
  redirect cycles did not move it, and the cause is not found.
- Misselects are below 4% over the set (2.87%) but not on every kernel: loops_bits 6.35%,
  ptrchase 6.59%, sort 10.77% and vm_sv39 13.98%. The set figure is weighted by selfmod's 211,335
  second blocks, with almost no misselects. Two select-key refinements measured worse or missed
  timing: the start of the block before X in the key gave 4.09% on the earlier kernel set but
  lengthened the P0 path to the select RAM address to a 50 ps miss in unit synthesis, and a
  hysteresis bit gave 5.66%.
- Confirmed select codes cost second blocks: a pass that waits for confirmation holds B1 alone
  and mostly misses the L0 as well, so it costs an override where a misselect cost a refetch.
  An all-zero select entry (after reset or an indirect exit) matches the code of a block that
  falls through with no conditional, so that code gives a second block from its first fill.
- The L0 rules cut override cycles by about 14% over the earlier kernel set. The remaining
  overrides are mostly a wrong next start (the L0 keeps only the last successor) and keys that
  were written and later replaced. Every restart costs three cycles to its first FTQ write and
  one lone-block pair (`make rates` prints both), because the history recovery reads a register
  file in the redirect cycle and computes in the next. That was measured and not changed.
- Updates still cost lookups on recurse (671 of 21,468 cycles) and vm_sv39 (531 of 32,268),
  because an update needs a cycle without a pair lookup and these kernels look up pairs in most
  cycles, so their queues pass 12 writes and hold lookups.
- ``top_counted_loops`` fails: after warm-up, 2 of 128 loop exits in ``counted_loops.S``
  are mispredicted. The first measured pass follows the mispredicted exit of the warm-up loop, a
  history seen only once, so every tagged table misses and the base table says taken. It is
  listed in ``dv/tests/known_failures.txt``.
- ``top_parity_fence`` fails: only 3 of the 5 required parity flips met the fence.i cycle and
  were refilled at seed 46 after the predictor and timing changes moved the fence.i cycles (597 of
  600 flips were dropped by the fence.i, as the specification allows). Every instruction matched
  the golden path. It is listed in ``dv/tests/known_failures.txt``.
- ``top_pair_sel_repl`` fails and is listed in ``dv/tests/known_failures.txt``. It requires a
  pair with a second block right after an update-queue select write, but such a write now leaves
  the entry without a second block until a fill confirms the code, and no run counts a fill that
  confirms a replacement's code.
- ``top_pair_dropped_misselect_align`` fails and is listed in ``dv/tests/known_failures.txt``.
  With the L0 confirm and used-bit rules, no align redirect met a pair due in P2 that would have
  misselected in seeds 70 to 73 (1,881 meetings at seed 71). Whether that follows from the L0
  rules or from a gap in the monitor's follow logic is not settled. The back-end run still counts
  such meetings.
- A misselect in the same cycle as a back-end or align redirect cannot occur: the specification
  lets the redirect win and drops the pair in P2. ``top_pair_misselect_be`` and
  ``top_pair_misselect_align`` require such a misselect and fail, and are listed in
  ``dv/tests/known_failures.txt``.
- 0.1 to 0.5% of direction updates carry a link different from their lookup's, because the update
  queue forms the link from actual outcomes, and those updates land in a different entry from the
  one read. The specification does not yet say whether the two may differ, and the monitor counts
  them without failing.
- The 75 ps kept for layout comes from the synthesis constraints (a setup uncertainty of 3% of the
  period), not from RTL changes alone: the RTL fixes gave 7 ps without it, because synthesis spends
  spare slack on area. Unit synthesis of lk_bp_sel, lk_btb and lk_hist misses 2,500 ps on
  port-to-port paths whose budgets the unit constraints set, as it did before these changes.
- Only lk_itlb has a layout on the present RTL. The other nine layout rows, the gate-level run and
  the equivalence proofs are from earlier RTL, and every unit's port budgets changed, so every row
  needs a new run. The earlier gate-level run also started only 4 of 19 control output bits unknown
  and let the testbench's predictor checks and cache-array accesses reach RTL beside the netlist,
  and the earlier whole-design equivalence was a composition of eleven proofs, not one run.
- Port budgets: 76 of 175 data ports keep fixed shares because their worst path crosses a fan-out
  that synthesis leaves unbuffered, the budget timing uses no wires and an ideal clock, and the
  kept-hierarchy netlist behind it misses the clock by 537 ps in its own estimate.
- No run counts the meeting of a back-end or align redirect with a bundle whose wrong direct
  target is first shown at decode (review row 19), no run sends a misaligned superpage leaf or
  checks which ITLB entry a new leaf replaces (rows 23 and 24), and no checker requires an update
  in every cycle the write-buffer room rule allows (row 25). The update hold threshold and the
  rule that the first lookup after a redirect is never held are not checked by the monitor.
- The rate monitor charges a cycle with no micro-op taken to a cache miss, ITLB miss or bank
  conflict when the event pulsed while the next block waited, but the events do not name their
  block, so the event may belong to a later pair. Whether the next block was written early
  enough is judged by the shortest lag from an FTQ write to delivery seen in the same run.
  align_pair is 0 on every kernel, because a pair taken in two cycles costs bandwidth rather than
  whole empty cycles, and that loss is not attributed.
- The fectl checks of ``top_fectl_mid_l0`` and ``top_fectl_mid_prefetch`` start from the redirect
  after the write, because fectl cannot be written on the golden path and the back end writes it
  at marker nops. The predictor and dual-block bits are still written only at reset. Prefetch
  refills are not told apart from demand refills at the AXI port, so the prefetch-off check rests
  on the cache's probe port, which the specification's table of observation points does not list.
  No planted fault has shown that the new fectl and sfence.vma checks catch a design that ignores
  the bit or flushes too much.
- The interrupt handler of the testbench must be straight-line code ending in mret, because the
  golden trace carries no register values. For the same reason sfence.vma operands are sent as a
  full flush except in ``top_sfence_ops`` and ``top_sfence_spare``, whose programs name them.
- The compiler merges the repeated calls of interp's interpreter in its short build, so that build
  interprets once. The long build's passes survive because of the marker call, and `make sw-check`
  confirms the count after the marker.
- `make sw-check` (the CI test `sw_golden_check`) makes the golden traces of the nine long builds,
  about 1.5 million instructions through QEMU's per-instruction log, which takes several minutes.
- No formal cover reaches a full FTQ or a pointer wrap, although the unbounded proofs include
  those states. The ITLB property proof takes the unit's own page match as given, and simulation
  checks that match against the checker's. The FTQ and cache unit testbenches do not bind the
  formal checkers, so only the top-level runs check them in simulation.
- The history buffer stalls the predictor when more than 256 speculative history bits lie beyond
  the oldest block a redirect can name.
- The coverage build of the cache unit testbench is compiled without C++ optimization, because
  Verilator inlines the array-access functions of the parity tests at every call and the one
  resulting function takes the compiler over ten minutes at -O1.
- Coverage counts Verilator's line and branch points (one line point per block of statements),
  over the unit and top-level tests. The points never hit are listed in doc/testplan.rst.
- lk_bp_sel_fp.sv has 621 lines with its assertions.
