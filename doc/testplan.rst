Test plan
=========

langkawi-ifu is verified at two levels. The hardest units and the predictor cluster have
testbenches of their own, each checked against a model written from the interface specification.
The whole front end runs in ``tb_ifu`` against the golden path of the instruction-set simulator,
with bus-functional models for the back end, the AXI memory and the L2 TLB (see the testbench
description). Every test is listed in ``dv/tests/tests.list``. ``make test`` runs the list in the
simulator, and ``make coverage`` runs the same list under Verilator to measure line and branch
coverage and to check the cover points below.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``ram_seed1``, ``ram_seed2``
     - ``lk_ram_1p`` and ``lk_ram_2copy`` in flop-built, single-macro, padded and tiled shapes
       under random reads, writes and idle cycles, against an associative-array model. Read data
       must stay on the output until the next read. ``lk_ram_2copy_wbuf`` in three shapes (flops,
       a folded tagged row on 256 x 256 macros, and a two-entry buffer) under stretches of pair
       lookups and quieter stretches, with update reads and writes while the buffer has room and
       the reset walk's fill: every lookup and update read must return the last row written to
       its address in or before its cycle, and the buffer must fill at least once.
   * - ``ram_random_init``
     - The same from a random start state of ``lk_ram_1p``
   * - ``btb_way_seed1``, ``btb_way_seed2``
     - ``lk_btb_way`` (one target-array way, 1,024 x 239 on four macros per copy) beside
       ``lk_ram_2copy_wbuf`` of the same shape, under the same traffic as the buffer cases above:
       both lookups, the update read and the buffer count must equal the wrapper's in every cycle,
       every read of a written row must return the model's row, and the buffer must fill and a
       lone lookup must move to copy 1 at least once.
   * - ``axi_mem_bfm``, ``l2tlb_bfm``
     - The memory and L2 TLB models themselves: bytes against the ELF program headers, error
       lines, P-line patches, walks of the ``vm_sv39`` page map, and a reset with bursts or walks
       in flight
   * - ``sw_golden_check``
     - Every golden trace of a short build holds 20,000 to 60,000 instructions, and of a long
       build 120,000 to 250,000 with at least 100,000 after the marker. Both builds reach the
       marker, ``vm_sv39`` shows its satp write and S-mode, and ``selfmod`` shows its patches.
       It simulates nothing.
   * - ``ftq_pairs_s1``, ``ftq_pairs_s2``, ``ftq_pairs_ri``
     - lk_ftq under random one- and two-block P2 writes, redirects naming either position,
       restarts, fetch, align reads with their actual slots, and retires of up to two blocks a
       cycle, against a block-level model of the queue, with the stall level checked at every
       occupancy. ``ftq_pairs_ri`` starts from a random state of lk_ftq
   * - ``ras_stack_seed1``, ``ras_stack_seed2``
     - The return stack with two actions a cycle, recovery to any block and commits in order,
       against a full copy of the speculative stack kept per block. Each run must make a minimum
       number of checks and commits
   * - ``commit_model``
     - The committed-path model of the top-level testbench (``lk_commit_model``) against
       hand-worked cases of the specification's history and return-stack rules
   * - ``sel_table_s1``
     - ``lk_bp_sel_table`` driven as lk_hist and lk_bp_sel drive it: no lookup while ``o_hold``
       is set except a restart read (copy 0, restart key) and the restart pair in the next cycle,
       at most one P2 write two cycles after each lookup and none in the cycle of a redirect or
       the one after, and update-queue writes in order, one a cycle, only in cycles without the
       hold (a write that meets the hold waits). A directed case keeps bank 2 busy
       under one-block fills to that bank, makes a P2 and an update-queue write in the cycle the
       buffer reaches two entries with a third incoming, and sends a redirect whose restart read
       and restart pair read bank 2. Random traffic with most keys in two banks follows, and every
       lookup must return the last write made to its key before its cycle (the P2 write on a key
       that both wrote in one cycle). The run must meet minimum counts of checks, hold cycles,
       held lookups, restart pairs, same-key writes and update-queue writes that waited
   * - ``sel_table_late_redirect``
     - The same with the fills and update-queue writes of the directed case going on for one more
       cycle and the redirect a cycle later, so that two update-queue writes are offered before
       the restart read and restart pair in bank 2
   * - ``dec_seed1``, ``dec_seed2``, ``dec_random_init``
     - ``lk_dec`` against a reference decode model: directed encodings of every class, legal and
       illegal, random words, compressed expansion, exits with right and wrong targets, fetch
       faults, a back-end flush of a held bundle and a non-canonical restart target, with random
       rename backpressure
   * - ``align_seed1``, ``align_seed2``, ``align_random_init``, ``align_no_stall``
     - ``lk_align`` against its reference model on a random instruction image: single blocks and
       pairs with right and wrong predictions (unpredicted jumps and calls, false exits, missed
       and false conditional slots, wrong stack actions), late predictions, straddles across
       blocks and pages, fetch faults on a page or a line, fence.i words among the random 32-bit
       fillers, back-end, decode and align redirects and resets. A block with a fence.i that
       ends at or before its exit must end with the fence.i and raise no redirect. Until the next
       redirect, align may take one more block, in the cycle it writes the fence.i block, and
       none later. Each run fails unless it reached every case a minimum number of times (at
       least three fence.i cuts). ``align_no_stall`` keeps decode always ready. The testbench
       shows the next pair's FTQ indices a cycle early, as the cache does, and an assertion in
       lk_align fails if the FTQ read index of a valid input block is not that block's own.
   * - ``itlb_seed1``, ``itlb_seed2``, ``itlb_random_init``
     - ``lk_itlb`` against its own Sv39 page table, L2 TLB and PMP model: bare and M-mode PMA and
       PMP checks with a locked entry, 4 KiB, 2 MiB and 1 GiB pages in S and U mode for two ASIDs
       with two fetch agents missing at once, L2 faults, and sfence.vma, and one L2 TLB request
       per page: a second miss for a page whose request is out, and 40 misses presented with the
       response that fills their page (4 KiB, under a 2 MiB and a 1 GiB leaf, and a global page).
       The model keeps the 32 entries by index and places each leaf by the replacement rule, so
       every required hit, required miss and L2 TLB request in the run follows the entries that
       rule keeps. A replacement phase fills all 32 entries, brings in 48 more pages, walks
       evicted pages again and misses on held pages (which must send no request), then empties
       entries 3, 17 and 30 with sfence.vma and brings in five pages, which must take those
       three entries in order before the victim counter again. It ends with four rounds of two
       requests under one 2 MiB leaf, whose second fill must replace the first one's entry
       without moving the counter. Misaligned 2 MiB and 1 GiB leaves
       of both ASIDs come back from the L2 TLB in every phase, and a directed phase requires
       their page fault in the cycle after the response, a request for a second page of the leaf
       missed in the response cycle, no hit on any page of the leaf after a redirect, and a new
       request for the page (ITLB counts below). The newest fault record, of an L2 fault or of a
       misaligned leaf, must answer from the cycle after its response, and no record may answer
       another ASID or a lookup after a redirect (one set at the redirect's own edge may still)
   * - ``icache_*``
     - ``lk_icache`` against a memory model and an ITLB stub, one case each: hits and misses,
       bank conflicts, fills meeting hits in their banks, eight fills busy, two blocks on one
       line, synonyms, a redirect on the last refill beat, fence.i with refills out and in the
       cycle of a last beat, AXI errors, ITLB misses and faults, probes, reset in mid-traffic, a
       bad restart, and 20,000 random pairs on three seeds and from a random start state.
       Parity (``icache_parity_*``): a data error in the hitting way, in another valid way and in
       the half-line not read, a tag error in the hitting and in another way, errors in invalid
       ways, two bad ways found by one read, unused tag-row bits, both blocks of a pair in one
       bank with an error in one of them, and two valid ways holding one tag (two flips that keep
       parity). ``icache_random_parity`` flips a random bit every 20 cycles under random traffic.
       In every case, a pair presented in the cycle after another leaves must carry the FTQ
       indices that the cache showed behind the one that left (``o_next_ftq``), and the random
       cases fail if that never happened.
       Every case requires each halfword of a valid block to be known, and zero where the Fetch
       rules say so: in every slot of a block whose translation faults, in the slots from a line
       whose fill returned an AXI error and past the end of the page. ``icache_fault_zero``
       requires such halfwords, in eight rounds in which six good pairs first fill the fetch
       queue: a page fault with the page's entry present and an access fault after an L2 TLB
       miss (each also as the second block of a pair), a faulted block at 0xff8, good blocks at
       0xff8, 0xffe and 0xfe2 to 0xffe read both from a fill and from a valid way, a block inside a
       line whose fill returns an AXI error and one whose second half-line lies in such a line,
       with align ready in every cycle and in 40% of cycles. A cache without the zeroing, which
       leaves the data of a good block in a faulted block's slots, fails it
   * - ``pred_cluster_s1``, ``pred_cluster_s2``, ``pred_cluster_s3``
     - The six predictor units together against a synthetic program and a golden executor:
       random traffic, L0 off and on, predictor off, injected back-end redirects, back-end and
       align redirects in one cycle, an update queue burst, a full FTQ, interrupts and a reset in
       mid-traffic. History and return stack are compared after every redirect. A direction
       update must be issued exactly when the specification's conditions hold, and trap-entered
       program gadgets must make every tagged table provide, allocate and merge a slot, and make
       T4 age u. Four resets, each followed by a retire burst against running lookups, fill the
       target-array way buffers, and ``lk_upd_room_mon`` holds every update start to the room
       rule (see Predictor rule checks).
   * - ``pred_cluster_ri_ftq``, ``pred_cluster_ri_hist``
     - The same from a random start state of ``lk_ftq`` and of ``lk_hist``
   * - ``pred_cluster_aging``
     - The same on seed 5, with two visits to an aging gadget after the tagged-table gadget
       (``+TAGE_AGING``). A block Y and its alias X, which differ in start bits 1 and 11, are
       reached through their own copies of three 60-trip loops and three jumps, so both are
       looked up with one history and link and share one entry in each tagged table. Y runs
       four times and X twice in each of 96 rounds. u must age in each of T1, T2 and T3, which
       the other runs do not force. Seeds 1, 2, 3 and 5 each gave 2, 2, 2 and 5 agings in T1
       to T4.
       ``dv/tests/pred/age_rules.py`` steps the table rules of the specification over the
       gadget's patterns and gives two agings in each of T1 to T3 from a clean start

Top-level runs
--------------

Each run loads one kernel or directed program and passes only when the last instruction of its
trace has been matched. The kernels are described with the golden path.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Run
     - Setting
   * - ``top_loops`` to ``top_vm_sv39``
     - The short build of each kernel once, on its own seed, the back end never stalling
       (``top_interp`` with 10% backpressure). ``top_loops`` loads ``loops_bits`` and
       ``top_loops_dense`` loads ``loops``
   * - ``top_loops_stall``
     - 25% backpressure
   * - ``top_interp_irq``, ``top_recurse_irq_stall``
     - Interrupts every 997 and 501 cycles, the second with 40% backpressure and branches resolved
       after 3 cycles
   * - ``top_vm_sv39_lat``
     - ITLB and L2 latencies of 40 and 60 cycles, with interrupts
   * - ``top_sort_lat1``
     - Latencies of one cycle, branches resolved after one cycle, 15% backpressure
   * - ``top_random_init``, ``top_random_init_recurse``, ``top_random_init_rams``
     - ``lk_ifu`` starts from a random state (the last two on seeds chosen because their state
       enabled a RAM read and write together in the first reset cycle)
   * - ``top_reset_mid``
     - A second reset while a refill or walk is outstanding, with a wrong boot PC and a redirect
       held through reset
   * - ``top_reset_first``
     - The same, with a write of fectl bit 0 (predictor off) held through both resets into the
       first cycle after each. Every taken conditional branch and indirect jump must then be
       delivered with ``pred_next`` as its fall-through, and the run fails unless one was
   * - ``top_reset_decoy``
     - Two resets with a back-end redirect to a wrong target and privilege in every cycle from
       the second with reset low through the first with it high, while the IFU is in reset. The
       IFU must ignore it and boot at ``i_boot_pc``, so the golden path fails if it takes one
   * - ``top_reset_traffic``
     - A second reset of six cycles, met by a refill in flight and an AR waiting for
       ``arready``. The back end, the memory model and the L2 TLB model offer a transfer on
       every input in every cycle of the reset and in the first cycle with reset high: readies
       and a write of every fectl bit from the first cycle with reset low, and from the second
       also a redirect off the trace, a retire of no block, an R beat of no burst and an L2 TLB
       leaf of no walk. The IFU must take none of them in the cycles the specification names,
       keep none of the fectl bits, and then match the golden path
   * - ``top_reset_traffic_one``, ``top_reset_traffic_late``, ``top_reset_traffic_long``,
       ``top_reset_traffic_walk``
     - The same traffic and checks, with resets of one cycle (E = R+1) on ``interp``, two
       cycles on ``selfmod`` 6,000 cycles in, 40 cycles on ``recurse`` and three cycles on
       ``vm_sv39`` while an L2 TLB walk is outstanding in S-mode. In R the back end also sends
       a redirect and a retire that keep to the port rules: an interrupt at the oldest
       instruction it holds (or after the youngest retired one) to a target off the trace in
       U-mode, and the last retire named once more. The IFU may take both, and the reset must
       drop them. Each run starts its reset right after a cycle in which an AR waits for
       ``arready``, and requires that AR, the outstanding refill or walk and the offers in R
   * - ``top_fence_full``, ``top_sfence_full``
     - fence.i and sfence.vma resolved late with retire held, so they meet a full FTQ
   * - ``top_rlast_redirect``
     - Redirects held for the last beat of a refill. At least one redirect must meet the last
       beat of a line whose fill a redirect squashed (``rlast_squashed``)
   * - ``top_rlast_squash_sv39``
     - ``rlast_squash.S`` built with ``SV39``: the chunks run in S-mode at 0x4000_0000 on eight
       4 KiB pages mapped to 0x8020_0000, and the redirects are held for the last refill beat
       as above. Branches resolve after three cycles, refills take 30 and walks 20, so the
       squashed fall-through lines are still refilling when the redirect is due, and each new
       page is walked before the refills it needs. At least one redirect must meet the last
       beat of a squashed line while translation is on (``sv39_rlast_squashed``)
   * - ``top_callret``
     - Calls whose target is a return, pop-then-push, compressed call and return, recursion past
       the return stack, with interrupts
   * - ``top_straddle``, ``top_straddle_axi_fault``, ``top_straddle_tlb_fault``
     - 32-bit instructions across a block, a line and a page, then with an AXI error or a
       page fault on the upper half
   * - ``top_sv39_top``, ``top_sv39_top_straddle``
     - S-mode code running off the last page of the lower half of Sv39: a page fault at
       0x40_0000_0000, then on the upper half of a 32-bit instruction that ends there
   * - ``top_bare_high``, ``top_bare_high_alias``
     - An M-mode Bare jump to 2^39 must fault (cause 1), also when bits 38:0 of the target equal
       the RAM base, so that a PC cut to 39 or 40 bits would fetch real code
   * - ``top_false_half``
     - Learned jump slots patched under fence.i into the first half of a 32-bit instruction and
       back
   * - ``top_two_exits``
     - Two conditional branches of one block taken to one target in different iterations
   * - ``top_jump_to_call``
     - Learned jumps patched under fence.i into calls with the same target and back
   * - ``top_irq_empty``
     - Interrupts while the back end holds nothing (``after`` set), at least 20 of them, with
       fetch waiting on cold lines
   * - ``top_traps``
     - ``traps.S``: ecall, ebreak, c.ebreak, the all-zero halfword and a write of the
       read-only cycle CSR, 20 rounds, each resumed after the trapping instruction, with 10%
       backpressure
   * - ``top_parity_loops``, ``top_parity_interp``, ``top_parity_selfmod``
     - Parity flips into executing lines (see the testbench description), with backpressure and
       with fence.i patches
   * - ``top_parity_sv39``
     - Flips under Sv39 on ``vm_sv39``. The set comes from the delivered virtual PC and the line
       from the translations seen on the L2 TLB port. At least one flip under Sv39 must be
       detected and refilled
   * - ``top_parity_redirect``, ``top_parity_fence_cycle``
     - A tag bit of the newest delivered line is flipped just before a cycle in which the back
       end sends a redirect, on ``loops_bits``, or a fence.i, on ``parity_fence_cycle.S`` (a
       fence.i, a jump and a loop in one line). A read in that cycle finds the flip. Each run
       requires one flip whose event came in the cycle after the redirect and whose line was
       then refilled, and the fence.i run also five flips detected and refilled in all. The
       aligner stops at a fence.i, so fetch reads nothing of its own while the fence.i resolves.
       The back end therefore sends a refetch redirect at the fence.i (``RD_BRANCH`` to the next
       instruction) one cycle before the fence.i redirect (``+FENCE_LEAD``), so fetch reads the
       next line in the fence.i cycle. The specification
       allows both redirects, and the read that the fence.i squashes must still raise the event.
       All 600 flips met their case and were refilled (``make run-top_parity_fence_cycle``)
   * - ``top_parity_fence``
     - ``parity_fence.S``: four lines in a ring, each a 24-turn loop that ends in a fence.i and a
       jump to the next line. Fetch and prefetch run past the unresolved fence.i into lines of
       the ring that the previous fence.i invalidated, so a fill is outstanding when the fence.i
       redirect drops it (``RESOLVE=30``, ``L2_LAT=100``). Each fence.i arms the lines it cut.
       When such a line is refilled after a later fence.i and fetch delivers from it, its tag is
       flipped, and the loop in that line then reads the flip. Five such flips must be detected
       and refilled. The count depends on the front end running ahead of a fence.i and on fills
       lasting longer than the fence.i takes to resolve, not on the cycle the fence.i lands in.
       On the RTL of ``e08a6da`` the run reached 23 such flips, and 22 with seed 5, ``STALL=20``
       and ``+AXI_R_GAP=30``
   * - ``top_parity_multi``
     - ``multi_hit.S``: four lines in one set. A second valid way of the set is given the tag of
       the newest delivered line, with tags of equal parity, so only the multiple hit is an
       error. At least five must be detected and refilled
   * - ``top_pair_callret``
     - ``pair_callret.S``: a call ending the first block and a return ending the second block
       of one pair. The return must predict the call's return address
   * - ``top_pair_bank_parity``
     - ``pair_bank.S``: pairs whose blocks start in one cache bank and different lines. A data bit
       of the half-line of one block is flipped as the pair is written into the FTQ, in the
       first block and in the second in turn, and each position needs a detected and refilled
       flip
   * - ``top_pair_misselect_be``, ``top_pair_misselect_align``
     - A misselect meeting a back-end redirect (``pair_mix.S``, seed 63, branches resolved after
       eight cycles), and an align redirect (``pair_drop_align.S``, seed 64). The specification
       lets the redirect win and drops the pair in P2, with no misselect write or event, so
       these runs require that outcome (``dropped_misselect_be``, ``dropped_misselect_align``),
       and a correction, select write or L0 write in a redirect cycle is an error in every run
   * - ``top_pair_dropped_misselect_be``, ``top_pair_dropped_misselect_align``
     - ``pair_mix.S`` with branches resolved after one cycle, and ``pair_drop_align.S`` with
       branches resolved after eight. A pair in P2 that would have misselected must be dropped
       by a back-end redirect, and by an align redirect, leaving no select, L0 or FTQ write and
       the restart history checked. The back-end runs aim their redirects with
       ``+AIM_MISSELECT=20`` (see the testbench description). In ``pair_drop_align.S`` eight
       stations share one target-array set, so each station's jump to the next 32 bytes is
       unknown every round. Align redirects on it while the random conditionals that follow,
       predicted as the fall-through, are in P2
   * - ``top_be_then_older``
     - ``pair_mix.S`` with branches resolved after eight cycles. On every second branch
       redirect the back end first redirects at the youngest wrong-path micro-op it accepted, to
       a target of its own near it, and the branch's redirect follows in the next cycle. At
       least 100 such pairs (``be_then_older``)
   * - ``top_be_after_align``, ``top_be_after_dec``
     - A back-end redirect in the cycle after an align redirect (``pair_mix.S``, every third)
       and after a decode redirect (``redirect_meet_dec.S``, every one), at least 100 each
       (``be_after_align``, ``be_after_dec``). The back end sends its pending branch redirect
       early, or a refetch after the youngest instruction it holds, or an interrupt after the
       youngest retired one
   * - ``top_redirect_meet_target``
     - ``redirect_meet_target.S``: 32 direct jumps whose targets are patched under fence.i every
       round, so each jump's bundle shows at decode's output with the old target. The old target
       is turned into a jump the predictor has not seen, so align redirects on the wrong path
       behind the bundle. The back end aims a redirect at every such bundle in the cycle it first
       shows (``+AT_WRONG_TARGET=1``), when it has an early redirect to send. The run requires a
       back-end redirect in that cycle at least 100 times (``be_on_wrong_target``), with no
       decode redirect in the next cycle, and an align redirect winning in that cycle at least 10
       times (``dec_after_align``), each followed by decode's own redirect, at the stale jump and
       to its own target, winning in the next cycle
   * - ``top_pair_misselect_full``
     - ``misselect_full.S`` with retire naming held 450 of every 460 cycles. Each of the eight
       segments of a pass ends in a jump to the next instruction, so the block after it is a
       restart block, and a phase counter turns the segment's two branches the other way once in
       ten passes. The tagged tables foresee that from the first branch, but the restart select
       entry sees no history, so the restart pair misselects in that pass, and the nine passes
       between bring the entry back to the level. Each redirect in a hold keeps the FTQ entries
       older than its block, so the FTQ creeps up to the stall level, and in many holds one
       redirect leaves a single entry free for its restart pair. A misselect must be followed by
       the FTQ stall in the next cycle at least twice (``misselect_then_stall``). ``make
       run-top_pair_misselect_full`` measured 21 at seed 65 among 671 misselects. Seeds 1 and 2
       gave 21, ``STALL=10`` gave 20, ``RESOLVE=20`` gave 18, and holds of 400 to 1,000 cycles
       gave 21 to 26. A hold of 300 of 310 cycles gave 3. ``pair_mix.S`` gave none with a hold
       of 145 of 150 cycles (198 misselects) and 0 to 8 with holds of 300 to 1,000 cycles
   * - ``top_pair_pos1``
     - ``pair_pos1.S`` with backpressure and interrupts. Each pass runs the three random
       branches of ``pair_mix.S``, then 72 always-taken blocks and the pair of
       ``pos1_evict.S``: X jumps to B1, whose branch is always taken to B2, and B2 ends in a
       jump. The taken blocks shift the random branches out of X's select row, so X reads one
       entry in every pass and names B2 once that entry is at the level. Every fourth pass
       calls the chain of ``pair_mix.S``, which shares B2's target-array set and evicts B2's
       jump, so the next pair through X finds it unknown and the align redirect names position
       1. An interrupt follows every fourth branch redirect (``+FOLLOW_EVERY=4``), so a random
       branch resolved against its prediction in a second block is also named by an interrupt
       with ``after`` set. A back-end redirect, an align redirect and an interrupt with
       ``after`` set must each name position 1 at least once. At seed 66 the run reaches
       ``be_pos1`` 192, ``align_pos1`` 112 (of 150 chain rounds) and ``irq_after_pos1`` 46, and
       at seeds 1 to 4 ``align_pos1`` 103 to 112 and ``irq_after_pos1`` 36 to 47. With the
       chain called only once, ``align_pos1`` is 0. Without the followed interrupts,
       ``irq_after_pos1`` is 4 at seed 66 and 7 at seed 1
   * - ``top_pair_pos1_evict``
     - ``pos1_evict.S``: a block X jumps to B1, whose branch is always taken to B2 in the same
       line, and B2 ends in a jump. Every sixteenth pass calls the eight-block chain of
       ``pair_mix.S``, which shares B2's target-array set, so B2's entry is evicted. Eight
       filler blocks lie between the chain and X, which no longer keeps the chain out of X's
       64-bit select key, so X should read other entries for a few passes after a chain round
       (reasoned from the key, not counted). Once
       X's entry is at the level, a pair after a chain round can hold B2 with its jump unknown,
       and the align redirect there names position 1 (``align_pos1``, at least once, 27 at
       seed 72)
   * - ``top_pair_sel_repl``
     - ``sel_phase.S``: a branch that changes its mind after a random 8 to 39 passes. A select
       write from the update queue must be followed by the P2 fills that raise its code to the
       level and then by a pair through that block without a misselect (``sel_upd_hit``, at
       least once). The back end interrupts every pass at block A (``+IRQ_AT_PC`` at
       ``pass``), so A is a restart block, and its select key then does not follow what the
       branch did in the last passes. Every pass of a phase reads one entry, and a replacement
       written when the branch turns is the code that the rest of the phase confirms. ``make
       run-top_pair_sel_repl`` measured 1 at seed 67 with the shared tag of one exit (2 before it),
       with 4,986 interrupts. Without the interrupts A's key
       moves with the branch's recent outcomes, and the tagged tables foresee each change of
       phase from the loop exit before it (19 mispredictions of the branch in 4,986 passes). At
       seed 67 the update queue then made 18 select writes, and none of their codes was raised
       past count 3
   * - ``top_pair_sel_repl_one_key``
     - ``sel_washed.S``: the same branch, taken in phases of 32 to 63 passes and not taken in
       phases of 2 to 9 that no branch ends, followed by 66 taken jumps. These fill the 64 history
       bits that block A's select row folds, so A has one select key whatever the branch did, and
       the replacement is written to the entry the next passes read. The jump into the first of
       them goes to the next instruction, so that block is a restart block, and A ends a pair, so
       the pair that holds B is predicted from A. A keeps that place only while every pair of jumps
       holds two blocks. In the washed history the select row of a jump is its line with the low
       six bits inverted. The restart at the block two lines before the first jump, the pair after
       that restart and the restart at the first jump read the rows of the first jump's line and
       the two lines below it. The program places the first jump at line 33 of its 2 KB
       (0x8000_0420), so that no jump's row meets those. At line 25, where it stood before, they
       met, and those pairs need the jumps' code after another exit (a restart, or a block that
       falls through). Since a shared entry serves one exit, each fill there wrote its own exit's
       shared tag over the other's, a pair of jumps held one block, A went to the start of a pair,
       and seed 71 gave no hit (10,866 overrides). The replacements are written when the branch
       turns taken, and the long phase that follows confirms them. The meeting is the same as
       above. ``make run-top_pair_sel_repl_one_key`` measured 44 at seed 71, one for each of the 44
       update-queue select writes (2,069 overrides), and seed 5 with ``STALL=20`` and ``RESOLVE=6``
       gave 44 as well. With the branch taken in the short phases instead, the replacements still
       come only from turns to taken, each short phase ends before seven fills have confirmed its
       replacement, and seed 71 gave no hit and no ``sel_upd_miss``
   * - ``top_pair_two_exits``
     - ``two_exits_long.S``: ``shape_long`` of ``two_exits.S``, whose three exits go to one
       target beyond the next-plus-one line, called once a pass. Fifteen passes in sixteen
       leave it through its jump, and the sixteenth clears a or, every other time, b, so that
       one of its two branches is taken. The two flag branches that set a and b lie 72 taken
       blocks before the call, past the 64 history bits of the call's select row and within
       the 160 bits of T4. The back end interrupts every pass at the call (``+IRQ_AT_PC``), so
       the pair through ``shape_long`` is predicted from the call's block as a restart block,
       which has one select key in every pass. That entry reaches the level on the jump, and
       once T4 has learned the flags, the flag pass predicts ``shape_long`` through a branch
       while the pair still claims the jump (``misselect_same_start``, at least once). ``make
       run-top_pair_two_exits`` measured 30 at seed 68, with 640 interrupts, and seeds 69 and
       70 gave 30 each. With ``+SEL_WATCH_PC`` at the call, seed 68 counted 30 misselects among
       the pairs predicted from it. Without the interrupts seed 68 gave 15
   * - ``top_pair_two_exits_settle``
     - ``two_exits_settle.S``: two shapes of ``if (a && b)`` whose two branches go to one target,
       called one after the other in every pass. Fifteen passes in sixteen take the first branch and
       the sixteenth takes the second. A flag branch decides the pass and lies 72 taken blocks
       before the first call, so T4 sees it and the 64 history bits of X's select row do not. X's
       entry reaches the level in the fifteen passes, and in the flag pass the first block predicts
       the second branch while the pair still claims the first (``misselect_same_start``, at least
       once, 16 at seed 71, and the same settings at seeds 1 and 2 gave 16 each). The first branch
       of each shape is mispredicted in five flag passes, with the base table and then T1 to T4 as
       provider, before T4 holds the flag. The flag branch itself is mispredicted in every flag
       pass, and the pair phase after that restart can differ, so the second call lies an odd number
       of blocks after the first and one of them is the last block of a pair. The 72 fillers between
       the calls keep the first shape's exit out of the second call's select row. The fillers branch
       over a ``c.nop``, because a branch to the next instruction leaves them inside one block
   * - ``top_tlb_reorder``
     - ``sfence_walk.S`` with walks of 80 to 200 cycles and the L2 TLB request ready low 30% of
       cycles. Walk responses must return out of request order, the request must wait, and an
       sfence.vma must meet a walk in flight
   * - ``top_axi_backpressure``
     - ``irq_empty.S`` with ``arready`` low 60% of cycles and gaps in 40% of beat cycles, with
       interrupts. An AR must wait and beats of two refills must interleave
   * - ``top_sfence_ops``
     - ``sfence_ops.S``: satp switched between two roots of one ASID that map page 1 to
       different code, each switch followed by an sfence.vma naming page 1 by address, by ASID
       or by both. The run tells the back end the operand values, so the redirects carry them.
       An ITLB entry of page 1 kept past its sfence.vma fetches the other root's code, which
       the golden path catches. Each kind of sfence.vma is required
   * - ``top_sfence_fault_gaps``
     - ``sfence_ops.S`` with gaps of up to 50 cycles between R beats and ``RESOLVE=1``, the
       settings a soak run drew. Blocks whose translation faults reach the aligner, and every
       halfword of a valid block the cache hands over must be known (the cache's assertion
       ``a_half_known``). A cache that leaves the half-lines it never read as they were fails the
       run on that assertion and on the cache's assertions on the probe queue and on invalidated
       ways
   * - ``top_counted_loops``
     - ``counted_loops.S``: counted loops of 3, 8, 21 and 64 trips, each with a body of one
       fetch block and of two, run for 24 passes and then for 16 measured passes from the label
       ``counted_window``. Once that label is accepted, no back-end branch redirect may name a
       loop-exit branch (the ``counted_exit_*`` labels), and at least one exit must be seen.
       The run fails on 2 of 128 exits, ``counted_exit_one_3`` and ``counted_exit_one_8`` in
       the first measured pass, whose tagged lookups see history from before that pass, which
       occurs once per run, so no tagged table holds it and the strongly taken base counter
       predicts both. At the 8-trip exit even T1, the shortest table, reaches back that far,
       because its 10 bits are taken two blocks before the lookup. They differ from those of the
       warm-up passes in the oldest bit alone (the return's taken bit in place of the not-taken
       exit of the 64-trip two-block loop). Learning such a history before it first occurs is
       not possible for a history-indexed table, so the predictor is left as it is
   * - ``top_dispatch_pairs``
     - ``dispatch_pairs.S``: one ``jr`` dispatches a fixed program over twelve handlers and a
       wrap handler, 0 to 11, then the odd and the even handlers. Every handler has two
       successors, and the two handlers before each dispatch decide its target. After 24 warm-up
       passes (the 24th pass through ``dispatch_window``) no back-end redirect may name the
       jump (``dispatch_jump``) in the 16 measured passes, and at least 384 dispatches must retire
       there. Every handler starts at a different offset within 8 bytes, so the targets differ
       in bits 2:1 as well
   * - ``top_restart_pairs``
     - ``restart_pairs.S``: 700 rounds of two branches on a xorshift sequence, so the back end
       redirects to the same four targets again and again. After the first branch the restart
       block falls through or leaves through a near conditional, and in the leaf it ends in the
       return. At least 150 restart pairs must hold a second block (``restart_pair``), each one
       checked by the reference model and the golden path
   * - ``top_redirect_follows``, ``top_sort_follows``
     - The back end sends an interrupt in the cycle after every second branch redirect
       (``+FOLLOW_EVERY=2``, ``+FOLLOW_GAP=1``), on ``restart_pairs.S`` and on ``sort``, so the
       first restart is dropped before its pair enters P0. Each run requires at least 100 redirects
       won in the cycle after a redirect (``redirect_follows``), and the first also 20 restart
       pairs with a second block
   * - ``top_sel_history``
     - ``sel_history.S``: a first block leaves through a near conditional or falls through by bit
       1 of the pass count, which a pattern block writes into the global history 12 bits before
       the lookup snapshot of the block X before it. Nine chain blocks in between add the same
       history and path bits in every pass, so X's select row sees no difference and a key of
       13 or more history bits would. A pass has 13 blocks and the pattern repeats every four
       passes, so X ends a pair in both kinds of pass. After 600 warm-up passes (the label
       ``sel_history_window``) the 2,400 measured passes must misselect on fewer than 4% of
       second blocks (``+MISSELECT_BELOW=4``). The run also prints how many pairs predicted
       from X hold a second block (``+SEL_WATCH_PC``). That is 0 of 2,999, because X's entry never
       finds one code twice in a row. The link in the select row does not separate the two kinds of
       pass, since the two blocks it stands for are chain blocks
   * - ``top_restart_contexts``
     - ``restart_contexts.S``: 1,600 rounds in which a random branch goes to one target R, so
       the back end restarts there whenever it was predicted not taken. Two contexts take turns
       in runs of 32 rounds and leave different global history before R, and R falls through in
       one and leaves through a near conditional in the other. Once eight restarts in a row at R
       have found one code, which raises the restart select entry's count from 0 to the restart
       level of 7, no restart pair at R may misselect (``+RESTART_SETTLE_PC``,
       ``+RESTART_SETTLE=8``), and at least 50 restart pairs must hold a second block
   * - ``top_ind_fallback``
     - ``ind_fallback.S``: 32 blocks, each with a long conditional at slot 1 and an indirect
       jump at slot 5. The first pass through each block takes an aimed interrupt at the
       instruction before the jump (``+IRQ_AT_PC`` with ``+IRQ_AT_ONCE``), so the block's new
       target-array entry holds both slots and a zero long target. Three passes follow with
       retire held for 150 of every 200 cycles: the jump, the conditional taken, the jump. When
       all three are looked up before the first update, the third pass's indirect fallback
       write replaces the conditional's target that the second wrote (design review row 30).
       The run requires at least one such write (``ind_over_cond``) and one fill that matched
       an all-zero select entry (``zero_sel_fills``, design review row 22)
   * - ``top_bad_restart_walk``
     - ``callret.S`` with a back-end redirect in cycle 100 of the reset walk to 0x80_001d_979a,
       which is not canonical in Bare mode (``+BAD_RESTART_WALK=100``). When the walk ends the
       unit must deliver the one fault micro-op, and 15 cycles later the back end traps at it
       (slot 0, ``after`` clear) back to the boot address in M-mode. No instruction has
       executed, so the state that trap recovers must be that of reset: every history bit,
       the path histories, all 32 stack entries and the stack pointer zero. The program then
       runs to its end against the golden path. The run requires one whole-state check after
       the trap (``+REQUIRE_FAULT_TRAPS=1``)
   * - ``top_bad_restarts``
     - ``callret.S`` with an interrupt 200 cycles after each trap at a fault micro-op, to a
       vector that is not canonical, so each is a bad restart (``+BAD_RESTART_EVERY=200``). Four
       cycles after the fault micro-op the back end traps at it back to the interrupted
       instruction, which then runs again. The program's calls, returns, pop-then-push and
       recursion past the stack run in between. The state after each bad restart and after each
       trap must be that of the committed path up to the interrupted instruction, since the
       fault micro-op does not execute, and the golden path is compared throughout. The run
       requires 15 whole-state checks after a trap at a fault micro-op
       (``+REQUIRE_FAULT_TRAPS=15``)
   * - ``top_self_fall``
     - ``self_fall.S``: 16 rounds of 24 sites, each behind a branch on a xorshift bit, so its
       blocks start at two places and are cold in the first rounds. A site holds jalr, jalr ra,
       c.jr and c.jalr to their own fall-through, jal .+4, jal ra, .+4 and c.j .+2, beqz .+4
       and c.beqz .+2 on random bits, and a ret to its fall-through that pops another address.
       The back end redirects at each of them, and the whole recovered state is checked after
       every redirect. The run requires at least 300 such redirects each at a jal, a jalr and a
       conditional branch whose ``pred_next`` was the fall-through (``+REQUIRE_SELF_FALL=300``,
       1,153, 1,536 and 768 at seed 104)
   * - ``top_nested_loops``
     - ``nested_loops.S``: four outer loops of three iterations from 0x8001_0000, each around
       two inner counted loops (13 and 40, 18 and 24, 30 and 20, 19 and 17 trips), closed by one
       conditional back edge each and a ``jal`` back to the start. The bodies hold non-branch
       instructions only, 60 of the 103 instructions compressed, so that every back edge sits at
       the address of the requirement's kernel. Each loop's counter is reset in the body of the
       loop that runs before it, and a load in the first body faults after 60 passes, which ends
       the run. With ``RESOLVE=14`` and a back end that never stalls, the passes after
       238,000 warm-up instructions (``WARMUP``, 34 passes or about 30,000 cycles) must
       misselect on fewer than 4% of second blocks (``+MISSELECT_BELOW=4``). The run passes
       with 0.21% (19 of 9,155 second blocks, seed 104)
   * - ``top_counted_exits``
     - ``counted_exits.S``: the same structure with the back edges of the requirement's dense
       kernel, at 0x8001_002a, 0x8001_005c, 0x8001_005e, 0x8001_0080, 0x8001_009e, 0x8001_00a0,
       0x8001_00ca, 0x8001_00e0, 0x8001_00e2, 0x8001_0116, 0x8001_012a and 0x8001_012c, and the
       ``jal`` at 0x8001_0130. The inner loops run 35 and 17, 28 and 40, 18 and 20, 32 and 27
       trips, and five of the back edges are ``c.bnez``. The bodies hold ALU instructions and the
       ending load only, 37 of 85 compressed. The build refuses an image whose branches and jumps
       from 0x8001_0000 are not exactly those of the kernel. A pass is 7,603 instructions, and the
       run ends after 49. With ``RESOLVE=14`` and a back end that never stalls, the 22 passes
       after 205,330 warm-up instructions (``WARMUP``, the start-up code and 27 passes, 30,129
       cycles at seed 106) must misselect on fewer than 4% of second blocks
       (``+MISSELECT_BELOW=4``). The run passes with 0.21% (21 of 10,048 second blocks, seed
       106)
   * - ``top_counted_slots``
     - ``counted_slots.S``: the same structure with the body lengths and back edges of the
       requirement's kernel A, at 0x8001_001c, 0x8001_0038, 0x8001_003a, 0x8001_0052,
       0x8001_006c, 0x8001_006e, 0x8001_0088, 0x8001_00c0, 0x8001_00c2, 0x8001_00d6,
       0x8001_00ee and 0x8001_00f2, and the ``jal`` at 0x8001_00f6. The inner loops run 17 and
       25, 15 and 13, 33 and 26, 11 and 29 trips, and four of the back edges are ``c.bnez``. The
       bodies hold ALU instructions and the ending load only, 35 of the 80 instructions
       compressed. The build refuses an image whose branches and jumps from 0x8001_0000 are not
       exactly those of the kernel, and the golden trace is refused unless every loop ran its
       exact trip count in each of the 72 passes (``dv/scripts/loop_check.py``). A pass is 4,903
       instructions. With ``RESOLVE=14`` and a back end that never stalls, the 29 passes after
       210,878 warm-up instructions (``WARMUP``, the start-up code and 43 passes, 29,807 cycles
       at seed 107) must misselect on fewer than 4% of second blocks (``+MISSELECT_BELOW=4``).
       The run passes with 0.01% (1 of 7,150 second blocks, seed 107). On the RTL of commit
       7a1808a, whose select tag held only the exit direction and whose key nine history bits, it
       fails with 4.17% (230 of 5,517)
   * - ``top_counted_long``
     - ``counted_long.S``: the same structure with eight one-block inner loops whose back edges
       sit at 0x8001_001c, 0x8001_003c, 0x8001_005e, 0x8001_007a, 0x8001_009a, 0x8001_00ba,
       0x8001_00dc and 0x8001_00fc, outer back edges at 0x8001_003e, 0x8001_007e, 0x8001_00bc and
       0x8001_00fe, and the ``jal`` at 0x8001_0102. The inner loops run 22 and 40, 33 and 30, 32
       and 35, 25 and 43 trips. Every inner body holds two forward conditionals that are never
       taken and skip the one instruction after them, so each pass shifts three history bits and
       a loop's passes from about the 22nd on share one select key. The loops at 0x8001_001e and
       0x8001_009e, and those at 0x8001_0060 and 0x8001_00e0, start at one halfword of their
       lines, so they need the same ``SEL_SAME`` code. The build refuses an image whose branches
       and jumps from 0x8001_0000 differ from these, and the golden trace is refused unless every
       loop ran its exact trip count in each of the 53 passes and no listed conditional was
       taken. A pass is 8,155 instructions. With ``RESOLVE=14``, a back end that never stalls and
       a memory latency of 8 cycles (the code stays in the cache), the 17 passes after the
       start-up code and 36 passes (293,629 instructions, about 40,000 cycles) must misselect on
       fewer than 4% of second blocks (``+MISSELECT_BELOW=4``). The run passes with 3.95% (250 of
       6,324 second blocks, seed 109), a margin of 0.05 points. The passes from about the 22nd on
       share one select key, and 182 of the 250 misselects are classed as a changed exit of the
       same first block with other 160 newest history bits at the write, which is what the last
       pass of such a loop gives. On the RTL of commit d266c89, whose shared entries served every
       exit, it fails with 4.15% (224 of 5,403)
   * - ``top_fectl_dual_off``, ``top_fectl_pred_off``
     - fectl written in the first cycle after reset: L0 and dual-block off on ``loops_bits``, and
       every bit set on ``interp``. No second block and, with the predictor off, no predicted
       exit may be written into the FTQ, and each run requires blocks written under those bits
   * - ``top_fectl_mid_l0``, ``top_fectl_mid_prefetch``
     - ``fectl_mid.S``: three phases of a loop and cold straight-line code. The back end sets
       the L0 bit, or the prefetch bit, at a marker after the first phase and clears it at a
       marker after the second. While the L0 bit holds, every FTQ write must come with a P2
       correction, because no pair can reach P2 from an L0 hit. While the prefetch bit holds,
       the cache's probe port (``u_icache.i_probe`` with ``o_probe_ready``) may take no probe,
       so no prefetch refill can start. Each run requires writes or misses checked under the
       bit, and L0 hits or probes again once it is cleared
   * - ``top_sfence_spare``
     - ``sfence_spare.S``: each round flushes the ITLB, walks pages 0 and 1 again, and runs in
       page 1 across sfence.vma naming page 2, ASID 6, and both. The L2 TLB page rule keeps the
       newest leaf past an sfence.vma that does not name it, so a new request for page 1 fails
       the run, and each kind must be followed by a micro-op from page 1 without one
   * - ``top_fence_stale``, ``top_sfence_walk``, ``top_sfence_walk_full``, ``top_rlast_squash``,
       ``top_synonym``, ``top_straddle_itlb``, ``top_pmp_straddle``, ``top_redirect_meet``,
       ``top_redirect_meet_dec``
     - One meeting each, listed in the testbench description and counted by the testbench
       (cover points below); ``top_pmp_straddle`` expects cause 1 with ``upper`` set

Rate runs
---------

``make rates`` measures the figures of merit (fetch rate, misselects and redirect latency) on
the rate kernels. These figures describe a warm front end, so every rate kernel and every rate
run follows one warm-up rule:

* A rate kernel repeats its main work in passes, and calls a marker right after its first full
  pass. The marker is a function that does nothing and is never inlined (``lk_rate_marker`` in
  ``sw/lib.c``).
* The warm-up that ``make rates`` leaves out ends when the first instruction of the marker is
  matched, so it covers at least the whole first pass with its cold-cache fills and the first
  training of the predictor. Every figure counts from that cycle.
* At least 100,000 instructions must be matched after the marker. A rate run fails when the
  marker is never matched or when fewer instructions follow it, and ``make rates`` then lists
  the kernel among the misses.

``make rates`` reads the marker's address from the ELF with ``riscv64-unknown-elf-nm``, as it
does for the interrupt handler, and hands it to the testbench. Each kernel is built twice from
one source. The long build (``-DLK_LONG``, ``$(BUILD)/sw/NAME_long.elf``) runs enough passes for
the rule, and only ``make rates`` runs it. The short build (``$(BUILD)/sw/NAME.elf``) runs fewer
passes, and the CI runs and soak runs load it. ``make sw-check`` bounds the instruction count of
each build and, for the long build, the count after the marker.

Each kernel stays in its own class. The table gives the class, what the conditional branches
depend on, and what one pass is. Instruction counts are those of ``make sw-check``.

.. list-table::
   :header-rows: 1
   :widths: 12 20 38 30

   * - Kernel
     - Class
     - Branches
     - Pass, and passes in the short and long build
   * - ``loops``
     - Dense counted loops
     - Every conditional branch closes a loop whose trip count is fixed at compile time (8, 62
       or 64). The result is compared once, after the last pass. No trap
     - Two rounds over eleven loop functions, 2 and 5 passes (26,921 and 107,624 instructions
       after the marker)
   * - ``loops_bits``
     - Loops with data-dependent exits and traps
     - Counted loops, and eight bit counts per repeat whose loop exits after as many trips as
       the value has set bits. Five traps after the last repeat
     - 20 repeats, 1 and 4 passes (142,944 after the marker)
   * - ``straight``
     - Long straight-line blocks
     - One loop branch per 1,024-instruction block, and the self-check
     - 45 calls of the block, 1 and 4 passes (141,941)
   * - ``interp``
     - Indirect dispatch
     - A jump table on each bytecode, and the interpreted loop's own test, taken 63 of 64 times
     - One interpretation of the program, 1 and 4 runs (147,080)
   * - ``recurse``
     - Deep calls and returns
     - Recursion depth 41 to 48 and Ackermann A(2, 18), branches on the depth
     - 24 descents and one Ackermann call, 1 and 4 passes (102,481)
   * - ``ptrchase``
     - Data-dependent branches and indirect calls
     - Branches on random node keys, an indirect call through a table of four
     - Two walks of 600 steps, 1 and 5 passes (112,985)
   * - ``sort``
     - Data-dependent branches
     - Quicksort and insertion-sort comparisons on random keys
     - Sorting 320 new keys from the same generator, 1 and 4 passes (110,323)
   * - ``selfmod``
     - Code patched under fence.i
     - A counted loop, with a store, a fence.i and a call of the patched code in every round
     - 1,200 rounds, 1 and 6 passes (120,051)
   * - ``vm_sv39``
     - Paged code in S-mode
     - Counted loops, one key-dependent branch in the checksum, calls across pages and a satp
       switch with sfence.vma in every pass
     - The whole S-mode sequence, 1 and 7 passes (114,316)

The earlier ``loops`` program is kept under the name ``loops_bits``, unchanged apart from its
first comment line, the repeat count and the marker. It was not a dense-loops kernel, because
its bit counts end in a data-dependent exit and it takes traps. It stays in the rate set and in
the average. Its traps are also run on their own in ``traps.S``. The CI runs that loaded the
earlier program (``top_loops``, ``top_loops_stall``, ``top_parity_loops``,
``top_parity_redirect`` and ``top_fectl_dual_off``) keep their names and load ``loops_bits``.

In ``interp`` the compiler merges repeated calls of the interpreter with no call between them,
because the interpreter only reads constant data. The short build therefore interprets the
program once, as the earlier program did, and the marker call after the first run keeps every
later run in the long build.

fence.i rounds
~~~~~~~~~~~~~~

Nearly all of ``selfmod``'s time goes to the rounds between two fence.i. ``make rates`` therefore
prints, for every kernel with a fence.i after the marker, the back-end, align and decode
redirects, the refills and the bank-conflict cycles of an average round (``lk_fence_mon``,
described in the testbench document). The measured results give the figures. The specification
requires the fence.i redirect and one refill of each line that delivers after it, here the three
lines of the loop and of ``sm_bump``.

Generated counted loops
~~~~~~~~~~~~~~~~~~~~~~~

``make loopset`` measures misselects on kernels of kernel A's class, written by
``dv/scripts/gen_counted_loops.py`` into ``$(BUILD)/loopset`` and not committed. Each kernel has
four outer loops of three iterations from 0x8001_0000, each around two inner counted loops of 6
to 16 instructions (back edge included) and 8 to 40 trips. An inner loop is closed by a ``bne``
or a ``c.bnez``, the outer loop's ``bne`` follows the second inner loop's back edge at once, and
a ``jal`` after the fourth outer loop returns to the start. About half of the instructions are
compressed (2,245 of 4,500 over the 48 kernels of seed 1). The counters are decremented and
reloaded by body instructions as in ``counted_slots.S``, and a load in the first loop faults
after the last pass. The generator is seeded (``LOOPSET_SEED``, default 1) and writes
``LOOPSET_COUNT`` kernels (default 48).

``LOOPSET_CONDS`` (default 0) adds that many conditional branches to every inner loop, and they are
never taken. They are spread over the body, each with at least one instruction after it, and jump
forward two to four instructions, so never to their own fall-through. A little over half are
``c.beqz`` or ``c.bnez``, on a counter that is known to be nonzero (the first counter of another
pair) or zero (the second counter of a pair that has already run), and the wide ones are ``beq`` or
``bne`` on the same counters or ``bne zero, zero``. The branches take the place of fillers, so the
inner loops still have 6 to 16 instructions, with the lower bound raised by the branch count. Every
pass of such a loop then shifts ``LOOPSET_CONDS`` zeros and the taken back edge into the global
history. The kernels are named ``loopset_c<CONDS>_<SEED>_NN`` and should be given a seed of their
own. With 0 the loop bodies hold ALU instructions only.

Each kernel is refused unless its branches and jumps are the ones the generator lists and every
loop runs its trip count in the golden trace, where every never-taken branch must fall through and
run as often as its loop body in each pass, and it is then run like ``top_counted_slots``
(``STALL=0``, ``RESOLVE=14``, ``+MISSELECT_BELOW=4``), ``LOOPSET_JOBS`` runs at a time (default
3). The warm-up is the start-up code and the whole passes that come nearest to 30,000 cycles at
7 instructions a cycle, the warm-up rate of ``top_counted_slots``, counted on the golden trace.
The measured passes hold at least 128,000 instructions, which takes at least 16,000 cycles at
eight a cycle. The target prints each kernel's misselects, second blocks, misselect share, fetch
rate, warm-up and measured cycles, and fails if any kernel is at or above 4% or any run failed
otherwise. It is a measurement and not part of ``make test``.

On the present RTL no kernel of seed 1 reaches 4%. The worst is ``loopset_1_18`` with 0.78% (54
of 6,882 second blocks), 45 of the 48 stay below 0.5%, the fetch rates run from 6.60 to 7.96, the
warm-ups took 29,201 to 35,169 cycles and the measured windows 16,828 to 20,731 cycles. On the RTL
of commit 7a1808a, whose select tag held only the exit direction and whose key nine history bits,
8 of the 48 missed the target: ``loopset_1_13`` (5.82%), ``loopset_1_35`` (5.07%),
``loopset_1_46`` (4.49%), ``loopset_1_45`` (4.42%), ``loopset_1_27`` (4.30%), ``loopset_1_14``
(4.25%), ``loopset_1_24`` (4.13%) and ``loopset_1_28`` (4.09%).

With never-taken branches in the bodies, the present RTL also keeps every kernel below 4%. ``make
loopset LOOPSET_CONDS=2 LOOPSET_SEED=2 LOOPSET_COUNT=24`` gives 0.00% to 1.39%
(``loopset_c2_2_02``) at fetch rates of 5.84 to 7.39, and ``make loopset LOOPSET_CONDS=1
LOOPSET_SEED=3 LOOPSET_COUNT=24`` gives 0.00% to 0.83% (``loopset_c1_3_11``) at fetch rates of 6.95
to 7.51. In the first set 112 of the 192 inner loops run more than 21 trips, so their later passes
lie beyond the reach of the 64 history bits, and no kernel comes near 4%.

Soak runs
---------

``make soak`` runs the kernels and directed programs on random seeds and settings, two at a
time (``SOAK_RUNS``, ``SOAK_SEED``, ``SOAK_JOBS``). Each run draws backpressure, resolve delay,
ITLB and L2 latencies, interrupts, ``arready`` stalls and gaps between beats, L2 TLB request
stalls and walk jitter, parity flips, a random start state, fectl bits written at reset,
redirects held for a last beat, retire held, late fences and a reset in mid-traffic. A run
counts only when it passed, compared lookups with the reference model and checked history
after a redirect. The results go to ``$(BUILD)/soak/summary_s<SEED>.tsv``.

Two other draws can be picked with ``SOAK_DRAW``. With ``ranges`` each setting is drawn evenly
over its range (backpressure up to 60%, resolve delays of 4 to 30 cycles, ITLB and L2 latencies
of 1 to 80 cycles, interrupts every 100 to 2,500 cycles), and runs also get interrupts after
branch redirects (``+FOLLOW_EVERY``), fences held from one cycle to 150 with a limited count
(``+FENCE_HOLD_COUNT``) and retire holds of varied length. With ``extreme`` every pressure is on
at once: interrupts every 60 to 200 cycles and after every branch redirect, each latency, stall
and resolve delay at an end of its range, and fences held one to three cycles or 150. vm_sv39
names its sfence.vma ASID operand in half of the ``ranges`` runs and in every ``extreme`` run,
so the back end sends an ASID flush rather than a full one. ``SOAK_MORE_CASES=1`` adds
restart_pairs, dispatch_pairs, counted_loops, sfence_spare and fectl_mid, which the default
draws leave out so that a seed still draws what it drew before. Their summaries go to
``summary_<draw>_s<SEED>.tsv``.

Sixty-two soak runs were made while the settings above were added, with the testbench as it
stood at each run. Six failed, five of them on faults of the testbench and none on the design, and
every failing setting passed once the faults were fixed. The sixth, ``loops_bits.c`` seed 62967
with flips every 50 cycles and a mid-traffic reset, had a flip with no event before its line was
fetched again. It passed after a fix of another fault that also changed its timing, so its own
cause was not traced. Eight more runs on the finished testbench (``make soak SOAK_SEED=2
SOAK_RUNS=8``) gave two failures, ``redirect_meet.S`` seed 95805 and ``selfmod.c`` seed 98877,
both on a fault of the back-end model, and both passed once it was fixed. A directed probe of walk
jitter (``sfence_walk.S`` seed 73, ``ITLB_LAT=80``, ``+TLB_JITTER=120``) found a fault of the L2
TLB page rule, and its settings are the run ``top_tlb_reorder``.

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Invariant
     - Where it is checked
     - Runs
   * - After squashes, delivered instructions equal the committed stream in order, none lost or
       duplicated
     - ``lk_be_bfm`` compares every accepted lane on the correct path with the next trace
       instruction, and the run fails unless the last one was matched
     - Every ``top_*`` run
   * - After any redirect, global history, path history and return stack equal those recomputed
       from the committed path
     - ``lk_commit_model`` against the first block written into the FTQ after each back-end
       redirect and after reset (start, path history, index and tag folds, three top stack
       entries), and against the whole recovered state (160 history bits, history pointer, path
       history, ``ipath``, all 32 stack positions and the stack pointer) in the same cycle. After
       align and decode redirects the whole state is compared when the first instruction of the
       restart block retires, for restart blocks on the committed path. A run with no comparison,
       or with no whole-state comparison after a redirect, fails.
     - Every ``top_*`` run (whole state in ``tb_ifu`` only, not at gate level), and
       ``pred_cluster_*`` with their own model
   * - A restart pair is written three cycles after ``o_restart``, at its target, with the second
       block that the restart select entry as read in the ``o_restart`` cycle gives (fall-through
       and near codes only), and its misselect or fill writes the restart key and no L0 entry
     - ``lk_pred_monitor`` on every pair with ``pred_valid`` clear
     - Every ``top_*`` run and ``pred_cluster_*``
   * - A return in the second block of a pair whose first block ends in a call predicts that
       call's return address
     - ``lk_meet_mon`` on every pair written into the FTQ
     - Every ``top_*`` run
   * - A redirect that wins drops the pair in P2: no block enters the FTQ, and P2 makes no
       correction, select write or L0 write in that cycle
     - ``lk_meet_mon`` in every cycle in which ``u_hist.o_redirect`` is valid
     - Every ``top_*`` run
   * - With the dual-block or predictor bit of fectl set, from the first redirect after the
       write (or from reset when the write comes first), no second block and no predicted exit
       is written
     - ``lk_meet_mon`` on every FTQ write, from the fectl writes at the CSR port
     - Every ``top_*`` run that writes fectl
   * - No line is held by two fill buffers
     - ``lk_ifu_mon`` fails an AR whose line is already outstanding under another ID
     - Every ``top_*`` run, and the ``icache_*`` cases through their AXI model

Predictor rule checks
---------------------

Besides comparing every block with the reference model, ``lk_pred_monitor``,
``lk_override_mon`` and ``lk_upd_room_mon`` check these rules of the specification on their own,
and a run fails on the first break.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Rule
     - Where it is checked
     - Runs
   * - A direction update indexes T2 to T4 with the ``link`` its lookup used, kept in the FTQ
     - ``lk_pred_monitor`` checks ``dir.link`` of every block P2 writes against the link the
       model forms for that lookup, matches each ``u_hist.o_dir_upd`` to the FTQ write of its
       block and fails an update whose ``link`` differs. The model applies the update with the
       lookup's ``link`` that it formed itself
     - Every ``top_*`` and ``pred_cluster_*`` run
   * - A P2 select write sets the valid bit only when B1 is firm and its confidence count reaches
       the level, and a lookup reads the row that its link selects
     - The model's expected select write and the L0 pair written with it, and the key of every
       lookup
     - Every ``top_*`` and ``pred_cluster_*`` run
   * - A select entry gives a second block only when its tag is 0 or the tag of the block with
       the history update of that block's predicted exit, and every select write leaves the tag
       the specification gives. An update-queue select replacement carries the tag of A, the
       block with slots retired just before B, with A's actual history update
     - The model keeps its own tag beside every entry. ``lk_pred_monitor`` follows the blocks
       handed to the update queue, expects a replacement for each B whose alternate outcome
       flipped its counter, and takes the tag from A's start and actual history update. A replacement write that no retired
       pair asked for, or a request passed over, fails the run. Where the design's entries carry
       the tag, the tag of every entry read in P2 and of every select write is compared with the
       model's
     - Every ``top_*`` and ``pred_cluster_*`` run
   * - A wrong indirect target whose lookup predicted the exit, missed the indirect table and
       fell back on a zero long target also writes the target array's long target at the exit slot
     - ``tb_pred`` requires that target-array write of every such retired block
     - ``pred_cluster_*``
   * - The update queue starts the oldest waiting write of a table in every cycle in which
       the table's unit shows room, no second block is looked up and no restart pair enters P0,
       and in no other cycle. A room output is low while a two-row buffer surely holds two rows
     - ``lk_upd_room_mon`` on the update, room, retire and P0 ports of the predictor units
       (see Update room counts)
     - Every ``pred_cluster_*`` and ``top_*`` run (``tb_ifu`` only, not at gate level)
   * - Every override has a cause that the specification names
     - ``lk_override_mon`` on every ``u_bp_sel.o_correct`` override (see Override and restart
       counts)
     - Every ``top_*`` run
   * - Misselects are below 4% of second blocks after warm-up on every kernel
     - ``make rates`` marks each kernel at or above 4% as a miss. The share pooled over the set is
       printed for information only
     - ``make rates``
   * - Every misselect has a cause named from the reference model's select writers
     - ``make rates`` lists a kernel with an ``unnamed`` misselect, or with causes that do not
       add up, among the misses (see Misselect causes)
     - ``make rates``

Update room counts
~~~~~~~~~~~~~~~~~~

``lk_upd_room_mon`` counts the update starts it judged allowed (taken by right) and the cycles
in which a two-row buffer surely held two rows and its unit's room was low (refused by right).
``tb_pred`` fails unless both are above zero. The table gives the counts measured on the merge
``1d49042``. The direction buffers have four rows, so they give no refusal that the checker can
confirm.

.. list-table::
   :header-rows: 1
   :widths: 26 30 22 22

   * - Run
     - Taken by right (direction, target array, indirect)
     - Refused by right (target array, indirect)
     - Run time
   * - ``pred_cluster_s1``
     - 4,485, 1,319, 257
     - 74, 9
     - 17 s
   * - ``pred_cluster_s2``
     - 4,406, 1,618, 173
     - 94, 1
     - 17 s
   * - ``pred_cluster_s3``
     - 4,323, 1,695, 187
     - 100, 0
     - 14 s
   * - ``pred_cluster_ri_ftq``, ``pred_cluster_ri_hist``
     - 4,295, 1,659, 244
     - 76, 1
     - 13 s, 11 s
   * - ``pred_cluster_aging``
     - 5,628, 1,737, 168
     - 79, 0
     - 15 s
   * - ``top_callret``
     - 187, 55, 0
     - 6, 0
     - 3 s
   * - ``top_ptrchase``
     - 2,512, 100, 291
     - 11, 0
     - 15 s

None of these runs broke the rule. All 93 ``top_*`` runs of the list were also run with the checker
on ``1d49042`` (two at a time, 12 minutes), and none broke it: 90 passed and the three known issues
failed on their own checks. Together they took 150,287 updates and refused 1,161 cycles by right.
The four resets with retire bursts of ``pred_cluster_*`` add 28 of the 74 target-array refusals at
seed 1. Of the waits that the units refused at seed 1 (32 direction, 127 target array, 12
indirect), the checker could confirm 10 with a buffer surely full. The others fall in cycles that
the specification's rule leaves to the design, as Not covered explains. Run times are those of
``make test`` with two runs at a time.

Corner cases
------------

A count in the Status column was measured by ``make run-NAME`` of the run it names. Counts
were taken when a run was added or changed, and not all of them again on the present RTL.

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Corner case
     - Test
     - Status
   * - A 32-bit instruction straddling a block, a line and a page
     - ``top_straddle``
     - Covered
   * - The same with an access fault on its second half only
     - ``top_straddle_axi_fault`` (cause 1, ``upper`` set), ``top_straddle_tlb_fault`` and
       ``top_sv39_top_straddle`` (cause 12, ``upper`` set)
     - Covered
   * - The same with an ITLB miss on its second half only
     - ``top_straddle_itlb`` (``itlb_upper``)
     - Covered
   * - Both blocks in one bank, with a parity error in one of them
     - ``icache_parity_pair_bank``, ``top_pair_bank_parity``
     - Covered in the unit test (error in the first, in the second and in the swapped pair, and
       on one row) and at the top level (an error in either block, blocks in different lines)
   * - A call in the first block and a return in the second, in the same cycle
     - ``top_pair_callret`` (``pair_call_ret``)
     - Covered
   * - A redirect in the same cycle as a refill return for a squashed line
     - ``icache_redirect_rlast``, ``top_rlast_redirect`` (``rlast_squashed``)
     - Covered. The unit test squashes the fill and requires three such redirects. At the top
       the meeting monitor confirms from the FTQ writes and the winning redirects that no block
       left wants the line, and ``top_rlast_redirect`` requires one such redirect (5 at
       seed 20). ``top_rlast_squash_sv39`` requires one while translation is on (71 at seed 55)
   * - fence.i or sfence.vma with the FTQ full and fills outstanding
     - ``top_fence_full`` (fence.i), ``top_sfence_full`` and ``top_sfence_walk_full``
       (sfence.vma), ``icache_fence``
     - Covered. ``top_sfence_walk_full`` requires the full FTQ and a fill in flight
   * - Parity errors under Sv39, in the cycle of a back-end redirect or a fence.i, on a line
       whose fill a fence.i dropped, and a multiple hit, at the top level
     - ``top_parity_sv39``, ``top_parity_redirect``, ``top_parity_fence_cycle``,
       ``top_parity_fence``, ``top_parity_multi``
     - Covered. The read in the fence.i cycle itself comes from a refetch redirect at the fence.i
       one cycle before it (``top_parity_fence_cycle``, 600 of 600 flips at seed 46)
   * - A CSR write and a back-end redirect in the first cycle after reset
     - ``top_reset_first`` (both resets), ``top_reset_mid`` (redirect)
     - Covered. Retire, AXI R and L2 TLB responses have nothing to name in that cycle: no block
       is predicted during the table walk and no request is outstanding, so no test sends them
   * - A back-end redirect while the IFU is in reset, in the first cycle with reset high
       included
     - ``top_reset_decoy``, ``top_reset_traffic``
     - Covered for redirects. ``top_reset_traffic`` also sends CSR writes, retires, R beats and
       L2 TLB responses in those cycles. The four ``top_reset_traffic_*`` runs do the same with
       resets of one, two, three and 40 cycles, one of them during an L2 TLB walk, and also send
       a redirect and a retire in R
   * - A misselect in the same cycle as a back-end or an align redirect
     - ``top_pair_misselect_be``, ``top_pair_misselect_align``
     - Covered as the specification decides it. The redirect wins and drops the pair in P2, so
       no misselect is made in that cycle, and a correction, select write or L0 write there, or
       a ``misselect`` event after it, is an error in every run. The two runs require the
       drop of a pair that would have misselected (87 at seed 63, 13 at seed 64 in ``make test`` on
       commit d5f06d8)
   * - A pair in P2 that would misselect, dropped by a back-end or an align redirect
     - ``top_pair_dropped_misselect_be`` (``dropped_misselect_be``),
       ``top_pair_dropped_misselect_align`` (``dropped_misselect_align``)
     - Covered (24 at seed 69, 6 at seed 70). Without aimed stimulus none was reached: at
       seed 69 the reference model judged 1,104 back-end redirects against the pair due in P2
       and none would have misselected, and on ``pair_mix.S`` the align redirects come from
       jumps whose fall-through is padding that never misselects. The back end therefore aims its
       redirects at pairs entering P2, and the align run uses ``pair_drop_align.S``
   * - A misselect with one FTQ entry free
     - ``top_pair_misselect_full`` (``misselect_then_stall``)
     - Covered (21 at seed 65)
   * - A back-end redirect, an align redirect and an interrupt with ``after`` set naming
       position 1
     - ``top_pair_pos1`` (``be_pos1``, ``align_pos1``, ``irq_after_pos1``),
       ``top_pair_pos1_evict`` (``align_pos1``)
     - Covered. ``top_pair_pos1`` reaches all three at seed 66 (192, 112 and 46), and
       ``top_pair_pos1_evict`` reaches the align redirect without interrupts (27 at seed 72). A
       decode redirect naming position 1 (``dec_pos1``) is counted but no run requires it
   * - sfence.vma by address, by ASID and by both at the top level
     - ``top_sfence_ops`` (``sfence_by_va``, ``sfence_by_asid``, ``sfence_by_both``)
     - Covered. Other runs send register operands as a flush of everything. That an entry the
       sfence.vma does not name survives is checked by ``top_sfence_spare`` (``spared_by_va``,
       ``spared_by_asid``, ``spared_by_both``)
   * - Walk responses out of request order and a waiting L2 TLB request
     - ``top_tlb_reorder``
     - Covered
   * - ``arready`` held low and beats of refills interleaved
     - ``top_axi_backpressure``
     - Covered
   * - fectl bits set: predictor, L0 and dual-block off, prefetch off
     - ``top_fectl_dual_off``, ``top_fectl_pred_off``, ``top_reset_first``
     - Covered for writes in the first cycle after reset, and for the L0 and prefetch bits set
       and cleared in mid-run (``top_fectl_mid_l0``, ``top_fectl_mid_prefetch``). A mid-run
       write of the predictor and dual-block bits is not made
   * - A replacement-selector write, then the fills that confirm it and a pair through that
       block without a misselect
     - ``top_pair_sel_repl_one_key``, ``top_pair_sel_repl`` (``sel_upd_hit``)
     - Covered (44 at seed 71, 1 at seed 67). A replacement is written with count 0 and its
       valid bit clear, and seven fills in a row that find its code with the block firm bring
       it to the level. ``top_pair_sel_repl`` (``sel_phase.S``) reaches it only with an
       interrupt at block A in every pass, because A's select key otherwise follows the
       branch's recent history, so the entry holding the replacement is mostly read again with
       the other code
   * - Two exits of one block to one target inside one pair
     - ``top_pair_two_exits``, ``top_pair_two_exits_settle`` (``misselect_same_start``)
     - Covered by ``top_pair_two_exits_settle`` (16 at seed 71) and ``top_pair_two_exits`` (30
       at seed 68, with an interrupt at every call to ``shape_long``)
   * - A restart pair with a second block
     - ``top_restart_pairs`` (``restart_pair``, at least 150)
     - Covered
   * - A redirect in the cycle after a redirect, which drops the first restart pair
     - ``top_redirect_follows``, ``top_sort_follows`` (``redirect_follows``, at least 100
       each)
     - Covered for an interrupt after a back-end branch redirect
   * - A back-end redirect in the cycle after a back-end redirect that named a younger
       micro-op (the first to a target of the back end's own)
     - ``top_be_then_older`` (``be_then_older``, at least 100)
     - Covered (779 at seed 74)
   * - A back-end redirect in the cycle after an align or a decode redirect
     - ``top_be_after_align`` (``be_after_align``), ``top_be_after_dec`` (``be_after_dec``), at
       least 100 each
     - Covered (4,018 at seed 75, 362 at seed 76)
   * - A back-end redirect, and an align redirect, in the cycle a bundle with a wrong direct
       target first shows at decode's output
     - ``top_redirect_meet_target`` (``be_on_wrong_target`` at least 100, ``dec_after_align``
       at least 10)
     - Covered (438 and 46 at seed 53). ``top_redirect_meet_dec`` also reaches the first, 8
       times at seed 52, without requiring it
   * - A trap at the fault micro-op of a bad restart, after a bad restart in the reset walk
       and after interrupts to a vector that is not canonical
     - ``top_bad_restart_walk``, ``top_bad_restarts`` (``fault_trap_checks``, at least 1 and
       15)
     - Reached and passing (1 and 24 whole-state checks after such a trap)

Cover points
------------

The top-level testbench prints one ``COVER`` line per run. ``make coverage`` reads it from the
listed run and fails when the counter is zero. The pairs are kept in
``dv/coverage/cover_points.txt``.

.. list-table::
   :header-rows: 1
   :widths: 24 50 26

   * - Counter
     - Counts
     - Run that must hit it
   * - ``wrong_path``
     - Lanes accepted while a redirect was pending, so squashed by the back end
     - ``top_loops``
   * - ``fence_ftq_full``
     - fence.i or sfence.vma redirects sent while the FTQ is full (``u_ftq.o_stall``)
     - ``top_fence_full``, ``top_sfence_full``
   * - ``fence_ftq_full_fill``
     - The same with a refill outstanding
     - ``top_fence_full``
   * - ``rlast_redirect``
     - Redirects sent in the cycle of a taken last refill beat
     - ``top_rlast_redirect``
   * - ``sfence_widened``
     - sfence.vma with a register operand, sent as a flush of everything
     - ``top_vm_sv39``

The meetings of the directed runs are counted by ``lk_meet_mon`` from the top ports and the
specification's observation points, and printed on one ``MEET`` line. A run that names a counter
with ``+REQUIRE_<COUNTER>`` (in upper case) fails when that counter is zero, and with
``+REQUIRE_<COUNTER>=N`` when it is below N. The counters ``be_align_meet``, ``be_dec_meet``,
``be_on_wrong_target`` and ``dec_after_align`` also read the align and decode redirect inputs of
``lk_hist``, because the observation points show only the redirect that won. ``zero_sel_fills``
and ``ind_over_cond`` are the reference model's own counts, passed on by ``lk_pred_monitor``. A
measured count in the last column comes from ``make run-NAME`` of the run named before it.

.. list-table::
   :header-rows: 1
   :widths: 24 50 26

   * - Counter
     - Counts
     - Run that requires it
   * - ``straddle_block``, ``straddle_line``, ``straddle_page``
     - Accepted 32-bit instructions whose last halfword is slot 0 of its block, split by whether
       the two halves lie in one line, in two lines or in two pages
     - ``top_straddle`` (all three), ``top_straddle_itlb`` (page)
   * - ``itlb_upper``
     - Such a page straddle delivered after the L2 TLB request for its upper page, where the
       lower page was requested earlier and already in use, all since the last sfence.vma or
       satp write
     - ``top_straddle_itlb``
   * - ``call_ret_adjacent``, ``pop_push``
     - A block predicted to return right after a block predicted to call, in the predicted
       stream, and blocks predicted with a pop-then-push exit
     - ``top_callret``
   * - ``fence_rlast_behind``
     - fence.i redirects in the cycle of a taken last beat of a refill of one of the five lines
       from the fence.i's next instruction on
     - ``top_fence_stale``
   * - ``sfence_walk``, ``satp_walk``
     - sfence.vma redirects and satp writes while an L2 TLB request is outstanding
     - ``top_sfence_walk``
   * - ``redirect_onto_fill``, ``rlast_target``
     - Redirects whose target line has a refill outstanding, and those in the cycle of its last
       beat
     - ``top_rlast_squash`` (the first)
   * - ``rlast_squashed``
     - Winning redirects in the cycle of a taken last beat of a line whose fill was squashed: a
       block covering the line was dropped no more than 64 cycles before the AR or later, no
       block left in the FTQ after the redirect covers it, and the restart does not fetch from
       it. Under Sv39 each block's lines are the physical lines of its pages, walked in the
       image's tables from the satp root written on the port when the block is written, and the
       restart's two lines are walked in the mode that follows the redirect
     - ``top_rlast_redirect`` (5 measured)
   * - ``sv39_rlast_squashed``
     - The same redirects while Sv39 is in force (satp mode 8, privilege S or U)
     - ``top_rlast_squash_sv39`` (71 measured, 73 ``rlast_squashed``)
   * - ``refill_again``
     - Refills of a line already installed since the last fence.i. In ``synonym.S`` no line
       is evicted, so these are synonyms
     - ``top_synonym``
   * - ``be_align_meet``, ``be_dec_meet``
     - Back-end redirects in a cycle in which align, or decode, raises a redirect
     - ``top_redirect_meet``, ``top_redirect_meet_dec``
   * - ``be_after_align``, ``be_after_dec``
     - Back-end redirects in the cycle after an align, or a decode, redirect that won
     - ``top_be_after_align``, ``top_be_after_dec`` (at least 100 each, 4,018 and 362
       measured)
   * - ``be_on_wrong_target``
     - Back-end redirects in the first cycle in which a bundle shows at the IFU's output with a
       wrong direct target: a jal or conditional branch whose ``pred_next`` is neither the next
       instruction nor its own target. A bundle is first shown unless the same bundle was
       there in the cycle before with ``i_uop_ready`` low and no back-end redirect. A decode
       redirect (``u_hist.i_dec_redirect``) in the next cycle is an error
     - ``top_redirect_meet_target`` (at least 100, 438 measured)
   * - ``dec_after_align``
     - Align redirects that win (``u_hist.o_redirect``) in that first cycle, followed in the
       next cycle by decode's redirect winning, taken, at the bundle's wrong-target micro-op
       (its FTQ index and slot) and to that micro-op's own target. Any other decode redirect
       or winner in the next cycle is an error, unless the back end redirects then
     - ``top_redirect_meet_target`` (at least 10, 46 measured)
   * - ``be_then_older``
     - Back-end redirects in the cycle after a back-end redirect that named a younger micro-op,
       by the order in which the micro-ops were accepted
     - ``top_be_then_older`` (at least 100, 779 measured)
   * - ``false_exit_wide``
     - Align refetch redirects that clear two slots (a false exit in a 32-bit instruction)
     - ``top_false_half``
   * - ``two_exits_seen``
     - A block predicted to exit at another slot than last time, to the same next start
     - ``top_two_exits``
   * - ``jump_to_call``, ``call_to_jump``
     - Align redirects at a predicted exit of type jump with a push, or of type call with no
       stack action
     - ``top_jump_to_call``
   * - ``pair_call_ret``
     - Pairs whose first block is predicted to exit through a call and whose second block is
       predicted to return
     - ``top_pair_callret``
   * - ``misselect_be``, ``misselect_align``
     - Misselects (``u_bp_sel.o_correct``) in a cycle with a back-end redirect, or with an align
       redirect that won. The specification rules these out, so they stay at zero. The monitor
       also fails any correction, select write or L0 write in a cycle in which a redirect wins,
       and a ``misselect`` event that does not follow a misselect by one cycle
     - None
   * - ``misselect_then_stall``
     - Misselects made while the FTQ stall is low, with the stall high in the next cycle
     - ``top_pair_misselect_full``
   * - ``be_pos1``
     - Back-end redirects naming position 1 of an FTQ entry
     - ``top_pair_pos1``
   * - ``sel_upd_hit``, ``sel_upd_miss``
     - After a select write of the update queue (``u_hist.o_sel_upd``), which leaves its code
       invalid with count 0, the P2 fills of the same key that write the same code (the count
       is not compared) until one sets the valid bit, and then the first pair predicted with
       that key, looked up after that fill and holding a second block, without or with a
       misselect. Pairs without a second block are passed over, since a confirmed L0 entry can
       still give the block alone once. A same-code fill with the valid bit clear waits for
       the level again. A P2 write of another code, or any P2 write to the key before a lookup
       issued after the update-queue write reached P2, ends the sequence, and a new update-queue
       write starts it again
     - ``top_pair_sel_repl_one_key`` (the first, 44 measured at seed 71), ``top_pair_sel_repl``
       (1 at seed 67)
   * - ``misselect_same_start``
     - Misselects whose correction starts where the misselected second block started
     - ``top_pair_two_exits_settle`` (16 at seed 71), ``top_pair_two_exits`` (30 at seed 68)
   * - ``align_pos1``, ``irq_after_pos1``
     - Align redirects that win and name position 1, and back-end interrupts with ``after``
       set naming position 1
     - ``top_pair_pos1`` (both), ``top_pair_pos1_evict`` (the first)
   * - ``tlb_resp_reordered``, ``tlb_req_stalled``
     - L2 TLB responses that come back while an older request of the other ID is still
       outstanding, and cycles with a request waiting for ready
     - ``top_tlb_reorder``
   * - ``ar_stalled``, ``r_interleaved``
     - Cycles with an AR waiting for ``arready``, and beats of one refill taken between two
       beats of another
     - ``top_axi_backpressure``
   * - ``sfence_by_va``, ``sfence_by_asid``, ``sfence_by_both``
     - sfence.vma redirects carrying an address, an ASID or both
     - ``top_sfence_ops``
   * - ``dropped_misselect_be``, ``dropped_misselect_align``
     - Pairs due in P2 that would have misselected, dropped by a winning back-end or align
       redirect without trace (``lk_pred_monitor``, see the testbench description)
     - ``top_pair_dropped_misselect_be``, ``top_pair_dropped_misselect_align``,
       ``top_pair_misselect_be``, ``top_pair_misselect_align`` (24, 6, 87 and 13 measured)
   * - ``l0_off_pairs``, ``l0_hits_restored``
     - FTQ writes checked while the L0 bit of fectl is in force, and writes without a P2
       correction after it was cleared again
     - ``top_fectl_mid_l0``
   * - ``prefetch_off_misses``, ``probes_restored``
     - ``icache_miss`` events while the prefetch bit of fectl is in force, and probes taken
       after it was cleared again
     - ``top_fectl_mid_prefetch``
   * - ``spared_by_va``, ``spared_by_asid``, ``spared_by_both``
     - sfence.vma with an address, an ASID or both that does not name the newest leaf, followed
       by a micro-op from that leaf's pages with no L2 TLB request for them
     - ``top_sfence_spare``
   * - ``dual_off_blocks``, ``pred_off_blocks``
     - Blocks written into the FTQ while the dual-block or predictor bit of fectl is in force
     - ``top_fectl_dual_off`` (the first), ``top_fectl_pred_off`` (both)
   * - ``restart_alone``, ``restart_pair``
     - First FTQ writes after a redirect or reset, with one block and with two
     - ``top_restart_pairs`` and ``top_redirect_follows`` (the second)
   * - ``redirect_follows``
     - Redirects that win (``u_hist.o_redirect``) in the cycle after a redirect that won
     - ``top_redirect_follows``, ``top_sort_follows``
   * - ``zero_sel_fills``
     - P2 fills that read a select entry with every field zero, as after reset or after an
       indirect exit, and found it equal to a fall-through code with update zero, so the count
       written is 1. The reference model counts them from its own select tables
     - ``top_ind_fallback`` (869 measured at seed 103)
   * - ``ind_over_cond``
     - Target-array writes that change no slot type and put an indirect exit's target in place
       of a nonzero long target whose slot holds a long conditional, counted by the reference
       model as it applies the updates
     - ``top_ind_fallback`` (16 of 32 blocks at seed 103)
   * - ``pairs``, ``misselects``, ``align_raised``, ``dec_raised``, ``sfence_resp``,
       ``p2_at_redirect``, ``pair_at_redirect``, ``correct_at_redirect``, ``fills``,
       ``overrides``, ``fill_override``, ``dec_pos1``
     - Pairs written into the FTQ, misselects, align and decode redirects raised, sfence.vma
       meeting an L2 TLB response, and a valid ``u_hist.o_p2``, a pair there, or a valid
       ``u_bp_sel.o_correct`` in a cycle in which a redirect wins. P2 select writes without a
       misselect (fills), overrides, a fill and an override in one cycle, and decode redirects
       naming position 1
     - None, printed for information

The parity runs print a second ``PARITY`` line for their kind of flip and fail unless the
required number of flips of that kind met their case and were refilled.

ITLB counts
~~~~~~~~~~~

The ITLB testbench prints its counts at the end of every run, and each of ``itlb_seed1``,
``itlb_seed2`` and ``itlb_random_init`` fails when one falls below its minimum. The measured
column gives seeds 1, 2 and 3 on the present RTL. The counts of the replacement phase are its
own, and the others cover the whole run.

.. list-table::
   :header-rows: 1
   :widths: 34 40 10 16

   * - Count
     - Counts
     - Minimum
     - Measured
   * - Fills by the victim counter
     - Leaves placed in the entry the counter names, with all 32 valid, in the replacement phase
     - 40
     - 70, 70, 70
   * - Fills to a lower invalid entry
     - Leaves placed in an invalid entry while a higher-numbered entry is valid, in the
       replacement phase
     - 3
     - 7, 7, 7
   * - Fills over an overlapping entry
     - Leaves placed in the entry of an overlapping leaf, in the replacement phase
     - 1
     - 4, 4, 4
   * - Evicted pages walked again
     - Misses for a page the model had evicted, each of which must send exactly one request
     - 10
     - 16, 16, 16
   * - Held pages joined
     - Misses for a page the model holds, each of which must send none
     - 10
     - 12, 12, 12
   * - Misaligned leaves
     - Misaligned 2 MiB and 1 GiB responses taken as fault responses, each kind counted alone
     - 1 each
     - 326 and 318, 310 and 342, 316 and 324
   * - Misaligned records in the next cycle
     - Lookups in the cycle after a misaligned response that hit with a page fault, each kind
       counted alone
     - 1 each
     - 2 and 2 in every run
   * - Misses under a misaligned leaf
     - Misses in the response cycle of a misaligned leaf for another page the leaf spans, each
       of which must send a request
     - 4
     - 4, 4, 4
   * - Lookups after the redirect
     - Lookups of three pages of a misaligned leaf after a redirect cleared its records, each of
       which must miss
     - 12
     - 12, 12, 12

The counts added for Sv39 and for traffic in R were each shown to fail once on a deliberate
test bug. These are faults of the testbench, not of the design, each applied by hand to a copy
of the tree and run with ``make run-NAME``, with the unchanged tree passing the same run:

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Deliberate test bug
     - Run
     - Result
   * - ``lk_meet_mon`` keeps the blocks written into the FTQ untranslated, as if Bare
     - ``top_rlast_squash_sv39``
     - Failed: ``sv39_rlast_squashed`` 0 of the 1 required (``rlast_squashed`` 2, from the
       M-mode exit path)
   * - ``lk_meet_mon`` matches a redirect with the last beat of the cycle before
     - ``top_rlast_squash_sv39``
     - Passed with ``sv39_rlast_squashed`` 3, so a count late by one cycle is not caught by a
       minimum of one
   * - The back end offers its R redirect and retire in R+1 instead of R
     - ``top_reset_traffic_one``
     - Failed: "traffic not offered in R", and "a redirect and retire offered in R of 0 of 1
       resets only" (``lk_reset_traffic_mon``)
   * - The reset sequence waits 100 more cycles after finding the walk and the waiting AR
     - ``top_reset_traffic_walk``
     - Failed: "no L2 TLB walk outstanding at the mid-traffic reset" (refill outstanding
       instead)

Code coverage
-------------

Verilator 5.052 builds every testbench of the list with ``--coverage-line --coverage-user
--assert --timing`` and runs it with the list's seeds and plusargs. A random start state is
Verilator's ``+verilator+rand+reset+2``, which randomizes the whole testbench rather than the one
module that the simulator randomizes. Verilator counts a line point for each block of statements
and a branch point for each arm of an ``if``, ``case`` or ``?:`` in procedural code. Continuous
assignments and instances give no point, so ``lk_ifu`` itself has none. The data of all runs is
merged over the instances and parameter sets of each module, and counted for ``rtl/units``,
``rtl/common`` and ``rtl/top``. The target is 90% of the line points and 90% of the branch points.

Exclusions are listed in ``dv/coverage/exclusions.txt``, each with its reason, and every one of
them claims code that never runs. ``make coverage`` prints how many points each removes and fails
if one of those points was hit. The RAM wrappers choose their macro shape in the functions of
``lk_ram_shape_pkg``, which run only at elaboration and give no points, so no exclusion is listed
for them. Assertion support code under ``ifndef SYNTHESIS`` is counted like the rest.

.. list-table:: Coverage measured by ``make coverage`` on commit 224bc0a
   :header-rows: 1
   :widths: 30 35 35

   * - Unit
     - Line points
     - Branch points
   * - lk_bp_dir
     - 100.0% (74 of 74)
     - 99.0% (101 of 102)
   * - lk_bp_sel
     - 100.0% (193 of 193)
     - 98.3% (173 of 176)
   * - lk_btb
     - 100.0% (71 of 71)
     - 100.0% (110 of 110)
   * - lk_ras_ind
     - 100.0% (64 of 64)
     - 100.0% (54 of 54)
   * - lk_hist
     - 100.0% (109 of 109)
     - 98.2% (167 of 170)
   * - lk_ftq
     - 100.0% (94 of 94)
     - 97.8% (135 of 138)
   * - lk_itlb
     - 100.0% (63 of 63)
     - 100.0% (68 of 68)
   * - lk_icache
     - 100.0% (119 of 119)
     - 99.4% (179 of 180)
   * - lk_align
     - 100.0% (132 of 132)
     - 100.0% (126 of 126)
   * - lk_dec
     - 100.0% (125 of 125)
     - 100.0% (52 of 52)
   * - ``rtl/common``
     - 100.0% (32 of 32)
     - 98.0% (49 of 50)
   * - ``rtl/top``
     - 100.0% (2 of 2)
     - 100.0% (2 of 2)
   * - Total
     - 100.0% (1,078 of 1,078)
     - 99.0% (1,216 of 1,228)

The ``icache_*`` runs copy the restart PC through a local variable, because Verilator keeps a
stray upper bit when it is taken from the packed struct straight into an assignment pattern.
The figures above are measured by ``make coverage``, which runs the test list under Verilator,
within ``.ci/run`` on a clean clone of commit 224bc0a. The two runs listed as known failures fail
there too and give no data, so the figures come from the other simulations of the list. No point
is excluded, and the six cover-point pairs of the Cover points section are all hit. The points
never hit are these:

::

   rtl/common/lk_ram_2copy_wbuf.sv:245 branch else
   rtl/units/lk_bp_dir_table.sv:296 branch else
   rtl/units/lk_bp_sel_fp.sv:589 branch if
   rtl/units/lk_bp_sel_table.sv:173 branch if
   rtl/units/lk_bp_sel_table.sv:339 user c_hold_deep
   rtl/units/lk_bp_sel_table.sv:361 branch if
   rtl/units/lk_ftq_redirect.sv:69 branch if
   rtl/units/lk_ftq_redirect.sv:75 branch if
   rtl/units/lk_ftq_redirect.sv:80 branch if
   rtl/units/lk_hist_updq.sv:98 branch if
   rtl/units/lk_hist_updq.sv:99 branch if
   rtl/units/lk_hist_updq.sv:100 branch if
   rtl/units/lk_icache_queue.sv:117 branch if

``make coverage`` lists them in ``$(BUILD)/cov/report/missed.txt`` and writes the annotated
sources beside it. The point of ``lk_bp_sel_fp.sv`` lies in ``c2_reference``, the plain-add
copy of the selected-block rule that an assertion compares against. The points of ``lk_ram_2copy_wbuf.sv`` and ``lk_bp_dir_table.sv`` are the untaken ``else``
of their stale-read checkers, for a read of a row never written, which the runs never reach because
the reset walk writes every row before the first lookup (reasoned, not shown by a run).

Override and restart counts
---------------------------

``lk_override_mon`` counts, after the warm-up instructions, every P2 override by its cause and
every restart by its cost, and prints them on two ``RATE`` lines that ``make rates`` tabulates.
An override is charged to the first cause in the list below that holds, comparing the L0's claim
of the pair in P2 with the pair P2 puts into P0 in its place. The causes are the ways the
specification lets a claim differ from that pair (Misselect and override, case 3), and the last
four split a claimed second block where P2 finds no C2 by the reason C2 is missing. Z is the last
block of the pair in P2.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Cause
     - The override happened because
   * - ``l0_miss``
     - The L0 had no entry for the key of Z
   * - ``wrong_start``
     - The claim's ``start[0]`` differs from C1, or both pairs have a second block and the
       claim's ``start[1]`` differs from C2
   * - ``wrong_history``
     - The starts agree but ``upd[0]``, or with two second blocks ``upd[1]``, differs
   * - ``dual_off``
     - The claim has a second block and fectl bit 2 is set
   * - ``indirect_exit``
     - The claim has a second block and Z exits through an indirect call or jump
   * - ``sel_invalid``
     - The claim has a second block and Z's select entry is invalid (a misselect or fill wrote it
       with its valid bit clear, or the update queue replaced it)
   * - ``long_miss``
     - The claim has a second block, Z's select code is ``SEL_LONG`` and Z missed the target array
   * - ``unnamed``
     - None of the above. The claim then agrees with P2's pair, or lacks only a second block that
       C2 would give, and neither is an override. Every such override is an error that fails
       the run, and ``make rates`` lists the kernel among the misses

The claim's second block is read with fectl bit 2 of the cycle in which the pair was in P1, as
the reference model does. ``make rates`` checks that the causes add up to the overrides of each
kernel.

A further line splits the L0 misses into keys never written since reset or the walk and keys
written and since replaced, and counts the wrong starts in which only ``start[1]`` differs. For
every restart that is not bad, the restart line adds the cycles from ``o_restart`` to the restart
pair's FTQ write (``ftq_wait_cycles``, three by the specification), counts the restart pairs
written with one block while dual-block prediction is on (``lone_blocks``), and counts those of
them whose next pair the L0 already held, so that P2 did not override it (``lone_next_in_l0``).
A restart pair that misselects is written with one block and counts as lone. A restart dropped
by a redirect in the next cycle is not counted, and the wait of the restart that follows is
counted from its own ``o_restart``.

Misselect causes
----------------

The predictor monitor names a cause for every misselect it finds in P2, from the reference
model's own tables. The model keeps, beside each select entry, its last writer: a P2 select
write, with the block X the pair was predicted from (or, for a restart pair, the restart target
R), the pair's first block and X's or R's lookup history, or the update queue. The misselect is
charged to the first cause below that holds, where E is the entry that chose B2 and B1 the
pair's first block. ``lk_rate_mon`` counts the causes on the ``misselect`` event after the
warm-up, for ordinary pairs and restart pairs apart, and prints one ``RATE`` line for each.
``make rates`` tabulates them and lists a kernel among the misses when the causes of a line do
not add up to its total, when the two totals do not add up to the kernel's misselects, or when
any misselect is ``unnamed``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Cause
     - E was last written
   * - ``alias``
     - For a pair predicted from another block (the key of another block), or for a restart
       pair by anything but a restart at R (another target with the same restart key, or an
       ordinary pair whose key equals it)
   * - ``first_changed``
     - For a pair from X whose first block was another one, so X's own exit has changed since
   * - ``exit_changed``
     - For B1, and the code of FP(B1) now differs from E (another exit, an indirect exit, or
       another near target) while FP(B1) is firm
   * - ``turned_weak``
     - As ``exit_changed``, but FP(B1) is not firm, so a conditional up to its exit has a weak
       counter
   * - ``other_update``
     - For B1 with the same code, line bit and offset, and another history update
   * - ``long_target``
     - For B1 with the same ``SEL_LONG`` code and update, and the second-block target in X's
       target-array entry is not B1's next start
   * - ``unnamed``
     - None of the above, or the design made a misselect the model did not. Every one fails
       ``make rates``

Each line also counts ``other_history``, which is no cause. It is the number of misselects not
charged to ``alias`` whose X (or R) was looked up with another T4 fold (the newest 160 global
history bits) or another path history than at the write, so that a select key with more history
could have told the two lookups apart.

The split of the present RTL is in the measured results.

Dispatch misprediction share
----------------------------

``lk_branch_prof`` counts, after the warm-up, every execution and every back-end misprediction of
each conditional branch, indirect jump, indirect call and return. A misprediction is a direction
miss when the predicted next PC was the fall-through and the branch was taken or the other way
round (an indirect jump or a return predicted to fall through included), and a target miss when
both went the taken way to different addresses. The dispatch of a kernel is its indirect jump
(``jalr`` with no link register) executed most often after the warm-up, found without reading
the source. ``make rates`` prints every kernel's indirect mispredictions by kind and its dispatch
share, and requires the share below 5% on ``interp``.

Formal proofs
-------------

Three property checkers in ``dv/formal`` watch the units that random traffic exercises least
evenly: the fill buffers of the instruction cache, the L2 TLB misses of the ITLB and the FTQ.
``make formal`` proves them at full size with SymbiYosys, and searches for traces to the FTQ
covers. ``dv/formal/README.rst`` states every property, assumption and reduction.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Job
     - What it shows
     - Result
   * - ``fill_own``
     - Fill buffer ownership, AR and hand-over rules, the drop flag
     - Proved unbounded, 45 s
   * - ``fill_progress_0`` to ``_7``
     - Each buffer is handed over at most 24 cycles after its last beat
     - Proved unbounded, 14 s to 32 s each
   * - ``itlb``
     - L2 TLB request IDs, one request per page, the request of every uncovered miss, stable
       requests, and the use of every live response, for any coverage match of the unit
     - Proved unbounded, 5 s
   * - ``itlb_match``
     - The unit's coverage match of a miss equals the Sv39 page match of its 32 entries, the
       fill and the leaf being installed
     - Proved unbounded, 8 s
   * - ``ftq``
     - Write slot, fetch order, moves to the update queue, redirects and restarts, stall and
       ``o_restart_ok``
     - Proved unbounded, 43 s
   * - ``ftq_cover``
     - A bad restart, redirects to either position and to the kept block, and both blocks of a
       pair leaving together
     - All 5 reached by step 5, 17 s
   * - ``ftq_cover_full``
     - All 32 entries held, from entry 0 and across the end of the queue
     - Both reached by step 40, 87 s
   * - ``ftq_cover_wrap``
     - A wrap of the write, fetch, oldest-block, retire-end and head pointers
     - All 5 reached (steps 35 to 39), 44 s

The times are wall-clock seconds of one ``make formal`` with ``FORMAL_JOBS=2`` on eight cores that
other jobs kept at a load of about 17. The whole run took 221 s. The target fails on any failed,
undecided or timed-out proof, on an unreached cover and on a cover job that reaches a number of
covers other than the one listed for it. ``make test`` runs it as the ``formal`` line of the test
list.

The two deep FTQ cover jobs steer the predictor, fetch and back end onto the plainest path
(single blocks written in every cycle allowed, no redirect), because a free search does not
reach step 35 in useful time. A redirect, pair or bad restart at a full queue or a wrap is
therefore not covered, although the proofs include those states.

The same checkers run as concurrent assertions in simulation. Every ``top_*`` run binds all
three, and the FTQ, cache and ITLB unit tests (``ftq_pairs_*``, ``icache_*``, ``itlb_*``) bind
the checker of their own unit, so their random and directed traffic is checked against the same
properties and neighbour rules.

Sign-off runs
-------------

Two runs check the synthesized netlist rather than the RTL. Both take the netlist of the whole
IFU synthesized with its ten units kept as modules under the RTL's names and ports, so the netlist
we simulate is the one we prove.

.. code-block:: sh

   make gls      # top_straight and top_reset_mid on the netlist from X
   make equiv    # every unit module and the top of the same netlist against the RTL

``make gls`` runs ``tb_ifu_gate`` (``dv/gls``), which instantiates the netlist in place of
``lk_ifu``. No RTL module of the design is compiled, so every signal the testbench reads is a net
of the netlist. The predictor monitors read ports of the units (``u_ftq.i_p2_pred``,
``u_hist.o_p2``, ``u_bp_sel.o_correct`` and the others), which the kept units still have. The
run starts with every flip-flop, latch, RAM word and RAM read port unknown and checks the
following.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Fails when
   * - Start state
     - Any register output or any bit of a RAM macro's read port is known half a cycle in,
       before the first clock edge. A checker generated from the netlist
       (``dv/gls/start_state.py``) counts them.
   * - Control outputs at the end of reset
     - Any of the 20 control output bits is unknown in the last cycle of a reset or the first
       cycle after it: ``o_uop_valid[7:0]``, ``o_axi_arvalid``, ``o_axi_rready``,
       ``o_l2tlb_req_valid`` and the nine fields of ``o_events``. Every reset is checked,
       including the one in mid-traffic of ``top_reset_mid``
   * - Control outputs out of reset
     - Any of the 20 bits is unknown in any cycle with ``i_rst_n`` high
   * - Golden path
     - A delivered instruction differs from the trace, or the last one is not reached (the back-end
       model's ``PASS`` line is required)
   * - Predictor model
     - A prediction, update or history snapshot at the unit ports differs from the reference
       model, or no lookup was compared
   * - Ports and meetings
     - The AXI, L2 TLB and micro-op port checks of ``lk_ifu_mon``, and the meetings of
       ``lk_meet_mon``

The count of control output bits still unknown before the first clock edge is printed, not
judged. Every control output comes from registers, and the units reset them from a reset
register of their own, so the outputs become known at the first or second edge of reset.

Some checks of ``tb_ifu`` are left out of the gate-level run, because they need RTL signals
that the netlist has not got. The parity injector and its checks write and read the cache
arrays through the RTL names of the RAM wrappers inside ``lk_icache``, which synthesis replaces
by macro instances, so no test writes or reads a cache array from the testbench at gate level.
The rate, override and branch-profile monitors only report figures and read signals inside the
units (``u_hist.upd_hold``) or fields of unit ports. ``top_straight`` and ``top_reset_mid`` use
none of these.

``make equiv`` proves each of the ten unit modules of the same netlist against its RTL and the
``lk_ifu`` module against the RTL with the ten units as boxes, two proofs at a time, and exits 0
only when all eleven are proved and the top proof compared exactly ten boxes. A proof that ends
without an answer is a failure. ``tools/README.rst`` gives the details and the run times.

Not covered
-----------

* The reset traffic runs see a kept redirect, retire or L2 TLB leaf only through the golden
  path. After reset the program runs in M-mode without translation, and ``vm_sv39`` flushes the
  ITLB before it turns Sv39 on, so a kept leaf would not be used, and a kept retire of a block
  the program never writes might pass unseen. The fectl bits and the port and unit readies are
  checked directly. The retire sent in R names a block already retired, so keeping it would
  change nothing. No R beat or L2 TLB response is sent in R, because the IFU still takes them
  there and the ports allow them only for an outstanding request, which the models' own traffic
  already gives. The gate-level testbench runs none of these runs. With a one-cycle reset, a
  retire in R that names a block past the FTQ write pointer (broken input, not sent by these
  runs) fired the design's ``a_retire_behind_write`` at the edge that ends E.

* The whole recovered state after an align or decode redirect is compared only when the first
  instruction of the restart block retires from that block. Restart blocks on a wrong path, or
  whose instructions an interrupt replayed, are counted on the ``RECOVER`` line and not
  compared (in top_vm_sv39, 117 such blocks against 23 compared). The gate-level run has no view
  of the whole state and keeps the first-block check.
* No top-level run checks that the halfwords the cache did not read reach align as zeros
  (Fetch rules). ``a_half_known`` requires only that they are known, and the cache's unit
  testbench checks the zeros.
* The soak's parity draws on ``straddle_itlb.S`` require a flip under Sv39 to be read and
  refilled, but the program reads a line again only after the injector's 2,000-cycle limit, so
  all three such draws in 798 soak runs failed on the count. On ``synonym.S`` the injector
  checks refills by physical line, so a refill of the same line into another set counts as a
  refill without a parity event (one soak run). Both are faults of the draw or the injector.

* A unit's room output is never required to be high. The specification lets a buffered row reach
  the RAM in any later cycle in which no read uses it, so the rows a buffer holds cannot be known
  from the ports, and a unit that refused updates with empty buffers would pass. For the same
  reason a four-row direction buffer is never judged full. A probe at seed 1 took the tightest
  reading instead, in which each RAM copy writes the oldest row
  in the first cycle in which that copy is not read. The design then disagreed in both directions:
  the target-array room was high in 415 cycles in which that reading held two rows in a way buffer
  (the direction and indirect rooms in 11 and 9 cycles at their depths), and low in 7 in which no
  way held two rows with the write-back (one way held a row and the write-back went to another).
  The checker therefore judges the room outputs only where every reading agrees. A rule that fixes
  when a row reaches the RAM would let a run require room.
* At the top level a block that needed a direction update and got none is not detected
  (``tb_pred`` detects it). u aging in T1 to T3 is forced only by ``pred_cluster_aging``, and no
  top-level run requires it.
* The model applies the target-array updates that the design makes, and no top-level check
  compares their contents with the specification, so ``ind_over_cond`` counts the design's own
  fallback writes. The lookups after each one are compared with the model, and ``tb_pred``
  checks the update contents in its own runs.
* A conditional branch whose target is its own fall-through goes to the front end as not
  taken, whichever way it went, because the golden trace gives no direction for it. No run
  checks that the front end applies the actual direction of such a branch
  (``self_fall.S`` holds them, taken and not taken). The pattern branch of ``sel_history.S`` is
  one, so the pass-count bit that it was written to put into the history is 0 in every pass of
  ``top_sel_history``, and that run does not show the select row missing a history bit.
* The dropped-pair counts rest on the reference model's judgement of a pair that never reaches
  P2. The monitor follows a pair behind a written pair and the restart pair, and for both kinds
  the judgement of the pairs that did reach P2 agreed with P2 in every run measured for the
  Corner cases table. A pair held
  by the FTQ stall on its way to P2 is not followed, so a redirect that meets it is not judged.
  The restart pair is judged with the snapshots on ``u_hist.o_p2_snap``, which no later check
  confirms for a dropped pair.
* The aimed back-end redirects pick pairs by the start of their first block alone, and about
  one in fifty of them (27 of 1,374 at seed 69 before restart pairs were judged) meets a pair
  that would have misselected.
* ``rlast_target`` and ``redirect_onto_fill`` compare the redirect target's virtual line
  with the physical lines at the AXI port, so they count only while translation is off.
  ``rlast_squashed`` takes its translation from the image's tables, not from the ITLB, so it
  counts the meeting as the program's page map gives it, whether or not the ITLB held the
  leaf.
* A mid-run fectl write of the predictor and dual-block bits is not made. fectl bits set at a
  marker count from the redirect that follows the write, not from the cycle after it.
* Prefetch refills are not told apart from demand refills at the AXI port, because one
  ``icache_miss`` event can stand for two refills. The prefetch-off check rests on the probe
  port alone.
* Retire, AXI R and L2 TLB responses in the first cycle after reset. No block exists to be
  retired and no request is outstanding then, so the specification leaves nothing to send.
* The timing of the P2 correction path when it carries a second block, whose start comes from
  values precomputed in P1. ``make synth`` times it. These tests do not.
* Two back-end branch redirects in a row, both for branches the back end resolved, are not
  forced. The younger one of ``top_be_then_older`` goes to a target of the back end's own. The
  cover task of ``ftq.sby`` has no point for the restart entry's second block going to fetch
  alone.
* No ITLB run lets a global leaf overlap a leaf of one ASID, so the entry such a fill takes is
  not checked, and no run counts a miss for a page in the install cycle of the fill that evicts
  it. The check that a misaligned leaf's page fault answers in the cycle after its response has
  not been shown to fail (deliberate test bugs in the mutant description).
* The dispatch share takes the indirect jump executed most often after the warm-up as the
  dispatch. That is interp's switch jump today, and the profile prints its PC so that a change
  can be seen.
