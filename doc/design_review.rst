Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and who worked concrete
cases through it. A second set of cases came from another reading of the plan, and later changes
to the architecture were reviewed the same way. Each row below is a fault shown with a failing
case. It gives the severity, the fix taken into the plan and the specification or the reason
there is none, and the test or run that covers the case, or says that no run does.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A not-taken conditional unknown to the target array adds no history bit, so a later
       redirect restores a history that lacks a 0 of the committed path. A false conditional slot
       adds a spurious 0 the same way.
     - high
     - Align compares the conditionals before the exit with the predicted ones and on a difference
       redirects to the block's next start with the actual count.
     - Every top-level run (``top_*`` in ``make test``) starts from a cold predictor and checks
       history against the committed path after every back-end redirect
   * - 2
     - Two exits of one block reach the same target (``if (a && b)``). B2's start matches FP(B1)
       but its history update does not, so B2 is checkpointed with a wrong history.
     - high
     - Override and misselect compare the history updates as well as the start.
     - ``top_two_exits`` (two exits of one block to one target, history checked after every
       redirect), ``top_pair_two_exits_settle`` (a misselect whose second block starts where the
       first block's prediction goes, so only the updates differ, must happen, and
       ``top_pair_two_exits`` requires the same with the block before the pair a restart
       block), and every lookup the reference model compares (``pred_cluster_*``, ``top_*``)
   * - 3
     - A mispredicted indirect call restores its block's checkpoint and loses its own push. The
       same holds for a mispredicted return's pop.
     - high
     - After the checkpoint is restored, the redirected instruction's own stack action is applied.
     - ``top_interp``, ``top_recurse`` and ``pred_cluster_*`` (mispredicted indirect calls and
       returns) check the return stack after every redirect
   * - 4
     - With retire held and the FTQ full, a mispredict at the youngest block frees nothing, so the
       restart has no entry.
     - high
     - The predictor stalls while only one entry is free.
     - ``pred_cluster_s1`` (redirect at the youngest block of a full FTQ), ``top_fence_full``,
       ``top_sfence_full``, ``top_pair_misselect_full`` (a misselect followed by the FTQ stall)
   * - 5
     - A restart made of the rest of the block plus the precomputed alternate start misselects by
       construction.
     - medium
     - A restart pair takes its second block only from the restart select entry, the select
       entry of the restart target R keyed as if every history bit were zero and read in the
       redirect cycle, and only for the fall-through and near codes. It never takes it from the
       named block's recovery or select entry. The replacement selector is written at update
       with its valid bit clear.
     - ``lk_pred_monitor`` checks every restart pair against that rule in every ``top_*`` and
       ``pred_cluster_*`` run, and ``top_restart_pairs`` requires at least 150 restart pairs with
       a second block. ``top_pair_sel_repl`` and ``top_pair_sel_repl_one_key`` require a select
       write of the update queue followed by the fills that confirm it and a pair through that
       block without a misselect. ``top_pair_sel_repl`` reaches this only with an interrupt at
       block A in every pass, which holds A's select key still
   * - 6
     - A new miss to the line of a fill dropped by fence.i takes the stale bytes, or a second
       buffer takes the same line.
     - high
     - A dropped buffer takes no waiters and forwards nothing. A miss on its line waits until it
       frees. A last beat in the fence.i cycle counts as dropped.
     - ``icache_fence`` (fence.i with fills outstanding and on a last beat), ``top_fence_full``
   * - 7
     - A false exit slot that is the first half of a 32-bit instruction restarts fetch at the
       upper half and loses the instruction.
     - high
     - Restart at the start of the instruction that holds the false slot.
     - ``top_false_half`` (nine sites patched under fence.i so a learned slot becomes the first
       half of a 32-bit instruction), ``top_selfmod``
   * - 8
     - Sv39 code that falls through the top of the lower half wraps into kernel addresses or
       reports the wrong PC.
     - high
     - PCs are 40 bits inside the unit and leaving the canonical range faults.
     - ``top_sv39_top`` and ``top_sv39_top_straddle`` (falling through the top of the Sv39 lower
       half), ``top_bare_high`` and ``top_bare_high_alias`` (Bare targets at or above 2^39),
       ``itlb_seed1``
   * - 9
     - An indirect table indexed by the exit address and path history needs P2's directions in P0.
     - high
     - Path history takes target bits of taken transfers. The index hashes the block start with
       path history, both known in P0.
     - Index function in the specification, checked on every lookup by the reference model.
       ``make synth`` times the whole design (see the README)
   * - 10
     - P2 exit selection with two line adds and variable history folding in P0 takes 3.3 to 4.8 ns.
     - high
     - Line adds move to P1. Indices use the registered history of the previous block.
     - ``make synth`` (see the README for the figure)
   * - 11
     - With a 22-cycle block lifetime a 32-block FTQ caps prediction near 1.45 blocks per cycle.
     - high
     - Each of the 32 entries holds a pair, 64 blocks with 64 recovery entries.
     - ``make rates`` with RESOLVE=14. The target is met: loops gives 6.90 instructions per
       cycle against 6.5
   * - 12
     - With the update queue over half full, updates take the RAMs after a redirect and the
       redirect latency exceeds 7 cycles.
     - high
     - The first lookup after any redirect always wins.
     - ``make rates``: 6 cycles on ptrchase, where most retirements update
   * - 13
     - Cache data of 32 lines by 528 bits per bank and way matches no macro.
     - medium
     - Data banked by half-line, one 64 x 256 macro per bank and way, 32 in all, parity in the
       tag rows.
     - ``make synth``: 32 data macros of 64 x 256 and 4 tag macros

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 14
     - A false exit in a block's first instruction restarts the same block, which reads the same
       entry and predicts the same exit forever, because the truncated block never retires to
       clear it.
     - high
     - The false-exit redirect carries the length of the instruction, and the restart block's
       first prediction treats those slots as non-branch (``clear_slots``).
     - ``pred_cluster_s1`` (false exits in a block's first instruction, each followed by progress)
   * - 15
     - A second redirect before anything retires finds no free FTQ entry for its restart block.
     - high
     - The squash happens at once and the restart is held until retirement frees an entry.
     - ``pred_cluster_s1`` (a second redirect at a full FTQ before anything retires)
   * - 16
     - An interrupt with no instruction in flight has no live block to name, or loses the history
       bit and stack action of the last retired instruction.
     - high
     - The youngest retired block keeps its FTQ and recovery entries until a younger block
       retires. The redirect's ``after`` flag applies the named instruction's own effects.
     - ``top_irq_empty`` (504 interrupts with ``after`` set), ``top_interp_irq``,
       ``top_recurse_irq_stall``, ``top_vm_sv39_lat`` and ``pred_cluster_s1``
   * - 17
     - A jump patched into a call with the same target is not redirected, so no push is made and
       the return stack stays off by one.
     - high
     - Align compares the exit's stack action with the predicted one and redirects on a
       difference with the actual action.
     - ``top_jump_to_call`` (six sites) and ``top_selfmod`` patch a jump into a call and check the
       return stack after every redirect
   * - 18
     - On an override the second block's line add comes after the first block's exit selection
       and the path exceeds the clock period.
     - high
     - The neighbouring lines and fall-through of every candidate next start are computed in P1
       and carried into P2 with the target-array result (``btb_result_t``) and lk_bp_sel's own
       P1 registers, so the second block is picked with the exit's select signals.
     - ``make synth`` at 2,500 ps

       Met with 19 ps beyond the 75 ps kept for layout, so 94 ps at 2,500 ps, on the present
       RTL (8 ps beyond on db2e000).

Review of the predictor and timing changes
------------------------------------------

The update write buffers, the direction link of the tagged tables, the L0 confirm and used bits,
the select key with path history and confirmed select codes, and the timing changes in decode
and the ITLB were reviewed from the requirements and the specification alone, by a reviewer who
had no part in them. The review worked cases by hand and ran nothing.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 19
     - A bundle with a wrong direct target is first shown at decode's output in the cycle a
       back-end redirect or an align redirect wins, and decode's own redirect now leaves one cycle
       later. The specification did not say which of them stands.
     - medium
     - Two rows in "Requests that meet": the back-end redirect cancels decode's, and decode's
       redirect still wins in the next cycle after an align redirect. The decoder already did
       both.
     - ``top_redirect_meet_target`` counts both meetings at decode's output and requires each
       (``be_on_wrong_target`` at least 100, no decode redirect after it, and
       ``dec_after_align`` at least 10, decode's redirect winning next). ``top_redirect_meet_dec``
       and ``top_redirect_meet`` check the stream against the golden path
   * - 20
     - A fill that confirms a select code and an override both write the L0 in one cycle. The
       select rule let the fill's write win and the L0 rule tried only the override's write
       against the confirm bit, so the two rules together gave two outcomes.
     - medium
     - One write is tried, the fill's when its L0 pair has a second block, else the override's.
       The other changes no entry and no bit.
     - ``pred_cluster_*`` and every top-level run compare each L0 write with the model
   * - 21
     - A pair with a right L0 claim is dropped in P2 by a winning redirect. Whether its claim sets
       a confirm or used bit was not stated.
     - low
     - Only pairs that P2 writes into the FTQ set or clear confirm and used bits.
     - The ``pred_cluster_*`` runs with redirects against pairs in P2, and
       ``top_pair_dropped_misselect_be``, whose back end aims its redirects at pairs entering P2.
       Every run compares each L0 write with the model
   * - 22
     - After reset, or after an indirect exit, a select entry is all zero, and the first fill of a
       falling-through block writes the same all-zero code, so the compare could set the valid
       bit on the first pass.
     - low
     - None yet. The compare takes the stored code whatever its valid bit, so an all-zero entry
       matches a fall-through code with update zero and that entry gives a second block from the
       first fill. The cost is one possible misselect, with no effect on the committed stream.
     - Listed as a known issue. The reference model counts such fills (``zero_sel_fills``), and
       ``top_ind_fallback`` requires one (869 at seed 103, with 0 lookups different from the
       model). With the level at 7 the match raises the count to 1 and does not yet set the
       valid bit
   * - 23
     - A misaligned superpage leaf was called a page fault without saying whether it acts as a
       leaf or as a fault response for the request rule and the fault timing.
     - low
     - It is handled as a fault response, with its record set in the response cycle, and it
       covers no miss.
     - ``itlb_seed1``, ``itlb_seed2`` and ``itlb_random_init`` send misaligned 2 MiB and 1 GiB
       leaves and require the page fault in the cycle after the response, a request for another
       page of the leaf missed in the response cycle, and a miss on the leaf's pages after a
       redirect
   * - 24
     - With all 32 ITLB entries valid, the entry a new leaf replaces was not specified, so a model
       could not predict which page is requested again.
     - low
     - Lowest invalid entry, else the entry of a five-bit victim counter that advances each time
       it is used (reset 0).
     - ``itlb_seed1``, ``itlb_seed2`` and ``itlb_random_init``, whose model places every leaf by
       this rule and checks each hit, miss and request against it, with 70 fills by the counter
       and seven refills of entries emptied by sfence.vma in the replacement phase
   * - 25
     - The depths of the update write buffers and the room rule were only in the design notes, so
       an update path that waits for held lookups would pass every check.
     - low
     - The depths (4 rows for the base and each tagged table, 2 for each target way and the
       indirect table) and the room rule are in the specification.
     - ``lk_upd_room_mon`` in every ``pred_cluster_*`` run and in ``tb_ifu`` requires an update
       in every cycle with room, no second-block lookup and no restart pair, and none in any
       other cycle (test bugs t18 to t20 fail it). The room outputs are judged only where a
       two-row buffer is surely full, because the drain time is open (listed)
   * - 26
     - The design note said the select row takes the low bits of the block before, which the
       specification and the model had dropped.
     - low
     - The note now gives the specification's key and why the term was left out.
     - ``pred_cluster_*``, where the model checks the key of every lookup

Review of the restart, indirect, select and update changes
----------------------------------------------------------

The two-block restart pair, the indirect path history with the two-way indirect table, the L0
strike bit and the firm select write, the link carried to the update, the indirect fallback write
and the aligner's stop after a fence.i were reviewed from the requirements and the specification
alone, by a reviewer who had no part in them. The review worked cases by hand and ran nothing.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 27
     - The architecture kept the path bits and hash of a block's predicted exit target beside its
       recovery entry. A block predicted to fall through is cut by a taken branch at slot 3, and an
       interrupt then names the same slot with ``after`` set before the restart block delivers.
       The restored path and indirect histories would take the predicted exit's bits and differ
       from the committed path.
     - high
     - The bits belong to the block's current exit. P2 writes them from the predicted exit and
       every redirect that cuts the block at a taken transfer rewrites them from its own target.
       The RTL already did this, so only the text changed.
     - ``top_redirect_follows`` and ``top_sort_follows`` (an interrupt in the cycle after every
       second branch redirect), with the history check after every redirect
   * - 28
     - With the L0 strike bit, the fill that confirms a select code is turned away at X's held key,
       so X's L0 entry gives the second block one pass later than the text said.
     - low
     - The strike bit was withdrawn after it measured worse over the kernel set. The L0 takes its
       writes by the confirm bit alone, as before.
     - ``pred_cluster_*`` and every top-level run through the model
   * - 29
     - With the strike bit deciding every write, the confirm bit was set and cleared but read by
       nothing.
     - low
     - Withdrawn with the strike bit, so the confirm bit decides again.
     - As row 28
   * - 30
     - The indirect fallback write is decided by what the lookup saw. Three passes of a block with
       a long conditional at slot 1 and an indirect jump at slot 5 are looked up before the first
       update, so all see a zero long target. The second pass writes the conditional's target and
       the third overwrites it with the indirect target.
     - low
     - None yet. The cost is a mispredicted long conditional until its next target-array write,
       with no effect on the committed stream. Deciding on the long target that the update reads
       in its set would close it.
     - Listed as a known issue. ``top_ind_fallback`` runs this case in 32 blocks and requires
       one such write (``ind_over_cond``, counted by the reference model, 16 at seed 103, with
       0 lookups different from the model)
   * - 31
     - The architecture justified the link carried to the update with a share of updates that
       landed elsewhere, but every block that retires with another update than its pair claimed
       is cut by a redirect, and the share came from the monitor pairing updates with the wrong
       lookup.
     - low
     - The figure was removed. The monitor now matches an update to its own lookup and fails on
       a link difference.
     - Every top-level and ``pred_cluster_*`` run (``dir_link_differs``)
   * - 32
     - The restart table put P0 of the pair after the restart pair in R + 3, but an L0 hit on the
       restart pair's last block in R + 2 enters P0 in that cycle.
     - low
     - The table gives R + 2 for an L0 hit and R + 3 for an override or an L0 miss.
     - ``top_restart_pairs`` checks the FTQ write of every restart pair against the model
   * - 33
     - With reset no longer gated into the predictor's stage valids, a pair that misselects in the
       first reset cycle shows its correction, select write, L0 write and FTQ write at the
       observation points, and the specification did not say whether those count.
     - low
     - The observation points and ``o_events`` have no meaning while ``i_rst_n`` is low, and the
       reference model takes its reset values from the first cycle with ``i_rst_n`` high.
     - ``top_reset_mid`` and ``top_reset_first``, whose monitors clear their state and check
       nothing while reset is low. No run places the reset on a cycle with a misselect in P2
   * - 34
     - The new reset paragraph called every P0 source a register, but P0 also takes a P2
       correction or the L0 pair of P1 in the same cycle, so P0 can read for a pair that was not
       in the predictor before the first reset cycle.
     - low
     - The paragraph names the registers that reset clears and says that P0 may still take a
       correction or an L0 pair in the first reset cycle. Nothing of it survives the reset edge.
     - ``top_reset_mid`` and the ``a_no_lookup_in_reset`` assertion for the cycles after the first
   * - 35
     - The cycle in which ``i_boot_pc`` is sampled and the first walk cycle were not stated, so a
       back-end redirect in the 1,025th cycle after reset could be read as during the walk or
       after it.
     - low
     - ``i_boot_pc`` is sampled in the first cycle with ``i_rst_n`` high (a back-end redirect in
       that cycle replaces it), and the walk writes row 0 in that cycle and row 1,023 in the
       1,024th, so fetch starts in the 1,025th.
     - ``top_reset_mid`` holds a redirect through reset into the first cycle after it. No run
       changes ``i_boot_pc`` at release or sends a redirect in the 1,024th or 1,025th cycle

Review of the registered reset
------------------------------

Reset now reaches every unit through a reset register, and no unit gates a valid, an enable or an
output with it. This departs from the plan, which kept ``arvalid``, ``rready``, the L2 TLB request
and the micro-op valid low in every cycle with reset asserted. The change was reviewed with the
crossings and select changes below (Review of the registered reset, crossings and select count).

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 36
     - Keeping the four outputs low in the first cycle of reset needs ``i_rst_n`` in their logic in
       that cycle, and the units also gated redirect valids, stage valids and RAM enables with it.
       ``i_rst_n`` arrives late as a port and fans out to every register, so the lk_hist layout
       missed the clock by 858.9 ps at the slow corner on a path from ``i_rst_n`` through the
       redirect valids into arbitration and ``o_p1``.
     - high
     - Each unit registers the reset and resets its registers from that register. The ports are
       closed from the second cycle of reset (R+1) through the first cycle with ``i_rst_n`` high
       (E), the cycles in which the logic behind them is in reset, and a transfer in the first
       reset cycle R is lost on both sides. The specification's reset section gives the cycles.
       The first cycle with ``i_rst_n`` high in rows 33 and 35 is now E+1, one cycle later.
     - ``top_reset_mid`` and ``top_reset_first`` (the port monitor checks R+1 to E and the first
       redirect and CSR write are sent in E+1), ``top_reset_decoy`` (a redirect from R+1 to E
       must be ignored), the ``a_no_handshake_in_reset`` assertion of lk_icache, and the unit
       runs with reset

Crossings between units
-----------------------

The unit layouts of ``make pnr`` showed paths that enter a unit at one port and leave at another,
so each took one budget at its input and another at its output. The rule taken into the plan is
that a path between two units starts at a register of the driving unit, or is a combinational
crossing listed in the results with the path its budget comes from. The cases below are the
paths that were moved to meet it. None adds a cycle at the top ports.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 37
     - lk_align passed the fetched block's FTQ index from ``i_block`` to ``o_ftq_rd_idx``, and the
       layout of lk_align missed setup by 362.3 ps on that path.
     - medium
     - The read index leaves an align register. The cache shows the indices of the pair behind
       its head (``o_next_ftq``), which the register takes when align takes a pair. The FTQ is
       read in the same cycle as before.
     - ``a_read_index`` in lk_align (the index equals that of every valid input block) in every
       align and top-level run, the next-pair check of the cache testbench (``icache_*``), and
       every top-level run's golden path and reference model
   * - 38
     - lk_ftq read lk_hist's recovery row with lk_hist's registered redirect index, a path from
       ``i_hist_rd_idx`` through the FTQ's multiplexers to ``o_hist_rd`` that missed setup by
       237.4 ps in the FTQ's layout.
     - medium
     - The FTQ registers the redirect index itself. lk_hist no longer names the block.
     - ``a_rec_read`` in lk_ftq (the row equals the flops written for that block) in every run,
       ``ftq_pairs_*`` (the recovery view after every redirect), and the history checks after
       every redirect of ``pred_cluster_*`` and every top-level run
   * - 39
     - lk_btb registered the target array's result and lk_bp_sel ran it through the P2 checks to
       the correction, a path from ``i_btb`` to ``o_correct`` that missed setup by 107.9 ps in
       the select unit's layout.
     - medium
     - The P2 result register of the target array moves into lk_bp_sel, and lk_btb gives its P1
       result.
     - Every lookup, correction and L0 write compared with the reference model in
       ``pred_cluster_*`` and every top-level run
   * - 40
     - The L0 took its lookup key from lk_hist's P1 register and gave its hit back to lk_hist in
       the same cycle, a path from ``i_p1`` and ``i_l0_enable`` to ``o_l0`` in lk_btb, found by
       synthesizing lk_btb alone.
     - medium
     - The L0 registers its own copy of the key from lk_hist's ``o_p0``. lk_hist applies its P1
       valid, the redirect and the enable bit to the hit.
     - ``a_p1_copy`` in lk_btb_l0 (the key register equals the key of lk_hist's P1 whenever P1 is
       valid), the L0 off and on case of ``pred_cluster_*``, and every lookup compared with the
       reference model
   * - 41
     - With the target array's result moved, the worst path of lk_bp_sel synthesized alone ran
       from ``i_dir`` (the direction record registered in lk_bp_dir) to ``o_correct``, and the
       unit missed its clock by 13 ps in the estimate.
     - low
     - The direction records' P2 register moves into lk_bp_sel, and lk_bp_dir gives its P1
       record (``o_p1_dir``, ``o_p1_valid``). lk_bp_dir's path to ``o_p1_dir`` then misses the
       fallback output share by 21 ps and needs a budget row.
     - Every lookup and update compared with the reference model in ``pred_cluster_*`` and every
       top-level run
   * - 42
     - With the L0 key registered, the worst path of lk_hist synthesized alone ran from the
       redirect inputs through arbitration to the valid bit of ``o_p1``, which enables the P1
       registers of lk_btb and lk_bp_sel, and the unit missed its clock by 619 ps in the estimate.
     - medium
     - ``o_p1`` is lk_hist's P1 register. A redirect drops the pair in P1 at lk_hist's P2
       register only, and the copies of a dropped pair in lk_btb and lk_bp_sel are never read,
       because no pair follows it into P2. ``o_sel`` is specified for cycles with a pair in P2.
     - The select entry check of the reference model on every pair in P2 and the L0 checks
       (``pred_cluster_*``, every top-level run), and the L0 off and on case of
       ``pred_cluster_*``, whose count of L0 hits now leaves out redirect cycles as lk_hist does

Review of the registered reset, crossings and select count
----------------------------------------------------------

One reviewer who had no part in them received the requirements, the plan and the specification
with four changes: the registered reset, the crossings above, the select confidence count with the
link in the select row, and the observation points of the recovered state with the cache clearing
the half-lines it does not read. The reviewer worked the cases through the documents only and
recomputed the redirect, fetch-rate and misselect budgets. The redirect latency stays at 6 cycles
(7 on vm_sv39), because no change adds a cycle on that path. Seven faults came back.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 43
     - A miss found in the cycle before reset, or an AR waiting for ``arready``, leaves
       ``o_axi_arvalid`` high in R, the first cycle with ``i_rst_n`` low. AXI asks a master to hold
       ARVALID low while ARESETn is low, and the slave is in the same reset domain.
     - medium
     - lk_ifu gates ``o_axi_arvalid`` with ``i_rst_n`` at the port. It is the only logic that
       ``i_rst_n`` reaches without a register, one gate from a port to a port.
     - The port monitor's check that ``arvalid`` is low in every cycle with ``i_rst_n`` low, in
       every top-level run (``top_reset_mid``, ``top_reset_first``, ``top_reset_decoy`` reset in
       mid-traffic)
   * - 44
     - The history buffer holds 512 bits, and up to 64 blocks of up to 16 bits can be in flight
       after the named block. With about 352 speculative bits beyond it, a recovery finds the 160
       bits before the named block overwritten, so the whole-history observation point could not
       equal the committed path.
     - medium
     - The design already holds every lookup but the restart lookup while more than 256 bits lie
       beyond the history point of the last retired block, and asserts that no more than 352 ever
       do. The specification did not state it. It now does, in History.
     - The window assertion of lk_hist_ghist and the whole-state check after every redirect in
       every top-level run. No run fills the FTQ with blocks of eight known not-taken branches, so
       the hold itself is not counted
   * - 45
     - In a one-block loop that the L0 issues every cycle, a fill reads the select entry as it
       stood four passes earlier, so the count rises by one in four passes and a short loop never
       reaches the level. The level was not measured when reviewed.
     - medium
     - The level was measured on the whole set with ``make rates`` (results). Level 7 keeps every
       kernel below 4% of second blocks, and loops fall from 7.18 to 6.90 instructions per cycle,
       above the 6.5 required. The specification now states the lag and the pass counts.
     - ``make rates`` on the whole set, and ``top_sel_history``
   * - 46
     - The confidence count widens a select entry from 16 to 19 bits, three 512 x 8 macros per table
       copy in place of two, and the link adds logic before the select RAM address, on the path
       that was the design's worst with 8 ps to spare.
     - medium
     - The select keys of every P0 source are formed before the source mux, the restart key of a
       redirect is picked last, and a select RAM copy keeps a read's address through a drain, so
       the late redirect enters the address last. ``make synth`` of the flat IFU meets 2,500 ps
       with 19 ps beyond the 75 ps kept for layout, with its worst path in the cache. The tables
       take 48 macros of 512 x 8 in place of 32. The entry's valid bit equals a count of 7 under
       the present rules and is kept, because 18 bits take as many macros as 19.
     - ``make synth``
   * - 47
     - The plan let a held restart run the whole restart table from the cycle its entry frees, but
       the FTQ now registers the redirect index in every cycle, so a recovery read then would name
       the wrong row.
     - low
     - The architecture now says that the recovery entry is read in the cycle after the redirect
       wins, held or not, and that a held restart keeps the recovered state until its entry frees.
       The RTL already did so.
     - ``a_rec_read`` in lk_ftq, the whole-state check after every redirect of every top-level
       run, and the full-FTQ case of ``pred_cluster_*``. No run counts the held restarts
   * - 48
     - The reset section said that no unit takes a transfer while in reset, but in R+1 a P2 write,
       an update, an install or an align or decode redirect raised in R, which have no ready, is
       still taken and then cleared. A unit test written from the sentence would fail.
     - low
     - The sentence now covers transfers with a ready, and says that a valid without a ready raised
       in R may be taken in R+1 and is cleared at its end.
     - The unit runs with reset and ``top_reset_mid``
   * - 49
     - The reset and crossings changes both numbered their first row 36.
     - low
     - The crossings rows are numbered 37 to 42.
     - None needed

Review of the select tag and the bad-restart checkpoint
-------------------------------------------------------

Two faults were found in runs of the design and mended with changes to the plan: the select tag
(rows 50 to 52) and the checkpoint of a bad restart's block (row 53). One reviewer who had no part
in either received the requirements, the plan, the specification and the two changes, and worked
cases through them: a one-block loop whose lookups lag four passes behind a decay, two blocks of
one tag on one row, a restart read and an update-queue replacement meeting a P2 write at one key,
the L0 write of a decayed fill, and a bad restart with the FTQ full, with a redirect in the cycle
after it, at reset and named by a later bad restart. The select entry grows from 19 to 24 bits,
which keeps three 512 x 8 macros a table copy. The reviewer found no fault in the checkpoint and
the two rows below (51 and 52) in the tag.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 50
     - A select entry has no tag, and its key is shared by a block inside a loop and a block that
       starts a pair once per run of that loop. The loop block's fills raise the entry to the
       level within every run, so the other block reads the loop block's code and misselects on
       every visit. On dense counted loops this gave 4.10% of second blocks.
     - high
     - A select entry carries a 5-bit tag of the block start. An entry of another block's tag
       gives no second block, and a P2 write over it with a count above 0 lowers the count by one
       and keeps the entry's code and tag.
     - ``top_nested_loops`` (3.27%, below 4%), and the tag check of the reference model on every
       entry read in P2 and every select write (``pred_cluster_*``, every top-level run)
   * - 51
     - Two blocks of different tags that share a key and need the same code never get a second
       block. Each fill finds the other's tag at count 0 and writes its own tag at count 0, where
       the untagged entry climbed to the level and served both.
     - medium
     - Tag 0 marks a shared entry, which serves every block at its key, and no block start has
       tag 0. A confirming fill over another block's entry makes it shared and raises the count,
       and a shared entry that counts up stays shared.
     - The shared writes counted by the reference model in ``pred_cluster_*`` (105, 121 and 379
       in ``_s1``, ``_s2`` and ``_aging``) and ``make rates`` on the whole set. No directed run
       places two blocks of one code on one row
   * - 52
     - The change said that a block loses one pair per visit of the other block. In a one-block
       loop that the L0 issues, up to four lookups read the decayed entry before the fill that
       restores it, each giving B1 alone, and their L0 claims are overridden.
     - low
     - The specification states the cost from the lag rule.
     - ``make rates`` (the override counts of every kernel)
   * - 53
     - A bad restart gives its empty block a recovery entry but no return-stack checkpoint, so a
       trap at its fault micro-op restores whatever that FTQ position last held: the checkpoint
       of a squashed block, of a block 32 entries earlier, or none after reset.
     - high
     - lk_hist names the bad restart's block to lk_ras_ind from registers in the cycle it writes
       the recovery entry, and the stack saves its pointers as that cycle leaves them. This is the
       only path that gives a block a recovery entry without a P2 write.
     - ``top_bad_restart_walk`` and ``top_bad_restarts`` (the whole recovered state after every
       trap at a fault micro-op), and ``ras_stack_seed1`` and ``_seed2`` with bad restarts and
       traps at their blocks

Two more faults were found in runs of the design: misselects at the exits of counted loops (row
54) and the select write buffer past its hold (row 58). One reviewer who had no part in the change
received the requirements, the plan and the specification of the first mend, which also kept a
misselected entry's code one count below the level, and worked cases through it: the
specification's own two-block loop from reset, two blocks sharing an entry, a code that changes
with a firm direction in short runs, loop exits in either position of a pair, a restart pair, the
update queue's replacement writes and the L0 confirm bit. Rows 55 to 57 are the faults found. The
kept write was then measured on the kernel set and dropped. The hold mend of row 58 was not
reviewed by a second reader.

Two further misselect faults at counted-loop exits were found in runs of the design (rows 59 and
60). One reviewer who had no part in the mend received the requirements, the plan and the
specification of both changes and worked cases through them with a model of the key's formulas:
loops of 8, 40, 70 and 200 passes with the back edge in X or in the block after X, exits whose
terms meet, blocks sharing a row, the update queue's replacement for a block cut by a redirect,
the restart pair, the longer key's warm-up and the L0 confirm bit. Rows 61 to 65 are the faults
found. The reviewer found no fault in the tag examples, in the P1 compare of all exit terms, in
the shared tag, or in the replacement of a block that was not cut.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 54
     - X at 0x8001_0020 closes a two-block loop to 0x8001_0000 (35 trips), and X's select entry
       holds the loop's code at the level. In the last pass FP(X) falls through to 0x8001_0040,
       the same key reads the same entry, and the pair after X misselects on 0x8001_0060. Each
       inner loop's exit cost one or two misselects, 5.26% of second blocks on the dense kernel
       (``counted_exits.S``) and 4.47% on loops_bits.
     - high
     - The select tag carries the direction of the block's own exit, ``sel_tag_of(S, t)``. Both
       directions are compared in P1 and P2 picks one with FP(X)'s taken bit. The exit of the
       block after X was not seen by the key (row 60), and the tag later took the whole update
       (row 59).
     - ``top_counted_exits``, ``top_nested_loops`` and ``make rates`` (misselects below 4% on
       every kernel), and the tag check of the reference model on every entry read in P2 and
       every select write
   * - 55
     - The kept write wrote a tag-0 entry back with tag 0. After reset an all-zero entry is the
       code ``SEL_FALL`` with a zero update, so a branch-free block's fills confirm it under tag 0.
       At the loop exit of row 54 the shared entry matches the not-taken direction, misselects,
       is kept at count 6, is restored by the next run's first fill and misselects again at every
       exit.
     - high
     - The kept write was first limited to an entry of the writer's own tag, and then dropped
       (row 56). A misselect writes N at count 0 under the writer's tag, so a shared entry splits
       at its first misselect.
     - ``pred_cluster_*`` and every top-level run (the reference model's select writes)
   * - 56
     - With the kept write, a code that changes with a firm direction every m passes (m below 8)
       misselects once per m - 2 second blocks, where the old rule never reached the level.
       Measured: vm_sv39 4.33% and loops 3.08% with the kept write, against 1.75% and 1.68% with
       the tag alone, and ``top_pair_sel_repl`` 6.87% against 1.73% on the design before both.
     - medium
     - The kept write was dropped.
     - ``make rates``
   * - 57
     - At a loop exit in the second position of a pair, P2 overrides the L0 claim (the confirmed
       loop pair keyed by X survives), and the fill of the next pair, keyed by the same X, then
       overwrites that loop pair because the override already cleared its confirm bit. The next
       run of the loop starts with one override.
     - low
     - None. It costs one override bubble per loop run and no misselect; the confirm bit's rule
       is unchanged.
     - No run counts it
   * - 58
     - One-block fills keyed to bank 2 while every lookup reads bank 2 under another key. The
       buffer holds two writes with a third incoming, P2 and the update queue each write, and a
       back-end redirect follows, whose restart read and restart pair read bank 2. The hold,
       formed from the buffered count alone, let five writes meet a lookup that held their bank
       (``a_no_forced_drain``), and the update queue, which nothing held, could add more.
     - medium
     - The hold counts the incoming writes as well, and the update queue makes no select write in
       a cycle with the hold set. A restart read or restart pair then meets at most four
       buffered writes (``dv/scripts/sel_hold_bound.py`` searches every state of one bank).
     - ``sel_table_s1`` and ``sel_table_late_redirect`` (fail before the mend), and
       ``a_upd_in_hold`` and ``a_no_forced_drain`` in every run
   * - 59
     - X at 0x8001_00ac holds the back edge of a loop at 0x8001_00c0 and the outer loop's back
       edge at 0x8001_00c2. Every pass but the last leaves X at 0x8001_00c0, taken, and the last
       leaves it at 0x8001_00c2, also taken, so key, tag and direction are those of every other
       pass and the pair after X misselects on the loop's code. With the exits of the block after
       X (row 60) this gave 4.17% of second blocks on the requirement's kernel A
       (``counted_slots.S``).
     - high
     - The tag hashes the start with X's whole history update, its not-taken count as well as its
       direction (``sel_tag_of(S, u)``). P1 compares the tag for all 32 exit terms and registers
       the hits, P2 picks the hit of each slot with the count below it beside the exit priority.
     - ``top_counted_slots`` (fails before the mend), ``make loopset`` and the tag check of the
       reference model on every entry read in P2 and every select write
   * - 60
     - In a counted loop whose back-edge block is the block after X, X's key is the same in the
       last pass as in the passes before it, because ten history bits cannot count the passes, so
       the pair from X misselects at every run of the loop. These were most of the misselects
       left on kernel A and on the dense kernels of ``make loopset``.
     - high
     - The select key folds the 64 newest history bits (T3's index fold) instead of the ten newest,
       so the passes of a loop of up to about 60 passes have keys of their own. Each key needs its
       own seven fills, which costs fetch rate on loops that run only a few times (the loops
       kernel of ``make rates``), and the passes of longer loops past the 64th bit still share a
       key.
     - ``top_counted_slots``, ``top_counted_exits``, ``top_nested_loops``, ``make loopset`` and
       ``make rates``
   * - 61
     - The row folds the 64 history bits in 10-bit chunks and drops the fold's bit 9, so while the
       ones of one loop enter the window as those of an earlier loop leave it, passes ten bits
       apart meet in one row. A 40-pass loop after a 17-pass one puts its last pass in the row of
       passes 9, 19 and 29, whose entry then never reaches the level and gives B1 alone with an
       override. With two not-taken conditionals in each pass the reach is 64/3 passes, and the
       last 17 passes of a 40-pass loop share one key and misselect once per run.
     - high
     - None in the RTL. The specification states the reach as 64/p passes and the meeting of
       rows, and the README lists both. A key on a count of passes would need a table of its own.
     - ``make loopset`` with ``LOOPSET_CONDS`` (loop bodies with not-taken conditionals)
   * - 62
     - Every data-dependent branch in the 64-bit window makes a new key, and each key needs seven
       fills, so code whose history does not repeat (sort's inner loop, ptrchase, interp) gives B1
       alone more often.
     - medium
     - None. Measured by ``make rates``: loops 6.53 (6.97 with the nine-bit key), average 4.24,
       every target met, loops with 0.03 to spare (README)
     - ``make rates``
   * - 63
     - The specification's example of a decayed entry assumed that every pass of a short loop reads
       one entry, the design notes named ten history bits where the old row took nine, and the
       results still described the direction-only tag.
     - medium
     - The example uses a loop of 100 passes, past the key's reach, and the texts were corrected.
     - None (documents)
   * - 64
     - The replacement's not-taken count read "executed slots of conditional type, less the taken
       exit", which for a ``jal`` exit after two not-taken conditionals gives 1 instead of 2.
     - medium
     - The count is stated as the number of A's executed conditional branches that were not taken.
     - The monitor's expected replacement tag in every ``top_*`` run and ``tb_pred``'s in every
       ``pred_cluster_*`` run
   * - 65
     - Exits of one block can share a tag (16 not-taken conditionals and a fall-through against a
       taken first conditional, or two terms 31 apart under the map of 0 to 31). A replacement for
       an A cut by an interrupt or a refetch carries an update that no full lookup of A gives. The
       restart pair's zero update is the tag of its target falling through with no conditional.
     - low
     - None. Listed as weaknesses in the README.
     - No run counts them

The shared tag was then changed from 0, which served every block and exit, to the exit term of one
exit (``sel_exit_of``), with the row on the 64-bit fold. One reviewer who had no part in the change
received the requirements and the specification of the select tables, select writes and restart
pair, and worked cases through the written rules: two blocks of one code at one row with the same
and with different exits, a block whose own tag equals an exit term, the restart read and restart
fills over a shared entry, the decay of a shared entry, the update queue's replacement over a
shared entry, reset-zero entries and the loop exits of the specification's examples at other
starts. Rows 66 to 69 are the faults found. The decay of a shared entry, the restart read and the
replacement gave no failing case beyond rows 65 and 68. The rule that the replacement uses for its
tag is given under Updates, which was not read.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 66
     - The own tag of one exit of X equals the exit term of another exit of X whenever
       X[9:5] ^ X[14:10] ^ X[19:15] is the XOR of the two terms, for one start in 32. The two-block
       loop of row 54 moved to X = 0x8001_0260, back edge to 0x8001_0240, 100 passes, stores its
       ``SEL_FALL`` under the own tag 0x01 of {0, 1}, which is the exit term of {1, 0}. The last
       pass matches and the pair (0x8001_0280, 0x8001_02a0) misselects in every run. The
       misselect writes own tag 0x10, the term of {0, 1}, so the next run's first fill rewrites
       the loop code at count 0 (case *New*) where a foreign tag would have decayed it.
     - medium
     - Mark a shared entry with a bit of its own, so that it matches only by the exit term and an
       own entry only by the own tag. Under every write rule the valid bit equals a count of 7, so
       that bit can carry the mark within the 24-bit word.
     - No run is known to count it (the tests were not read)
   * - 67
     - X1 = 0x8001_0100 leaves by a jump {0, 1} (own tag 0x1a, term 0x10) and X2 = 0x8001_0200
       falls through past one conditional {1, 0} (own tag 0x13, term 0x01). Their keys meet and
       both B1 are straight blocks, so both need ``SEL_FALL`` with update 0. Each fill confirms the
       entry at count 7 and writes its own exit's term, which the other block does not match. When
       they alternate, every pair from either holds B1 alone, and the entry never decays.
     - low
     - None, listed as a weakness. Serving two exits needs a tag that matches both, which is the
       sharing by every exit that misselected at loop exits (row 55).
     - No run is known to count it (the tests were not read)
   * - 68
     - A reset-zero entry, or one zeroed by a no-second-block write, reads as ``SEL_FALL`` with
       update 0. The first fill of a block X whose B1 is a straight block confirms it, finds tag 0
       unlike its own, and writes X's exit term, which every later fill of X keeps. X's entry is
       then shared with no second block at its key, and a block Y at that key with the same exit
       (a jump with no conditional before it) misselects on X's code where an own tag would decay.
     - low
     - None, listed as a weakness. It costs one misselect per meeting, because Y's misselect
       leaves a foreign tag and X's next fill writes its own tag (case *New*).
     - No run is known to count it (the tests were not read)
   * - 69
     - The 33-pass example of the key says that every pass from about the 22nd on reads one key
       and that pass 32 reads the entry of passes 22 to 31. Pass k is looked up with the history
       before pass k - 2, so pass 22 sees 57 loop bits and pass 25 is the first to see 64.
     - low
     - The example names pass 25 and the entry of passes 25 to 31.
     - None (documents)
