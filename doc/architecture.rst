langkawi-ifu architecture
=========================

langkawi-ifu is the instruction fetch unit of an eight-wide out-of-order RV64GC core. The branch
predictor runs ahead of the instruction cache and writes its predicted fetch blocks into a fetch
target queue (FTQ). The fetch pipeline reads each block through a 64 KiB, four-way, eight-bank
instruction cache and a 32-entry ITLB. The aligner cuts the bytes into instructions and the decoder
hands up to eight micro-ops a cycle to rename. Everything runs on one 400 MHz clock with one
synchronous reset.

The prediction method follows "Multiple Branch and Block Prediction": block-wide pattern entries
with a counter per slot, global history updated once per block, and per-slot instruction types with
near-block targets (section 2); a select table that predicts the second block without waiting for
the first, with its history update and the return-stack bypass between the two blocks (section 3.1);
bad-branch recovery entries with the alternate target and a replacement selector (section 3.3); and
self-aligned blocks over a banked cache (section 4.5). Its table sizes and results are not used
here.

Fetch blocks
------------

A fetch block starts at any halfword and holds up to 16 halfword slots. It ends after its first
predicted-taken transfer, after 32 bytes, or at the end of the 4 KiB page. Because a block never
crosses a page it needs one translation, and it touches at most two 64-byte lines. We record a
control transfer at the slot of its last halfword, so a block that exits at slot k holds the whole
exit instruction. A 32-bit instruction that starts in the last slot of a block belongs to the next
block, and the aligner stitches its halves.

All predictor tables are indexed by the block's start address. A block that starts two bytes later
is a different block with its own entries.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 14 50 36

   * - Unit
     - Job
     - State
   * - lk_hist
     - P0 source mux, speculative global and path history, recovery entries, redirect
       arbitration, retire update queue, reset walk
     - 512-bit history buffer, 64 recovery entries in register files, one 16-entry queue per
       table
   * - lk_btb
     - L0 pair predictor and main target array with slot types and near offsets
     - L0 64 entries in flops, 4 x 1,024 entries in RAM, two copies
   * - lk_bp_dir
     - Conditional directions, provider and alternate per slot, update and allocation
     - Base 1,024 rows of four 32-bit entries, four tagged tables of 1,024 75-bit entries, two
       copies each
   * - lk_bp_sel
     - Select tables, full prediction of both blocks in P2, misselect and L0 checks
     - Eight select tables of 512 entries in RAM, two copies
   * - lk_ras_ind
     - Return stack with exact recovery, path-indexed indirect targets
     - 32-entry stack, 64 nodes, 512 indirect entries (256 sets of two) in RAM, two copies
   * - lk_ftq
     - Predicted pairs until retire, fetch and prefetch pointers
     - 32 entries of pairs: what fetch reads in flops, the rest in register files
   * - lk_itlb
     - Sv39 translation, L2 TLB misses, permission and PMA checks
     - 32 entries in flops
   * - lk_icache
     - F0 to F2, banks, tags, fill buffers, AXI refill, parity check
     - 32 data macros, 4 tag RAMs, valid and parity bits in flops
   * - lk_align
     - Instruction boundaries, stitching, misfetch checks, instruction buffer
     - 24-entry buffer
   * - lk_dec
     - RV64GC decode, compressed expansion, target check
     - output register

The top level, lk_ifu, only connects the units. Every array sits behind the RAM wrapper
``lk_ram_1p``, which maps arrays over 4,096 bits onto the platform's one-port macros and builds
smaller ones from flops. Tables that are read twice a cycle use ``lk_ram_2copy``, two one-port
copies that are written together.

Predictor
---------

The predictor has three stages and looks up a pair of blocks each cycle, each block on its own copy
of every table. In P0 lk_hist picks the next pair and the table units form their RAM addresses from
it. In P1 the tables are read, the target array compares its tags, and the
line-index adds for near targets are done for the five lines a block's branches can reach (the line
before, the one or two lines the block touches, and the two after). In P2 lk_bp_sel chooses the exit
slot and the next start. P2 then only selects among ready candidates. The P1 results of the target
array and of the direction tables are registered in lk_bp_sel, not in the units that read them,
so that no path runs through lk_bp_sel from a table's port to the correction.

The L0 keeps the loop going without a bubble. It is looked up in P1 with the last block of the pair
in P1 and names the pair that follows, so P0 can issue it in the same cycle. P2 later checks that
claim against the full prediction, including the history updates. When they differ, P2 restarts P0
with its own answer, which costs one bubble, and rewrites the L0 entry. An entry whose claim P2 has
found right is confirmed and turns away the next rewrite, so a loop's last pass or an odd direction
leaves the pair of the common case in place. New keys take the lowest invalid entry, else the
lowest entry that no write or claim has used since the used bits were last cleared. A claimed pair
of one block where P2 would give two is let through, because a lone block costs less than a bubble,
and the fill that follows teaches the L0 the second block.

The second block of a pair cannot wait for the first one's full prediction, which is known only in
P2. As in the select-table scheme of "Multiple Branch and Block Prediction" (section 3.1), the block
X before the pair carries a select entry that says how FP(FP(X)) is found among the candidates of
FP(X): its fall-through, a near target in one of four lines, a long target kept in X's own
target-array entry, or the return stack. P2 checks that choice when FP(B1) is known. When B2 or the
history update it was chosen with is wrong (a misselect), B1 goes into the FTQ alone, the select
entry and the L0 entry are rewritten, and P0 takes the corrected pair in the same cycle. P1 forms
the lines of every candidate next start ahead of time, so the corrected second block is picked
with the exit's own select signals and no add follows P2's exit mux.

Table indices must be ready at the end of P0, and a P2 correction arrives late in that cycle. We
therefore index each block with the history as it stood two blocks earlier in the predicted stream.
Those histories are registered with the pair in P1, at most two short fold updates away, and P0
only XORs them with the new starts. The speculative history itself stays exact for every block,
and both blocks of a pair update it in order when P2 writes them.

The lag has a blind spot. A block that falls through with no conditional adds no history bit, so
the two blocks after the next one see the same snapshot. At the head of a counted loop whose body
is one block, for example, the first two passes through the body then meet in every tagged entry
and train it both ways. We therefore XOR a short summary of the two missing updates into the T2 to
T4 indices: the length of the older one and the newer one itself. P0 has both among the pair's
claims and snapshot pointers. The link rides with the block's direction record into the FTQ, and
the block's update indexes with it, so the update always trains the entries its lookup read, by
construction rather than because the retired updates happen to match the claimed ones.

The indirect table needs more of the path than two bits a target. An interpreter's dispatch jump
is decided by the last few handlers it ran, which sit at nearby addresses whose bits 2:1 often
agree, and the lag hides the handler just left when each handler ends in its own dispatch. We
therefore keep a third history, ``ipath``, which takes an eight-bit hash of every taken target and
shifts by one bit per target, so a target stays visible for about 20 transfers. P0 joins the hash of
the block before the looked-up one (the pair's ``pred_start``, or its first block), which restores
the lagging target, and the block's own start stands in for the newest one. P0 has
``pred_start`` beside the starts it already uses, so the set index becomes an XOR of seven terms
with no add. The table is two-way, 256 sets, because with one way per index two of the thirty
or so live dispatch contexts of interp meet in a set often enough to thrash. An update reads its set
through copy 1 like every other table update, so replacement can pick the way that holds the tag or
the other way of the one written last.

Each slot's direction comes from the longest-history tagged table whose entry holds the block's tag
and has the slot's valid bit set, or from the base table. The tag compares and the provider and
alternate choice happen in P1 on the RAM outputs, so P2 reads one taken bit per slot. A weak
provider in an entry that has not yet proved useful hands the slot to the alternate. The retire
queue steps the provider's counter and usefulness and, on a misprediction, claims an entry in a
longer table, ageing the candidates when none is free. Because the write decision uses what the
lookup saw, a block whose counters are all saturated the right way costs the lookup side nothing.

A block reached on two paths (an inner loop's head, entered from the outer loop and from its own
back edge) would make its L0 entry alternate between two pairs, so the L0 key folds low bits of
the block a pair was predicted from into the block's start. An indirect exit has no fixed successor,
so its select code is "no second block": a pair never guesses past a switch dispatch or an
indirect call, and the pair after it starts afresh from the full prediction.

The select tables sit in one-port RAM, two copies, with a small write buffer that merges writes by
entry and drains into a bank in a cycle without a lookup on it. Lookups compare against the buffer,
so a write is seen from the next lookup on, and P0 is held while the buffer is nearly full.

The select key settles last of everything that reaches the select RAM's address pins, behind the
redirect input and the P0 source choice. lk_hist therefore forms the keys of both blocks for each
P0 source (restart pair, P2 correction, L0 hit and held lookup) before the source mux, so that only
a mux of finished keys follows the choice. A redirect stops the lookup of its own cycle, so the L0
source is chosen for the key without it, and the redirect's restart key, formed from each
redirect's target before arbitration, is picked last. A RAM copy also keeps a read's address
through a drain of its bank, because such a drain writes the very row the read wants, which keeps
the drain choice off the address pins.

The target array, direction and indirect RAMs take their retire updates the same way. An update
reads its rows through copy 1, which only the second block of a pair uses, so it goes in any cycle
without a second lookup: a single-block lookup, a full FTQ, the dead cycles of a redirect or a P2
correction. In the next cycle the rows that change go into a write buffer in front of each RAM
(``lk_ram_2copy_wbuf``), four rows for each direction RAM and two for each target way and the
indirect table. The target ways use their own copy of it (``lk_btb_way``), which forms every
address select and row enable from the other inputs, so that the late lookup address passes a
single AND-OR on its way to the 32 macros. The buffer writes each copy on its own, in a cycle in which that copy is not read,
and every read (both lookups and the update's own) compares its registered row address against the
buffer and takes the buffered row over the RAM's. A lookup therefore sees an update from the cycle
after the update's read, whether or not the row has reached the RAM. An update goes only while every
buffer it writes has room for it and for the write-back of the update before it. When reads and
drains cannot keep up (a long run of pairs) the queues fill, and once some queue holds more than 12
writes the queue holds P0 until it is back to 12. The restart pair ignores the hold, and no update
starts in the cycle it enters P0. The rate runs count the cycles the hold costs (``make rates``,
table_update and update_hold).

The tagged direction tables keep the same buffer in a module of their own (``lk_bp_dir_table``),
because the folded history of a lookup's snapshot reaches lk_bp_dir only about 250 ps before the
clock edge. There the address select runs on the rest of the index, and the folded history is
XORed onto the chosen address last, one gate ahead of the macro pins. A lookup also reads both
macros of its copy and picks one with a registered row bit, so the macro enables never wait for the
address.

An indirect exit whose lookup misses the indirect table takes the target array's long target. A
block can learn an indirect slot without executing it (align saw it behind a cut), which leaves the
zero long target of a new entry there. The slot's type does not change afterwards, so a write for a
new type never comes to replace it, and such a zero sends the wrong path to a fetch fault. A wrong
indirect target with a miss in the indirect table therefore also writes the long target, and after
the first such miss the fallback is a target the slot has taken. The write usually rides in the same
update as the block's indirect-table write.

The select key can only use what P0 has, and the snapshot there is two blocks old, so on its own it
cannot tell which way the blocks just before X went. We therefore XOR the snapshot's path history
into the row beside its global history, and also the link that the tagged tables take for the two
updates the snapshot lacks. The low bits of the block before X would help too, but they would
lengthen the P0 path to the select RAM address, so the key leaves them out.

A first block whose successor changes often, for example through a data-dependent branch,
misselects whatever its entry holds. There we would rather fetch one block than guess, so each
entry keeps a three-bit count of the fills in a row that found its code, and a P2 write sets the
valid bit only at count 7. A new code therefore gives a second block only after seven fills in a
row have found it, where a wrong guess costs a refetch and B1 alone. A pass with B1 alone usually
misses the L0 as well and overrides, and the fill that sets the valid bit keeps its L0 write, so
that the next pass finds the pair in the L0. Only a fill with a firm B1 counts up. A first block
whose exit turns on a weak counter (its tagged provider was just allocated or its counter sits at
the middle) can change direction, and with it the code, on the next pass, so P2 confirms a code
only when no conditional of B1 up to its exit has a weak provider counter. The replacement
selector that the retire queue writes goes in with count 0 and the valid bit clear, so P2 fills
must confirm it like any new code.

A misselect writes FP(B1)'s code at count 0 under X's tag, and every other write that does not
confirm the code clears the count. The exit of a counted loop was the usual misselect that
remained: the direction tables predict it, but a key with nine history bits cannot tell the last
pass of a loop from the others. The key therefore takes the 64-bit history, in the fold that T3's
index already keeps, so each pass of a loop of up to 64/p passes (p history bits a pass, one for a
body with no other conditional) has a key of its own, and the last pass reads an entry that leads
out of the loop, whether the back-edge block is X or the block after X. The reach is not exact,
because the fold XORs 10-bit chunks: while the ones of one loop enter the window and those of an
earlier loop leave it, passes ten bits apart can meet in one row. The price is warm-up and
contexts: each key needs its own seven fills before it gives a second block, so a loop that runs
only a few times, or code whose history does not repeat, gives B1 alone more often. On the loops
kernel of ``make rates`` the key gives 6.57 instructions per cycle, against 6.97 with the nine-bit
key and the tag of that time (commit 614157f). T4's 160-bit fold would reach past longer loops, but
it gave loops 6.28, below its target, so the row keeps the 64-bit fold. The tag below keeps the exits of X apart beyond
the key, for longer loops and for blocks that share a row.

Two blocks whose keys meet share an entry, and in a dense loop nest that is often a loop body and
a block that starts a pair once per run of that loop. The body's fills raise the count back to the
level within every run, so without more the other block reads the body's code and misselects on
every visit. Each entry therefore carries a five-bit tag formed from the start of the block X whose
code it holds and from the history update of X's own exit, its not-taken count and direction
(``sel_tag_of`` in lk_pkg), and only an entry of the reading block's own tag gives a second block.
The update keeps the codes of a loop's back-edge block apart, because the selected block is counted
from FP(X).next, which is the loop head while the back edge is taken and something else in the pass
that leaves the loop, whether X then falls through or leaves by a later taken branch in the same
block, which passes one more conditional. For example, X at 0x8001_0020 closes a two-block loop to
0x8001_0000, and its entry holds ``SEL_FALL`` under X's tag for the update {0, 1}. In the last pass
FP(X) falls through to 0x8001_0040 with the update {1, 0}, the entry does not match, and the pair
holds 0x8001_0040 alone instead of misselecting on 0x8001_0060.

A block that finds another tag does not take the entry over at once. Its write lowers the count by
one and clears the valid bit, keeping the other block's code and tag. The busy body loses the pairs
that read the lowered entry and wins them back with its next fill, and the rare block gets its own
code in only after its writes have brought the count to zero.

Strict tags would starve two blocks at one key that need the same code, because each would keep
rewriting the entry with its own tag at count 0. So a fill that finds its own code in another
block's entry counts up as usual and writes the entry with the shared tag of its own exit, which is
that exit's term alone (``sel_exit_of``). An entry serves a block when it carries the block's own
tag for its exit or that exit's shared tag, so the shared entry serves every block that leaves by
the same kind of exit and no other exit. For example, two one-block loops at 0x8001_001e and
0x8001_009e that meet in one row both need ``SEL_SAME`` after their taken back edges {2, 1}, and
their fills share the entry under the shared tag of {2, 1}. The pass that falls out of the loop at
0x8001_001e leaves by {3, 0}, matches neither its own tag in that entry nor the shared one, and its
pair holds B1 alone instead of misselecting. A block's own tag is never 0 (a hash of 0 takes 31),
but it can equal the shared tag of some other exit, and such an entry then serves both (listed
among the weaknesses).

The tag fills the select RAM word to 24 bits, which still fits three 512 x 8 macros per table
copy. X's exit is known only in P2, after the entry has been read, so the lookup compares the tag
in P1 with X's tag for each of the 32 exit terms and registers the 32 hits beside the entry. In P2
each slot and the fall-through pick their hit with the not-taken count below them, which is ready
beside the exit priority, and the one-hot exit picks among them as it picks the next start. That
keeps the compare off the P2 correction. A restart pair has no block X, so the restart read
compares the tag with its target's tag for the zero update, taken from a register loaded in the
restart cycle, on its way to P0.

History and recovery
--------------------

Global history shifts once per block, one 0 for each not-taken conditional and a 1 when the block
exits taken. It is therefore a function of the executed instruction stream alone, which lets the
testbench recompute it from the committed path without knowing where blocks were cut. For this to
hold, the prediction must have known every conditional in the block, so the aligner redirects when
it finds one the prediction did not know. Path history takes two bits of the target of every taken
transfer, and the indirect path history an eight-bit hash of it.

Each in-flight block has a recovery entry with the history pointer, folded histories, both path
histories and return-stack checkpoint before it. Beside the entry we keep the two path bits and the
hash of the block's current exit target, which a redirect after a trap needs. P2 writes them
from the predicted exit, and every redirect that cuts the block at a taken transfer rewrites them
from its own target. On a redirect at slot s of block k, lk_hist restores k's
entry and advances it by the conditionals before s and the resolved outcome at s. P2 also stores
in the entry the history that follows the block's last conditional taking the other direction
(the bad-branch recovery entry of "Multiple Branch and Block Prediction", section 3.3), so the most
common redirect restores a precomputed value. The entries are read one at a time and live in
register files behind the RAM wrapper. When that branch mispredicted and its counter turns, the
retire queue writes the replacement selector into the select entry of the block before it, so the
next pair through the block holds that block alone instead of misselecting. The return stack
restores k's checkpoint and then applies the redirected instruction's own push or pop, which
rebuilds the stack exactly as the committed path leaves it.

Fetch pipeline
--------------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - F0
     - Choose the fetch address (a restart in the cycle it arrives, or the next FTQ pair), split
       blocks into half-lines, assign banks, present RAM addresses
   * - F1
     - Read tags and data, ITLB lookup
   * - F2
     - Compare tags, select the way, rotate the half-lines into the block
   * - A1
     - Mark instruction starts, carry a pending half from the previous block
   * - A2
     - Trim at the exit, check for misfetches, write the instruction buffer
   * - D
     - Decode eight instructions, check direct targets, output register to rename

Data is banked by 32-byte half-line, so a block reads at most two half-lines and they always lie in
different banks. When two blocks of a pair need the same bank, the later read waits a cycle. A fill
write has priority over a read of its bank.

Fetch stays in program order. A block that misses waits in F2 and younger blocks wait behind it.
Prefetch probes and lines already in the fill buffers keep the misses overlapped.

A fetch queue entry clears its four half-lines in the cycle after it is taken, with a lower
priority than any read or fill write. A half-line that is never read (past the end of a page, or
behind an ITLB fault) or that comes from a fill with an AXI error therefore reaches the aligner
as zeros, so the aligner's parse never sees an old or unknown value. The clear is enabled from a
register, which keeps the late fetch and restart valids off the enables of the data registers.

Instruction cache
-----------------

The cache is virtually indexed and physically tagged, with 256 sets of four ways. Because index bits
13:12 lie above the page offset, one physical line can live in two sets (a synonym), so the tag
holds the whole physical page number. Eight fill buffers own one AXI ID each and are matched by
physical line address, and no line is ever held by two of them. A miss on a line held by a buffer of
the same set joins it. A miss on a line held by a buffer of another set, or by one dropped by a
fence.i, waits until that buffer frees and then starts its own fill. Fills complete even when the
fetch that started them was squashed.

Every 32 data bits and every way's tag carry a parity bit, kept in the tag rows beside the tags. F1
checks every valid way it reads, data and tag, and also looks for two ways holding one tag. A bad
way is invalidated at the end of that cycle, and a read that would have hit it misses and refills
the line through the normal path. The check needs no translation, so it only masks the tag compare's
result and stays off the page-number path.

The ITLB answers its three lookup ports in F1 from 32 entries in flops. A leaf from the L2 TLB is
written one cycle after its response, from a register. The write looks for an overlapping entry to
replace, else the lowest invalid one, and takes the lowest set bit of each search as x & -x, so the
choice stays one-hot and no entry index is encoded and decoded again. The write waits a cycle
because a search in the response cycle would start at the L2 TLB port and does not fit the cycle.

Align and decode
----------------

The aligner finds instruction starts from the low two bits of each halfword and stitches
instructions across blocks, lines and pages. It predecodes every instruction and compares it with
the slot types the prediction used. An unpredicted direct jump redirects fetch to its target at
once. A false exit slot restarts fetch at the instruction that holds it, with that instruction's
slots marked non-branch for the restart's first prediction, so an aliasing entry cannot send fetch
round the same block forever. A difference in the conditionals before the exit, or in the exit's
stack action, redirects to the block's predicted next start with the corrected history and stack.

At a fence.i the aligner stops. The back end redirects after every fence.i it executes, and the
cache is invalidated then, so whatever lies behind it would only be fetched again. The aligner cuts
the block after the fence.i with no misfetch check behind it and then takes no block until the
redirect, which also stops the cache from fetching and refilling for that path.

The decoder checks the target of every direct branch or jump at a block's exit and redirects when
the predicted one is wrong. Its output register holds a bundle of up to eight micro-ops until rename
takes it. Each lane's check result goes into that register with its micro-op, and the bundle is
cut after the first mismatch at the output. The redirect is formed from the registered lanes, with
the target added there, and leaves one cycle later. This splits what would otherwise be one path
from the instruction buffer to the redirect register, and the extra cycle costs only decode
redirects.

Redirects
---------

lk_hist arbitrates redirects by age: the back end first, then decode, then align. A redirect keeps
the blocks up to the named one, cuts that block at the named instruction, discards every younger
block and starts prediction and fetch at the target in a new FTQ entry. The fetch side starts in the
cycle the redirect arrives. When retirement has left no free FTQ entry, the squash still happens at
once and the restart waits for an entry.

The restart runs as below, counted from the cycle R in which the redirect wins arbitration and an
FTQ entry is free. The FTQ registers the redirect's index and reads the named block's recovery
entry in the cycle after the redirect wins, whether an entry is free or not, and history and stack
are recovered from it then. A held restart keeps that recovered state and runs the rest of the
table from the cycle its entry frees.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - R
     - Squash the predictor and the fetch queue, start F0 at the target, read the restart select
       entry
   * - R + 1
     - Read the named block's recovery entry, recover history and stack, form the second block
       from the restart select entry, P0 of the restart pair
   * - R + 2
     - P1 of the restart pair, L0 lookup with its last block, and P0 of the pair the L0 hit
       gives
   * - R + 3
     - P2 writes the restart pair into the FTQ, and P0 of the pair after it when P2
       overrides the L0's pair or the L0 missed
   * - R + 4
     - Fetch takes the restart pair's second block, if any

The restart block is fetched from the redirect itself, so fetch never waits for its prediction,
but the block after it must come through the predictor. We would like the restart pair to hold a
second block, but the obvious candidate, the named block's precomputed alternate start, belongs
to the whole named block and not to the part of it that is refetched, so such a pair misselects by
construction. We therefore keep a select entry per restart target instead. It is read in cycle R
with the target's own start and no history, in time for P0 in R + 1, and only P2 writes it, from
what the restart block's own prediction turned out to be, confirmed on a second restart there.
The near codes and the fall-through are formed from the target alone, so they go into R + 1 as
ready candidates. The long and return-stack codes would need the named block's target-array entry
or the recovered stack, which are not there in time, so they give no second block. In fetch, the
restart entry's second block is taken after the FTQ write, as a group of one block.

The restart pair needs three cycles to its FTQ write. P0 in R would need the snapshot before every
block in flops beside the recovery entries (about 9,600 more registers), and the restart lookup
would start from the back-end redirect, which arrives 40% into the cycle. Its select key would then
pass arbitration, the snapshot mux, the select table's bank and drain choice and the one-port RAM's
address mux in one cycle, which full-size synthesis does not fit into the period. Note also that P0
in R and a second block from the restart select entry exclude each other, because the entry comes
out of a RAM one cycle after the target is known.
