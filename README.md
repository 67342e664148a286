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
| Fetch rate, loops (dense counted loops) | >= 6.5 | 7.09 | `make rates` |
| Fetch rate, straight | >= 6.5 | 7.89 | `make rates` |
| Fetch rate, average over the nine kernels | >= 4.0 | 3.60 | `make rates` |
| Fetch rate, loops_bits / interp / recurse / ptrchase / sort / selfmod / vm_sv39 | | 3.95 / 2.62 / 4.44 / 1.33 / 0.87 / 0.32 / 3.87 | `make rates` |
| Misselects, share of second blocks after warm-up, over the set | < 4% | 9.43% (loops 10.62, loops_bits 10.82, straight 1.34, interp 0.05, recurse 6.57, ptrchase 16.40, sort 25.28, selfmod 2.82, vm_sv39 36.54) | `make rates` |
| Back-end redirect to first correct micro-op, cache and ITLB hit | <= 7 cycles | 6 (7 on vm_sv39) | `make rates` |
| Predictor cycles lost to table updates after warm-up (table_update) | | loops 272 of 13,131, recurse 648 of 8,023, vm_sv39 391 of 26,392, ptrchase 8, sort 22, straight, interp and selfmod 0 | `make rates` |
| Predictor lookups that differ from the reference model | 0 | 0 in every predictor-cluster and top-level run | `make test` |
| Kernels and directed programs matching the golden path to the end | all | 9 of 9 kernels in their short builds (`make test`) and long builds (`make rates`), every top-level run but the two listed below | `make test` |
| Cells, registers, area | | 575,545 cells, 64,208 registers, 287,562 um^2 | `make synth` |
| Clock at the slow corner, synthesis estimate | 2,500 ps | met with 3 ps to spare (latest path from the instruction buffer to the decoder's redirect register) | `make synth` |
| RAM and register-file macros | | 48 of 256 x 256, 36 of 64 x 256, 8 of 256 x 128, 4 of 256 x 64, 32 of 512 x 8, 78 register files of 32 x 46 | `make synth` |
| Place and route, unit by unit at full size | no open net, no router DRC, no negative slack at WC and BC | every unit met it, each routed netlist proved equal to its RTL (table below) | `make pnr` |
| Gate-level run of the synthesized netlist from X | passes one test, control outputs known out of reset | `top_straight` and `top_reset_mid` (interp with a mid-traffic reset) on the present netlist: every instruction matched, 0 unknown control outputs, 0 cycles differing from the RTL (7,363 and 21,757 cycles) | `make gls` |
| Equivalence of the synthesized netlists | proved | the lk_ifu netlist with its units kept proved by composition (ten unit modules, then the top with the ten units as boxes), on the design before the aligner and cache timing changes and the lk_ftq split; on the present design, the four changed units through their layout runs (see the known issues) | `make equiv` |
| Line points covered | >= 90% | 99.9% (836 of 837) | `make coverage` |
| Branch points covered | >= 90% | 98.7% (965 of 978) | `make coverage` |
| Mutants killed | 30, at most two waived | 28 killed, 1 waived, 1 proved equivalent | `make mutants` |
| Formal proofs | all | fill-buffer ownership and progress, ITLB miss tracking and FTQ ordering of pairs, all proved unbounded by k-induction | `make formal` |

The rate figures come from the long build of each kernel, with RESOLVE=14 and a back end that
never stalls. Each kernel repeats its work in passes, and the figures count from a marker called
after the first pass, over at least 100,000 instructions (the rule is in
[doc/testplan.rst](doc/testplan.rst)). They are therefore not comparable with figures taken
before this rule, which counted after 2,000 instructions. `make rates` also prints, per kernel,
where the cycles without a micro-op and the cycles without a predicted block go, and the bank
conflicts. On every kernel but straight, most cycles without a micro-op wait for a back-end
redirect (mispredictions resolved 14 cycles after rename) or for the predictor, whose idle
cycles go mostly to P2 overrides, misselects and a full FTQ (see the known issues).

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
| lk_icache | 107,035 | 36 | 132 | 71 | 657 | 36 | proved | 41 |
| lk_align | 144,200 | 0 | 36 | 65 | 299 | 33 | proved | 48 |
| lk_hist | 142,992 | 16 | 100 | 50 | 566 | 33 | proved | 10 |
| lk_ftq | 106,072 | 62 | 102 | 41 | 557 | 36 | proved | 58 |

Each row comes from that unit's own run, not from one pass of `make pnr` over all ten. The port
budgets are fixed shares of the period, not derived from top-level timing. Every row is for the unit
as it stands. lk_bp_sel was split into more modules after its run, and the new RTL was proved
equal to that run's routed netlist (`tools-eqcheck-routed`). The lk_icache, lk_align and lk_ftq
rows ran on a shared, heavily loaded machine, so their minutes are long. The RAM wrappers' shape
choice moved into a package after the other six units' runs; it runs only at elaboration, and
lk_bp_dir's unit netlist came out byte-identical. lk_bp_sel needs its input pins two tracks apart (`syn/pnr/lk_bp_sel.mk`): at the
default spacing its run ended with 116 cut-spacing violations at the die edge. lk_itlb meets setup
at the slow corner only with low-threshold cells on about 28% of its cells.

## Known issues

- Fetch rate misses its target on average (3.60 against 4.0 over the nine kernels), and misselects
  are 9.43% of second blocks over the set against 4% (loops 10.62%, loops_bits 10.82%, recurse
  6.57%, ptrchase 16.40%, sort 25.28%, vm_sv39 36.54%). `make rates` prints where the cycles go.
  On loops, of 15,173 cycles after the marker, 1,040 take no micro-op (690 wait for the predictor,
  288 for back-end redirects) and 6,981 predict no block (2,780 overrides, 2,148 a full FTQ, 901
  misselects, 584 update windows). On ptrchase, 14,684 of 84,923 cycles follow a wrong-path
  micro-op with a fetch fault, after which decode waits for the back end. The faulting micro-ops
  seen in a short run all had PC 0, and where that target comes from was not traced. On selfmod
  the fence.i of every round gives 229,102 cycles waiting for back-end redirects and 42,385 for
  refills, out of 369,807. The aligner now bounds each block by its predicted exit, so both blocks
  of a pair enter the buffer in one cycle when they fit the 16 write lanes. Blocks of about nine
  instructions still often go one at a time, and after a redirect the restart block waits about
  three cycles for its FTQ entry. The misselect share rose with that change (recurse from 3.73% to
  4.29%) because fewer pairs carry a second block, not because misselects grew (228 to 235 on
  recurse).
- Misselects follow mostly from the select key. On the earlier loops program (now loops_bits,
  before the aligner change and the warm-up rule), 228 of 728 misselects come from an entry last
  written by another block start and 197 from the same block after another first block: the key
  holds nine history bits from two blocks back. After a replacement-selector write, the next pair
  through the block still misselects in 55 of 75 cases on loops. Of these, 22 share the key with
  another first block, 15 are a block whose branch goes both ways under one snapshot, and 11 meet
  a select write that landed the cycle after its block retired while the direction write it
  anticipates waited about 90 cycles for an update window. Taking only P2's select writes gave
  9.80% against 9.90% with no fetch rate lower, but it needs a rule and model change and leaves
  the update queue's select writes unused, so it was not kept. A key from the path history gave
  8.71% but lowered selfmod's fetch rate (0.32 to 0.30).
- `make synth` meets 2,500 ps with 3 ps to spare on its estimate of the layout, and the flow says
  layouts part from the estimate by up to 3%. The latest path runs from the instruction buffer to
  the decoder's redirect register.
- The whole lk_ifu netlist is proved equal to its RTL by composition (each of the ten units in a
  netlist synthesized with the units kept, then the top with the units as boxes) on the design
  before the aligner and cache timing changes and the lk_ftq split. The last step from eleven
  proofs to the whole netlist is reasoning, not one checker run, and it covers the netlist with
  the units kept, not the flat one of the gate-level runs. On the present design the four changed
  units (lk_icache, lk_align, lk_ftq and lk_bp_sel) are proved through the equivalence runs of
  their layouts instead. In the gate-level runs the testbench's predictor checks and cache-array
  accesses reach the RTL that runs beside the netlist, and only 4 of 19 control output bits are
  unknown before the first clock edge, so the start-from-X check is weak. lk_itlb meets setup in
  layout only with low-threshold cells.
- ``top_pair_sel_repl`` fails and is listed in ``dv/tests/known_failures.txt``. It requires a
  pair with a second block right after an update-queue select write, but such a write now leaves
  the entry without a second block until a fill confirms the code.
- Unit synthesis of lk_bp_sel (`make tools-synth TOP=lk_bp_sel FILELIST=rtl/lk_ifu.f
  SDC_FILE=syn/pnr/unit_synth.sdc`) misses 2,500 ps by 477 ps on its layout estimate, on the
  port-to-port paths from `i_btb` to `o_correct` and `o_l0_write`, whose budgets the unit
  constraints set. The same run on the design before the select changes misses by 472 ps on the
  same paths. The select key's P0 path to the select RAM keeps 37 ps (to the table's read-kill
  register) and 93 ps (to the RAM address), against 100 ps before.
- A misselect in the same cycle as a back-end or align redirect cannot occur: the specification
  lets the redirect win and drops the pair in P2. ``top_pair_misselect_be`` and
  ``top_pair_misselect_align`` require such a misselect and fail, and are listed in
  ``dv/tests/known_failures.txt``. That the pair is dropped is checked in every run, and
  ``top_pair_dropped_misselect_be`` and ``top_pair_dropped_misselect_align`` count dropped pairs
  that would have misselected.
- No formal cover reaches a full FTQ or a pointer wrap, although the unbounded proofs include
  those states. The ITLB property proof takes the unit's own page match as given, and simulation
  checks that match against the checker's. The FTQ and cache unit testbenches do not bind the
  formal checkers, so only the top-level runs check them in simulation.
- The history buffer stalls the predictor when more than 256 speculative history bits lie beyond
  the oldest block a redirect can name.
- The interrupt handler of the testbench must be straight-line code ending in mret, because the
  golden trace carries no register values. For the same reason sfence.vma operands are sent as a
  full flush except in ``top_sfence_ops`` and ``top_sfence_spare``, whose programs name them.
  ``top_sfence_spare`` checks that an ITLB entry a selective sfence.vma does not name keeps
  hitting.
- fectl cannot be written on the golden path, so the back end writes it at marker nops
  (``top_fectl_mid_l0``, ``top_fectl_mid_prefetch``). The predictor and dual-block bits are
  still written only at reset. Prefetch refills are not told apart from demand refills at the
  AXI port, so the prefetch-off check rests on the cache's probe port.
- ``top_counted_loops`` fails: after warm-up, loop exits in ``counted_loops.S`` are still
  mispredicted (17 of 128, all of them in the 3-trip and 8-trip loops of one-block body),
  because the direction predictor does not learn counted loop exits. It is listed in
  ``dv/tests/known_failures.txt``.
- The rate monitor charges a cycle with no micro-op taken to a cache miss, ITLB miss or bank
  conflict when the event pulsed while the next block waited, but the events do not name their
  block, so the event may belong to a later pair. Whether the next block was written early
  enough is judged by the shortest lag from an FTQ write to delivery seen in the same run.
- The override causes of `make rates` come from a run-log line that the testbench does not
  print yet, so `make rates` lists every kernel as a miss for them.
- `make rates` took 11 minutes 40 seconds on the shared machine (load average about 90),
  against a goal of about 10. The long build of selfmod alone runs about 445,000 cycles.
- `make sw-check` (the CI test `sw_golden_check`) makes the golden traces of the nine long
  builds, about 1.5 million instructions, and QEMU's per-instruction log makes that take
  several minutes.
- The coverage build of the cache unit testbench is compiled without C++ optimization, because
  Verilator inlines the array-access functions of the parity tests at every call and the one
  resulting function takes the compiler over ten minutes at -O1.
- Coverage counts Verilator's line and branch points (one line point per block of statements),
  over the unit and top-level tests. The points never hit are listed in doc/testplan.rst.
- lk_bp_sel_fp.sv has 621 lines with its assertions.
