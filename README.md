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
  line-index adds in P1, and long targets. Base direction table of 4,096 entries with a two-bit
  counter per halfword slot.
- Global history shifted once per block, path history, folded histories for four tagged tables
  (the tables themselves are not built yet), and a recovery entry for every in-flight block.
- 32-entry return stack with per-block checkpoints and exact recovery, including the redirected
  instruction's own push or pop. 512-entry indirect table indexed by block start and path history.
- 32-entry FTQ of pairs with prefetch up to four lines ahead, restart held when no entry is free,
  and the youngest retired block kept for interrupts with no instruction in flight.
- Retire update queue with read-modify-write only for blocks that change a table. The first lookup
  after a redirect always wins the RAMs.
- 64 KiB four-way VIPT instruction cache in eight half-line banks (32 macros of 64 x 256), eight
  fill buffers on AXI4 with one ID each, hit under miss, synonyms, fence.i drop rules and AXI
  error faults. Parity is generated and stored, the parity check is not built yet.
- 32-entry ITLB with 4 KiB, 2 MiB and 1 GiB pages, ASID, two L2 TLB misses, sfence.vma, PMP (16
  entries) and PMA checks, and canonical-address faults on a 40-bit internal PC.
- Aligner with stitching across blocks, lines and pages, misfetch redirects (unpredicted jump,
  false exit, unknown conditionals, changed stack action) and a 24-instruction buffer.
- Eight-wide RV64GC decode with compressed expansion, illegal-instruction marking and the
  direct-target check.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Fetch rate, loops | >= 6.5 | 1.30 | `make rates` |
| Fetch rate, straight | >= 6.5 | 6.63 | `make rates` |
| Fetch rate, average over the eight kernels | >= 4.0 | 2.01 | `make rates` |
| Fetch rate, interp / recurse / ptrchase / sort / selfmod / vm_sv39 | | 2.91 / 2.36 / 0.83 / 0.76 / 0.32 / 0.95 | `make rates` |
| Back-end redirect to first correct micro-op, cache and ITLB hit | <= 7 cycles | 6 (7 on vm_sv39) | `make rates` |
| Misselects after warm-up | < 4% | not measured: one block per prediction | `make rates` |
| Predictor lookups that differ from the reference model | 0 | 0 (about 14,000 to 46,000 per kernel run) | `make test` |
| Kernels and directed programs matching the golden path to the end | all | 8 of 8 kernels, 30 top-level runs | `make test` |
| Cells, registers, area | | 431,981 cells, 55,726 registers, 162,847 um^2 | `make synth` |
| Clock at the slow corner, synthesis estimate | 2,500 ps | met with 6 ps to spare (estimate of the layout, reset untimed before placement) | `make synth` |
| RAM macros | | 36 of 64 x 256, 16 of 256 x 256, 4 of 256 x 128, 2 of 256 x 64, 7 of 32 x 46 | `make synth` |
| Line points covered | >= 90% | 99.5% (586 of 589) | `make coverage` |
| Branch points covered | >= 90% | 98.8% (680 of 688) | `make coverage` |
| Mutants killed | 30, at most two waived | 29 killed, 1 waived | `make mutants` |
| Formal proofs | all | fill-buffer ownership, ITLB miss tracking and FTQ ordering proved unbounded; fill progress bounded to 30 cycles after reset | `make formal` |

The fetch rates come from runs with RESOLVE=14 and a back end that never stalls. On every kernel
but straight, most cycles go to conditional mispredictions resolved 14 cycles after rename,
which a base table of two-bit counters cannot avoid. The synthesis figures are for the design as
it stands, which reads only one copy of each two-copy table, so synthesis removes the unused
copy (16 instead of 32 target-array macros, for example).

Place and route (`make pnr`), the equivalence check of a routed netlist and a gate-level run were
not done.

## Known issues

- Fetch rate misses its targets on every kernel but straight (table above). Dual-block selection,
  the select tables and the tagged direction tables are not built yet.
- Misselect rate cannot be measured until dual-block selection exists.
- Timing is met only by the synthesis estimate, with 6 ps to spare. Place and route, the routed
  netlist's equivalence check and the gate-level run of a release were not done, so the slow and
  fast corners of a layout are not known.
- The parity check with invalidate and refetch is not built, so `o_events.parity` never pulses.
- The target array can hold one tag in two ways of a set after an allocation for a block whose
  lookup missed. The lowest way is used. This wastes a way, it is not a correctness fault.
- An ITLB miss can send a second L2 TLB request for the same page a few cycles after the first
  response (12 of 24 requests in vm_sv39 at ITLB_LAT=10), which doubles that miss's latency. No
  rule of the specification is broken, and no test asserts one request per page yet.
- The history buffer stalls the predictor when more than 304 speculative history bits lie beyond
  the oldest block a redirect can name.
- The interrupt handler of the testbench must be straight-line code ending in mret, and
  sfence.vma operands other than x0 are sent as a full flush, because the golden trace carries no
  register values.
- Both blocks of a pair in one bank, with a parity error in one of them, and a call and a return
  in the same cycle cannot occur at the top level while one block is predicted per cycle. The
  cache unit testbench covers the bank conflict of a pair (``icache_bank_conflict``).
- The fill-buffer progress proof is bounded to 30 cycles after reset, which does not reach the
  worst case of eight fills staged before a burst of last beats. Unbounded attempts did not finish.
- Coverage counts Verilator's line and branch points (one line point per block of statements),
  over the unit and top-level tests. The points never hit are listed in doc/testplan.rst.
