Golden path
===========

The testbench compares every instruction that the front end delivers with the committed
instruction stream of an instruction-set simulator. We use QEMU's riscv64 system emulator
(Debian package ``qemu-system-misc``, version 10.0) in place of Spike, because no package
registry that our machines reach serves Spike. ``make spike`` keeps its name and runs QEMU.

Kernels
-------

The kernels live in ``sw/`` and are built with Debian's ``gcc-riscv64-unknown-elf`` for
``-march=rv64gc -mabi=lp64d -O2 -mcmodel=medany``. Each one is linked by ``sw/link.ld`` at the
boot address 0x8000_0000, the RAM base of QEMU's virt machine. Each one is built twice, as the
test plan describes under rate runs. The short build commits between 20,000 and 60,000
instructions, and the long build (``-DLK_LONG``) between 120,000 and 250,000, at least 100,000 of
them after the call of its warm-up marker.

=========== ==================================================================================
Kernel      Content
=========== ==================================================================================
loops       dense counted loops over arrays of 64 words and 8 x 8 matrices, single and nested
loops_bits  loops with short and long trip counts and bit counts that exit on the data, then
            ecall, ebreak, c.ebreak and two illegal instructions, each resumed by the trap handler
straight    64 copies of a 16-instruction group, 13 of them compressed, so each copy moves the
            block alignment by one halfword
interp      stack bytecode interpreter dispatched by a ``switch`` (a jump table)
recurse     recursion 41 to 48 frames deep and Ackermann A(2, 18), past the 32-entry return stack
ptrchase    a shuffled ring of 256 nodes from a fixed-seed xorshift generator, with branches and
            indirect calls on the node keys
sort        quicksort of 320 random keys with an insertion-sort cutoff
selfmod     a ``jal x0`` patched into ``jal ra`` with the same target, a ``c.j`` patched into
            ``c.nop``, and an ``addi`` immediate rewritten 1,200 times, each under ``fence.i``
vm_sv39     S-mode code through 1 GiB, 2 MiB and 4 KiB pages, an ASID switch and ``sfence.vma``
=========== ==================================================================================

``sw/crt0.S`` sets up the stack, global pointer and trap vector, sets ``mstatus.FS`` so that
floating-point instructions are legal, clears ``.bss`` and calls ``main``. A kernel checks its
own result against a second computation and returns zero on success. The exit code is written
to QEMU's test device at 0x10_0000 (0x5555 for a pass, ``code << 16 | 0x3333`` for a failure),
and the program then spins at ``lk_halt``. A failing kernel makes QEMU exit with a nonzero
status, and the trace is not written.

The trap handler resumes after an ecall, ebreak or illegal instruction. An ecall with
``a7 = 93`` ends the program with ``a0`` as its code, which is how the S-mode part of
``vm_sv39`` finishes. Every other trap ends the program with code ``0x80 | mcause``.

Paged kernel
------------

The page tables of ``vm_sv39`` are initialized data at 0x8004_0000, so the L2 TLB model can
walk them in the loaded image. All leaf entries have A set, and writable ones D, so no walk
updates memory. M-mode writes ``pmpaddr0`` and ``pmpcfg0`` (one NAPOT region over everything,
RWX), sets ``satp`` to root A with ASID 5 and enters S-mode by ``mret``.

================ ========== =============================== =====
Virtual address  Page size  Physical address                Perms
================ ========== =============================== =====
0x0000_0000      1 GiB      0x8000_0000                     RWX
0x4000_0000      2 MiB      0x8020_0000                     RX
0x4060_0000      4 KiB      0x8003_1000                     RX
0x4060_1000      4 KiB      0x8003_0000 (root A),           RX
                            0x8003_2000 (root B)
0x8000_0000      2 MiB      0x8000_0000                     RW
================ ========== =============================== =====

Root A also holds three entries that must fault and are never fetched from, so that the L2
TLB model's own test can check its fault rules: a 2 MiB leaf at 0x4020_0000 whose PPN is not
2 MiB aligned, a 4 KiB leaf at 0x4060_2000 without A, and an entry with W but not R at
0x4040_0000 that would read as a pointer to the 4 KiB table if the rule were missed.

The last halfword of the page at 0x4060_0000 holds the low half of an ``addi``, so that
instruction straddles a page boundary whose two pages are not adjacent in physical memory. Under
root B (ASID 6) the upper half comes from another physical page and decodes to a different
immediate. The S-mode code switches to root B with ``sfence.vma zero, zero``, then back to root
A with ``sfence.vma zero, a5`` for ASID 6, and calls the straddling function under both. It also
calls ``lk_mix`` through the 1 GiB alias at virtual address ``lk_mix - 0x8000_0000``.

Trace format
------------

``dv/scripts/golden.py trace ELF OUT`` runs QEMU and writes the trace, one event per line.
Lines that start with ``#`` are comments.

================================= ===========================================================
Line                              Meaning
================================= ===========================================================
``I <pc> <encoding> <priv>``      One committed instruction, in program order. The PC is 16
                                  hex digits (sign-extended virtual address), the encoding 4
                                  hex digits for a compressed instruction and 8 otherwise, and
                                  the privilege ``M``, ``S`` or ``U``
``C <csr> <value>``               A write of ``satp`` (180), ``pmpcfg0`` to ``pmpcfg3``
                                  (3a0 to 3a3) or ``pmpaddr0`` to ``pmpaddr15`` (3b0 to 3bf),
                                  placed right after the I line of the writing instruction
``P <address> <bytes>``           Code that differs from the memory the testbench holds,
                                  placed right before the I line of the ``fence.i`` that makes
                                  it visible. The address is physical and the bytes are in
                                  hex, lowest address first
``E``                             End of program, the last line
================================= ===========================================================

A trapping instruction (ecall, ebreak, an illegal instruction) has its own I line, and the
next I line is the first instruction of the handler. The instruction that writes the test
device is the last I line. An example from ``selfmod``, where the immediate of an ``addi`` at
0x8000_0220 is rewritten to 0x025::

  I 00000000800002cc 00faa023 M
  P 0000000080000222 5502
  I 00000000800002d0 0000100f M
  I 00000000800002d4 9c25 M

How the trace is made
---------------------

QEMU runs with ``-accel tcg,one-insn-per-tb=on`` so that each translation block holds one
instruction, and with the log items ``in_asm``, ``exec``, ``nochain`` and ``cpu`` plus the
trace events ``pmpcfg_csr_write`` and ``pmpaddr_csr_write``. The converter reads the log from
QEMU's standard error as it runs and fails on any line that it does not recognize.

=============================== ==============================================================
Log item                        Use
=============================== ==============================================================
``in_asm``                      Address and encoding of each translation, bound to the block's
                                host pointer by the ``exec`` line that follows it
``exec``                        One line per executed block, giving the PC and the TB flags.
                                Bits 23:22 of the flags hold the privilege in QEMU 10.0, so the
                                converter refuses any other QEMU version
``cpu``                         The architectural state before each block, from which ``satp``
                                is taken
trace events                    The value written to each PMP register, before legalization
=============================== ==============================================================

The I lines follow the ``exec`` lines from the first instruction at the ELF entry point, which
drops QEMU's reset code below 0x8000_0000, up to the first instruction at ``lk_halt``. A block
that QEMU stops before running it (``Stopped execution of TB chain``) is removed again.

A ``satp`` C line carries the value that QEMU holds after the write, taken from the state
dump before the next instruction. It is written for every CSR instruction that writes
``satp`` and does not trap, even when the value does not change, and a change of ``satp`` by
any other instruction is an error. PMP C lines carry the value as the instruction wrote it.

P lines are derived from the executed encodings. The converter keeps the loaded image, plus
the patches found so far, as the memory that the testbench holds. Each halfword of every
executed instruction is translated to its physical address (by walking the image's page
tables when Sv39 is on) and compared with that memory. A halfword that differs was stored by
the program, so it becomes a P line before the latest ``fence.i`` and the memory is updated.
If no ``fence.i`` ran since the halfword last executed, the converter stops with an error,
because the patch would not be ordered. Code that is patched but never executed produces no
P line, since the trace only has to explain the committed path.

The converter also writes ``build/sw/NAME.hex`` (``golden.py hex``), the image for
``$readmemh``. It holds 32-bit little-endian words, one per line, and an ``@`` word address,
relative to 0x8000_0000, before each run of words. Every loadable segment is placed at its
physical address, with ``.bss`` and the stack as zeros.

Make targets
------------

``sw/sw.mk`` is included by the top Makefile. ``BUILD`` (default ``build``) names the output
folder.

=================================== ==========================================================
Target                              Result
=================================== ==========================================================
``$(BUILD)/sw/NAME.elf``            kernel ``sw/NAME.c`` linked with ``crt0.S`` and ``lib.c``
``$(BUILD)/sw/NAME_long.elf``       the long build of the same kernel
``$(BUILD)/sw/NAME.hex``            memory image of that ELF
``$(BUILD)/golden/NAME.trace``      golden trace of that ELF
``sw``                              the short build, image and trace of every kernel
``sw-long``                         the same for the long builds
``spike PROG=sw/NAME.c``            image and trace of one kernel, printing where they went
                                    (``PROG=sw/NAME_long.c`` for its long build)
``sw-check``                        ``golden.py check`` on every trace
=================================== ==========================================================

``sw-check`` fails unless every trace of both builds parses line by line, ends in E, holds the
I line count of its build and reaches the marker (``lk_rate_marker``, or ``vm_rate_marker`` in
the S-mode code of ``vm_sv39``), unless every long build has at least 100,000 I lines after
the marker, and unless ``vm_sv39`` has a ``satp`` C line and S-mode instructions and
``selfmod`` has P lines. The converter runs the same line checks before it writes a trace.
Traces are generated, never committed.

Memory and L2 TLB models
------------------------

The testbench serves the refill port and the L2 TLB port from two bus-functional models in
``dv/bfm``. Both load the ``$readmemh`` image (``IMAGE`` parameter or ``+IMAGE=``), and both
draw their random choices from their own xorshift generator, seeded by ``SEED`` or a plusarg,
so a run repeats exactly whatever the simulator's seed.

``lk_axi_mem_bfm`` is an AXI4 read slave. It accepts one line burst per ID (``arlen`` 3,
``arsize`` 4, INCR, 64-byte aligned) and gives the first beat of a burst at the earliest
``L2_LAT`` cycles after the cycle of its AR handshake, so ``L2_LAT`` 1 means the next cycle.
Each cycle it sends the next beat of a burst chosen at random among those due, which reorders
bursts across IDs and interleaves their beats, while the beats of one ID stay in address
order. A beat is held until ``rready``. A line outside the memory answers DECERR on every beat.
An error line answers SLVERR on one beat chosen at random and OKAY on the others.

=============================== ==========================================================
Parameter or plusarg            Meaning
=============================== ==========================================================
``L2_LAT``, ``+L2_LAT=``        latency in cycles, at least 1 (default 20)
``SEED``, ``+AXI_SEED=``        generator seed
``INTERLEAVE``                  1 interleaves beats of different IDs, 0 sends bursts whole
``AR_STALL_PCT``                chance in percent that ``arready`` is low in a cycle
``R_GAP_PCT``                   chance in percent of a cycle with no beat
``+AXI_ERR=ADDR,ADDR``          lines, in hex, that answer with an error on every refill
=============================== ==========================================================

The tasks are ``load(path)``, ``write_byte(addr, data)``, ``apply_patch(line)`` for a P line of
the golden trace, ``inject_error(addr)`` for an error on the next refill of that line only,
and ``add_error_line(addr)``. The model reports with ``$error`` a burst that is not a line
burst, an ID or a line already outstanding, an AR that changes or drops before ``arready``,
and ``arvalid`` or ``rready`` from the second cycle of a reset on, when the IFU's own reset
registers are low. Reset drops every burst.

``lk_l2tlb_bfm`` answers the ITLB's requests (IDs 0 and 1) after ``ITLB_LAT`` cycles, plus a
random extra of up to ``JITTER`` cycles, one response a cycle, so a walk that comes due
together with the other one can wait a cycle more. It walks the Sv39 tables in the image from
the root that the latest ``set_satp(value)`` gave for the request's ASID, and a request for an
ASID that no satp write named is an error. A walk faults on an invalid entry, W without R,
nonzero bits 63:54, a leaf without A (hardware never sets A), a misaligned superpage, a
pointer at level 0, or a table outside the memory. Otherwise it returns the leaf's level, PPN
(as the PTE holds it) and G, U, X and R. ``inject_fault(vpn)`` makes the next walk of that VPN
fault. ``ITLB_LAT`` can also be set by ``+ITLB_LAT=`` and the seed by ``+TLB_SEED=``.

Each model has its own testbench. ``dv/tests/axi_mem`` issues 600 random line reads over
the lines of an ELF's loadable segments, plus lines outside the memory and error lines, with
random ``rready``, a reset in mid-traffic and a P-line patch. It takes the expected bytes
from the ELF program headers, which it reads itself, so the check does not pass through
``golden.py hex``. It also checks the latency bound, that the shortest latency seen equals
``L2_LAT``, and that bursts were reordered and interleaved. ``dv/tests/l2tlb`` sends 800
random requests under ASIDs 5 and 6 against ``vm_sv39``'s image and compares every response
with the page map in the table above, including the three faulting entries, forced faults,
and a reset in mid-traffic. Each runs in the simulator from its file list with these
plusargs:

=============================== ====================== ==========================================
File list                       Top                    Plusargs
=============================== ====================== ==========================================
``dv/tests/axi_mem/axi_mem.f``  ``tb_lk_axi_mem_bfm``  ``+ELF=$(BUILD)/sw/vm_sv39.elf``
                                                       ``+IMAGE=$(BUILD)/sw/vm_sv39.hex``
                                                       ``+AXI_ERR=80000040``
``dv/tests/l2tlb/l2tlb.f``      ``tb_lk_l2tlb_bfm``    ``+IMAGE=$(BUILD)/sw/vm_sv39.hex``
=============================== ====================== ==========================================

Each prints ``1 passed, 0 failed`` on success and raises ``$error`` on every mismatch.
