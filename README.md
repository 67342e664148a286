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
  confirms it, and only while every conditional of the first block up to its exit has a firm
  counter. A restart pair takes its second block from a select entry keyed by the restart target
  alone, read in the redirect cycle.
- Target array of 4,096 entries in four ways with per-slot types, near-block targets formed by
  line-index adds in P1, and long targets. A set never holds one tag twice.
- Direction from a base table of 4,096 entries with a two-bit counter per halfword slot and four
  tagged tables of 1,024 entries on global histories of 10, 25, 64 and 160 bits, each entry with a
  tag, a three-bit counter and valid bit per slot, and a usefulness counter. The indices of the
  three longest tables also take a link that stands for the two history updates the lagged
  history lacks, so two passes through a one-block loop body no longer share an entry. The link
  rides with the block into the FTQ, so an update trains exactly the entries its lookup read. Provider
  and alternate are chosen per slot in P1, and retired blocks allocate and age entries.
- Global history shifted once per block, two blocks a cycle, path history, folded index and tag
  histories for the tagged tables on a two-block lag, and a recovery entry for every in-flight
  block in register files, with the history after the last conditional's other direction
  precomputed and a replacement selector written back when that branch changes its mind.
- 32-entry return stack with per-block checkpoints and exact recovery, including the redirected
  instruction's own push or pop. 512-entry indirect table in 256 sets of two ways, indexed by block
  start, a 20-bit indirect path history of eight-bit target hashes and the start of the block
  before, so an interpreter's dispatch is told apart by the handlers that ran before it.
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
  false exit, unknown conditionals, changed stack action) and a 24-instruction buffer. After a
  fence.i it takes no block until the next redirect.
- Eight-wide RV64GC decode with compressed expansion, illegal-instruction marking and the
  direct-target check, whose result is kept in the output register and whose redirect leaves one
  cycle after the bundle.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Fetch rate, loops (dense counted loops) | >= 6.5 | 7.18 | `make rates` |
| Fetch rate, straight | >= 6.5 | 7.88 | `make rates` |
| Fetch rate, average over the nine kernels | >= 4.0 | 4.35 | `make rates` |
| Fetch rate, loops_bits / interp / recurse / ptrchase / sort / selfmod / vm_sv39 | | 4.29 / 7.65 / 4.79 / 1.73 / 0.98 / 0.32 / 4.36 | `make rates` |
| Misselects per kernel, share of second blocks after warm-up | < 4% on every kernel | loops 3.84, loops_bits 6.10, straight 0.37, interp 0.13, recurse 2.40, ptrchase 13.17, sort 10.45, selfmod 0.00, vm_sv39 23.05 (four kernels miss) | `make rates` |
| Misselects pooled over the set (information only) | | 3.04% (8,260 of 272,049) | `make rates` |
| Back-end redirect to first correct micro-op, cache and ITLB hit | <= 7 cycles | 6 (7 on vm_sv39) | `make rates` |
| interp's dispatch jump mispredicted after warm-up | < 5% | 0.18% (10 of 5,412) | `make rates` |
| Restart cost | | 3 cycles from every restart to its FTQ write, 0.20 to 1.00 lone-block pairs per restart | `make rates` |
| Predictor cycles lost to table updates after warm-up (table_update) | | loops 288 of 14,992, recurse 685 of 21,375, vm_sv39 481 of 26,193, sort 108, loops_bits 2, others 0 | `make rates` |
| Predictor lookups and updates that differ from the reference model | 0 | 0 in every predictor-cluster and top-level run that passes, link of every direction update checked | `make test` |
| Kernels and directed programs matching the golden path to the end | all | every kernel in its short build (`make test`) and long build (`make rates`), and every top-level run but the seven listed in the known issues | `make test` |
| Cells, registers, area | | 659,915 cells, 71,324 registers, 297,203 um^2 | `make synth` |
| Clock at the slow corner, synthesis estimate | 2,500 ps with 75 ps kept for layout | met with 4 ps beyond the 75 ps kept for layout, so 79 ps at 2,500 ps (latest path from the redirect input into the select table's read registers) | `make synth` |
| RAM and register-file macros | | 48 of 256 x 256, 36 of 64 x 256, 8 of 256 x 128, 6 of 256 x 34, 32 of 512 x 8, 82 register files of 32 x 46 | `make synth` |
| Place and route, unit by unit at full size | no open net, no router DRC, no negative slack at WC and BC | met by lk_itlb and lk_dec on their present unit files; lk_bp_dir (hold at BC, -20 ps), lk_ras_ind (setup at WC, -152 ps), lk_bp_sel (setup, -424 ps at WC) and lk_hist (setup, -866 ps at WC) miss on the present RTL with the derived port budgets; four rows on earlier RTL (table below) | `make pnr` |
| Gate-level run of the kept-hierarchy netlist from X | passes one test, control outputs known out of reset | passes top_straight and top_reset_mid with the golden path and the predictor checks on the netlist alone, every register and RAM read port unknown at the start, 0 of 20 control output bits unknown at the end of each reset, on the design before the restart, indirect and update changes. Not run on the present design | `make gls` |
| Equivalence of the kept-hierarchy netlist | proved in one run | not decided: the top with its ten units as boxes and eight units proved, lk_btb and lk_hist ended without an answer within 1,800 s each, on the design before the restart, indirect and update changes. Not run on the present design | `make equiv` |
| Line points covered | >= 90% | 99.8% (903 of 905) | `make coverage` |
| Branch points covered | >= 90% | 98.7% (1,030 of 1,044) | `make coverage` |
| Mutants killed | 30, at most two waived | 28 killed, 1 waived, 1 proved equivalent | `make mutants` |
| Deliberate test bugs caught (L0-off ignored, prefetch-off ignored, sfence.vma flushing all, indirect table never hitting) | all | 4 of 4, each by its own test (doc/mutants.rst) | `make test-bugs` |
| Formal proofs | all | fill-buffer ownership and progress, ITLB miss tracking and FTQ ordering of pairs with the restart entry's second block, all proved unbounded by k-induction | `make formal` |

The rate figures come from the long build of each kernel, with RESOLVE=14 and a back end that
never stalls. Each kernel repeats its work in passes, and the figures count from a marker called
after the first pass, over at least 100,000 instructions (the rule and each kernel's class are in
[doc/testplan.rst](doc/testplan.rst)). The dense loops kernel holds counted loops only. The
earlier loops program, with its data-dependent bit count, runs as loops_bits and counts in the
average. `make rates` also prints, per kernel, where the cycles without a micro-op and the cycles
without a predicted block go, the bank conflicts, the P2 overrides by cause, the cost of each
restart, the indirect mispredictions with the dispatch share, and for selfmod the cost of each
fence.i round.

Place and route runs each unit through the stock flow from one configuration and one constraint
template (`syn/pnr/`), because the whole IFU is far past the flow's size. The port budgets of each
unit come from `make budgets`, which synthesizes the IFU with its ten units kept as modules, times
that netlist at the slow corner and takes the worst path through every unit port. The slack of
that path is shared equally among the units it crosses, and the time at each border becomes the
arrival of the receiving unit's input and the deadline of the driving unit's output, so on such a
path the two budgets add up to no more than the period. The table is `syn/pnr/budgets.tcl`. Ports
whose worst path crosses a fan-out that synthesis leaves unbuffered (76 of 175 data ports) keep
fixed shares, and the rule is not established for their paths. Slack is in ps, at 2,500 ps, and
every row has no open net and no router DRC violation (`make pnr`). Rows on the present RTL were
run with two router cores while other runs loaded the machine, so their minutes are long.

| Unit | Routed cells | Macros | Setup WC | Hold WC | Setup BC | Hold BC | Routed netlist | Minutes | RTL |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| lk_itlb | 38,530 | 0 | 76 | 89 | 364 | 44 | proved | 4 | present, derived budgets |
| lk_dec | 19,574 | 0 | 62 | 69 | 122 | 32 | proved | 5 | unit files present, shared package changed since, derived budgets |
| lk_bp_dir | 51,647 | 24 | 34 | 13 | 787 | -20 | proved | 28 | present, derived budgets |
| lk_ras_ind | 40,442 | 6 | -152 | 49 | 104 | 32 | proved | 25 | present, derived budgets |
| lk_bp_sel | 44,130 | 32 | -424 | 93 | -81 | 48 | proved | 31 | present, derived budgets |
| lk_hist | 169,588 | 18 | -866 | 52 | -829 | 36 | not finished when recorded | 28 | present, derived budgets |
| lk_btb | 74,737 | 32 | 121 | 70 | 572 | 38 | proved | 5 | earlier |
| lk_icache | 107,035 | 36 | 132 | 71 | 657 | 36 | proved | 41 | earlier |
| lk_align | 144,200 | 0 | 36 | 65 | 299 | 33 | proved | 48 | earlier |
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

- Misselects miss the required 4% of second blocks on four kernels: loops_bits 6.10%, ptrchase
  13.17%, sort 10.45% and vm_sv39 23.05% (`make rates`; loops is at 3.84%). Two attempts were
  measured. The first block's firmness rule (a select write sets the valid bit only when no
  conditional of the first block up to its exit has a weak counter) is kept. Adding agreement of
  provider and alternate gave 5.38%, 11.44%, 8.31% and 15.04% on those four and was not kept. On
  sort's short build, 252 of 464 misselects came from a firm first block whose exit changed (a
  loop exit the lagged select row cannot see), 155 from a first block that became weak after the
  entry was written, and 57 from the same code with another update or target. The indirect and
  fault-target fixes raised ptrchase from 6.59% to 13.17% by predicting more of its indirect calls,
  and why vm_sv39 rose from 13.98% with the restart pair was not traced.
- The restart still takes three cycles to its first FTQ write, where one was asked for. A restart
  lookup in the redirect cycle, with the snapshot before every block in flops beside the recovery
  entries (about 9,600 registers), was synthesized twice at full size and missed 2,500 ps by 98 ps
  and then 54 ps, on the path from the redirect input through arbitration, the snapshot mux and
  the select key into a select-table RAM address. The restart pair now holds a second block from
  the restart select entry, which cut lone-block pairs to 0.20 to 0.83 per restart on every kernel
  but selfmod (1.00).
- vm_sv39 rose from 3.54 to 5.09 with the restart pair alone (4.36 on the merged design): its
  branch at 0x40000020 is mispredicted 392 times instead of 865, with no difference from the
  reference model. Why the restart pair has that effect on the direction tables was not traced.
- P2 overrides are unchanged in kind: on sort 17,578 cycles (wrong_start 8,116, sel_invalid 6,351,
  l0_miss 2,747) and on ptrchase 15,444. Two L0 rules were measured and not kept: a history term in
  the L0 key raised sort's overrides from 6,643 to 11,871 in its directed run, because 64 entries
  cannot hold a key per history, and a strike bit that holds a key's pair until a second wrong
  write gave an average of 3.73 and 3.788 in two forms against 3.792 without it.
- selfmod spends 62.6 cycles per fence.i round of 20 instructions (`make rates`): about 40 from the
  fence.i redirect to the first micro-op, of which the three refills the round needs take the
  L2 latency and R beats shared with unneeded bursts, about 7 to deliver up to the fence.i, and 14
  for the back end to resolve it. 7.63 of its 10.63 refills per round deliver nothing: prefetch
  probes run down the fall-through path of the block behind the fence.i, which never retires and
  never trains. Stopping prefetch at a fence.i, not fetching a block's half-line past its exit and
  giving fetch reads priority over install writes were not done.
- An indirect exit whose lookup misses the indirect table falls back on the target array's long
  target. That target is now also written when the lookup fell back on a zero (which removed every
  wrong-path fetch fault on ptrchase, 19,733 cycles before), but otherwise only when the block
  writes the target array for another reason, so a fallback can keep a target written once in
  warm-up. The zero test uses what the lookup saw: when several passes of a block with a long
  conditional and an indirect exit are looked up before the first update, a later pass can
  overwrite the conditional's new long target with the indirect target (review row 31).
- ``top_counted_loops`` fails: after warm-up, 2 of 128 loop exits in ``counted_loops.S``
  are mispredicted. The first measured pass follows the mispredicted exit of the warm-up loop, a
  history seen only once, so every tagged table misses and the base table says taken. It is
  listed in ``dv/tests/known_failures.txt``.
- ``top_parity_fence_cycle`` fails: it is the earlier fence.i parity check, which requires 5 parity
  flips read in the fence.i cycle itself, and at seed 46 only 2 of 600 flips were (every
  instruction matched). Whether a flip meets that cycle depends on timing. ``top_parity_fence`` now
  arms its flips from the fence.i and passes (43 flips on lines whose fill a fence.i dropped, 5
  required), but it relies on fetch running ahead of an unresolved fence.i with fills outstanding.
- ``top_pair_sel_repl`` fails and is listed in ``dv/tests/known_failures.txt``. It requires a
  pair with a second block right after an update-queue select write, but such a write now leaves
  the entry without a second block until a fill confirms the code, and no run counts a fill that
  confirms a replacement's code.
- ``top_pair_dropped_misselect_align`` and ``top_pair_dropped_misselect_be`` fail and are listed
  in ``dv/tests/known_failures.txt``. No align redirect met a pair due in P2 that would have
  misselected in seeds 70 to 73, and with restart pairs that hold a second block no back-end
  redirect did at seed 69 (1,115 back-end redirects met a pair in P2). Whether that follows from
  the L0 and restart rules or from a gap in the monitor's follow logic is not settled.
- A misselect in the same cycle as a back-end or align redirect cannot occur: the specification
  lets the redirect win and drops the pair in P2. ``top_pair_misselect_be`` and
  ``top_pair_misselect_align`` require such a misselect and fail, and are listed in
  ``dv/tests/known_failures.txt``.
- The 75 ps kept for layout comes from the synthesis constraints (a setup uncertainty of 3% of the
  period), and the merged design keeps only 4 ps beyond it. Small RTL changes moved unrelated paths
  by about 25 ps either way in synthesis runs of the separate changes, one of which missed by
  22 ps. Unit synthesis of lk_bp_sel, lk_btb, lk_hist, lk_ras_ind, lk_ftq and lk_align misses
  2,500 ps on port-to-port paths whose budgets the unit constraints set, as it did before.
- Layout on the present RTL meets for lk_itlb and lk_dec only. lk_bp_dir, lk_ras_ind, lk_bp_sel
  and lk_hist were laid out on the present RTL with the port budgets derived on the design before
  these changes, and all four miss: lk_bp_dir on hold at BC by 20 ps from the reset walk input
  i_walk into a tagged-table macro (it met on the earlier RTL with 42 ps), lk_ras_ind on setup at
  WC by 152 ps from the input i_recover, whose budget lets it arrive at 2,178 ps, lk_bp_sel by
  424 ps on the feed-through from i_btb to o_sel_write, and lk_hist by 866 ps on a feed-through
  from i_rst_n to o_p1. Each is a port-to-port or input path whose budget is the derived share,
  and unit synthesis already showed misses of the same kind on the earlier design. The budgets
  were not derived again for the present RTL, lk_hist's routed netlist proof had not finished
  when this list was written, and lk_btb, lk_icache, lk_align and lk_ftq have rows from earlier
  RTL only, so a release needs the budgets and eight layouts again. The gate-level run and the equivalence run are on the
  design before the restart, indirect and update changes, and no `make equiv` has decided the whole
  netlist: lk_btb and lk_hist ended without an answer within their 1,800 s budget on a loaded
  machine. The gate-level run leaves out the parity injector, which reaches the cache arrays by RTL
  names, and the rate and profile monitors, and no longer runs the flat netlist of `make synth`.
  Its testbench repeats the reset and interrupt logic of tb_ifu. `make -n` on the sign-off targets
  runs their inner make calls and rewrites their results.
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
  The deliberate test bugs of `make test-bugs` show these checks, ``top_sfence_spare`` and
  ``top_dispatch_pairs`` failing on a design that ignores the bit, flushes too much or never hits
  the indirect table.
- The override monitor fails a run on an override whose cause it cannot name, but no planted fault
  has reached that check. The monitor sees the L0 write that P2 tries, not whether the entry took
  it, so that decision is checked only through later claims. A direction update is matched to its
  lookup by start, snapshot and link, which is ambiguous when two lookups share all three.
- The rate monitor may charge the one-block fetch group of a restart pair's second block to
  align_pair.
- The interrupt handler of the testbench must be straight-line code ending in mret, because the
  golden trace carries no register values. For the same reason sfence.vma operands are sent as a
  full flush except in ``top_sfence_ops`` and ``top_sfence_spare``, whose programs name them.
- The compiler merges the repeated calls of interp's interpreter in its short build, so that build
  interprets once. The long build's passes survive because of the marker call, and `make sw-check`
  confirms the count after the marker.
- `make sw-check` (the CI test `sw_golden_check`) makes the golden traces of the nine long builds,
  about 1.5 million instructions through QEMU's per-instruction log, which takes several minutes.
  On a machine loaded with other runs, interp's long build once passed the former 300 s limit per
  program (now 900 s), and once a register line of QEMU's log arrived cut in two and the trace
  failed to parse. Both runs passed again alone.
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
- lk_bp_sel_fp.sv has 621 lines and lk_bp_sel.sv 678 lines, each with its assertions.
