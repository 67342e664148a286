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

- One fetch block of up to 32 bytes predicted per cycle through a three-stage predictor (P0, P1,
  P2) with a zero-bubble 64-entry L0 and a one-bubble P2 override. Every structure of the pair
  scheme is in place (FTQ pair entries, two read copies of every table, position-1 paths), but
  the select tables and the second block of a pair are not built yet.
- Target array of 4,096 entries in four ways with per-slot types, near-block targets formed by
  line-index adds in P1, and long targets. A set never holds one tag twice.
- Direction from a base table of 4,096 entries with a two-bit counter per halfword slot and four
  tagged tables of 1,024 entries on global histories of 10, 25, 64 and 160 bits, each entry with a
  tag, a three-bit counter and valid bit per slot, and a usefulness counter. Provider and
  alternate are chosen per slot in P1, and retired blocks allocate and age entries.
- Global history shifted once per block, path history, folded index and tag histories for the
  tagged tables, and a recovery entry for every in-flight block.
- 32-entry return stack with per-block checkpoints and exact recovery, including the redirected
  instruction's own push or pop. 512-entry indirect table indexed by block start and path history.
- 32-entry FTQ of pairs with prefetch up to four lines ahead, restart held when no entry is free,
  and the youngest retired block kept for interrupts with no instruction in flight.
- Retire update queue with read-modify-write only for blocks that change a table. The first lookup
  after a redirect always wins the RAMs.
- 64 KiB four-way VIPT instruction cache in eight half-line banks (32 macros of 64 x 256), eight
  fill buffers on AXI4 with one ID each, hit under miss, synonyms, fence.i drop rules and AXI
  error faults. Parity over every 32 data bits and every tag, checked for every valid way read:
  bad ways and multiple hits are invalidated and the line is refilled.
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
| Fetch rate, loops | >= 6.5 | 3.09 | `make rates` |
| Fetch rate, straight | >= 6.5 | 6.63 | `make rates` |
| Fetch rate, average over the eight kernels | >= 4.0 | 2.29 | `make rates` |
| Fetch rate, interp / recurse / ptrchase / sort / selfmod / vm_sv39 | | 2.35 / 2.79 / 0.89 / 0.78 / 0.32 / 1.48 | `make rates` |
| Back-end redirect to first correct micro-op, cache and ITLB hit | <= 7 cycles | 6 (7 on vm_sv39) | `make rates` |
| Misselects after warm-up | < 4% | not measured: one block per prediction | `make rates` |
| Predictor lookups that differ from the reference model | 0 | 0 in every top-level run | `make test` |
| Kernels and directed programs matching the golden path to the end | all | 8 of 8 kernels, 45 top-level runs | `make test` |
| Cells, registers, area | | 546,469 cells, 83,049 registers, 194,369 um^2 | `make synth` |
| Clock at the slow corner, synthesis estimate | 2,500 ps | met with 6 ps to spare (estimate of the layout, reset untimed before placement) | `make synth` |
| RAM macros | | 36 of 64 x 256, 16 of 256 x 256, 4 of 256 x 128, 2 of 256 x 64, 7 of 32 x 46, 80 of 512 x 8 | `make synth` |
| Place and route, unit by unit at full size | no open net, no router DRC, no negative slack at WC and BC | 10 of 10 units met it, each routed netlist proved equal to its RTL; five of them in an earlier form (see below) | `make pnr` |
| Gate-level run of the synthesized netlist from X | passes one test, control outputs known out of reset | straight kernel, seed 2: 47,354 instructions matched in 8,359 cycles, no unknown control output, outputs equal to the RTL's every cycle | `make gls` |
| Equivalence of the synthesized netlists | proved | 10 of 10 units proved (one after a one-cycle reset) on the design before the tagged tables and the parity check; the whole lk_ifu netlist undecided | `make equiv` |
| Line points covered | >= 90% | 99.8% (639 of 640) | `make coverage` |
| Branch points covered | >= 90% | 98.2% (752 of 766) | `make coverage` |
| Mutants killed | 30, at most two waived | 29 killed, 1 waived | `make mutants` |
| Formal proofs | all | fill-buffer ownership, ITLB miss tracking and FTQ ordering proved unbounded; fill progress bounded to 30 cycles after reset | `make formal` |

The fetch rates come from runs with RESOLVE=14 and a back end that never stalls. On every kernel
but straight, most cycles go to conditional and indirect mispredictions resolved 14 cycles after
rename, and one block per cycle caps the rest. The synthesis figures are for the design as it
stands, which reads only one copy of each two-copy table, so synthesis removes the unused copy
(16 instead of 32 target-array macros, for example).

Place and route runs each unit through the stock flow from one configuration and one constraint
template (`syn/pnr/`), because the whole IFU is far past the flow's size. Slack is in ps, at
2,500 ps, and every unit has no open net and no router DRC violation (`make pnr`):

| Unit | Routed cells | Macros | Setup WC | Hold WC | Setup BC | Hold BC | Routed netlist | Minutes |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| lk_bp_dir | 2,439 | 8 | 1060 | 57 | 1260 | 37 | proved | 2 |
| lk_bp_sel | 5,434 | 0 | 72 | 90 | 547 | 66 | proved | 3 |
| lk_dec | 20,304 | 0 | 71 | 62 | 373 | 35 | proved | 3 |
| lk_ras_ind | 35,898 | 4 | 431 | 54 | 1003 | 32 | proved | 3 |
| lk_itlb | 40,251 | 0 | 13 | 82 | 453 | 42 | proved | 7 |
| lk_btb | 74,616 | 32 | 53 | 83 | 562 | 35 | proved | 9 |
| lk_icache | 87,633 | 36 | 89 | 77 | 554 | 21 | proved | 33 |
| lk_align | 133,447 | 0 | 46 | 68 | 314 | 33 | proved | 19 |
| lk_hist | 156,075 | 7 | 38 | 58 | 544 | 34 | proved | 16 |
| lk_ftq | 211,087 | 0 | 134 | 46 | 540 | 38 | proved | 21 |

Each row comes from that unit's own run, not from one pass of `make pnr` over all ten, and the
lk_icache row was made with an earlier revision of the constraint template whose hold figures
were not rerun. The port budgets are fixed shares of the period, not derived from top-level
timing. The lk_btb, lk_hist and lk_itlb rows are for the units as they stand. The other rows
and the unit equivalence runs were made on the design as it stood before the
tagged direction tables, the cache parity check and the ITLB request rule were added. Of those,
lk_align and lk_dec are unchanged since, while lk_bp_dir, lk_bp_sel, lk_ftq (whose entries grew
by 108 bits a block), lk_ras_ind and lk_icache have not been laid out in their present form.
lk_itlb meets setup at the slow corner only with low-threshold cells on about 28% of its cells.
lk_bp_dir as it stands failed: see the known issues. The whole lk_ifu netlist is not proved equal to
its RTL because synthesis removes 22 unread RAM copies that the reference keeps.

## Known issues

- Fetch rate misses its targets on loops (3.09 against 6.5) and on average (2.29 against 4.0).
  Dual-block selection and the select tables are not built yet, so one block is predicted per
  cycle and misselects cannot be measured.
- interp runs slower than before the target array kept one way per tag (2.35 against 2.91
  instructions per cycle, 551 against 387 back-end redirects). Indirect mispredictions write only
  the indirect table, so the target array's fallback target of an indirect jump stays at the last
  one written during warm-up. No rule of the specification is broken.
- Timing is met only by the synthesis estimate, with 6 ps to spare. Place and route, the routed
  equivalence and the unit equivalence of five units were made on the design before the tagged
  tables, the parity check and the ITLB request rule, so those units are not laid out or proved
  in their present form. In the gate-level run the testbench's predictor checks and cache-array
  accesses reach the RTL that runs beside the netlist, not the gates. lk_itlb meets setup in
  layout only with low-threshold cells. The whole lk_ifu netlist is not proved equal to its RTL.
- Each tagged table copy is tiled onto twenty 512 x 8 macros by the RAM wrapper's cost rule (80
  after synthesis removes the unread copies). Laid out alone, lk_bp_dir as it stands (168 macros
  with both copies) stops in global routing with congestion (GRT-0116) after 15 minutes of
  `make pnr`, so the unit needs a wider macro shape for its tagged tables or a larger core. Its
  row in the layout table is from the design before the tagged tables.
- The cache parity bits are kept in about 17,000 flops, which costs about 90,000 cells. They could
  go into the unused 80 bits of each tag row, which would change the array layout.
- The history buffer stalls the predictor when more than 304 speculative history bits lie beyond
  the oldest block a redirect can name.
- The interrupt handler of the testbench must be straight-line code ending in mret, and
  sfence.vma operands other than x0 are sent as a full flush, because the golden trace carries no
  register values.
- Both blocks of a pair in one bank, with a parity error in one of them, and a call and a return
  in the same cycle cannot occur at the top level while one block is predicted per cycle. The
  cache unit testbench covers the pair cases (``icache_bank_conflict``,
  ``icache_parity_pair_bank``).
- Parity flips are injected at the top level only before Sv39 is turned on, and a multiple hit
  and a parity error meeting a redirect or a fence.i are not tested at the top level.
- Several directed programs (for example ``top_straddle_itlb`` and ``top_redirect_meet``) were
  seen to reach their meeting in a probe run, but the testbench does not count it, so they would
  still pass if the meeting stopped happening.
- ``pred_cluster_s2`` fails in the coverage build (Verilator): with that simulator's random
  stream its tagged-table gadget made no merge in T4, which the run requires. It passes under the
  project simulator, and it is listed in ``dv/tests/known_failures.txt``.
- The ITLB property proof takes the unit's own page match as given; simulation checks that match
  against the checker's. The fill-buffer progress proof is bounded to 30 cycles after reset, which
  does not reach the worst case of eight fills staged before a burst of last beats.
- The coverage build of the cache unit testbench is compiled without C++ optimization, because
  Verilator inlines the array-access functions of the parity tests at every call and the one
  resulting function takes the compiler over ten minutes at -O1.
- Coverage counts Verilator's line and branch points (one line point per block of statements),
  over the unit and top-level tests. The points never hit are listed in doc/testplan.rst.
