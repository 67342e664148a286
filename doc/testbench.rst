Top-level testbench
===================

``tb_ifu`` runs lk_ifu against three models: a back end that checks and resolves every delivered
micro-op from the golden trace (``lk_be_bfm``), the AXI4 memory behind the refill port
(``lk_axi_mem_bfm``) and the L2 TLB that walks the image's Sv39 tables (``lk_l2tlb_bfm``).
``lk_ifu_mon`` watches the ports. The expected behaviour comes from the golden trace and from
doc/interface.rst only, never from the design.

Both top-level testbenches are built from one body, ``dv/tb/lk_tb_driver.svh``. It holds the
DUT, the three models, the port and meeting monitors, the predictor reference model and the
reset sequence. ``tb_ifu`` and the gate-level ``tb_ifu_gate`` (``dv/gls``) each include it at
the top of their module, so the instance names (``u_dut``, ``u_be``, ``u_mem``) are the same in
both, and each then adds its own checkers. The files they share are listed once, in
``dv/tb_common.f``, which ``dv/tb.f`` and ``dv/gls/gls.f`` both read. The DUT instance is the same
text for both, because the netlist keeps the port names of lk_ifu.

The checkers read the unit ports (``u_ftq.i_p2_pred``, ``u_hist.o_p2`` and the others) through
signals of the RTL's types, because the netlist with its units kept has these ports too, each as
a flat vector. A width that differs stops the run at time zero. Only ``tb_ifu`` adds the
recovery monitor and the parity injector, which read state inside the units, the rate,
override, fence.i and branch-profile monitors, which only report figures, and the update room
checker, which reads the unit ports in the RTL's types. The gate-level
testbench adds its unknown-value monitor and the start-state checker generated from the netlist.

Back end
--------

The back end accepts bundles under random backpressure (``STALL`` percent of cycles with
``i_uop_ready`` low, from its own generator seeded by ``SEED``). Every accepted lane on the correct
path must carry the PC and encoding of the next instruction of the trace (``raw[15:0]`` and ``rvc``
for a compressed one). The first difference, a lost or a duplicated instruction, stops the run with
the expected and seen instruction, the trace line and the cycle.

Each accepted instruction is then resolved from the trace. An instruction that needs a redirect
makes the back end ignore every younger lane until that redirect has been sent, ``RESOLVE`` cycles
after acceptance. The redirect target and privilege are always those of the next I line.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Instruction in the trace
     - Back-end action
   * - ``pred_next`` differs from the next PC
     - ``RD_BRANCH``, ``taken`` set when the next PC is not ``pc`` plus the length
   * - A jal, jalr or conditional branch whose target is its own fall-through (compressed forms
       included)
     - ``RD_BRANCH`` whatever ``pred_next`` is, with ``taken`` set for a jump and clear for a
       conditional branch
   * - ecall, ebreak, c.ebreak, or a non-control instruction followed by an unexpected PC
       (an illegal instruction)
     - ``RD_TRAP``. Only these may carry ``exc.valid``
   * - mret, sret
     - ``RD_TRAP_RET``
   * - fence.i
     - The P lines go into the memory model when it retires, then ``RD_FENCE_I``
   * - sfence.vma
     - ``RD_SFENCE``. A register operand other than x0 is unknown to the back end, so it is sent
       as a flush of everything, which the specification allows as a superset
   * - A C line follows
     - The CSR write port at retirement (satp also goes to the L2 TLB model), then ``RD_BRANCH``
       with ``taken`` clear one cycle later

The start-up code reaches ``lk_exit`` after ``main`` returns through a c.j to the next
instruction, so every run that ends its program has one redirect of the second kind.
``false_half.S``, ``pair_drop_align.S``, ``parity_fence_cycle.S``, ``sel_washed.S`` and
``misselect_full.S`` also hold many jumps to the next instruction, and their runs get a back-end
redirect at each.

Instructions retire in order ``RESOLVE`` cycles after acceptance. A block is named on
``i_retire_ftq`` once an instruction of a younger block has retired, or once the redirect that
truncates it has been sent. A block cut by a trap is named only with a younger block.

Interrupts come every ``IRQ_EVERY`` cycles when no redirect is pending. The trap names the oldest
accepted instruction that has not retired, and everything from it on is replayed after the handler.
When the back end holds nothing it names the youngest retired instruction with ``after`` set. With
``+IRQ_PROGRESS`` the interval counts from the handler's mret, and an interrupt also waits until an
instruction of the program has retired since the previous one. Without it an interval shorter than
the handler's round trip takes the interrupt again at the same instruction before it retires, and
the run makes no progress (seen with ``IRQ_EVERY`` 62 to 72, ``RESOLVE=30`` and ``L2_LAT=80``). The
extreme soak draws set it. With ``+FOLLOW_EVERY=N`` an interrupt also follows every N-th branch
redirect, ``FOLLOW_GAP`` cycles after it (default 1), when no redirect is pending and no handler
runs. The branch has then retired, so the interrupt names it with ``after`` set, and the runs count
these on the ``COVER`` line (``follow_irqs``). With ``+IRQ_AT_PC=list`` (hex addresses, comma
separated) an interrupt also names every instance of an instruction at one of these addresses once
it has been accepted, when no redirect is pending and no handler runs. The older instructions held
retire first, so the trap names the aimed one, and the instance that the handler returns to is not
stopped again. With ``+IRQ_AT_ONCE`` each address takes only its first aimed interrupt, and that
interrupt is also sent while a younger branch waits for its redirect. The branch is then replayed
after the handler with everything else held, as a back end that traps at its oldest instruction
would do. The runs count these on the ``COVER`` line (``aimed_irqs``). The handler is the ELF symbol
``lk_irq_entry`` when the kernel has one, otherwise four straight-line words that the testbench
places at 0x8007_0000 (nop, c.nop, nop, c.nop, mret). Its instructions are checked against the
memory image up to the mret, which returns to the interrupted PC and privilege with ``RD_TRAP_RET``.

Some runs take bad restarts, redirects to a target that is not canonical, and then trap at the
fault micro-op as a back end would. With ``+BAD_RESTART_EVERY=N`` an interrupt is taken N cycles
after the previous trap at a fault micro-op, when no redirect is pending, with the vector
``+BAD_TARGET`` (0x80_0000_0000 by default) plus a random even offset below 4 KiB. The target must
have bit 39 set and bit 38 clear, so it is canonical in neither mode. The interrupt names what an
ordinary one names, and the instructions held are replayed later. The next micro-op taken must be
the fault micro-op, alone in lane 0, with ``pc`` the whole target, cause 1 (the vector is in
M-mode) and slot 0 at position 0 of the FTQ entry after the named block. Nothing may follow it.
``+FAULT_TRAP_GAP`` cycles after it is taken (4 by default) the back end sends ``RD_TRAP`` naming
it, with ``after`` clear, back to the interrupted instruction and its privilege. With
``+BAD_RESTART_WALK=N`` one such redirect is sent in cycle N after reset, which must lie within
the walk (N at most 1,024). It names no live block, its fault micro-op's FTQ entry is not checked
because the specification does not give it, and its trap returns to the first instruction of the
trace in M-mode. The runs count the bad restarts, fault micro-ops and traps on the ``COVER`` line
(``bad_restarts``, ``fault_uops``, ``fault_traps``), with the state checks below, and
``+REQUIRE_FAULT_TRAPS=N`` fails a run with fewer than N whole-state checks after a trap at a
fault micro-op (``fault_trap_checks``).

Some runs send a redirect before its time, to meet a given cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Plusarg
     - Redirect
   * - ``+AIM_MISSELECT=N``
     - At most one every N cycles, in a cycle in which ``u_hist.o_p2`` holds a pair with a
       second block whose first block has misselected before (the last 16 such starts are
       kept). The pair is sampled at the falling edge, because P2 drops it once the redirect
       arrives. A cycle in which an align or decode redirect wins is left alone
   * - ``+AFTER_INTERNAL=N``
     - In the cycle after every N-th align or decode redirect that won (``u_hist.o_redirect``)
   * - ``+AT_WRONG_TARGET=N``
     - In the cycle in which every N-th bundle with a wrong direct target first shows at the
       output: a lane holds a jal or conditional branch whose ``pred_next`` is neither the
       next instruction nor its own target, and the bundle was not waiting there in the cycle
       before. The bundle is judged at the falling edge. Decode would raise its own redirect
       for it in the next cycle. A cycle in which an align redirect wins is left alone
   * - ``+DECOY_EVERY=N``
     - One cycle before every N-th branch redirect, a ``RD_BRANCH`` naming the youngest
       wrong-path micro-op accepted, taken to a target up to 126 bytes after it. The older
       branch's redirect in the next cycle discards it
   * - ``+FENCE_LEAD``
     - One cycle before every fence.i redirect, a ``RD_BRANCH`` at the same fence.i to the next
       instruction, so fetch reads that line in the fence.i cycle

An early redirect of the first three kinds is the pending branch redirect, or else a refetch
(``RD_BRANCH``) after the youngest instruction held, or else, when the back end holds nothing, an
interrupt after the youngest retired instruction. Whatever the back end holds retires when it is
sent. The next one waits until a new instruction of the program has been accepted, because a refetch
restarts in front of the align or decode redirect it follows, or of the bundle it met, and the two
would otherwise meet again for ever. Only the pending redirect and the interrupt change what the
golden path expects next.

Committed path
--------------

``lk_commit_model`` recomputes global history, path history, the indirect path history ``ipath``
and the 32-entry return stack from the instructions as they retire, by the rules of the
specification's History and Return stack sections. It also counts the history bits shifted in
since reset (modulo 512) for the history pointer. Traps and interrupts that do not let the named
instruction execute leave it out, and mret and sret add nothing because they are not control
transfers. The stack is kept as the specification's circular array, so past 32 nested calls the
oldest entries are overwritten and a popped entry keeps its value.

The trace gives no outcome for a conditional branch whose target is the next instruction. The
model takes it as not taken, and the back end sends its redirect with ``taken`` clear to match,
whichever way the branch went. This is a limit of the testbench: no run checks that the front
end applies the actual direction of such a branch to its history and tables. ``self_fall.S``
holds such branches, and so does the pattern block of ``sel_history.S``, whose branch was meant
to write a bit of the pass count into the history. In these runs that bit is always 0.

The test ``commit_model``
(``tb_lk_commit_model``) runs the model on hand-worked cases of these rules: the three calls and
return of the specification's example, a pop-then-push, jumps without a stack action, 33 nested
calls and their returns, the history pointer past 512 bits and a return with nothing pushed.

After every back-end redirect, and after reset, the first block written into the FTQ
(``u_ftq.i_p2_pred[0]``) must start at the redirect target and carry the model's path history,
``ipath`` and index and tag folds, and ``u_ras_ind.o_ras_top`` must show the model's three top
entries (``top[0]`` taken as the top of the stack). A run that made no such comparison fails.

In the same cycle the whole recovered state is compared with the model (``lk_recover_mon``
samples the specification's views of it in the middle of every cycle):

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Signal
     - Compared with
   * - ``u_hist.u_ghist.history_view``
     - The 160 newest committed history bits
   * - ``u_hist.u_ghist.ptr_r``
     - The number of committed history bits since reset, modulo 512
   * - ``u_hist.u_ghist.held_r.snap.phist`` and ``.ipath``
     - The committed path history and ``ipath``
   * - ``u_ras_ind.u_stack.stack_view[p]``, p = 0 to 31
     - Position p of the committed circular stack
   * - ``u_ras_ind.u_stack.spec_ptr_r``
     - The committed top pointer

The model's state is two-state, so a view with an unknown bit would read as zero and could match
a cleared stack. The monitor therefore names every view with an unknown bit, and any such view
fails the comparison.

A bad restart writes no block, so its own recovery is compared when the back end sends the trap
at its fault micro-op (``bad_restart_checks``). The specification's views then still hold the
state the bad restart recovered, which is the committed path up to the instruction it named. The
trap recovers the same state, because the fault micro-op does not execute, and the first block
after it gets the checks above.

Align and decode redirects name instructions that the back end has not yet retired, and many of
them lie on a wrong path. For these the monitor keeps the state it sees in the cycle the first
block after the redirect is written, with that block's FTQ index and start. When the first
instruction the back end retires from that block starts at the block's start, the model holds
the committed path up to the instruction before it, which is what the recovery must have
restored, whether the named instruction executed (the restart is at its target) or was refetched
(the restart is at the instruction itself). The state is compared then. A restart block from
which no instruction retires, because it lay on a wrong path, an interrupt replayed its
instructions or a later redirect cut it, is dropped when its FTQ entry is written again. So is a
restart block whose first instruction is a 32-bit one that ends in the next block, and one whose
first retired instruction does not start at the block's start.

Every run prints the comparisons on a ``RECOVER`` line, split by back-end redirects, align and
decode redirects and reset, with the count of restart blocks dropped. A run with no whole-state
comparison after a redirect fails. The gate-level testbench has no views of the state and makes
only the first-block check.

Predictor reference model
-------------------------

``lk_pred_monitor`` holds a transaction-level model (``lk_pred_model``) of the base and tagged
direction tables, the target array, the indirect table, the select tables and the L0. The same
monitor runs in ``tb_ifu`` and in the predictor cluster testbench ``tb_pred``. Every pair in P2
that is written into the FTQ is compared with the model:

* the select entry of each block, as read in P1 (``u_bp_sel.o_sel``);
* both blocks as written (``u_ftq.i_p2_pred``), field by field with ``dir``, ``second_target``
  and ``alt``, for the same start, snapshot, ``clear_slots``, fectl bit 0 and stack top, and
  ``dir.link`` against the link the model forms for the lookup;
* the misselect, fill or override decision with its correction pair (``u_bp_sel.o_correct``);
* the select write (``u_bp_sel.o_sel_write``) and the L0 write (``u_btb.i_l0_write``).

P2 makes no correction, select write or L0 write in a cycle without an FTQ write.

The monitor also follows the pair due in P2 in the next cycle. Without a correction it is the pair
the L0 put into P1 behind the pair just written, and after a correction it is the correction pair,
two cycles later. A pair held by the FTQ stall on the way is not followed. Every followed pair must
then appear on ``u_hist.o_p2`` with the snapshots of the two-block lag on ``u_hist.o_p2_snap``, and
whether the model judges it a misselect must agree with P2's decision. When a back-end or align
redirect wins in the cycle such a pair is due, P2 shows no valid pair, but ``o_p2_snap`` still shows
its snapshots, and the monitor asks the model whether the pair would have misselected. A restart
pair follows no written pair, so when a redirect wins three cycles after a restart, the monitor
forms the restart pair again from the restart select entry as the restart read it and judges it the
same way. Every restart pair with a second block that does reach P2 checks that judgement against
P2's decision. If it would have, the pair must leave no trace. Up to the restart pair's FTQ write P2
makes no correction, select write or L0 write, and the restart block stands at the redirect target
in the entry after the named block. Its history must pass the fold check against the committed path
(back end) or the trace back to the named block (align). Each such pair is counted as
``dropped_misselect_be`` or ``dropped_misselect_align``.

The model forms each select key with its own function, from the block, its snapshot and the ``link``
it forms for the block's lookup (0 for a restart key), and checks that a pair carries the key of the
block it was predicted from. A select entry keeps its code, confidence count and tag while invalid,
so the entry read and the select write are compared on the valid bit, the count, the tag, the code,
line, offset and update. An entry matches a block X when its tag is 0 or the tag of X's start with
the history update of X's full prediction, and a restart read matches with the tag of the target
and the zero update. The count expected of a P2 select write follows the specification's Select
writes, from the entry as that block's lookup read it. For example, a fill that finds the entry's code again with B1 firm
writes the count plus one (at most 7). The valid bit is expected set when the count written reaches the level, 7 for ordinary
and for restart pairs, which the model holds as its own constants. A correct pair makes no select
write. The model judges firmness from its own prediction of B1: no conditional slot up to the exit
(every one when B1 falls through) may have a tagged provider with counter 3 or 4 or the base table
as provider with counter 1 or 2. An update-queue select write must have its valid bit clear, a count
of 0 and the tag of A's start with A's actual history update. The monitor counts that update
from the conditional slots that align and decode found in the retired block up to its exit, and ``tb_pred`` from the
instructions A executed. A block's replacement selector (``alt.repl``) is a code, so it is
compared without its count.

The model keeps the last block P2 wrote, with its L0 key and full prediction, because the next
pair was predicted from it. A pair's ``pred_start`` must name that block. A misselect or a fill
writes the L0 entry under that block's key, and the pair written there has a second block only
when the select code just written gives one (a valid code, and for ``SEL_LONG`` only when that
block hit the target array). A fill is due only when that block did not exit through an indirect
call or jump, and no pair has a second block after a block that did. The monitor forms L0 keys
with its own function, bits 12:1 of the pair's ``pred_start`` folded into bits 39:28 of the start.
The model also keeps the L0's confirm and used bits, which decide whether a write is made and where
it goes. The entry that gave a claim is the one the claim's lookup hit, unless the write of that
lookup cycle went to it, and only pairs that P2 writes into the FTQ set these bits.

The model takes the writes as the design makes them. The updates at ``u_hist.o_dir_upd``,
``o_btb_upd`` and ``o_ind_upd`` count for lookups from the cycle after they start, which reach P2
in the third cycle after the start. Select writes from P2 and from the update queue
(``u_hist.o_sel_upd``) count from the third cycle as well, and L0 writes from the second, so an L0
write is seen by the L0 read of the next cycle. No update may start in a cycle in which a second
block is looked up, since both read the same RAM copy. The L0's claim is read with
the fectl bits of the cycle in which the pair was in P1, and while fectl bit 2 is set the claimed
pair has no second block. A new target-array entry starts with zero long and second-block targets,
so the model knows every target it predicts. Should one still be unknown, a decision that depends
on it is taken from the design, and the report counts these. The model also counts three
corners of its own tables, printed on the monitor's ``corners`` line: P2 fills whose select entry
was all zero and matched a fall-through code with update zero, target-array writes that change no
slot type and put an indirect exit's target over a long conditional's, and u aging in each tagged
table. The first two reach ``lk_meet_mon`` as ``zero_sel_fills`` and ``ind_over_cond``.

A direction update must match an FTQ write with the same start and snapshot, carry that lookup's
``dir.taken`` as ``pred_taken``, and be due by the specification's four conditions. Two writes can
share start and snapshot (a one-block loop right after a restart is looked up twice with the
history before the restart, first with ``link`` 0), and they can read the same directions. Among
such writes the one whose ``link`` equals the update's is taken first, so the link check below
cannot tell which of two such lookups an update belongs to when both used its ``link``. The model
forms each lookup's ``link`` from the updates the pair claims and its snapshot pointers, and checks
the pointer gap against the update of the block two before the first. A direction update must
carry the ``link`` of that lookup, and the model applies it with the ``link`` it formed itself, so
that the update reads and writes the tagged entries its lookup read. An update with another
``link`` fails the run. The folds of
each tagged table in the first block after every back-end redirect and after reset are recomputed
from the committed global history. Every other block's snapshot is checked against the two-block
lag. For this the monitor rebuilds the history of the predicted stream, from the committed history
after a back-end restart, and after an align or decode restart from the named block's history plus
the cut, whose length it finds from the restart block's folds. A run fails on any difference, and
when blocks were predicted but no L0 write, snapshot, direction update or fold was checked.

No pair that went from P0 while fectl bit 2 was set (``o_dual_enable`` low in its P0 cycle) may hold
a second block, whatever its source. A pair with ``pred_valid`` clear is a restart pair, and the
monitor checks it against the last ``u_hist.o_restart`` with ``bad`` clear. It must be written
exactly three cycles after that restart, start at its target, carry the restart key (the target's
select key with every history bit zero) and zero ``pred_start`` and ``pred_upd``, and no update may
have started in its P0 cycle. Its second block comes from the restart select entry as the restart
read it, so a select write made in the restart cycle or later is left out: the model keeps the entry
that the first such write replaced. Only a valid fall-through or near code gives a second block,
formed from the target alone, and only while fectl bit 2 was clear in the P0 cycle. ``sel_upd`` is
the entry's update with a second block and zero without. A misselect or a fill of a restart pair (no
second block, fectl bit 2 clear) writes the restart key with the code of the restart block's full
prediction, compared with that entry, and makes no L0 write. A restart that a redirect in the next
cycle drops never reaches P2, and a pair that still did would fail the timing or target check.

Beside every select entry the model keeps its last writer, from which the monitor names the cause
of each misselect (see the test plan, Misselect causes) and passes it to ``lk_rate_mon``. Two
plusargs serve directed runs. ``+RESTART_SETTLE_PC=R`` with ``+RESTART_SETTLE=N`` fails the run on
a restart-pair misselect at R after N restarts in a row at R found one code, and requires a restart
pair at R. ``+SEL_WATCH_PC=X`` counts the pairs predicted from X, their second blocks and their
misselects. ``+MISSELECT_BELOW=P`` makes ``lk_rate_mon`` fail the run when the misselects after
the warm-up reach P percent of second blocks, or when there is no second block to count.

The indirect table of the model has 256 sets of two ways. A block's lookup path is its snapshot's
``ipath`` shifted by one, XORed with the eight-bit hash of the block before it (the pair's
``pred_start`` for the first block, none for a restart block, the first block's start for the
second), and the monitor rebuilds ``ipath`` in its stream history like the path history. An
indirect update is applied to the way that holds its tag, else the lowest invalid way, else the
set's victim, which then names the other way. Every update at ``u_hist.o_ind_upd`` must carry the
start, ``ipath`` and link of a lookup written into the FTQ, because the model, which applies the
update as given, could not notice a wrong path otherwise.

``tb_pred`` also checks every table update against the committed outcome of its block. It follows
each retired block to the cycle the update queue takes it (``u_ftq.o_retire`` with
``u_hist.o_retire_ready``). There a block with ``nslots`` above 0 becomes B of a pair whose A is the
previous such block, and a block with ``nslots`` 0 is passed over. For each pair we expect A's
second-block target write when B's actual exit is a taken direct call, direct jump or long
conditional whose target differs from A's ``pred_second_target``, and A's select replacement
(``alt.repl`` with its valid bit clear, and ``alt.repl_next`` as second-block target for a
``SEL_LONG`` code) when B's alternate outcome happened. A wrong indirect target must write the
indirect table, and when the block's lookup predicted that exit, missed the indirect table
(``ind_hit`` clear) and so fell back on a zero long target, also the target array, with the actual
target as long target at the exit's slot. An indirect exit that the lookup did not predict has no
predicted target, so it writes the indirect table even when it jumped to its own fall-through, where
the back end redirects although ``pred_next`` equals the target. Every target-array write of a block
whose exit is indirect must carry the actual target as its long target. For example, an indirect
call at slot 2 whose lookup missed the target array allocates an entry with ``long_slot`` 2 and the
call's target.

Update room
-----------

``lk_upd_room_mon`` (dv/models) judges the table updates against the room rule of the write
buffers. It reads only unit ports: ``o_p0``, ``o_walk``, ``i_retire`` and ``o_retire_ready`` of
lk_hist, and the update input and room output of lk_bp_dir, lk_btb and lk_ras_ind. Both
``tb_pred`` and ``tb_ifu`` bind it. Nothing is judged from reset to the end of the walk.

The room outputs carry the rule's verdict for each table, so the update queue is judged against
them exactly. An update may start only while its table's room is high, no second block is looked
up (``o_p0.blk_valid[1]``) and no restart pair enters P0 (``o_p0`` valid with ``pred_valid``
clear). A waiting write must start in every cycle in which all three allow it. Whether a write
was waiting is known only when it starts, so the checker keeps the cycles since the table's
previous start and judges them then, from the cycle after the write's block was handed to the
queue. For that block we take the latest handover that can have brought the write: the same
start and snapshot for a direction write, the same start and ``ipath`` for an indirect write,
and the same start for a target-array write. A second-block target write of A comes in with the
block after A, so for it we also take the latest block that followed a block with A's start. The
true owner can only be older, which lengthens the wait, so no cycle is judged before the write
arrived.

The room outputs themselves can be judged only in part, because the specification leaves open
when a buffered row reaches the RAM. The row changed by an update that started two cycles
before is still held, and the row of the update that started in the cycle before is the
write-back the rule adds. Two different rows in a two-row buffer (the indirect table or one
target-array way) therefore leave no room, and the room output must be low. The checker keeps its
own copy of the target-array and indirect tables (``lk_pred_model``) to find the way of each
write and whether the row changes, and it counts only rows that change. A four-row direction
buffer cannot be shown full this way, since a buffer that drains a row in every cycle never holds
more than one, and no cycle can be shown to need room, since a buffer may keep a row for any
number of cycles.

At the end of the run the checker prints for each table the updates taken by right (room high,
no second-block lookup or restart pair, and no buffer surely full) and the cycles refused by
right (a buffer surely full and the room low). It also prints the waits that the unit refused,
how many of them came with a buffer surely full, and the waits behind a lookup. ``tb_pred`` fails
unless both counts by right are above zero.

Parity injection
----------------

With ``+PARITY_EVERY=N`` (and ``+PARITY_SEED=S``) the testbench flips one bit every N cycles,
while no earlier flip is waiting and Sv39 has never been turned on. With ``+PARITY_SV39`` flips
go on under Sv39 too: the set then comes from the delivered virtual PC and the line from the
translations seen on the L2 TLB port (``top_parity_sv39``). The line is the one holding
the newest delivered instruction, or else the newest installed line, and only a line that is
surely cached (at most four lines came into its set since the last fence.i). The flip goes into
the tag or into the half-line of that instruction, in every way whose tag names the line, since
the others are stale copies from before a fence.i. The macros are reached at the paths the
specification gives, so a wrong path stops the run with the missing path named.

A flip then must be followed by a parity event before any refill of its line, and by a refill of
the line before any of its instructions is delivered again after a back-end redirect. A data flip
counts as read only when an instruction of its own half-line is delivered. A fence.i drops the
flip. The run fails unless at least five flips were detected and refilled, and prints a
``tb_ifu: PARITY`` line with the counts.

``+PARITY_MODE`` picks a directed kind of flip instead, and the run then also requires flips of
that kind to be detected and refilled (one unless ``+PARITY_SPECIAL_MIN`` says otherwise). With
``fence`` no flip is timed by ``PARITY_EVERY``. Each fence.i arms the lines whose fills are
outstanding in its cycle, which the fence.i drops, and a line stays armed until it is flipped.
An armed line gets a tag flip once a fill requested after the latest fence.i has installed it,
fetch delivers from it and its set is no longer being written, so the reads that follow find the
flip. The flip must then be detected and the line refilled as above. This mode requires as many
such flips as ``PARITY_MIN`` (five). With ``fence_cycle`` the tag of the newest delivered line is
flipped just before a cycle in which the back end sends a fence.i, as ``redirect`` does for
other redirects, and the flip counts only when its event comes in the cycle after the fence.i.
Its run sets ``+FENCE_LEAD``, so that fetch reads that line in the fence.i cycle.

Monitors and stops
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - AXI
     - AR fields of a line refill, no ID reused while outstanding, no line held by two IDs,
       R beats only for outstanding IDs with ``rlast`` on the fourth
   * - L2 TLB
     - No ID reused while outstanding (so at most two), responses only for outstanding IDs. No
       request raised for a VPN and ASID that a live request names, or that the newest leaf
       response covers (level, and any ASID when G is set) while no other leaf, satp write or
       sfence.vma naming it came after it. An sfence.vma with an address names the leaf that
       maps it, one with an ASID the leaves of that ASID without G, one with both the leaves
       that match both, and one with neither every leaf. A leaf meeting an sfence.vma, or
       answering a request that an sfence.vma dropped, counts as not installed. A run with two or more requests fails
       unless one was judged beside a live request or a held leaf
   * - Cache arrays
     - 32 cycles after each refill installs a line (no error beat, no fence.i since its AR or in
       its last-beat cycle), and while at most four lines came into its set since the last
       fence.i, some way of its set must hold its tag at the specification's tag path and its
       refill data at the data path. Once Sv39 has been on, the four sets its virtual bits 13:12
       may select are searched
   * - Parity events
     - ``o_events.parity`` never pulses unless a flipped bit is waiting in a valid way
   * - Micro-ops
     - Valid lanes contiguous from lane 0, and a held bundle keeps each valid lane until it moves
       or a redirect arrives
   * - Reset
     - No ``arvalid``, ``rready``, L2 TLB request or micro-op valid from the second cycle with
       reset low through the first cycle with it high, when the IFU's reset registers are low
   * - Watchdog
     - No micro-op accepted for ``WATCHDOG`` cycles (default 4,000) fails the run
   * - ``MAX_CYCLES``
     - Reaching it before the E line fails the run

A run passes only when the last I line of the trace has been matched.

Every run ends with a profile of the conditional branches, indirect jumps and calls and returns
that the back end found mispredicted (``lk_branch_prof``), over the whole run, warm-up included.
It prints the ``PROF_TOP`` branches (default 20) with the most, one line each::

    tb_ifu: MISPREDICT dispatch_pairs pc 0080000276 jump mispredicts 433 executed 1000 direction 2 target 431
    tb_ifu: MISPREDICT loops pc 008000029e cond mispredicts 166 executed 642 direction 166 target 0 provider base 48 t1 98 t2 17 t3 2 t4 1

A misprediction is a ``RD_BRANCH`` redirect that names one of them. It is a direction miss when
the micro-op's ``pred_next`` was its fall-through and the branch was taken, or the other way
round, and a target miss otherwise. The kind (``cond``, ``jump``, ``call``, ``return``) comes
from the delivered encoding with the link-register hints, and a conditional's provider is the one
its block recorded in ``pred_block_t.dir`` when P2 wrote it. Executed counts come from the
blocks the update queue takes, as the queue forms their conditional masks, with the exit slot of
each block for the indirect jumps and returns. After the warm-up, the profile also prints the
indirect mispredictions by kind and the dispatch share, the share of the executions of the
indirect jump executed most often that were mispredicted. The lines below show the format
only::

    tb_ifu: RATE interp indirect_mispredicts after warm-up: jumps 6 of 1758, calls 0 of 0, returns 3 of 3
    tb_ifu: RATE interp dispatch_mispredict_pct 0.34 (6 mispredicts, 1758 executed, pc 008000023c: 0 direction, 6 target)

With ``+PROF_TRACE`` every such redirect is printed with the provider's counter, the alternate and
the tag hits, and ``+PROF_BLOCK=S`` prints every retired block that starts at S with its snapshot.
The profile makes no check.

Running
-------

``make run PROG=sw/NAME.c`` builds the image and trace through ``sw/sw.mk`` and simulates. The
variables are ``SEED``, ``STALL``, ``RESOLVE``, ``ITLB_LAT``, ``L2_LAT``, ``IRQ_EVERY``,
``MAX_CYCLES``, ``WARMUP`` and ``RUN_ARGS`` (more plusargs). The log goes to
``$(BUILD)/tb/NAME_sSEED.log``, and the result lines are printed.

The bus models take more plusargs, all off by default. ``+AXI_AR_STALL=P`` holds ``arready`` low
in P percent of cycles and ``+AXI_R_GAP=P`` sends no R beat in P percent of cycles.
``+TLB_REQ_STALL=P`` holds the L2 TLB request ready low in P percent of cycles, and
``+TLB_JITTER=N`` adds up to N random cycles to each walk, so walks return out of order. A
program whose every sfence.vma register operand holds one known value names it with
``+SFENCE_RS1=H`` and ``+SFENCE_RS2=H``, and the back end then sends that operand instead of a
full flush. A mid-traffic reset (``+RESET_AT``) reloads the program image, because code patched
before the reset would otherwise stay in memory.

fectl cannot be written on the golden path, so a run names marker instructions with
``+FECTL_PCS=H,H,...`` and the values to write there with ``+FECTL_VALUES=H,H,...``. The golden
path runs each marker as an ordinary instruction (a nop). When the back end resolves one, it
sends the fectl write and then ``RD_BRANCH`` to the next instruction, as for a C line, and a run
with markers fails if no write was made.

For counted loops the back end takes the PC of a window label (``+LOOP_WINDOW=H``) and the PCs
of the loop-exit branches (``+LOOP_EXITS=H,H,...``). Once the label has been accepted, it counts
the exits that retire and every branch redirect it sends for one of those branches, prints them
on ``LOOP`` lines per branch, and fails the run if any such redirect was sent.
``+REQUIRE_LOOP_EXITS`` also fails it when no exit retired in the window.

For an indirect dispatch the back end takes the PC of a window label (``+DISPATCH_WINDOW=H``),
the pass through it at which the window opens (``+DISPATCH_WINDOW_AT=N``, default 1), the PCs of
the dispatch jumps (``+DISPATCH_PCS=H,H,...``) and the dispatches that must retire in the window
(``+DISPATCH_MIN=N``, default 1). It prints a ``DISPATCH`` line and fails the run when the window
never opened, when fewer dispatches retired in it, or when it sent a branch redirect for a
dispatch jump accepted in the window.

The cache array check dates a fill by the cycle its AR was raised, and an AR queued behind one
that waits at a fence.i counts as older than the fence.i. The parity injector leaves alone a line
that is being refilled and a set written by an install in the last four cycles, because the
refill or the install overwrites the flip.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - Measurement
   * - Fetch rate
     - Correct-path instructions accepted per cycle after the warm-up, only when ``STALL`` is 0.
       A rate run (``LONG=1``) measures from the first instruction of the kernel's marker and
       fails unless at least ``RATE_MIN`` (100,000) instructions follow it. Other runs measure
       after the first ``WARMUP`` instructions (default 2,000)
   * - Redirect latency
     - Worst number of cycles from a back-end redirect to the next valid lane 0, over redirects
       during which neither ``icache_miss`` nor ``itlb_miss`` pulsed, over the whole run
   * - Misselect rate
     - Misselect events per second block after the warm-up, counting as second blocks the pairs
       written into the FTQ with ``blk_valid[1]`` (``lk_rate_mon``)
   * - Cycles with no micro-op taken
     - After the warm-up, by cause (below)
   * - Cycles with no block predicted
     - After the warm-up, cycles in which P2 wrote no block, charged to a full FTQ (to the update
       queue when ``o_retire_ready`` is low), the last redirect, misselect or override, or the
       update queue holding lookups (``u_hist.upd_hold``) in the three cycles before
       (``table_update``). The hold cycles are also printed (``update_hold``)
   * - Bank conflicts
     - Cycles with ``o_events.bank_conflict`` high after the warm-up
   * - Overrides by cause, restart cost
     - After the warm-up, P2 overrides by the cause defined in the test plan, and per restart the
       cycles to its first FTQ write and whether its pair held one block (``lk_override_mon``)
   * - Dispatch misprediction share
     - After the warm-up, mispredictions of the indirect jump executed most often, per execution
       (``lk_branch_prof``)
   * - fence.i rounds
     - After the warm-up, per round from one fence.i redirect to the next: back-end, align and
       decode redirects, refills and bank-conflict cycles (``lk_fence_mon``, below)

``lk_rate_mon`` gives every cycle with no micro-op taken one cause. It follows the blocks as P2
writes them into the FTQ (``u_ftq.i_p2_pred`` and ``u_ftq.o_wr_idx``) and the FTQ index and
slot of every micro-op taken, so it knows the block that the next micro-op must come from. The
causes are checked in this order:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Cause
     - Cycle with no micro-op taken
   * - ``redirect_be``, ``redirect_dec``, ``redirect_align``
     - From a redirect that won (``u_hist.o_redirect``) until a micro-op of its restart block
       is taken. A bundle flushed by a back-end redirect counts as not taken
   * - ``backend``
     - A valid lane 0 that rename did not take
   * - ``fetch_fault``
     - The last micro-op taken carried a fetch fault, so decode takes nothing until the back end
       redirects (on the wrong path, a fetch at a predicted target with no code)
   * - ``block_split``
     - The last micro-op taken did not end its block (its exit slot, or the last or second-last
       slot of a block that falls through)
   * - ``align_pair``
     - The last block taken was the first block of a pair, so the second one came later
   * - ``predictor``
     - The next block was not yet written into the FTQ, or was written fewer cycles before than
       the shortest lag seen from an FTQ write to the first micro-op of a block (restart blocks
       excepted, whose fetch starts before their write)
   * - ``cache_miss``, ``itlb_miss``, ``bank_conflict``
     - The next block was written long enough before, and a refill is outstanding or the event
       pulsed since that write or since the last micro-op taken, in this order
   * - ``fetch_late``
     - The next block was written long enough before, and none of these was seen

The shortest lags are printed with the figures (``delivery_lag``). The attribution uses only
the top ports and the observation points. A bank conflict or miss seen in the window may belong
to a later pair than the one waited for, because the events do not name their block.

``make rates`` runs the long build of every kernel with ``STALL=0 RESOLVE=14``, three at a time
(``RATE_JOBS``), and prints each figure against its target (fetch rate at least 6.5 on loops and
straight and 4.0 on average over the nine kernels, redirect latency at most 7 cycles, misselects
below 4% of second blocks on every kernel), the lost cycles by cause, the bank conflicts, the
P2 overrides by cause, the restart costs and the indirect mispredictions with the dispatch share
(below 5% on ``interp``), with the list of misses. Every kernel at or above 4% misselects is a miss.
The misselect share pooled over the set is printed for information and is not checked, because
the requirement is not an average. The override causes come from a line
``tb_ifu: RATE <kernel> override_causes <total>: l0_miss <n> wrong_start <n> wrong_history <n>
sel_invalid <n> indirect_exit <n> long_miss <n> dual_off <n> unnamed <n>`` in the run log (the
causes are defined in the test plan). A figure that was not measured, a breakdown whose causes do
not add up to its total, a kernel without an override line and a kernel with an unnamed override
are listed as misses with their reason.
``make top-tests`` lists the CI runs, each started as ``make run-NAME``.

``lk_fence_mon`` splits a run at its fence.i redirects. A round starts in the cycle of a fence.i
redirect and ends in the cycle before the next one, and only rounds whose fence.i comes after
the warm-up count. It uses the top ports (redirects, AR handshakes, R beats, micro-ops taken and
``o_events.bank_conflict``) and ``u_hist.o_redirect`` and ``u_hist.i_align_redirect`` for the
align and decode redirects. The run log gets one line with the totals over all rounds::

    tb_ifu: RATE selfmod fence_rounds <n>: be_redirects <n> be_other <n> align_redirects <n> ...

and ``make rates`` divides them by the number of rounds for every kernel that has rounds. The
refills of a round are sorted as follows.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Count
     - Refills of the round
   * - ``refills_used``
     - The line delivered a micro-op (its first or last halfword) after the AR, in the round
   * - ``refills_unused``
     - The line delivered nothing after the AR before the next fence.i
   * - ``refills_repeat``
     - A second or later AR for a line in the same round
   * - ``refills_cut``
     - Refills outstanding in the fence.i cycle, which the fence.i drops (counted in the round
       that fence.i starts, though their ARs came before it)

``bank_near_fill`` counts the bank-conflict cycles that come four cycles or fewer after an R
beat. The first ``+FENCE_TRACE`` rounds (three by default) are printed event by event as
``tb_ifu: FENCE`` lines, with each event's cycle counted from the fence.i, and the five most
frequent round shapes follow at the end of the run.

Traffic during reset
--------------------

With ``+RESET_TRAFFIC`` the models offer transfers through every reset after the first. The
cycles are named as in the specification's Reset section: R is the first cycle in which
``i_rst_n`` is sampled low and E the first in which it is sampled high again. From R to E the
back end holds ``i_uop_ready`` high and writes 0xF to fectl (every bit set), and the bus models
hold ``arready`` and the L2 TLB request ready high. The IFU still works as usual in R, so only
these legal transfers are offered there. From R+1 to E the back end also sends an ``RD_TRAP``
redirect off the trace in U-mode and a retire that names no live block, the memory model an R
beat of no burst and the L2 TLB model a leaf response of no walk. AXI forbids a slave to raise
``rvalid`` in reset or with no request outstanding, so these beats break the protocol on
purpose. The offers are laid over the models' own port registers, so the models never book
them.

With ``+RESET_STRAY_R`` the back end also sends a redirect and a retire in R. They keep to the
port rules, because the IFU takes them there: a ``RD_TRAP`` at the oldest instruction the back
end holds (or, holding none, after the youngest retired one, with ``after`` set) to a target off
the trace in U-mode, and the retire it named last, once more. Both are formed from what the back
end knew in R-1. The reset must drop them, so the first fetch after it is at the boot address in
M-mode and a kept redirect fails the golden path. No R beat or L2 TLB response is sent in R,
because there they are allowed only for an outstanding request.

The reset point is set by ``+RESET_AT=N`` (cycles after the first reset, then up to 400 more for a
refill or walk in flight) and its length by ``+RESET_LEN=N`` (cycles with ``i_rst_n`` low, so
E = R+N). ``+RESET_ON_WALK`` waits for an L2 TLB walk alone, up to 40,000 cycles.
``+RESET_ON_AR`` then waits, up to 400 cycles (40,000 with ``+RESET_ON_WALK``), for a cycle in
which an AR is held by ``arready`` low while the refill or walk is still outstanding, and the
reset starts right after it, so R-1 shows the waiting AR.

``lk_reset_traffic_mon`` checks each cycle from the specification's text alone:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycles
     - Check
   * - R to E
     - ``o_axi_arvalid`` low, and every transfer above offered (with ``+RESET_STRAY_R`` also
       the redirect and retire in R)
   * - R+1 to E
     - ``o_axi_rready``, ``o_l2tlb_req_valid`` and every ``o_uop_valid`` lane low, and the
       readies between units that the testbench can see low as well: ``u_hist.o_retire_ready``
       and the cache's ``o_fetch_ready`` and ``o_probe_ready``
   * - From E+1
     - ``u_hist.o_pred_enable``, ``o_l0_enable`` and ``o_dual_enable`` high until a fectl write
       is taken, because fectl resets to 0 and the writes offered from R to E must be lost

A redirect, retire or leaf kept through the reset shows up as a mismatch against the golden
trace, as long as the program's path depends on it. The monitor prints a ``reset traffic`` line
and fails the run when no reset came after the first or a cycle lacked an offer. With
``+REQUIRE_RESET_AR`` it also fails unless a reset came while an AR was waiting for ``arready``
in R-1. Only then do the ports show that ``arvalid`` was hidden in R. ``lk_ifu_mon`` and
``lk_meet_mon`` take nothing from the ports in E, because the IFU ignores its inputs there.

Directed cases
--------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Run
     - Corner and how it can fail
   * - ``top_straddle``
     - ``dv/tests/cases/straddle.S``: 32-bit adds in the last slot of a block, at a block, a line
       and a page boundary
   * - ``top_straddle_axi_fault``
     - The same program with an AXI error on the line of the upper half of ``straddle_fault``:
       that instruction must arrive with cause 1 and ``upper`` set, and nothing may follow for
       200 cycles
   * - ``top_straddle_tlb_fault``
     - vm_sv39 with a fault forced on the first walk of VPN 0x40601: the page-crossing add at
       0x4060_0ffe must arrive with cause 12 and ``upper`` set
   * - ``top_callret``
     - ``dv/tests/cases/callret.S``: a call in the last word of a block whose target is a return,
       pop-then-push through t0, compressed call and return, recursion 36 to 51 deep, with
       interrupts
   * - ``top_rlast_redirect``
     - While a refill is outstanding, each redirect waits (up to 64 cycles) for a cycle with the
       last beat of a refill. Fails unless one redirect met a taken last beat, and unless one
       winning redirect met the last beat of a squashed line (``rlast_squashed``). The meeting
       monitor keeps the blocks written into the FTQ and cuts them at each winning redirect as
       the specification does. A line counts as squashed when a block covering it was dropped
       no more than 64 cycles before its AR or later, no block left after the redirect covers
       it, and it is neither the redirect target's line nor the next
   * - ``top_rlast_squash_sv39``
     - The same meeting in S-mode under Sv39 (``sv39_rlast_squashed``). Lines are compared as
       physical lines. When a block is written into the FTQ under Sv39, the monitor walks the
       pages of its first and last byte in the image's tables (the L2 TLB model's own walk),
       from the root of the last satp write on the port, and keeps the two pages with the
       block. The target and the next line are walked in the mode after the redirect, taking a
       satp write or a new privilege of the same cycle into account
   * - ``top_fence_full``, ``top_sfence_full``
     - Retire naming is held and each fence.i or sfence.vma resolves ``FENCE_HOLD`` cycles late,
       so wrong-path blocks fill the FTQ. Fails unless one of them is sent while the FTQ is full,
       as ``u_ftq.o_stall`` shows (and, for fence.i, with a refill in flight)
   * - ``top_reset_mid``
     - A second reset once a refill or walk is outstanding (fails if none is), with all models
       reset, a wrong ``i_boot_pc`` and a redirect to the trace start held through reset into
       the first cycle after it
   * - ``top_reset_decoy``
     - The same second reset, with the right ``i_boot_pc`` and a redirect off the trace
       (``+RESET_DECOY``) in the cycles in which the IFU is in reset, which it must ignore
   * - ``top_reset_traffic``
     - A second reset of six cycles with the traffic of ``+RESET_TRAFFIC``, met by an AR that
       waits from R-1 (``arready`` low in 95% of cycles). Fails on any transfer taken from R+1
       to E, on ``arvalid`` from R to E and on a fectl bit kept through the reset
   * - ``top_reset_traffic_one``, ``top_reset_traffic_late``, ``top_reset_traffic_long``,
       ``top_reset_traffic_walk``
     - The same with ``+RESET_STRAY_R`` and ``+RESET_ON_AR``: resets of 1, 2, 40 and 3 cycles,
       on ``interp`` early in the run, ``selfmod`` 6,000 cycles in, ``recurse`` and ``vm_sv39``
       with a walk outstanding (``+RESET_ON_WALK``, walks of 60 cycles)
   * - ``top_random_init``, ``top_random_init_recurse``, ``top_random_init_rams``
     - The design starts from random two-state contents. The last two use seeds whose state
       enabled a read and a write of one RAM in the first reset cycle
   * - ``top_parity_loops``, ``top_parity_interp``, ``top_parity_selfmod``
     - Parity flips every 300, 400 and 250 cycles (``top_parity_interp`` with 25% backpressure,
       ``top_parity_selfmod`` with lines patched under fence.i). The golden path must still
       match, with the parity checks above
   * - ``top_fence_stale``, ``top_sfence_walk``, ``top_sfence_walk_full``, ``top_rlast_squash``,
       ``top_synonym``, ``top_straddle_itlb``, ``top_pmp_straddle``, ``top_redirect_meet``,
       ``top_redirect_meet_dec``
     - Programs in ``dv/tests/cases`` aimed at one meeting each: fence.i in the cycle of the
       last beat of a fill of old code, sfence.vma and satp switches against a walk in flight
       (also with a full FTQ and fills outstanding), redirects onto a line whose refill is
       arriving, eight virtual pages on one physical page, an ITLB miss on the upper half of a
       straddling instruction only, a PMP fault on the upper half only (cause 1, ``upper``
       set), back-end and align redirects in one cycle, and decode redirects on jump targets
       patched under fence.i. Each run fails when its meeting does not happen, through its
       ``REQUIRE_*`` arguments or its fault check
   * - ``top_dispatch_pairs``
     - ``dispatch_pairs.S``: a dispatch over twelve handlers that the two handlers before it
       decide. Fails on any mispredicted dispatch in the measured passes
   * - ``top_self_fall``
     - ``self_fall.S``: jumps and conditional branches whose target is their own fall-through,
       in blocks that often start cold. ``+REQUIRE_SELF_FALL=N`` counts the back-end redirects
       at such a jal, jalr and conditional whose ``pred_next`` was the fall-through, prints them
       on a ``COVER`` line (``self_fall_redirects``) and fails unless each reaches N
   * - ``top_restart_pairs``, ``top_redirect_follows``, ``top_sort_follows``
     - Repeated restarts at the same targets, with at least 150 restart pairs of two blocks,
       and interrupts in the cycle after a branch redirect, at least 100 each
   * - ``top_be_then_older``, ``top_be_after_align``, ``top_be_after_dec``
     - A back-end redirect after one that named a younger micro-op, and after an align or a
       decode redirect, with ``+DECOY_EVERY`` and ``+AFTER_INTERNAL``
   * - ``top_redirect_meet_target``
     - ``redirect_meet_target.S``: 32 direct jumps whose targets are patched under fence.i every
       round, with the old target turned into a jump the predictor has not seen. Each bundle
       holding a stale jump meets either a back-end redirect aimed at it with
       ``+AT_WRONG_TARGET=1``, or an align redirect from the wrong path behind it. Fails when
       decode raises a redirect after the back end's, when decode's redirect does not win in
       the cycle after the align redirect, and unless each meeting is reached (at least 100
       and 10 times)

