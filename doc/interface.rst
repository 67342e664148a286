langkawi-ifu interface specification
======================================

langkawi-ifu fetches, aligns and decodes RV64GC instructions for an eight-wide core. It runs on one
clock (400 MHz) with one synchronous active-low reset, ``i_rst_n``. Every port below is sampled or
driven at the rising edge of ``i_clk``. Types are those of the package ``lk_pkg``. This document
gives what is seen at the top ports and at the ports between units, and the rules a testbench needs
to recompute the front end's state from the committed path.

Terms
-----

A *fetch block* starts at any halfword address S and holds at most 16 halfword *slots*. Slot i covers
bytes S+2i and S+2i+1. A block ends after its first predicted-taken control transfer (its *exit*),
after 32 bytes, or at the end of the 4 KiB page, whichever comes first. The number of slots is::

    nslots = 16                 if S[11:5] != 7'h7f
    nslots = 16 - S[4:1]        otherwise

A control transfer is recorded at the slot of its *last* halfword. A 32-bit instruction that starts in
the last slot of a block belongs to the next block, at its slot 0, and its PC is that block's start
minus 2. The return address of a call recorded at slot k of block S is S + 2k + 2.

PCs are 40 bits inside the unit (``pc_t``). Micro-ops carry 64-bit PCs, sign-extended from bit 39
when Sv39 translation is on and zero-extended otherwise.

The FTQ has 32 entries. Each holds a *pair* of blocks, position 0 and position 1. A block is named by
``ftq_idx_t`` (entry and position). An entry holds the blocks that P2 writes in one cycle: one
block at position 0, or the two blocks of a pair at positions 0 and 1.

Top-level ports
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 6 72

   * - Port
     - Dir
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - Clock and synchronous active-low reset
   * - ``i_boot_pc[63:0]``
     - in
     - First fetch address after reset. Sampled in the first cycle after reset (the second with
       ``i_rst_n`` high, see Reset) and held by the unit from then on. A back-end redirect taken
       in that cycle replaces it.
   * - ``i_redirect_valid``, ``i_redirect``
     - in
     - Back-end redirect (``be_redirect_t``), one cycle, no handshake
   * - ``i_retire_valid``, ``i_retire_ftq``
     - in
     - The youngest block whose instructions have all retired; every older block is retired too
   * - ``i_csr_valid``, ``i_csr``
     - in
     - CSR write (``csr_write_t``: 12-bit address, 64-bit data), one cycle, no handshake
   * - ``o_uop[8]``, ``o_uop_valid[8]``, ``i_uop_ready``
     - out
     - Micro-op bundle. Valid lanes are contiguous from lane 0. The bundle moves when
       ``|o_uop_valid && i_uop_ready``, whole
   * - ``o_axi_ar*``, ``i_axi_r*``
     - out/in
     - AXI4 read master, AR and R channels, 128-bit data, 3-bit ID
   * - ``o_l2tlb_req_valid``, ``i_l2tlb_req_ready``, ``o_l2tlb_req``
     - out/in
     - L2 TLB request (``l2tlb_req_t``) under valid/ready
   * - ``i_l2tlb_resp_valid``, ``i_l2tlb_resp``
     - in
     - L2 TLB response (``l2tlb_resp_t``), always accepted
   * - ``o_events``
     - out
     - One-cycle pulses for the core's counters (``events_t``)

Micro-op bundle
~~~~~~~~~~~~~~~

Each lane carries a ``uop_t``. The fields are below. Once a lane is valid its contents stay
unchanged until the bundle moves or a back-end redirect arrives.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Meaning
   * - ``pc``
     - 64-bit address of the instruction's first byte
   * - ``pred_next``
     - Predicted address of the next instruction: the predicted target for the exit of a block
       predicted taken, otherwise ``pc`` plus the instruction length
   * - ``ftq``, ``slot``
     - The block holding the instruction's last halfword and the slot of that halfword. The back
       end names the instruction by these two in redirects
   * - ``rvc``, ``raw``
     - Compressed flag and the original encoding (16 bits in ``raw[15:0]`` when compressed)
   * - ``inst``
     - 32-bit encoding after compressed expansion
   * - ``cls``
     - Class (``uop_class_e``). Of the FP classes, ``UOP_FPU`` takes add, subtract, multiply, sign
       injection, min, max, compares and fclass, ``UOP_FDIVSQRT`` divide and square root,
       ``UOP_FCVT`` every conversion, and ``UOP_FMV`` the moves between the register files
   * - ``funct3``, ``funct7``, ``rd``, ``rs1``, ``rs2``, ``rs3``, ``*_valid``, ``*_fp``
     - Decoded fields
   * - ``imm``
     - The sign-extended immediate of the instruction's format. ecall, ebreak, mret, sret, wfi,
       fence and fence.i carry the I-format immediate, and sfence.vma, LR, SC, AMOs and the R- and
       R4-format instructions carry zero. A CSR instruction carries the zero-extended uimm in
       ``imm[4:0]`` (zero for the register forms) and the CSR number in ``imm[31:20]``, as the
       encoding holds it
   * - ``exc``
     - ``valid``, ``cause`` and ``upper``. ``upper`` is set when the fault hit only the second half
       of an instruction that straddles two lines, so the back end reports ``pc + 2`` as the
       faulting address

Back-end redirect
~~~~~~~~~~~~~~~~~

A redirect names a block (``ftq``), a slot (``slot``, the slot of the last halfword of the named
instruction) and a 64-bit target. Every instruction the front end holds is younger than any the
back end holds, so a back-end redirect flushes the whole front end, including an undelivered
bundle on ``o_uop``, in the cycle it arrives. Fetch of the target starts in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Kind
     - Meaning and history effect of the named instruction
   * - ``RD_BRANCH``
     - The control transfer at ``slot`` resolved with outcome ``taken`` to ``target``. Its history
       bit and stack action apply. If it was not taken, ``target`` is the next instruction
   * - ``RD_TRAP``
     - Trap or interrupt taken at the named instruction, which does not execute. ``target`` is the
       vector and ``priv`` the new privilege. With ``after`` set, the named instruction has
       retired and the trap comes after it, so its history bit and stack action do apply
   * - ``RD_TRAP_RET``
     - mret or sret. The named instruction changes neither history nor stack. ``target`` is the
       return address, ``priv`` the new privilege
   * - ``RD_FENCE_I``
     - fence.i at the named instruction. The cache is invalidated, fills in flight are marked to
       be dropped, fetch restarts at ``target`` (the next instruction)
   * - ``RD_SFENCE``
     - sfence.vma at the named instruction, with ``sfence`` giving its operands. The ITLB is
       flushed as the operands say and outstanding L2 TLB misses are dropped

The back end also redirects (``RD_BRANCH`` with its outcome) at every control transfer whose
target equals its fall-through address, because ``pred_next`` cannot show whether it was
predicted taken.

``RD_BRANCH`` may name an instruction that is not a control transfer. Fetch then restarts at the
target with no history bit and no stack action for it. The back end uses this to refetch after a
CSR write.

The block named by a redirect is truncated at the named instruction. Every younger block is
discarded. The restart block gets the next FTQ entry after the named block's entry.

``priv`` is taken from every back-end redirect, whatever its kind. After reset the privilege is M.

An interrupt may arrive when the back end holds no instruction. It then names the youngest retired
instruction with ``after`` set. The FTQ keeps the youngest retired block and its recovery entry until
a younger block retires, so that block can always be named.

Redirect target
~~~~~~~~~~~~~~~

A target is canonical when it fits the mode that follows the redirect: under Sv39 (satp mode 8 and
privilege S or U) ``target[63:38]`` must be all equal, otherwise ``target[63:39]`` must be zero. A
target that is not canonical produces exactly one micro-op with ``pc`` equal to the full 64-bit
target, ``exc.valid`` set and cause 12 (Sv39) or 1 (otherwise), in lane 0. Fetch then stops until
the next redirect.

Retire
~~~~~~

``i_retire_ftq`` names the youngest block whose instructions have all retired. It may name the same
block again, and it never names a block younger than the oldest one whose instructions are still in
the back end. A block that delivered no instruction (a block truncated to nothing by a redirect) is
retired by naming any younger block. Retired blocks move in order, at most two per cycle, into the
update queue, which keeps what their updates need. An FTQ entry is freed when both its blocks have
moved into the update queue, except that the entry of the youngest retired block is kept until a
younger block retires. A block's table updates may therefore start after its entry was reused.

A retire and a redirect in the same cycle are both taken: the retire is applied first. A retire
never names a block younger than the block named by a redirect in the same cycle.

CSR write
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - Register
     - Address
     - Fields used
   * - satp
     - 0x180
     - MODE (bits 63:60, 0 Bare, 8 Sv39), ASID (bits 59:44), PPN (bits 43:0)
   * - pmpcfg0, pmpcfg2
     - 0x3A0, 0x3A2
     - Eight 8-bit fields each (R, W, X, A, L), for entries 0-7 and 8-15
   * - pmpaddr0-15
     - 0x3B0-0x3BF
     - Bits 53:0, address bits 55:2
   * - fectl
     - 0x7C0
     - Bit 0 predictor off (every block falls through), bit 1 L0 off, bit 2 dual-block off, bit 3
       prefetch off. Reset value 0

A CSR write takes effect in the next cycle. The back end sends the write before the redirect that
follows it. A redirect in the same cycle as a CSR write sees the new value.

AXI4 refill
~~~~~~~~~~~

Each refill is one AR transfer with ``arlen`` 3, ``arsize`` 4 (16 bytes), ``arburst`` INCR, and
``araddr`` aligned to the 64-byte line. The eight fill buffers own IDs 0 to 7, so at most eight
refills are outstanding and no two of them are for the same line. R beats of one ID arrive in
address order. Beats of different IDs may interleave in any order. ``o_axi_rready`` may be held low.
An ``rresp`` of SLVERR or DECERR on any beat makes the whole line bad: the line is not installed and
the first instruction of the waiting block with a halfword in that line is delivered with cause 1,
with ``upper`` set when only its second half lies there. For example, when the line at 0x8000_0080
returns SLVERR, a 32-bit instruction at 0x8000_007e whose first half was read without error is
delivered with cause 1 and ``upper`` set.

L2 TLB
~~~~~~

The ITLB sends at most two requests outstanding, with IDs 0 and 1. A request carries the 27-bit VPN
and the current ASID. A request that waits for ready stays unchanged until it is taken or the IFU
is reset, also across a redirect or an sfence.vma. The response to a request that was waiting at
an sfence.vma is dropped. A response carries the same ID and either ``fault`` or a leaf: ``level``
(0 for 4 KiB, 1 for 2 MiB, 2 for 1 GiB), ``ppn`` and the G, U, X and R bits. The ITLB checks X, and
U against the privilege. A response may come in any cycle after its request and in any order.
A leaf is installed one cycle after its response arrives, so lookups find it from the second cycle
after the response, and an sfence.vma in the install cycle removes it if its operands name it. A
fault response sets its fault record at once. A miss is taken one cycle before its request
appears. No request is sent for a miss whose VPN and ASID, in the cycle the miss is taken, an
outstanding request already names or a valid ITLB entry covers, counting the leaf of a response
in that cycle or in the cycle before. At the ports, a leaf response in the same cycle as a request
therefore does not cover it, and one in any earlier cycle does. A page is therefore requested
again only after its entry was replaced or flushed, or after a fault response or an sfence.vma
that dropped the request.

Events
~~~~~~

Each field of ``o_events`` is high for one cycle per event: ``misselect`` (second block
misselected), ``override`` (P2 replaced the L0's pair), ``redirect_be``, ``redirect_dec``,
``redirect_align`` (a redirect from that source won arbitration in the previous cycle), ``icache_miss`` (a fetch block
missed the cache and started or joined a fill), ``itlb_miss`` (an L2 TLB request was sent),
``parity`` (a parity error or multiple hit invalidated a way), ``bank_conflict`` (one cycle
after an F0 cycle in which at least one half-line of the group presented to the cache could not
read its data or tag bank and waits for a later cycle, because another half-line of the pair, a
fill write or a prefetch probe took that bank).

Reset
-----

Reset is synchronous. Every unit samples ``i_rst_n`` into a reset register of its own and resets
its registers from that register, so the IFU runs one cycle behind ``i_rst_n``. Reset gates no
valid, enable or output in the cycle it arrives. Below, R is the first cycle in which ``i_rst_n``
is sampled low and E the first cycle in which it is sampled high again, so ``i_rst_n`` is low in
cycles R to E-1. The IFU is in reset in cycles R+1 to E, and E+1 is the first cycle after reset.
A reset of one cycle (E = R+1) is allowed and puts the IFU in reset for cycle R+1 only.

In cycle R the IFU still works as usual, except that ``o_axi_arvalid`` is gated low with
``i_rst_n`` at the port. A transfer made in that cycle (an R beat, an L2 TLB request or response, a
micro-op bundle, a redirect, retire or CSR write) is lost in the reset that follows, and the AXI slave and the L2 TLB, which are in the same reset domain, drop their side of
it as well. From R+1 to E no port takes part in a transfer:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Port
     - Cycles around a reset
   * - ``o_axi_arvalid``
     - Low from R to E, so also in every cycle in which ``i_rst_n`` is low, as AXI requires of a
       master. It is high again once a miss is found after the walk
   * - ``o_axi_rready``
     - Low from R+1 to E, high again from E+1
   * - ``o_l2tlb_req_valid``
     - Low from R+1 to E
   * - ``o_uop_valid``
     - Every lane low from R+1 to E
   * - ``i_l2tlb_resp_valid``
     - Ignored from R+1 to E. The L2 TLB holds no walk of the IFU after its own reset
   * - ``i_redirect_valid``, ``i_retire_valid``, ``i_csr_valid``
     - Ignored from R+1 to E. The first redirect, retire or CSR write taken is the one in E+1

An input without a handshake that arrives while the IFU is in reset still reaches the units, so a
redirect in that cycle may drive the flushes and read the tables. Every register it would change is
reset at the end of the cycle, and none of it is kept. ``i_boot_pc`` is sampled in E+1 and held by
the unit from then on, and a back-end redirect in E+1 replaces it.

The P1 and P2 stage valids and every source of P0 (the restart, the held restart and the held
lookup) are registers, so in R+1, the first cycle of the IFU's reset, a lookup or a P2 write
already in the predictor may still read and write its tables, and P0 may still take a P2
correction or the L0 pair of P1. The same holds for a table update or an install in flight. Such a
write is harmless. The walk rewrites every predictor table row after reset, and the cache valid
bits and the FTQ pointers are reset, so no row written then is read before it is written again.
The walk register is set from R+2, so row 0 is also written during reset. From R+2 on no lookup is
made.
The observation points and ``o_events`` have no meaning from R to E: a correction or write shown
then is not counted, and the reference model takes its reset and walk values from E+1, whatever
was shown before it.

In E+1 the cache valid bits are all clear. The predictor tables are cleared by a walk that writes
every row, one row a cycle, 1,024 cycles in all: row 0 in cycle E+1 and row 1,023 in cycle
E+1024. Fetch starts at ``i_boot_pc`` (in M-mode, Bare) in cycle E+1025. A back-end redirect
during the walk is taken (it replaces the boot address and privilege) and fetch starts at its
target when the walk ends. A CSR write is taken in any cycle from E+1 on.

Inside the IFU the same rule holds at every unit boundary. The readies between units (fetch,
probe, block, instruction, ITLB miss, retire, restart and the room for table updates) and the
outputs listed above are closed by a second register per unit that is low in exactly the cycles
in which the unit's reset register is low, so no unit takes a transfer with a ready while it is
in reset. The other valids between units (redirects, stage valids, updates) have no ready and come
from registers that the reset clears. One raised in R may still be taken in R+1, and whatever it
changed is reset at the end of R+1. They are low from R+2. The walk valid is
set from R+2. A unit tested alone follows the same rule, with R and E counted from its own
``i_rst_n``.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Back-end, decode and align redirects in one cycle
     - Back end wins, then decode, then align. The losers are dropped: they name younger
       instructions, which the winner discards
   * - A back-end redirect in the cycle a bundle with a wrong direct target is first shown at
       decode's output
     - The back end wins and decode raises no redirect for that bundle in the next cycle
   * - An align redirect in the cycle a bundle with a wrong direct target is first shown at
       decode's output
     - The align redirect wins in its cycle, and decode's redirect, which names an older block,
       wins in the next cycle
   * - Redirect and retire in one cycle
     - Both are taken, retire first
   * - Redirect in the same cycle as the refill return of a squashed line
     - The fill completes and installs the line (unless a fence.i dropped it). The redirected
       fetch may hit it from the next cycle
   * - Update and lookup of the same row
     - A lookup issued in the cycle an update starts sees the row without the update. A lookup
       issued in any later cycle sees the new contents, also while they wait in the write buffer
   * - fence.i and the last beat of a fill in one cycle
     - The fill counts as dropped: it installs nothing and forwards nothing
   * - sfence.vma and an L2 TLB response in one cycle
     - The response is dropped, whatever the sfence operands
   * - Two misses to one physical line
     - The second waits on the first's fill buffer and takes its data. A miss to a line held by a
       buffer of another set (a synonym) or by a dropped buffer waits until the buffer frees and
       then starts a fresh fill
   * - CSR write and the redirect after it
     - The redirect sees the write, also in the same cycle
   * - A redirect in the cycle after a redirect (the cycle in which the first restart pair would
       enter P0)
     - The first restart pair is dropped and enters neither P0 nor the FTQ. The second redirect
       restarts fetch, reads its own restart select entry in its cycle, and its restart pair enters
       P0 in the next cycle. Each redirect recovers history and stack from its own named block
   * - A redirect and a misselect or override in one cycle
     - The redirect wins. The pair in P2 is dropped: nothing of it enters the FTQ and P2 writes
       neither the select tables nor the L0
   * - Select writes from P2 and from the update queue in one cycle
     - Both are made. On the same entry the P2 write is kept
   * - A misselect with one FTQ entry free
     - B1 enters the FTQ and P0 takes the correction pair, which then waits while the FTQ stall
       holds, as any lookup does

History
-------

Global history shifts once per block. It takes one 0 for every not-taken conditional branch of the
block and then a 1 if the block exits through a taken control transfer. A block that falls through
adds only its zeros. Because each taken transfer ends a block, the history is a function of the
executed instruction stream alone: every executed conditional branch that is not taken adds a 0, and
every taken control transfer (conditional taken, jal, jalr of any kind) adds a 1. Traps, interrupts,
mret and sret add nothing. The newest bit is bit 0.

Path history is 32 bits. Every taken control transfer shifts in two bits of its target T::

    phist = {phist[29:0], T[2:1]}

The indirect path history ``ipath`` is 20 bits and also moves on every taken control transfer. It
shifts left by one and takes the eight-bit target hash ``th(T)`` into its low bits::

    th(T) = T[8:1] ^ T[16:9]
    ipath = {ipath[18:0], 1'b0} ^ {12'b0, th(T)}

so one target reaches back over the last 20 transfers, its oldest bits first to leave. Like the
path history, ``ipath`` follows the executed stream alone: a block that falls through leaves it as
it is, and traps, interrupts, mret and sret add nothing. It is part of every history snapshot
(``hist_snap_t.ipath``), and a redirect restores it with the others to its value after the named
instruction.

The three histories are reset to zero.

The speculative global history is kept in a circular buffer of 512 bits. A redirect can name any
block not yet retired, so the 160 bits before the oldest such block must stay in the buffer. P0
therefore issues no lookup other than a restart lookup while more than 256 history bits have been
shifted in since the history point of the last retired block. At most six blocks of 16 bits are
past P0 when the hold starts, so no more than 352 speculative bits ever lie beyond that point,
and the 160 bits that the longest table reads are never overwritten. The hold ends as blocks
retire, which never waits on the predictor.

The folded history of a tagged table with history length L and folded width W is the XOR of the
W-bit chunks of the newest L history bits, ``fold = h[W-1:0] ^ h[2W-1:W] ^ ...``, the last chunk
taking the remaining bits. Index folds use W = 10, tag folds W = 9 and a second tag fold W = 8.

Table indices are formed in P0 from the block start and a history that lags the predicted stream by
two blocks. Number the blocks of the predicted stream from the last restart block, which is block 0
(a restart follows every redirect and reset, not a misselect or override). Block n is looked up with
the history before block n - 2, and blocks 0 and 1 with the history before block 0. For example,
in the stream R, X1, X2, Y1, Y2 after a restart at R, both R and X1 use the history before R, X2
uses the history before R as well, Y1 the history before X1 and Y2 the history before X2. When the
restart pair holds a second block, that block is X1.
``pred_block_t.snap`` carries the values used, for each block of a pair its own.

Return stack
------------

The committed return stack is 32 entries deep and circular. A call pushes its return address: the
top pointer advances by one (modulo 32) and the entry there is written. A return reads the entry at
the top pointer and moves the pointer back by one (modulo 32). Past 32 nested calls the oldest
entries are overwritten. A return with nothing pushed reads whatever the entry holds (zero after
reset). A pop-then-push (jalr with rd and rs1 both link registers and different) reads the top as its
target, then writes its return address at the same position.

Calls and returns follow the link-register hints of the RISC-V unprivileged specification (x1 and x5
are link registers):

.. list-table::
   :header-rows: 1

   * - Instruction
     - Stack action
   * - jal with rd link
     - push
   * - jalr, rd link, rs1 not link or rs1 = rd
     - push
   * - jalr, rd not link, rs1 link
     - pop
   * - jalr, rd link, rs1 link, rd != rs1
     - pop then push

The speculative stack seen by the predictor is the committed stack with the actions of every
in-flight predicted block applied in order. After any redirect it equals the stack recomputed from
the committed path up to and including the named instruction (when that instruction executes). The
three entries on top of the speculative stack are visible on ``lk_ras_ind.o_ras_top``.

Each in-flight block has a checkpoint, the stack before its own action, and a redirect that names
the block restores it. P2 writes the checkpoints of the blocks it predicts. The empty block of a bad
restart (see Redirect and restart) has no stack action and is not written by P2. Its checkpoint is
the stack after its own redirect's recovery, or the stack as it stands when a held restart goes,
so a trap at its fault micro-op (slot 0, ``after`` clear) leaves the stack that its redirect
recovered. Right after reset that is the reset stack.

Predictor
---------

The predictor looks up a pair of blocks, B1 and B2, each cycle in three stages. P0 chooses the next
pair and issues the table reads (RAM addresses) for both blocks, each block on its own copy of
every table. P1 reads the tables, compares tags and forms the near-target lines. P2 computes the
full predictions FP(B1) and FP(B2), checks the pair, and writes the checked blocks into one FTQ
entry. A pair may hold B1 alone: a pair whose select entry or L0 entry gives no second block does,
and so does a restart pair whose restart select entry gives none.

The second block of a pair is never looked up from the first one's prediction, which is not known
until P2. Instead the select entry of the block X before the pair predicts it: X's select entry
says how to find FP(FP(X)), the block after the next one, from the candidates of FP(X). P2 checks
that choice one stage later, when FP(B1) is known.

Pairs
~~~~~

Each pair in P0 comes from one source, in this priority order: a restart (the restart pair, below),
a P2 correction (misselect or override, below), the L0 hit of the last block of the pair in P1, or a
lookup held by a stall. A pair predicted from a block X (every source but a restart) carries X's
start and claimed history update, X's select key and the history update of B1 with which B2 was
chosen (``p0_lookup_t``). A restart pair is predicted from no block: ``pred_valid`` is clear and
``pred_start`` and ``pred_upd`` are zero.

The L0 is looked up with the last block X of the pair in P1. An entry holds the pair that follows
X: ``start[0]`` = FP(X).next, ``start[1]`` when ``blk_valid[1]`` is set, ``upd[0]`` = X's history
update and ``upd[1]`` = the history update of ``start[0]`` with which ``start[1]`` was chosen.
An L0 write is seen by the L0 lookup of the next cycle. While bit 2 of the front-end control
register is set, the pair an L0 hit puts into P0 has no second block, and neither has a lookup
held by a stall when it goes.

The L0 key of a block also names the path to it. For a block X in a pair that was predicted from a
block P (the pair's ``pred_start``, zero for a restart pair), the key is::

    key = {X[39:28] ^ P[12:1], X[27:0]}

and the L0 compares bits 39:1 of it. A block thus has one entry for each block its pairs come
from. For example, an inner loop of three passes inside an outer loop gives the stream A, B, B',
A, B, B', ... (B and B' are the same start), and pairs alternate between (A, B), (B', A) and
(B, B'). Keyed by start alone, the entry of B would have to hold both (B', A) and (A, B). Two keys
only meet for code 256 MiB apart. When P2 writes the L0 entry "keyed by" a block, it uses the key
that block had in the pair P2 wrote it in. For the block X a pair in P2 was predicted from, that is
the last block P2 wrote before the pair.

Restart pair
~~~~~~~~~~~~

A restart at target R (``o_restart`` with ``bad`` clear) reads the *restart select entry* of R in
its own cycle. That is the select entry at the restart key ``sel_key_of(R, 0, 0, 0)``: table
R[4:2], row R[13:5] ^ R[22:14], the key that R's own lookup would have with every history bit and
its link zero. The read
counts as a select lookup issued in the restart cycle, on the copy that B1 uses, so it sees every
select write made before that cycle and none made in it.

In the cycle after the restart, P0 takes the restart pair, unless a redirect arrives in that cycle.
Its B1 is R, with the restart's ``clear_slots``. Its B2 is the block C2 that the restart select
entry E_R gives with C1 = R, by the table under Select tables, for the codes ``SEL_FALL``,
``SEL_PREV``, ``SEL_SAME``, ``SEL_NEXT`` and ``SEL_NEXT2``. There is no B2 when E_R is invalid or
does not match R with the update 0 (see Select tables), when its code is ``SEL_LONG`` or
``SEL_RAS``, or when bit 2 of the front-end control register is set in the cycle in which the
restart pair enters P0. A restart has no block X whose target-array entry could hold a second-block
target, and the return stack is still being recovered, so those two codes give no second block here.
The pair carries the restart key as ``sel_key``, and E_R's history update as ``sel_upd`` when B2 is
present (zero otherwise).

A restart select entry is an ordinary row of the select tables, so a P2 write or an update-queue
select write at an equal key writes it too. Apart from such a meeting, it is written only by P2
from restart pairs (see Misselect and override), so E_R holds the code of the full prediction of R
itself and gives a second block only once its confidence count has reached the restart level (see
Select writes). The second block is never taken from the named block's
recovery entry or select entry, whose codes describe the whole named block rather than R. That
keeps closed the hazard of a restart pair made of the rest of a block and the block's precomputed
alternate start, which would misselect by construction. A restart key can still equal the key of
an ordinary lookup (another block whose row bits and history give the same row). The pair then
misselects or overrides like any other.

For example, a loop whose exit branch the back end resolves against the prediction restarts at the
instruction after the branch, R. The first such restart has no second block, and P2 writes R's
code (say ``SEL_FALL`` with one conditional not taken, R falls through into the next 32 bytes)
with count 0 and its valid bit
clear. The next seven restarts at R find the same code with R firm and raise the count to 1 to 7,
and the last of them sets the valid bit. From the ninth on, the restart pair holds R and
R + 2 nslots(R).

Select tables
~~~~~~~~~~~~~

There are eight select tables of 512 entries. The entry of a block X is looked up in P1 with X, on
X's own lookup snapshot and link (see Index and tag functions)::

    table = X[4:2]
    row   = X[13:5] ^ X[22:14] ^ snap.fold_idx[2][8:0] ^ snap.phist[8:0]
            ^ link[8:0] ^ {4'b0, link[9], 4'b0}

(``sel_key_of`` in lk_pkg). ``link`` is the one X's T2 to T4 indices take, 0 for a restart block.
The row thus mixes the snapshot's 64 newest global history bits, folded as T3's index is, and the
low bits of its path history with the two updates the snapshot lacks (``SEL_HIST_FOLD`` in lk_pkg
names the fold; its bit 9 is not used). A pass of a counted loop shifts p bits into the history, one
for its taken back edge and one for each conditional it passes over, so the passes of a loop of up
to 64/p passes, the last one included, have keys of their own unless their rows meet, while the
later passes of a longer loop share one key. Rows do meet: the fold XORs the history in 10-bit
chunks, so when the ones of one loop enter the window while the ones of an earlier loop leave it,
passes ten bits apart can share a row. The link's top bit, which carries the newer update's
``taken``, lands on bit 4, beside the top bit of that update's ``nt_count``, which is rarely set.
The key is formed in P0 from the same snapshot and claimed updates as the tagged indices. For
example, a block X at 0x4000_000a whose lookup lacks a block that fell through after two
conditionals and X's predecessor, which exited taken after one (``len(U2)`` = 2, U1 = ``{nt_count 1,
taken 1}``), has ``link`` = 0x241 and XORs 0x051 into its row.

The reach matters most for the pass before a loop's last one. For example, a one-block loop at
0x8001_0042 whose passes each go past two conditionals that are not taken before the back edge has
p = 3, updates being written as {``nt_count``, ``taken``}. When it runs 15 passes, let X be pass 14.
It is looked up with the history before pass 12, whose 64 newest bits hold the 33 bits of passes 1
to 11 and 31 bits of the code before the loop. The history of every other pass holds another
number of loop bits, so X reads an entry of its own unless the rows meet. In every run of the
loop, the block after X (pass 15, B1 = 0x8001_0042) falls out of the loop with the update {3, 0},
so X's entry holds ``SEL_FALL`` with the update {3, 0}, and once fills have confirmed it, the pair
after X is (0x8001_0042, 0x8001_0062), which FP(B1) confirms. Each context of the code before the
loop gives X a key of its own, and each needs its own fills. When the same loop runs 33 passes,
every pass from the 25th on sees 64 bits of the loop and reads one key. Pass 32 then reads
the entry of passes 25 to 31, whose code (``SEL_SAME`` at halfword 0x01, B2 = 0x8001_0042 once
more) is confirmed in every run, and the pair after pass 32 misselects in the last pass. That is
one misselect per run of every such loop whose entry is at the level.

An entry (``sel_entry_t``) holds the fields below.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Content
   * - ``valid``
     - 1
     - The entry names a second block
   * - ``code``
     - 3
     - How C2 is found (table below)
   * - ``line``
     - 1
     - Near codes: the exit slot lies in the line after C1's start line
   * - ``offset``
     - 5
     - Near codes: C2's halfword offset in its line
   * - ``upd``
     - 6
     - History update claimed for C1 (``nt_count``, ``taken``)
   * - ``conf``
     - 3
     - Confidence count of the code, 0 to 7 (see Select writes)
   * - ``tag``
     - 5
     - Own tag of the block and exit whose code the entry holds, or the shared tag of the exit of
       an entry shared by blocks of one code

A block start S that leaves by an exit with the history update u (``nt_count`` n, ``taken`` t)
has an exit term e, an *own tag* and a *shared tag*::

    e                = {t ^ n[4], n[3:0]}
    h                = S[9:5] ^ S[14:10] ^ S[19:15] ^ e
    sel_tag_of(S, u) = (h != 0) ? h : 31      own tag
    e                                          shared tag

(``sel_exit_of`` and ``sel_tag_of`` in lk_pkg). The own tag depends on the start and the update
alone, so every history context of a block with one exit carries the same own tag, and it is never
0. The shared tag depends on the update alone. An entry *matches* X when its tag is X's own tag
``sel_tag_of(X, FP(X).upd)`` or the shared tag of that exit, ``sel_exit_of(FP(X).upd)``. The update
FP(X).upd is known in P2 of X's lookup, after the entry has been read, so P1 compares the tag
against all 32 exit terms and P2 picks the result of X's exit. The restart read at R matches with
the update 0 (``nt_count`` 0, ``taken`` clear): its own tag is ``sel_tag_of(R, 0)`` and its shared
tag is 0, because a restart pair has no block X. An entry read with the key of X gives a second
block only when its valid bit is set and it matches. An entry whose valid bit is clear or that
does not match gives no second block, but its other fields keep the code, count and tag it was
last written with, which the next P2 write compares against. Every entry is zero after reset and
the walk, its count and tag included.

A block's exits keep their codes apart when they differ in direction or in the number of
conditionals passed over before them. The code of a loop body whose back edge is taken does not
serve the pass that falls out of the loop, nor the pass that leaves it through a later taken branch
of the same block, because the selected block is counted from FP(X).next and that differs between
them. An entry carries a shared tag when blocks at one key need the same code after the same exit
(see Select writes), and it then serves every block that leaves by that exit and no other exit.
The tag is a value alone, and nothing tells an own tag from a shared one. An own tag that equals
the shared tag of another exit matches both. For example, the own tag of 0x8001_001e for the
update {2, 1} is 0x10, which is also the shared tag of {0, 1}.

For example, X at 0x8001_0020 ends a two-block loop of 100 passes with a conditional back edge to
0x8001_0000. From about the 64th pass on, every pass reads the same entry (see the key above), and
every pass but the last takes the back edge, so that entry holds ``SEL_FALL`` (C1 = 0x8001_0000,
C2 = 0x8001_0020) under ``sel_tag_of(X, {0, 1})``. In the last pass FP(X) falls through, the same key
reads the same entry, and its tag is neither ``sel_tag_of(X, {1, 0})`` nor the shared tag 0x01 of
{1, 0}, so the pair after X holds FP(X).next = 0x8001_0040 alone instead of misselecting on
0x8001_0060. The fill of that pair decays the entry to count 6 (see Select writes), so the next run
of the loop gives B1 alone once more before a fill restores the count.

The same holds for an entry that two loops share. The one-block loops at 0x8001_001e (40 passes)
and 0x8001_009e (35 passes) have the same shape: in every pass but the last, X leaves by its back
edge with the update {2, 1}, and the pair after X is (X, X), so both need ``SEL_SAME`` at halfword
0x0f with the update {2, 1}. Their own tags for that exit are 0x10 and 0x14. When their keys meet,
one loop's fill confirms the other's code and writes the entry with the shared tag of {2, 1}, 0x12
(see Select writes). In the last pass of the loop at 0x8001_001e, FP(X) goes past all three
conditionals with the update {3, 0}, so B1 = FP(X).next = 0x8001_003e. X's own tag for that exit
is 0x01 and the shared tag is 0x03. The entry's tag 0x12 is neither, so the pair after X holds
B1 alone, which is right, since FP(B1) takes the outer back edge to 0x8001_0000 and not
0x8001_001e. The last pass of the loop at 0x8001_009e (own tag 0x05) does the same.

The tag also tells two taken exits of X apart. When the back edge at 0x8001_00c0 of X = 0x8001_00ac
is followed in X by an outer back edge at 0x8001_00c2 to 0x8001_0072, every pass but the last leaves
X at 0x8001_00c0 with the update {0, 1}, and the last leaves it at 0x8001_00c2 with {1, 1}, which
gives another own tag and another shared tag. The tag sees only X's own exit. When the loop's last
pass is FP(X) rather than X (the pair from 0x8001_0000, whose B1 is the back-edge block), only the
key can tell that pass apart, which it does within its reach of 64/p passes. The last pass then
reads an entry of its own, whose code leads out of the loop once fills have confirmed it. Past that
reach, or where the row of the last pass meets the row of an earlier pass, the pair misselects or
holds B1 alone.

Given a valid entry E that matches X, the next start C1 = FP(X).next and the speculative
return stack after the stack actions of every block up to and including X, the selected block C2
is:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Code
     - C2
   * - ``SEL_FALL``
     - C1 + 2 nslots(C1), the fall-through of C1
   * - ``SEL_PREV``, ``SEL_SAME``, ``SEL_NEXT``, ``SEL_NEXT2``
     - ``{L + delta, E.offset, 1'b0}``, where L is the line of C1 plus ``E.line`` and delta is -1,
       0, +1 or +2
   * - ``SEL_LONG``
     - The second-block target of X's target-array entry. No second block when X missed the target
       array
   * - ``SEL_RAS``
     - The top of the speculative stack as given above

``E.upd`` is the history update claimed for C1. There is no second block when E is invalid or
does not match X, when FP(X) exits through an indirect call or jump, or when bit 2 of the
front-end control register is set. X's entry was read before X's indirect target was known, so it
cannot tell which block follows that target.

The code of a block Y's full prediction, used when an entry is written, is ``SEL_FALL`` when Y falls
through, the near class of its exit for a near conditional (``E.line`` set when the exit slot's
halfword lies in the line after Y's start line, ``E.offset`` the target's halfword offset, both
zero for every other code), ``SEL_RAS`` for a return or pop-then-push, and ``SEL_LONG`` for a
direct call, a direct jump and a long conditional. ``E.upd`` is Y's history update, and the code's valid bit is set. When Y exits
through an indirect call or jump, the code is *no second block*: every field zero, the valid bit
included. A dispatch through a register has no single target that one entry could name, so a
pair ends with such a block.

Misselect and override
~~~~~~~~~~~~~~~~~~~~~~

P2 checks the pair (B1, B2), predicted from X with select key K, in three cases below. A restart
pair has no X and its K is the restart key. For a restart pair, a misselect or fill writes entry K
and makes no L0 write, and a fill needs only B2 absent and bit 2 of the front-end control register
clear. An override after a restart pair writes the L0 as for any pair.

1. *Misselect.* B2 is present and its start differs from FP(B1).next, or the pair's claimed update
   of B1 differs from FP(B1)'s. B1 alone goes into the FTQ and the pair in P1 is squashed. P0 takes
   in the same cycle the pair (FP(B1).next, C2 selected by B1's select entry). Entry K is written
   from the code of FP(B1) (see Select writes), and the L0 entry keyed by X with (B1,
   FP(B1).next, X's claimed update, FP(B1).upd). That L0 pair has ``blk_valid[1]`` set only when
   the entry just written gives a second block after X: it is valid, and it is not ``SEL_LONG``
   while X missed the target array. The ``misselect`` event pulses one cycle later.
2. *Fill.* B2 is absent (also when X's entry does not match X), the pair was predicted from
   X, FP(X) does not exit through an indirect call or jump, and bit 2 of the front-end control
   register is clear. Entry K and the L0 entry keyed by X are written as for a misselect. The
   blocks go on as in case 3. A fill is not a misselect.
3. Otherwise the blocks go into the FTQ. Let Z be the last of them. The next pair is C1 =
   FP(Z).next with C2 selected by Z's select entry. When the pair that the L0 put into P1 differs
   from it (L0 miss, a second block where C2 does not exist, a different ``start[0]``, ``upd[0]``
   against FP(Z).upd, or, when both have a second block, a different ``start[1]`` or ``upd[1]``
   against the select entry's update), P2 overrides: the pair in P1 is squashed, P0 takes (C1, C2)
   in the same cycle, the L0 entry keyed by Z is written with it, and the ``override`` event pulses
   one cycle later. When a fill and an override both write the L0 in one cycle, only one write
   is tried: the fill's when its L0 pair has ``blk_valid[1]`` set, else the override's. The other
   write changes no entry and no bit. An L0 pair without a second block is not overridden when C2 exists.
   It goes on with C1 alone, which costs a block and not a cycle, and is then a fill.

Every L0 entry has a confirm bit, and a claim that P2 checks in case 3 and finds right (an L0 hit
and no override) sets the confirm bit of the entry that gave it, except a claim without a second
block where C2 exists. The entry that gave the claim of the pair in P2 is the one its lookup hit,
unless a write was made to that entry in the lookup cycle (the cycle before), in which case no
entry gave it. An L0 write from P2 (misselect, fill or override) whose key is held by an entry with
the confirm bit set is not made, and the bit is cleared instead. A write that is made clears the confirm bit of the entry it writes. When a bit is set and
cleared in one cycle, it ends clear. A pair that P2 has confirmed thus survives one wrong claim,
so the last pass of a loop does not displace the pair that every other pass takes. Only pairs
that P2 writes into the FTQ set or clear confirm and used bits, so a pair that a winning redirect
drops in P2 changes none.

Select writes
~~~~~~~~~~~~~

A select write from P2 (a misselect or a fill) for the pair predicted from X compares the code N of
FP(B1) with E, the select entry of X as X's own lookup read it (the entry that chose B2, or that
gave none), and with the writer's own tag T = ``sel_tag_of(X, u)`` and shared tag V =
``sel_exit_of(u)``, u being X's claimed update (``pred_upd``). For a restart pair, E is the restart
select entry as the restart read it, T is ``sel_tag_of(R, 0)`` and V is 0.

The write *confirms* E when it is a fill, N is valid, E holds the same code, line bit, offset and
history update as N (whatever E's own valid bit and tag), and FP(B1) is firm. The entry written at
K is formed in one of four ways:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Case
     - Entry written
   * - *Own.* The write confirms E, and ``E.tag`` is T
     - N's code, line bit, offset and history update, tag T, count ``E.conf`` + 1
   * - *Shared.* The write confirms E, and ``E.tag`` is not T
     - N's code, line bit, offset and history update, tag V, count ``E.conf`` + 1
   * - *Decay.* The write does not confirm E, ``E.tag`` is neither T nor V, and ``E.conf`` is
       above 0
     - E with its count lowered by one and its valid bit clear. Every other field of E, its tag
       included, is written back unchanged, and N is not used, whatever it is.
   * - *New.* The write does not confirm E, and ``E.tag`` is T or V or ``E.conf`` is 0
     - N's code, line bit, offset and history update, tag T, count 0

A confirming fill thus keeps the writer's own tag only over an entry that already carries it. Over
any other entry (another block's own entry, or an entry shared by any exit) it writes the shared
tag of the writer's exit, and the entry then serves the exit of its latest confirming fill.

Every count saturates at 7. The valid bit written is set when N is valid and the count is at least
the level, which is 7 for a pair predicted from a block and 7 for a restart pair. Outside a decay,
when N is the no-second-block code the entry written is zero in every field, its tag included. Every
misselect comes from an entry that matched, so its tag is T or V, and a misselect is not a fill, so
it writes N with count 0 and tag T and never decays. The count is formed in P2 from E and N alone,
in the cycle of the write, and is never read back from the table. A correct pair writes nothing: its
entry was at the level when it chose B2, and the level is the count's maximum, so raising the count
could change nothing. A new code therefore gives a second block only after seven fills in a row have
found it again, and after a misselect X gives B1 alone for at least eight passes, counting the pass
that misselected. An entry whose code changes once in every seven passes or more often never reaches
the level, so it gives B1 alone instead of misselecting. Note that E is the entry as X's own lookup
read it, and that lookup sees only writes made before its cycle. In a one-block loop that the L0
issues every cycle, the fill of a pass reads the entry as it stood four passes earlier and writes
one more than the count written then, so such a loop needs about 28 passes at one key before it
names a second block. The level was chosen by measuring the kernel set (see the results).

FP(B1) is firm when no conditional slot of B1 at or below its exit slot (every conditional slot
when B1 falls through) has a weak direction. Conditional slots are those P2 used for FP(B1), after
the masking by ``nslots`` and ``clear_slots``. The direction of slot i is weak when its provider
is a tagged table (``provider[i]`` > 0) and ``prov_ctr[i]`` is 3 or 4, or when its provider is
the base table and ``prov_ctr[i]`` (the base counter) is 1 or 2. The values are those of B1's
``pred_block_t.dir`` as P2 writes B1 into the FTQ. A newly allocated tagged entry starts weak, so
a block whose exit was just mispredicted, or whose exit turns on a counter that moves back and
forth, gives no second block after it. For example, when B1 ends in a conditional at slot 5 whose
provider is a T2 entry with counter 4 and u 0, a fill writes X's entry with count 0 and the
valid bit clear even when E holds the same code. The pairs from X hold B1 alone until that counter has moved to 5
or more (or 2 or less) and a fill finds the same code again.

For example, when FP(B1) takes its other exit once (a loop exit) and then goes back to the usual
one, the misselect writes the rare code with count 0 and its valid bit clear. The next pass through
X gives B1 alone, and its fill writes the usual code with count 0, because it differs from the
stored one. The seven passes after that find the same code and raise the count to 1 to 7, and
the seventh sets the valid bit. A fill that sets the valid bit also wins the L0 write over an
override in its cycle, so that X's L0 entry gives the second block as the select entry does. The
select writes of the update queue (see Updates) are not compared. They always write their code with
count 0 and the valid bit clear, so P2 fills must confirm it.

The tag keeps apart two blocks whose keys meet in one entry. For example, X is a loop body visited
30 times per run of its loop, and its entry holds X's code and tag at count 7. Y, with another
tag, reads the same entry once per run. Y's pair holds B1 alone, and when FP(B1) gives another code
than X's, Y's fill decays the entry to count 6 with the valid bit clear, keeping X's code and tag.
X's lookups that read the decayed entry give B1 alone until X's next fill restores the count, and
in a one-block loop that the L0 issues, up to four lookups can read it. Y never misselects on X's
code, and Y's own code goes in only once Y's writes have brought the count down to 0. When Y
instead needs the same code as X after an exit with the same update, its fill confirms the entry
and writes it with the shared tag of that exit at count 7, so from then on the entry serves both
blocks when they leave by that exit.

For example, the entry at the key of the loop at 0x8001_001e holds that loop's code (``SEL_SAME``
at halfword 0x0f, update {2, 1}) with its own tag 0x10 and count 7. A pass of the loop at
0x8001_009e whose key meets it leaves by its back edge with the update {2, 1}. Its own tag is 0x14
and its shared tag 0x12, so the entry does not match, and the pair holds B1 alone. Its fill finds
the same code and confirms it (case *Shared*), writing tag 0x12 and count 7 with the valid bit
set. A pass of either loop that leaves by the back edge now matches through the shared tag and
gets its second block. The last pass of either loop
leaves with the update {3, 0}, whose shared tag is 0x03, and neither own tag (0x01, 0x05) is 0x12,
so when it reads the entry it does not match and holds B1 alone. Its fill, whose code leads to
the outer back edge's target, decays the entry to count 6 with the valid bit clear (case *Decay*).
The next back-edge pass of either loop then holds B1 alone, and its fill confirms the code over
the tag 0x12 and writes it again with tag 0x12 and count 7. Had the last pass been of a block
whose own tag for {3, 0} is 0x12, it would match and misselect. A block that reads another
block's entry matches it by chance for two tag values in 32.

A select write from P2 is seen by every lookup issued after the cycle in which P2 makes it. Both
blocks of a pair update the speculative history and return stack in order (B1, then B2) in the
cycle they enter the FTQ, so a call in B1 and a return in B2 of one pair meet in the stack in the
same cycle, and B2's return takes B1's return address.

Alternate outcome
~~~~~~~~~~~~~~~~~

P2 also records, for every block S it writes, the alternate outcome of its last conditional
(``pred_block_t.alt``). Slot c is the highest conditional slot at or below the exit, or below
``nslots`` when the block falls through. Without one, ``alt.valid`` is clear.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Content
   * - ``slot``, ``taken``
     - c and the opposite of its predicted direction
   * - ``cut_upd``
     - The history update of the block cut at c with the alternate direction: ``nt_count`` the
       conditionals below c, plus one when ``taken`` is clear, and ``taken``
   * - ``cut_next``
     - Where fetch restarts after that cut: c's target when ``taken`` is set, else S + 2c + 2
   * - ``repl``, ``repl_next``
     - The code and next start of FP'(S), the full prediction of S with c's direction flipped and
       every other slot as predicted: the replacement selector

Full prediction
~~~~~~~~~~~~~~~

For a block S, with the target array entry E (when it hits):

1. Slot i has type E.types[i] when the array hits, i < nslots and i >= the restart's
   ``clear_slots``, otherwise non-branch. With fectl bit 0 set every slot is non-branch.
2. A conditional slot is predicted taken when its direction (below) is taken. Calls, returns,
   jumps and indirect transfers are always taken.
3. The exit e is the lowest taken slot. The block falls through when there is none.
4. The target of slot i is:

   - conditional with a near class: the line of the slot's halfword, S + 2i, plus the class's line
     delta (previous -1, same 0, next +1, next-plus-one +2), with ``E.offsets[i]`` as halfword
     offset: ``{line + delta, offsets[i], 1'b0}``;
   - direct call, direct jump, long conditional: ``E.long_target``;
   - return and pop-then-push: the top of the speculative stack;
   - indirect call and indirect jump: the indirect table's target on a tag hit, else
     ``E.long_target``.

5. ``next`` is the exit's target, or S + 2 nslots when the block falls through.
6. The history update is ``nt_count`` = the number of conditional slots below e (below nslots when
   falling through) and ``taken`` = exit exists.
7. The stack action is the exit's: push of S + 2e + 2 for a call, pop for a return, pop then push for
   pop-then-push, none otherwise.

Direction of a conditional slot
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The base table gives a two-bit counter B[i] for each slot of S. Four tagged tables T1 to T4, on
global histories of 10, 25, 64 and 160 bits, each give the entry at their index. A tagged entry has
a 9-bit tag, a valid bit v[i] and a three-bit counter c[i] for each of the 16 slots, and a two-bit
usefulness counter u. Table t matches slot i when its entry's tag equals the lookup's tag for that
table and v[i] is set.

* The provider P[i] is the highest-numbered table that matches slot i, or 0 (the base table) when
  none does. The alternate A[i] is the highest-numbered table below P[i] that matches, or 0.
* A tagged table predicts taken when c[i] >= 4, the base table when B[i] >= 2.
* The direction of slot i is the provider's prediction, except when P[i] > 0, the provider's c[i]
  is 3 or 4 and its entry's u is 0: then it is the alternate's prediction.

Every block records what its lookup saw in ``pred_block_t.dir`` (``dir_pred_t``), for every slot
whatever its type:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Content
   * - ``taken[i]``
     - The direction of slot i
   * - ``alt_taken[i]``
     - The alternate's prediction for slot i
   * - ``provider[i]``
     - P[i], three bits, 0 for the base table
   * - ``prov_ctr[i]``
     - The provider's counter, three bits (B[i] zero-extended when P[i] is 0)
   * - ``tag_hit[t-1]``
     - The entry of table t holds the lookup's tag for that table
   * - ``u[t-1]``
     - The u of table t's entry when ``tag_hit[t-1]`` is set, else 0
   * - ``link``
     - The ``link`` the lookup's T2 to T4 indices took (see Index and tag functions), 0 for a
       restart block

Index and tag functions
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Table
     - Function (S is the block start, phist the lookup's path history)
   * - Base direction
     - ``idx = S[12:1] ^ S[24:13]`` (12 bits), row ``idx[11:2]``, entry ``idx[1:0]``, 16 two-bit
       counters, counter of slot i at bits 2i+1:2i
   * - Tagged direction, table t = 1 to 4
     - ``idx = S[10:1] ^ S[20:11] ^ snap.fold_idx[t-1]`` for T1 and ``idx = S[10:1] ^ S[20:11] ^
       snap.fold_idx[t-1] ^ link`` for T2 to T4 (10 bits), ``tag = S[9:1] ^ S[29:21] ^
       snap.fold_tag[t-1] ^ {snap.fold_tag2[t-1], 1'b0}`` (9 bits), one entry per index
   * - Target array
     - set ``S[10:1] ^ S[20:11]``, tag ``S[22:11] ^ S[34:23]``, four ways
   * - Indirect
     - set ``S[8:1] ^ S[16:9] ^ path[7:0] ^ path[15:8] ^ {3'b0, path[20:16]}`` (8 bits), tag
       ``S[26:17] ^ path[9:0] ^ path[19:10] ^ {9'b0, path[20]}`` (10 bits), two ways, with
       ``path`` the indirect lookup path below
   * - L0
     - key bits 39:1 of ``{S[39:28] ^ P[12:1], S[27:0]}`` with P the block S's pair was predicted
       from (see Pairs), 64 entries, fully associative

The ``link`` of a lookup stands for the history updates that its snapshot lacks. Block n is looked
up with the history before block n - 2 (see History), so it lacks the updates of blocks n - 2 and
n - 1. With ``len`` of an update being ``nt_count + taken`` (five bits), the older block's update
U2 and the newer one's U1::

    link = {len(U2), U1.nt_count} ^ {U1.taken, 9'b0}

(``dir_link_of`` in lk_pkg). A restart block (block 0) lacks no update and its ``link`` is 0.
Block 1 lacks only block 0's update, so it takes ``len(U2)`` = 0 and U1 = block 0's update. At P0
the updates are those the pair claims. For the second block of a pair predicted from X, U2 is X's
claimed update (``pred_upd``) and U1 the first block's (``sel_upd``). For the second block of a
restart pair, ``len(U2)`` is 0 and U1 is ``sel_upd``, the update that the restart select entry
claims for the restart block. For the first block, U1 is
``pred_upd`` and ``len(U2)`` is the difference of the pair's two snapshot pointers,
``snap[1].ptr - snap[0].ptr``, in five bits. A pair carries both snapshots with or without a
second block (``u_hist.o_p0_snap``, and ``u_hist.o_p2_snap`` in P2). For example, a block that
falls through with no conditional adds no history bit and leaves the second and third blocks after
it with the same snapshot. When those are two passes through a loop body of one block, the first
has ``len(U2)`` = 0 and the second 1, and they meet in T1 only. The base table, T1 and the L0 do
not use ``link``, and the select tables take it into their row (see Select tables).

The indirect lookup path of block n joins the start P of block n - 1 to the snapshot's ``ipath``,
as if block n - 2 had exited to P, which the two-block lag leaves out::

    path = {snap.ipath, 1'b0} ^ {13'b0, ipl}    (21 bits)

``ipl`` (``ind_link_of`` in lk_pkg) is ``th(P)`` for every block but a restart block (block 0),
whose ``ipl`` is 0. Block 1 after a restart takes ``th`` of block 0's start. At P0, P is the
pair's ``pred_start`` for the first block (``ipl`` is 0 when ``pred_valid`` is clear) and the first
block's start for the second. Block n's own exit target is its start S, which the set and tag take
directly. For example, the dispatch block of interp starts at S = 0x8000_0226 and follows the block
at P = 0x8000_024e, whose ``th`` is 0x26. With a snapshot ``ipath`` of 0x000b0, ``path`` is 0x146,
the set is 0x12 ^ 0x46 ^ 0x01 = 0x55 and the tag is 0x000 ^ 0x146 ^ 0x000 = 0x146.

The indirect table holds 512 entries as 256 sets of two ways. An entry holds a valid bit, the tag
and target bits 63:1, and each set has a victim bit that names a way. A lookup hits when a valid way
of its set holds its tag and then gives that way's target (way 0 if both did).

The FTQ keeps the ``link`` of each block's lookup with the rest of its prediction until the block
retires, and the block's direction update indexes T2 to T4 with that value (see Updates). The
lookup whose ``link`` is kept is the one whose prediction P2 wrote into the FTQ for the block. An
update therefore reads and writes exactly the tagged entries that its lookup read, even when the
blocks before it retired with other updates than the pair claimed.

Reset and walk values: every target array and indirect entry invalid, every indirect victim bit 0 (a new target-array entry
starts with a zero second-block target), every base counter 1
(weakly not taken), every tagged entry zero (tag, valid bits, counters and u), L0 entries invalid,
return stack entries zero.

Updates
~~~~~~~

Retired blocks enter the update queue in order, up to two a cycle. A block writes a table only when
its actual outcome differs from what its lookup saw. The queue keeps the writes of each table
(direction, target array, indirect) in retirement order, 16 of each at most. An update reads the
rows of its tables in the cycle it starts and computes their new contents in the next. It starts in
a cycle in which no second block is looked up, because it reads through the RAM copy that the second
block of a pair uses, and never in the cycle in which a restart pair enters P0, with or without a
second block. It takes the oldest waiting write of every table whose write buffer has
room. One update can therefore carry the direction write of one block and the target-array write of
another, and updates can start in consecutive cycles. A lookup is held only while some table has more
than 12 writes waiting. The restart pair is never held.

An update that starts in cycle t is seen by every lookup issued after t and by every update that
starts after t. A lookup issued in cycle t or earlier does not see it, even one issued in t itself.
The new contents wait in a write buffer of each RAM, which every read compares against, and reach
the RAM in a later cycle in which no read uses it. The time at which they reach the RAM therefore
cannot be seen. A buffer holds 4 rows for the base table and for each tagged table, 2 for each
target-array way and 2 for the indirect table. A table's buffer has room for an update when the
rows it holds, plus the row that the update started in the cycle before will write back, are
fewer than that depth. Retired blocks are taken (``u_hist.o_retire_ready``) while every queue has room for
what two blocks can add, that is while at most 14 direction, 12 target-array, 14 indirect and 2
select writes are waiting.

Select writes hold no RAM. They leave the queue in retirement order, one a cycle, starting in the
cycle after the block that makes them retires, except in a cycle in which the select tables hold
lookups (``u_bp_sel.o_sel_hold``), when none leaves. The select tables buffer their writes until
a cycle in which no lookup reads the RAM bank of the write, and they hold lookups while three or
more writes are buffered or have been made in the cycle before. Every write the hold cannot stop
then finds room: the P2 writes of the lookups already issued, the restart read and restart pair,
which the hold never stops, and the update-queue write of the last cycle without the hold.

* Direction: a block's direction update (``dir_update_t``) carries its start, its conditional
  mask ``cond``, the outcomes ``taken``, the lookup's snapshot ``snap``, the lookup's directions
  ``pred_taken`` and the lookup's ``link``, the last three as P2 wrote them into the FTQ. The
  ``link`` on ``u_hist.o_dir_upd`` is therefore the one the block's lookup used (0 for a restart
  block), never one formed again from the outcomes of the blocks retired before. The update is
  issued when some slot i of ``cond`` changes a table by what the lookup saw (``dir``), with
  outcome o:

  - ``taken[i]`` differs from o, or
  - P[i] is 0 and B[i] is not saturated toward o (3 for taken, 0 for not taken), or
  - P[i] > 0 and ``prov_ctr[i]`` is not saturated toward o (7 or 0), or
  - P[i] > 0, the provider's prediction (``prov_ctr[i] >= 4``) differs from ``alt_taken[i]``, and
    ``u[P[i]-1]`` can still move: below 3 when the provider's prediction equals o, above 0 when not.

  The update reads the base row and the four tagged entries at the block's indices (with the
  lookup's ``link``) in its first cycle and writes them in its second. P[i] and A[i] are found
  again from the rows read. Then, for each slot of ``cond`` from slot 0 up, the provider's counter
  moves one step toward o (B[i] saturating at 0 and 3, c[i] at 0 and 7), and when P[i] > 0 and the
  provider's prediction before the step differs from the alternate's, the provider entry's u moves
  one step, up when the provider's prediction equals o and down otherwise (saturating at 0 and 3).

  Then one allocation is made for the lowest slot i of ``cond`` whose ``pred_taken[i]`` differs
  from o, when P[i] < 4. If a table above P[i] holds the block's tag, the lowest such table sets
  v[i] and c[i] (4 for taken, 3 for not taken). Otherwise, if a table above P[i] has u = 0, the
  lowest such table gets a fresh entry: the block's tag, only v[i] set, c[i] as before, every other
  counter 0 and u = 0. Otherwise u of every table above P[i] moves down one step.
* Target array: when the lookup hit and the way it hit still holds the block's tag, the known slots
  take their actual types and offsets and, when the block's exit needed one, the long target and
  its slot are written. Otherwise a way is allocated: the lowest invalid way of the set, else the
  way given by a two-bit victim counter, which advances by one each time it is used (reset 0, not
  changed by the walk). A new entry holds the known slots, non-branch with offset 0 elsewhere, and a
  zero long target unless one is written. An update whose lookup missed, or whose way no longer
  holds its tag, first looks in the set as read by the update for a valid way holding its tag and
  merges into that way, so a set never holds one tag in two ways.
  Target-array results carry the entry's raw types. Masking by ``nslots`` and ``clear_slots`` is
  done in P2.
* Indirect: when the exit was an indirect jump or call that the lookup did not predict as the exit,
  or whose target differs from the predicted one, an indirect update (``ind_update_t``) carries the
  block's start, the lookup's snapshot ``ipath``, its ``ipl`` and the actual target. An exit that
  was not predicted has no predicted target, even when its target is its own fall-through. The queue forms ``ipl`` again at retirement as ``th`` of the
  start of the block that moved into the queue just before this one, blocks with ``nslots`` 0
  included, or 0 for a restart block. The update reads its set in
  its first cycle and writes one way in its second: the way that holds its tag, else the lowest
  invalid way, else the way the victim bit names. That way takes the valid bit, the tag and the
  actual target, and the victim bit then names the other way. A set thus never holds one tag in two
  ways. A wrong indirect
  target writes only the indirect table, with one exception: when the lookup predicted this exit,
  missed the indirect table (``ind_hit`` clear) and so fell back on a long target of zero, the
  block also writes the target array, with the actual target as long target and the exit's slot
  as ``long_slot``. Zero is the long target of a new entry and lies outside every PMA region, so
  it was never a target of the slot. The long target of an indirect exit is otherwise written only
  when the block writes the target array for another reason (a new or changed slot type), and that
  write also carries the actual target. For example, a block cut by a redirect before an indirect
  call that align saw teaches the target array the call's slot with the zero long target of a new
  entry. The first time the call is the exit and the indirect table misses, the block writes the
  call's actual target there, and later misses fall back on it.
* L0: written by P2 on a misselect, a fill or an override (see Misselect and override).
  Replacement: the entry with the same key if present, else the lowest-numbered invalid entry, else
  the lowest-numbered entry whose used bit is clear, or entry 0 when every used bit is set. An
  entry's used bit is set when a write is made to it and when P2 writes a pair whose claim this
  entry gave, in every case (misselect included). When every used bit is set at the start of a
  cycle, every used bit is cleared at the end of that cycle except those set in it. Used and
  confirm bits are clear after reset and the walk.
* Second-block target: for two blocks A and B that retire one after the other, when B's actual exit
  is taken through a direct call, a direct jump or a long conditional, A's lookup hit the
  target array, and B's actual next start differs from the second-block target that A's lookup saw
  (``pred_second_target``), the way of A's set that holds A's tag (found as for a merge) is
  written with B's next start as its second-block target. A second-target write never allocates a
  way, and it is dropped when no way holds A's tag. It is a target-array update
  with ``second_valid`` set and no known slot, and it enters the queue just ahead of B's own
  target-array write. When both blocks that retire in one cycle ask for the same write (the same
  A start and target), only the later one is made. A block with ``nslots`` 0 at retirement is
  passed over, being neither A nor B, so the block before it stays A. A block refetched at the
  second halfword of a 32-bit instruction in its slot 0 retires with ``nslots`` 1 although it
  delivered nothing, and it does count as A and B. The first
  block to retire after reset has no A.
* Select replacement: when B's alternate outcome happened (``alt_hit``: a redirect cut B at
  ``alt.slot``, the instruction there executed, and its direction was ``alt.taken``) and that
  slot's counter flips with it (P[c] = 0 and B[c] is 2 for a not-taken outcome or 1 for a taken
  one, or P[c] > 0 and ``prov_ctr[c]`` is 4 for not taken or 3 for taken, all as B's lookup saw
  them), A's select entry ``sel_key_of(A.start, A.snap, A.link)`` (``A.link`` being the link of A's
  lookup, as the FTQ kept it) is written with ``alt.repl`` with its valid bit clear, count 0 and
  the tag ``sel_tag_of(A.start, u)``, u being A's actual history update (every other field
  zero when FP'(B) exits through an indirect call or jump). A's actual update has ``taken`` set
  when A's actual exit is taken, and its ``nt_count`` is the number of A's executed conditional
  branches that were not taken (slots at or below the exit, or below ``nslots`` without one, whose
  type as align and decode found it, or as predicted where they found none, is conditional). The
  write does not read the entry and never decays it. When that code is ``SEL_LONG``,
  A's second-block target is also written with ``alt.repl_next`` under the rule above. When B's
  actual exit calls for a second-block target write of A as well (a taken long conditional at
  ``alt.slot``), one write is made, with B's actual next start. After a loop exit or another
  branch that changed its mind, the next pair predicted from A then holds B alone instead of
  misselecting, and its fill sets the valid bit when FP(B) gives the code written.

The select writes of the update queue appear on ``u_hist.o_sel_upd`` in the cycle they are made and
are seen by every lookup issued after it.

Internal redirects
------------------

Align and decode raise ``int_redirect_t``. ``slot`` names the instruction at which the block is
cut. With ``refetch`` clear the instruction executes: its history bit (``taken``) and stack action
(``ras_op``) apply and the restart is at ``target``. With ``refetch`` set the instruction does not
count and fetch restarts at it. ``clear_slots`` (0, 1 or 2) makes the restart block's first slots
non-branch for its first prediction, so a false exit in a block's first instruction cannot repeat.

Align redirects in these cases:

* an unpredicted direct jump before the exit: cut at the jump, taken, target the jump's target;
* a predicted control-transfer slot that holds none (false slot) that is the exit: refetch at the
  start of the instruction holding the slot, ``clear_slots`` its length in halfwords;
* conditionals before the exit that differ from the predicted ones (an unknown conditional or a
  false conditional slot): cut at the exit (or at the last slot when falling through) with the
  predicted outcome and target, so history is rebuilt with the actual count;
* an exit whose actual stack action differs from the predicted one (a jump that became a call):
  cut at the exit with the actual action.

Decode redirects when the target of a direct branch or jump at a block's exit differs from the
predicted one: cut at it, taken, the computed target.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - ITLB miss
     - The block waits. The ITLB requests the L2 TLB, fills and the lookup repeats
   * - L2 TLB fault, X clear, U check failed
     - First instruction of the block delivered with cause 12, fetch stops
   * - PMP or PMA failure
     - First instruction of the block delivered with cause 1, fetch stops
   * - AXI error response
     - Line not installed, first instruction of the waiting block with a halfword in that line
       delivered with cause 1 (``upper`` set when only its second half lies there), fetch stops
   * - Fault on the second half of a straddling instruction only
     - That instruction delivered with the second half's cause and ``upper`` set
   * - Data or tag parity error, multiple hit
     - The way is invalidated and the line refetched. The ``parity`` event pulses. Software never
       sees it
   * - Illegal instruction
     - Cause 2 on that micro-op, fetch continues

After a delivered fault (causes 1 and 12) no further micro-op is delivered until a redirect.

Cache parity
~~~~~~~~~~~~

Every 32-bit word of a cache line has an even parity bit (the XOR of the word), and every way's tag
has one over its physical page number. Both are written when the line is installed. Each read of
the cache checks the tag parity of every valid way of the set, and the data parity of every word of
every valid way in each half-line read. A way with a tag or data parity error is invalidated, and
so are both ways when two valid ways hold the same tag. When the access would have hit in such a
way, it is a miss instead, and the line is refilled over AXI through the normal miss path. The
delivered instructions are therefore always the memory contents. ``o_events.parity`` is high for one
cycle in each cycle in which at least one way is invalidated this way.

The parity bits are kept in the tag rows, beside the tags, so one tag bank read brings the tags,
their parity and the data parity of the half-lines read with them. A tag row holds the four ways
of one set:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Contents
   * - 44W+43:44W
     - Physical page number (address bits 55:12) of way W
   * - 176+W
     - Tag parity of way W
   * - 191:180
     - Unused, written as zero by an install
   * - 192+16W+i
     - Data parity of word i of way W's line (bits 32i+31:32i of the 512-bit line, so words 0
       to 7 are half-line 0 and words 8 to 15 half-line 1)

A half-line is written whole and has no room for parity, so the data parity cannot sit beside
the data. An install already reads the tag row of its set one cycle ahead and rewrites the whole
row, so it writes the new way's tag, tag parity and data parity in that write and copies the
other ways' bits unchanged. The data banks of a line sit under the tag bank of its set, and every
half-line read also reads that tag bank at the same row, so the data parity arrives in the same
cycle as the data.

Tests inject errors by flipping bits in the array contents, which are the ``mem`` arrays of the
macro models in rtl/macros. The data of bank B (address bits 7:5), way W and row R (address bits
13:8) is ``u_icache.u_data.g_bank[B].g_way[W].u_ram.g_macros.g_row[0].g_col[0].g_fakeram7_64x256.u_macro.mem[R]``,
a 256-bit half-line with its byte k in bits 8k+7:8k. The tag row of set S (address bits 13:6) is
``u_icache.u_data.g_tag_bank[S[1:0]].u_ram.g_macros.g_row[0].g_col[0].g_fakeram7_64x256.u_macro.mem[S[7:2]]``,
laid out as in the table above. Testbenches reach both through the functions ``data_read``,
``data_write``, ``tag_read`` and ``tag_write`` of dv/tb/lk_icache_arrays.sv, which is bound into
``lk_icache``. The gate-level run has no parity injection, because synthesis replaces these
arrays by macro instances. A flipped bit of a valid way's tag, data, tag parity or data parity is
an error, and a flipped bit in 191:180 is not. For example, flipping bit 192+16+9 of the tag row of set S
makes way 1 bad for a read of half-line 1 of set S, and for no read of half-line 0.

Observation points
------------------

The testbench observes these unit ports by hierarchical reference. They are part of this
specification.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Port
     - What it shows
   * - ``u_ftq.i_p2_pred[k]``
     - Every predicted block as it is written into the FTQ, with the history snapshot its lookup
       used. For both blocks of a restart pair the snapshot is the restored history.
   * - ``u_ftq.o_wr_idx``
     - The FTQ index that block is written to
   * - ``u_ras_ind.o_ras_top``
     - The three entries on top of the speculative return stack. In the cycle the first block
       after a redirect is written into the FTQ, they show the stack as recovered.
   * - ``u_hist.o_redirect``
     - The redirect that won arbitration
   * - ``u_hist.o_dir_upd``, ``u_hist.o_btb_upd``, ``u_hist.o_ind_upd``
     - The table updates, in the cycle they start (read in that cycle). Lookups issued in later
       cycles see them
   * - ``u_btb.i_l0_write``
     - L0 writes
   * - ``u_hist.o_p2_snap[k]``
     - The history snapshot of block k of the pair in P2, which that block carries when it is
       written into the FTQ in that cycle
   * - ``u_hist.o_p2``
     - The pair in P2, with the block it was predicted from and the select key that chose B2
   * - ``u_bp_sel.o_sel[k]``
     - The select entry of block k of the pair in P2, as read in P1
   * - ``u_bp_sel.o_correct``
     - A misselect or override, with the pair P0 takes in that cycle
   * - ``u_bp_sel.o_sel_write``, ``u_hist.o_sel_upd``
     - Select writes from P2 (misselect and fill) and from the update queue
   * - ``u_hist.o_retire_ready``, ``u_ftq.o_stall``
     - The update queue taking retired blocks, and the predictor held by a full FTQ
   * - ``u_hist.o_pred_enable``, ``u_hist.o_l0_enable``, ``u_hist.o_dual_enable``
     - The front-end control register's predictor, L0 and dual-block bits as the predictor uses
       them
   * - ``u_hist.i_align_redirect``, ``u_hist.i_dec_redirect``
     - The align and decode redirects as raised, before arbitration

Recovered state
~~~~~~~~~~~~~~~

The whole global history, both path histories and every return-stack entry can be read from the
signals below, so that a testbench can compare them after each redirect with the values
recomputed from the committed path (see History and Return stack). The two views are
simulation-only signals, which synthesis leaves out. The gate-level netlist keeps only the unit
boundaries, so the gate-level run has none of these signals.

.. list-table::
   :header-rows: 1
   :widths: 36 10 54

   * - Signal
     - Bits
     - Content
   * - ``u_hist.u_ghist.history_view``
     - 160
     - The global history that the tagged tables use. Bit 0 is the newest history bit and bit
       159 the oldest, so bit i is the i-th bit before the newest, in the order of History. Every
       bit is meaningful. Bits not yet shifted in since reset read zero
   * - ``u_hist.u_ghist.ptr_r``
     - 9
     - The number of history bits shifted in since reset, modulo 512 (0 after reset). It equals
       ``snap.ptr`` of the restart block
   * - ``u_hist.u_ghist.held_r.snap.phist``
     - 32
     - The whole path history, newest target bits in bits 1:0
   * - ``u_hist.u_ghist.held_r.snap.ipath``
     - 20
     - The whole indirect path history
   * - ``u_ras_ind.u_stack.stack_view[p]``
     - 32 x 40
     - Entry p of the circular return stack, p = 0 to 31, with the actions of every in-flight
       block applied
   * - ``u_ras_ind.u_stack.spec_ptr_r``
     - 5
     - The top pointer, the position of the top entry (0 after reset)

A redirect shown on ``u_hist.o_redirect`` in cycle t recovers history and stack at the end of
cycle t + 1. From cycle t + 2 the signals hold the recovered values, and they hold them up to and
including the cycle in which the first block after the redirect is written into the FTQ
(``u_ftq.i_p2_pred[0]``), because they change only at a recovery and at an FTQ write from P2
(whose stack actions are applied at the end of the write cycle). A later redirect that arrives
before that write replaces them from its own cycle t + 2. A redirect during the reset walk
recovers nothing, so the signals keep their reset values, which are all zero.

The recovered values are those of the committed path up to and including the instruction the
redirect names, when it executes (see Back-end redirect and Internal redirects). For the stack
this is the circular array of Return stack itself: the pointer starts at 0, a push advances it by
one and then writes, a pop moves it back by one and a pop-then-push writes at the pointer. The
stack has no depth count, so all 32 entries and the pointer are compared, and an entry that was
popped keeps its value until a push overwrites it. Entry d below the top is
``stack_view[(spec_ptr_r - d) mod 32]``, which for d below 3 equals ``u_ras_ind.o_ras_top.top[d]``
in the FTQ write cycle. For example, after reset and three calls that retire, followed by a
return whose redirect names it, ``spec_ptr_r`` is 2 and ``stack_view[1]`` to ``stack_view[3]``
hold the three return addresses.

Unit rules
----------

These rules settle cases at the unit boundaries that the sections above leave open.

Redirect and restart
~~~~~~~~~~~~~~~~~~~~

* Only back-end targets are checked for being canonical. Align and decode targets are 40-bit PCs
  that the fetch path faults like any other address.
* A bad restart still takes the FTQ entry after the named block, as an empty block with a recovery
  entry, so the back end can name the fault micro-op (slot 0) in its trap redirect.
* For ``RD_TRAP`` with ``after`` set, the named instruction adds its history bit and path bits only
  when it is the block's current exit. Its stack action is applied the same way.
* The recovery stack action of a back-end redirect is found from the FTQ's actual slot type one
  cycle after the redirect (``o_ras_recover``), so ``o_redirect.ras_op`` is non-branch for back-end
  redirects.
* A back-end redirect during the reset walk names no live block. It replaces the boot address and
  privilege and is otherwise ignored.
* A retire that names a block older than one already retired is ignored.
* A restart reads its restart select entry in the ``o_restart`` cycle. The restart pair's P0 is in
  the cycle after ``o_restart``, and its FTQ write three cycles after ``o_restart``. A held restart
  (no free FTQ entry at the redirect) follows the same timing from the cycle in which
  ``o_restart`` is raised.
* The ``override`` event pulses one cycle after the P2 correction it counts.

Fetch
~~~~~

* A restart flushes the fetch queue. A bad restart fetches nothing. ``o_fetch_ready`` and
  ``o_probe_ready`` are low in a redirect or restart cycle.
* A pair moves to align whole, and block 1 never goes out ahead of block 0. The restart entry is
  the one exception. Fetch takes its block 0 from the restart itself, and when P2 writes the entry
  with two blocks, block 1 follows alone, as a group of one block that names position 1, after the
  restart block and before the next entry.
* A miss that finds its line's buffer in the two install cycles re-reads the cache instead of
  joining. A miss that finds no free buffer re-reads until one frees.
* Replacement is tree pseudo-LRU with invalid ways first (lowest invalid way). It is updated by
  every fetch hit in pair order, one cycle after the hit, and then by each install. Probe hits do
  not update it.
* An ITLB fault sets every slot of the block to that fault. An AXI error sets ``FAULT_ACCESS`` on
  the valid slots that come from the bad line.
* While ``o_block[k].valid`` is high, every halfword ``o_block[k].half[i]`` is known. It holds the
  memory contents when its half-line was read from a valid way or taken from a fill without an AXI
  error, and zero otherwise: in the slots that come from a half-line whose ITLB lookup faulted,
  from a line whose fill returned an AXI error, or from past the end of the page (``half_valid[i]``
  low). For example, a block at 0x4000_0ff8 has four valid slots and zero in slots 4 to 15, and a
  block whose ITLB lookup faults has zero in all 16. Align therefore never parses an unknown
  halfword. The halfwords of a block whose valid is low are not defined.
* Probes are dropped on a redirect. A probe never joins or waits on a fill buffer.
* The parity check runs in the cycle the arrays' read data arrives (F1), for fetch reads and probe
  tag reads alike, and does not wait for the translation: a read whose ITLB lookup misses or
  faults, or which a redirect squashes, still invalidates the bad ways it finds. Probes check tag
  parity and multiple hits only. A way found bad by any half-line read misses for every half-line
  of its set read in that cycle. ``o_events.parity`` is high in the cycle after the check, the
  first cycle in which the way reads invalid. The tag row that an install reads before rewriting
  it is not checked.
* Two physical ranges pass the PMA check: 0x0000_1000 to 0x0000_1FFF and 0x8000_0000 to
  0xFFFF_FFFF. A fetch from any other address fails it with cause 1.
* In S or U mode an address that matches no PMP entry takes an access fault. After reset every PMP
  entry is off, so software programs PMP before it leaves M-mode. PMP has a granularity of 4 KiB
  (G = 10), so TOR bounds drop address bits 11:0 and a NAPOT region covers at least one page. NA4
  matches the 4 KiB page that holds the address.
* A lookup with valid low returns no hit. A miss whose page is already outstanding is accepted
  without a new request. A request carries the ASID at the time the miss was accepted.
* A fill that overlaps an existing ITLB entry replaces it and removes every other overlapping entry.
  Otherwise it takes the lowest-numbered invalid entry, and with every entry valid the entry named
  by a five-bit victim counter, which advances by one each time it is used (reset 0).
  A misaligned superpage leaf is a page fault. It is handled as a fault response, with its record
  set in the response cycle, and it covers no miss as a leaf would. Fault records are kept per request ID, tagged with
  the ASID, and cleared by any redirect or by a fill of the same page.

Ports between units
~~~~~~~~~~~~~~~~~~~

These rules place a few reads at a unit boundary so that the path leaves a register of the driving
unit. None of them moves a cycle at the top ports, and the observation points keep their values in
every cycle for which they are specified.

* lk_btb gives the target array's result at the end of P1 (``o_p1_result``, one per block, with
  ``o_p1_valid``), in the cycle after the pair's P0. lk_bp_sel registers each block's result when
  its valid bit is set and works on the register in P2. Only the hit bits of that register are
  reset. lk_bp_dir gives its direction records the same way (``o_p1_dir``, ``o_p1_valid``), and
  lk_bp_sel registers them without a reset.
* The L0 forms its lookup key from ``o_p0`` of lk_hist and registers it, so the key it compares in
  P1 is that of the pair in lk_hist's P1. ``o_l0.hit`` is the match of that key, valid in the
  cycle after any P0 lookup that issued. It does not include the L0 enable bit or a redirect in
  the P1 cycle, and lk_hist takes a hit only when its P1 is valid, no redirect wins and the L0 is
  enabled.
* ``o_p1`` of lk_hist is its P1 register. A winning redirect drops the pair in P1 at lk_hist's P2
  register, not at ``o_p1``, so the P1 registers of lk_btb and lk_bp_sel take that pair as well.
  No pair follows it into P2, and ``u_bp_sel.o_sel`` shows its select entries in the next cycle,
  which holds no pair in P2. ``o_p2`` still drops the pair in P2 in the redirect cycle.
* The FTQ registers the FTQ index of every cycle's redirect (``i_redirect.ftq``, valid or not),
  and ``o_hist_rd`` shows the block it names in the next cycle, with the truncation that the
  redirect wrote. lk_hist reads it in the cycle after a redirect.
* lk_hist names a bad restart's block to lk_ras_ind from registers (``o_ras_bad_restart``, type
  ``ras_bad_t`` with ``valid`` and ``ftq``), in the cycle after the bad ``o_restart``. That is the
  cycle in which lk_hist writes the block's recovery entry and, for a restart that goes at once,
  the cycle of its redirect's stack recovery. lk_ras_ind (``i_bad_restart``) writes the block's
  checkpoint from its stack pointers as that cycle leaves them. No stack action from P2 comes in
  that cycle.
* The cache shows the FTQ indices of the entry behind its head (``o_next_ftq``, one per block) in
  every cycle. When a pair leaves the cache and a pair is presented in the next cycle, that pair
  carries these indices. Align reads the FTQ in the cycle a pair is at its input, with an index
  from its own register: the indices of its input pair, loaded in every cycle in which it takes
  no pair, or the cache's ``o_next_ftq`` after a cycle in which it took one. A block that waits
  in A2 for its prediction reads with its own index, as before.

Align and decode
~~~~~~~~~~~~~~~~

* ``o_redirect`` and ``o_actual`` of align come from registers, one cycle after the block is
  written into the buffer. After raising a redirect, or after writing a faulted instruction, align
  drops every block until the next redirect.
* A fence.i (opcode 0001111, funct3 001) ends what align writes. The back end redirects at every
  fence.i it executes, and whatever is fetched behind one is discarded and comes from a cache that
  the redirect invalidates, so align does not look past it. When a fence.i ends at or before a
  block's predicted exit slot (or the block falls through), and no unpredicted direct jump or
  faulted instruction comes before it, the block is cut after the fence.i and raises no
  redirect, whatever its conditionals, exit or stack action would give. ``known`` then ends with
  the fence.i. Until the next redirect align drops every block it takes, as after a fault, and
  from the cycle after the one in which it writes the block holding the fence.i its ready to the
  cache is low. A block taken in that write cycle itself is therefore the only one taken, and it
  is dropped.
* An align redirect keeps the instruction buffer (everything in it is older). Back-end and decode
  redirects flush it.
* For a false exit, ``known`` also covers the slots of the instruction holding the exit, so the
  retire update clears the false type. A block that falls through is known through its last slot.
  After a fault, ``known`` stops before the faulted instruction.
* A faulted instruction counts as a non-branch. An unpredicted indirect jump or return before the
  exit is not redirected by align, the back end resolves it.
* A jump cut by align as an unpredicted jump is delivered with ``is_exit`` set and ``pred_next`` its
  target.
* A bundle with a target mismatch leaves decode cut after the mismatching branch. Decode raises
  its redirect from a register one cycle after that bundle first appears at its output, and drops
  its input in both cycles.
* A lane with a fetch fault ends its bundle, and decode then takes nothing until a back-end
  redirect. The bad-restart micro-op waits until the output register is empty.
* A micro-op with ``exc.valid`` has class ``UOP_ILLEGAL`` and every register valid flag clear.
  Register valid flags mark the registers that the instruction reads or writes, x0 included.
  ecall, ebreak, mret, sret, wfi, fence and fence.i set none, sfence.vma sets rs1 and rs2, LR and
  the FP instructions with one source (fsqrt, conversions, moves and fclass) set no rs2, and the
  CSR immediate forms set no rs1. ``rd``, ``rs1``, ``rs2``, ``rs3``, ``funct3`` and ``funct7``
  are the raw fields of the expanded instruction. Reserved rounding modes 101 and 110 are illegal
  on every instruction with an rm field. The all-zero halfword and c.addi16sp with a zero
  immediate are illegal.
