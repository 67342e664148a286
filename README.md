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
make rates                                # fetch rate, misselect rate, redirect latency per kernel
make synth                                # full-size synthesis at the slow corner
```

Spike is served by no package registry these machines reach, so `make spike` runs QEMU's riscv64
system emulator (Debian's qemu-system-misc) and turns its instruction log into the golden path, as
[doc/golden_path.rst](doc/golden_path.rst) describes. The kernels are built with Debian's
gcc-riscv64-unknown-elf. `.ci/run` installs both.

## Features

- A pair of fetch blocks of up to 32 bytes each predicted per cycle through a three-stage predictor
  (P0, P1, P2), each block on its own copy of every table, with a zero-bubble 64-entry L0 keyed by
  block and path and a one-bubble P2 override. The second block comes from eight select tables of
  512 entries (fall-through, four near lines, a second-block long target or the return stack) and
  is checked one stage later: a misselect rewrites the entry and refetches, with both blocks of the
  corrected pair sent to P0 in one cycle.
- Target array of 4,096 entries in four ways with per-slot types, near-block targets formed by
  line-index adds in P1, and long targets. A set never holds one tag twice.
- Direction from a base table of 4,096 entries with a two-bit counter per halfword slot and four
  tagged tables of 1,024 entries on global histories of 10, 25, 64 and 160 bits, each entry with a
  tag, a three-bit counter and valid bit per slot, and a usefulness counter. Provider and
  alternate are chosen per slot in P1, and retired blocks allocate and age entries.
- Global history shifted once per block, two blocks a cycle, path history, folded index and tag
  histories for the tagged tables on a two-block lag, and a recovery entry for every in-flight
  block in register files, with the history after the last conditional's other direction
  precomputed and a replacement selector written back when that branch changes its mind.
- 32-entry return stack with per-block checkpoints and exact recovery, including the redirected
  instruction's own push or pop. 512-entry indirect table indexed by block start and path history.
- 32-entry FTQ of pairs with prefetch up to four lines ahead, restart held when no entry is free,
  two blocks retired a cycle, and the youngest retired block kept for interrupts with no
  instruction in flight. What retire and redirects read sits in register files.
- Retire update queue taking two blocks a cycle, one queue per table so that one update window
  carries writes of different blocks, read-modify-write only for blocks that change a table, and
  second-block target and select replacement writes. The first lookup after a redirect always
  wins the RAMs.
- 64 KiB four-way VIPT instruction cache in eight half-line banks (32 macros of 64 x 256), eight
  fill buffers on AXI4 with one ID each, hit under miss, synonyms, fence.i drop rules and AXI
  error faults. Parity over every 32 data bits and every tag, kept in the tag rows and checked
  for every valid way read: bad ways and multiple hits are invalidated and the line is refilled.
- 32-entry ITLB with 4 KiB, 2 MiB and 1 GiB pages, ASID, two L2 TLB misses with one request per
  page, sfence.vma, PMP (16 entries) and PMA checks, and canonical-address faults on a 40-bit
  internal PC.
- Aligner with stitching across blocks, lines and pages, misfetch redirects (unpredicted jump,
  false exit, unknown conditionals, changed stack action) and a 24-instruction buffer.
- Eight-wide RV64GC decode with compressed expansion, illegal-instruction marking and the
  direct-target check.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Fetch rate, loops | >= 6.5 | 2.88 | `make rates` |
| Fetch rate, straight | >= 6.5 | 6.88 | `make rates` |
| Fetch rate, average over the eight kernels | >= 4.0 | 2.33 | `make rates` |
| Fetch rate, interp / recurse / ptrchase / sort / selfmod / vm_sv39 | | 2.60 / 3.02 / 0.89 / 0.76 / 0.32 / 1.30 | `make rates` |
| Misselects, share of second blocks after warm-up, over the set | < 4% | 9.90% (loops 8.91, straight 0.48, interp 0.16, recurse 3.73, ptrchase 7.26, sort 29.23, selfmod 2.77, vm_sv39 18.51) | `make rates` |
| Back-end redirect to first correct micro-op, cache and ITLB hit | <= 7 cycles | 6 (7 on vm_sv39) | `make rates` |
| Predictor lookups that differ from the reference model | 0 | 0 in every predictor-cluster and top-level run | `make test` |
| Kernels and directed programs matching the golden path to the end | all | 8 of 8 kernels, every top-level run but the two listed below | `make test` |
| Cells, registers, area | | 567,804 cells, 63,972 registers, 286,953 um^2 | `make synth` |
| Clock at the slow corner, synthesis estimate | 2,500 ps | missed by 40 ps, from the redirect input to the cache's probe queue (see the known issues) | `make synth` |
| RAM and register-file macros | | 48 of 256 x 256, 36 of 64 x 256, 8 of 256 x 128, 4 of 256 x 64, 32 of 512 x 8, 78 register files of 32 x 46 | `make synth` |
| Place and route, unit by unit at full size | no open net, no router DRC, no negative slack at WC and BC | every unit met it, each routed netlist proved equal to its RTL | `make pnr` |
| Gate-level run of the synthesized netlist from X | passes one test, control outputs known out of reset | straight kernel and a mid-traffic reset run on interp: every instruction matched, no unknown control output, outputs equal to the RTL's every cycle (design before the cache parity moved into the tag rows) | `make gls` |
| Equivalence of the synthesized netlists | proved | 10 of 10 units proved (same design as the gate-level run); the whole lk_ifu netlist undecided | `make equiv` |
| Line points covered | >= 90% | 98.1% (818 of 834) | `make coverage` |
| Branch points covered | >= 90% | 98.3% (938 of 954) | `make coverage` |
| Mutants killed | 30, at most two waived | 28 killed, 1 waived, 1 proved equivalent | `make mutants` |
| Formal proofs | all | fill-buffer ownership and ITLB miss tracking proved unbounded; FTQ ordering of pairs bounded to 14 steps and fill progress to 30 cycles after reset | `make formal` |

The fetch rates come from runs with RESOLVE=14 and a back end that never stalls. `make rates`
also prints, per kernel, where the cycles without a micro-op and the cycles without a predicted
block go. On every kernel but straight, most go to conditional and indirect mispredictions
resolved 14 cycles after rename, to P2 overrides and misselects, and to the aligner, which mostly
takes the two blocks of a pair in two cycles (see the known issues).

Place and route runs each unit through the stock flow from one configuration and one constraint
template (`syn/pnr/`), because the whole IFU is far past the flow's size. Slack is in ps, at
2,500 ps, and every unit has no open net and no router DRC violation (`make pnr`):

| Unit | Routed cells | Macros | Setup WC | Hold WC | Setup BC | Hold BC | Routed netlist | Minutes |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| lk_bp_dir | 21,912 | 24 | 205 | 95 | 868 | 43 | proved | 4 |
| lk_bp_sel | 40,906 | 32 | 12 | 100 | 499 | 49 | proved | 10 |
| lk_dec | 20,304 | 0 | 71 | 62 | 373 | 35 | proved | 3 |
| lk_ras_ind | 36,105 | 4 | 378 | 63 | 966 | 41 | proved | 8 |
| lk_itlb | 40,251 | 0 | 13 | 82 | 453 | 42 | proved | 7 |
| lk_btb | 74,737 | 32 | 121 | 70 | 572 | 38 | proved | 5 |
| lk_icache | 108,263 | 36 | 94 | 75 | 638 | 39 | proved | 49 |
| lk_align | 133,447 | 0 | 46 | 68 | 314 | 33 | proved | 19 |
| lk_hist | 142,992 | 16 | 100 | 50 | 566 | 33 | proved | 10 |
| lk_ftq | 106,537 | 62 | 94 | 48 | 555 | 36 | proved | 11 |

Each row comes from that unit's own run, not from one pass of `make pnr` over all ten. The port
budgets are fixed shares of the period, not derived from top-level timing. Every row is for the unit
as it stands. lk_bp_sel needs its input pins two tracks apart (`syn/pnr/lk_bp_sel.mk`): at the
default spacing its run ended with 116 cut-spacing violations at the die edge. lk_itlb meets setup
at the slow corner only with low-threshold cells on about 28% of its cells.

## Known issues

- Fetch rate misses its targets on loops (2.88 against 6.5) and on average (2.33 against 4.0),
  and misselects are 9.90% of second blocks over the set against 4% (loops 8.91%, recurse 3.73%,
  ptrchase 7.26%, sort 29.23%, vm_sv39 18.51%). `make rates` prints where the cycles go. On loops,
  of 15,717 cycles after warm-up, 6,964 predict no block: 2,310 go to overrides, 1,284 to a full
  FTQ, 1,205 to update windows and 736 to misselects. Many of the rest are lost after the
  predictor: lk_align writes both blocks of a pair in one cycle only when their longest parses
  over all 16 slots fit the 16 write lanes, which a whole block of 32-bit code never does, so a
  pair mostly enters the buffer over two cycles. Bounding each block by its predicted exit slot
  was tried: both blocks then went in one cycle 2,379 times on loops, but the rate only rose to
  2.94 and the ready path of the aligner missed 2,500 ps by 45 ps in unit synthesis, so the change
  was not kept. Misselects on sort and vm_sv39 follow data-dependent branches whose select entry
  is indexed by ten history bits only.
- `make synth` misses 2,500 ps by 40 ps on its estimate of the layout (within the 3% by which the
  flow says layouts part from it, but a miss). The path runs from `i_redirect_valid` through the
  fetch stage's tag-bank grants, which decide whether a prefetch probe may read a tag bank in the
  same cycle, into the line register of the cache's probe queue (lk_icache_miss). A run before the
  parity bits moved into the tag rows missed by 5 ps on the same input into a tag-bank address. The
  path is not fixed yet: the probe queue should shift on a registered grant instead.
- The whole lk_ifu netlist is not proved equal to its RTL: with both RAM copies read, the checker
  compared every macro pin but left 99,315 points undecided after its 1,800 s budget, with no
  difference found. In the gate-level run the testbench's predictor checks and cache-array
  accesses reach the RTL that runs beside the netlist, not the gates. lk_itlb meets setup in
  layout only with low-threshold cells.
- A misselect in the same cycle as a back-end or align redirect cannot be counted: P2 drops its
  pair in a redirect cycle, so ``u_hist.o_p2`` shows no pair then and no misselect is evaluated.
  ``top_pair_misselect_be`` and ``top_pair_misselect_align`` fail for that reason and are listed in
  ``dv/tests/known_failures.txt``.
- After a replacement-selector write the next pair through that block still misselects in many
  cases (loops: 52 of 74 such pairs). The write and its key match the reference model, so the rule
  itself, with its ten history bits of select index, is the likely cause; it is not analysed.
- The FTQ properties are proved only to 14 steps after reset, which reaches neither a full queue
  nor a pointer wrap; the earlier single-block properties were proved unbounded. The fill-buffer
  progress proof is bounded to 30 cycles after reset, while the worst case worked out by hand
  (eight fills staged before a burst of last beats) needs about 53 to 75 steps; longer runs and
  induction did not finish in 1,200 s. The ITLB property proof takes the unit's own page match as
  given; simulation checks that match against the checker's.
- The history buffer stalls the predictor when more than 256 speculative history bits lie beyond
  the oldest block a redirect can name.
- The interrupt handler of the testbench must be straight-line code ending in mret, and
  sfence.vma operands other than x0 are sent as a full flush, because the golden trace carries no
  register values.
- Bank conflicts are not counted by the rate monitor: no observation point shows the cache bank
  arbitration. The cache unit test ``icache_pair_rate`` measures them (one pair a cycle without a
  conflict, two cycles with one).
- The coverage build of the cache unit testbench is compiled without C++ optimization, because
  Verilator inlines the array-access functions of the parity tests at every call and the one
  resulting function takes the compiler over ten minutes at -O1.
- Coverage counts Verilator's line and branch points (one line point per block of statements),
  over the unit and top-level tests. The points never hit are listed in doc/testplan.rst.
- lk_bp_sel_fp.sv and lk_ftq.sv are past about 600 lines (750 and 789 with their assertions) and
  are not split yet.
