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

## Measured results

## Known issues
