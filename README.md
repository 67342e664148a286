# langkawi-ifu

langkawi-ifu is the decoupled instruction fetch unit of an eight-wide out-of-order RV64GC core. A
branch predictor runs ahead of a 64 KiB, four-way, eight-bank instruction cache and a 32-entry ITLB,
and writes its predicted 32-byte fetch blocks into a 32-entry fetch target queue. The aligner cuts
the fetched bytes into instructions and the decoder delivers up to eight micro-ops per cycle to
rename. It is hand-written SystemVerilog for ASAP7 at 400 MHz. This is release 1.0.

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

All figures are of the released RTL. The rate figures come from the long build of each kernel,
with RESOLVE=14 and a back end that never stalls, counted after a warm-up pass (the rule and each
kernel's class are in [doc/testplan.rst](doc/testplan.rst)).

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Fetch rate, loops (dense counted loops) | >= 6.5 | 7.18 | `make rates` |
| Fetch rate, straight | >= 6.5 | 7.88 | `make rates` |
| Fetch rate, average over the nine kernels | >= 4.0 | 4.35 | `make rates` |
| Fetch rate, loops_bits / interp / recurse / ptrchase / sort / selfmod / vm_sv39 | | 4.29 / 7.65 / 4.79 / 1.73 / 0.98 / 0.32 / 4.36 | `make rates` |
| Misselects, share of second blocks after warm-up | < 4% on every kernel | loops 3.84, loops_bits 6.10, straight 0.37, interp 0.13, recurse 2.40, ptrchase 13.17, sort 10.45, selfmod 0.00, vm_sv39 23.05 (four kernels miss) | `make rates` |
| Back-end redirect to first correct micro-op, cache and ITLB hit | <= 7 cycles | 6 (7 on vm_sv39) | `make rates` |
| interp's dispatch jump mispredicted after warm-up | < 5% | 0.18% (10 of 5,412) | `make rates` |
| Predictor lookups and updates that differ from the reference model | 0 | 0 in every run that passes | `make test` |
| Runs matching the golden path to the end | all | TEST_ROW | `make test` |
| Cells, registers, area | | 656,008 cells, 71,331 registers, 296,672 um^2 | `make synth` |
| Clock at the slow corner, synthesis estimate | 2,500 ps with 75 ps kept for layout | met with 8 ps beyond the 75 ps (83 ps at 2,500 ps) | `make synth` |
| Place and route, unit by unit at full size | no open net, no router DRC, no negative slack at WC and BC, routed netlist proved | PNR_ROW | `make pnr` |
| Gate-level run of the kept-hierarchy netlist from X | one test passes, control outputs known out of reset | top_straight and top_reset_mid pass on the netlist alone, 0 of 20 control output bits unknown at the end of each reset or after it | `make gls` |
| Equivalence of the kept-hierarchy netlist | proved in one run | EQUIV_ROW | `make equiv` |
| Line and branch points covered | >= 90% each | COV_ROW | `make coverage` |
| Mutants | 30, at most two waived | MUT_ROW | `make mutants` |
| Deliberate test bugs caught | all | 4 of 4, each by its own test ([doc/mutants.rst](doc/mutants.rst)) | `make test-bugs` |
| Formal proofs | all proved | FORMAL_ROW | `make formal` |

## Known issues

Missed targets:

- Misselects are above 4% on loops_bits (6.10%), ptrchase (13.17%), sort (10.45%) and vm_sv39
  (23.05%), because the select row lags one block and cannot see a loop exit or a first block
  that turns weak. Two rules were measured ([doc/results.rst](doc/results.rst)).
- A restart takes three cycles to its first FTQ write, where one was asked for, because a lookup
  in the redirect cycle missed 2,500 ps by 98 and then 54 ps in two full syntheses.
PNR_KNOWN
Failing tests, listed in `dv/tests/known_failures.txt`. Each compares every instruction with the
golden path and fails on a required count of a meeting that the design no longer reaches. Five of
them passed on earlier designs, so the rule that a test that has passed keeps passing is not met
for them.

- `top_pair_misselect_be` and `top_pair_misselect_align` require a misselect in the cycle of a
  back-end or align redirect, which the specification rules out (the redirect drops the pair).
- `top_pair_dropped_misselect_be` and `top_pair_dropped_misselect_align` reach no redirect that
  meets a pair due in P2 that would misselect (seeds 69 and 70 to 73). Whether the restart and
  L0 rules or a gap in the monitor's follow logic causes this is not settled.
- `top_pair_sel_repl` requires a pair with a second block right after an update-queue select
  write, but such a write leaves the entry without a second block until a fill confirms it.
- `top_counted_loops` sees 2 of 128 loop exits mispredicted after warm-up, because the first
  measured pass follows the mispredicted exit of the warm-up loop, a history seen only once.
- `top_parity_fence_cycle` requires 5 parity flips read in the fence.i cycle itself and gets 2 of
  600 at seed 46, because whether a flip meets that cycle depends on timing. `top_parity_fence`
  arms its flips from the fence.i and passes.

Weaknesses:

- The kept-module netlist behind the port budgets misses the clock by about 1,200 ps in its own
  estimate, 57 of 180 data ports keep fixed shares, and a port takes the time of its worst bit,
  so the budget of a late field also binds the early fields of one port.
- An indirect fallback writes the target array's long target only when the lookup saw zero there
  or the block writes the array anyway, and that test uses the lookup's view, so a later pass can
  overwrite a conditional's new long target (review row 31).
- An all-zero select entry matches a fall-through code with update zero, so the first fill of
  such a block can give a second block one pass early (review row 22). No run counts it.
- No run counts a redirect meeting a bundle whose wrong direct target is first shown at decode
  (review row 19), a misaligned superpage leaf or which ITLB entry a new leaf replaces (rows 23
  and 24), and no checker requires an update in every cycle the write-buffer room rule allows
  (row 25). The update hold threshold and the rule that the first lookup after a redirect is
  never held are not checked by the monitor.
- selfmod spends 62.6 cycles on each fence.i round of 20 instructions, because prefetch runs down
  the fall-through path of the block behind the fence.i (7.63 unneeded refills a round).
- Why vm_sv39's fetch rate and misselects changed with the restart pair was not traced.
- In the first cycle of a reset, a lookup already in the predictor may still read and write its
  tables. Control registers are reset at the end of that cycle and the walk rewrites every row.
- The history buffer stalls the predictor when more than 256 speculative history bits lie beyond
  the oldest block a redirect can name.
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
  several minutes; under heavy load one run once passed the old 300 s limit and one QEMU log line
  once arrived cut in two. Both passed again alone.
- No formal cover reaches a full FTQ or a pointer wrap, the ITLB proof takes the unit's page match
  as given, and the FTQ and cache unit testbenches do not bind the formal checkers.
- The gate-level run leaves out the parity injector and the rate and profile monitors, which reach
  the design by RTL names, and `make -n` on the sign-off targets runs their inner make calls.
- The coverage build of the cache unit testbench is compiled without C++ optimization, because
  the inlined array-access functions take the compiler over ten minutes at -O1.
- In the deliberate test bugs of the fectl bits, the testbench still prints its PASS line, because
  the golden path matches. The run fails through the monitor's error and the exit code.
