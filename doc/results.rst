Measured results
================

Each table below names the make target that measured it and the RTL it was measured on. The fetch
rates, the unit layouts, the assembled run, the gate-level run, the equivalence
proof and the synthesis figures are of the present RTL. The combinational crossings were listed on
the RTL at commit 5d246c7 and were not listed again on the present RTL.

Fetch rate and prediction
-------------------------

``make rates`` runs the long build of each kernel with RESOLVE=14 and a back end that does not
stall. Each kernel repeats its work in passes, and the figures count from a marker called after
the first pass, over at least 100,000 instructions. The kernel classes and the counting rule are
in the test plan.

.. list-table::
   :header-rows: 1

   * - Kernel
     - Fetch rate
     - Misselects (% of second blocks)
     - Redirect latency
   * - loops
     - 6.53
     - 0.28
     - 6
   * - loops_bits
     - 4.04
     - 1.76
     - 6
   * - straight
     - 7.84
     - 0.63
     - 6
   * - interp
     - 7.61
     - 0.06
     - 6
   * - recurse
     - 4.36
     - 0.58
     - 6
   * - ptrchase
     - 1.66
     - 0.70
     - 6
   * - sort
     - 0.99
     - 0.56
     - 6
   * - selfmod
     - 0.32
     - 0.00
     - 6
   * - vm_sv39
     - 4.83
     - 0.10
     - 7

Every kernel is below the 4% misselect target. The average fetch rate over the nine kernels is
4.24, against a target of 4.0, and loops keeps 0.03 above its own target of 6.5. Pooled over the
set, 0.12% of second blocks misselect (249 of 216,213), which we print for information only,
because the target holds per kernel. interp's dispatch jump is mispredicted on 10 of 5,412
dispatches (0.18%). A restart takes three cycles to its first FTQ write. The restart pair holds a
second block from a select entry keyed by the restart target, and holds one block alone 0.25
(recurse) to 0.94 (sort and loops_bits) times per restart, and 1.00 on selfmod.

``make rates`` also splits the misselects after warm-up by cause:

.. list-table::
   :header-rows: 1

   * - Kernel
     - Ordinary pairs
     - Restart pairs
     - Exit changed
     - Turned weak
     - Long target
     - Alias
     - First changed
   * - loops
     - 14
     - 0
     - 9
     - 0
     - 0
     - 2
     - 3
   * - loops_bits
     - 95
     - 1
     - 5
     - 4
     - 9
     - 51
     - 27
   * - straight
     - 25
     - 0
     - 0
     - 0
     - 0
     - 25
     - 0
   * - interp
     - 3
     - 0
     - 0
     - 0
     - 3
     - 0
     - 0
   * - recurse
     - 73
     - 0
     - 44
     - 11
     - 15
     - 3
     - 0
   * - ptrchase
     - 14
     - 0
     - 0
     - 0
     - 0
     - 6
     - 8
   * - sort
     - 6
     - 11
     - 5
     - 10
     - 0
     - 2
     - 0
   * - selfmod
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - vm_sv39
     - 7
     - 0
     - 7
     - 0
     - 0
     - 0
     - 0

"Alias" counts entries last written for a pair from another block, or for a restart pair not by
a restart at the same target. "First changed" counts entries written by the same block whose next
block has since changed. "Exit changed" and "turned weak" count entries written for the same first
block whose code now differs while it is firm or weak, and "long target" a SEL_LONG code that met
another second-block target. A fifth cause, the same code with another history update, counts 0
on every kernel. No misselect of the set falls outside these causes (the unnamed column of ``make
rates`` is 0 on every kernel). Alias is the largest cause on loops_bits and straight, where the
64-bit key spreads one block over more rows. Of recurse's 73 misselects on ordinary pairs, 69
were looked up with another 160-bit history or another path history than at the write
(other_history), so a longer key could tell them apart.

The longer key costs second blocks where a history does not repeat. Against the nine-bit key with
the same tag (commit 614157f, ``make rates``), loops falls from 6.97 to 6.53 instructions per
cycle and its P2 overrides for an invalid select entry rise from 332 to 772, while vm_sv39 rises
from 3.65 to 4.83 and the average stays at 4.24.

Loop exits
~~~~~~~~~~

The select key folds the 64 newest history bits, so within its reach every pass of a counted loop
has a key of its own and the last pass reads an entry whose code leads out of the loop, whether the
back-edge block is X or the block after X. The tag carries X's whole history update, so a pass
that leaves X through a later taken branch of the same block does not read the loop's code either.
The dense counted-loop runs after warm-up (``make test``), all against the 4% target:

.. list-table::
   :header-rows: 1

   * - Run
     - Misselects
     - Second blocks
     - Share
   * - ``top_counted_slots`` (the requirement's kernel A)
     - 1
     - 7,150
     - 0.01%
   * - ``top_counted_exits``
     - 21
     - 10,048
     - 0.21%
   * - ``top_nested_loops``
     - 19
     - 9,155
     - 0.21%

``make loopset`` runs 48 generated kernels of kernel A's class (seed 1: four outer loops of three
iterations around two inner loops each, 6 to 16 instructions and 8 to 40 trips, about half of them
compressed, ALU bodies), each with a 30,000-cycle warm-up and at least 16,000 cycles measured. No
kernel reaches 4%: the worst is loopset_1_18 with 0.78% (54 of 6,882 second blocks), and 45 of
the 48 stay below 0.5%. Their fetch rates run from 6.60 (loopset_1_47) to 7.96 instructions per
cycle. On the RTL of commit 7a1808a, before the present tag and key, 8 of the 48 were at or above
4%, the worst at 5.82% (loopset_1_13). With never-taken branches in every loop body, which shift
more history bits per pass and so shorten the key's reach, 24 kernels with two such branches
(``LOOPSET_CONDS=2``, seed 2) reach at most 1.39% and 24 with one (seed 3) at most 0.83%.

Overrides and fence.i
~~~~~~~~~~~~~~~~~~~~~

P2 overrides cost sort 11,010 cycles (wrong_start 8,983, l0_miss 1,446, wrong_history 298,
sel_invalid 283) and ptrchase 13,252 (``make rates``).

selfmod spends 62.6 cycles on each fence.i round of 20 instructions (``make rates``). 7.61 of the
10.61 refills of a round deliver nothing, because prefetch probes run down the fall-through path of
the block behind the fence.i, which does not retire and so does not train. The design does not
stop prefetch at a fence.i, does not skip a block's half-line past its exit and does not give
fetch reads priority over install writes.

Table updates take predictor cycles only on recurse (651 of 23,516 cycles after warm-up) and
vm_sv39 (255 of 23,651) (``make rates``).

Synthesis
---------

``make synth`` builds the whole IFU flat at the slow corner against 2,500 ps, with 75 ps kept for
layout as a setup uncertainty. The present RTL gives 647,299 cells, 71,684 registers and
298,430 um^2, and meets the clock with 14 ps beyond the 75 ps kept. The latest path runs from
lk_icache's F1 start register (``u_queue.f1_start_r``) into its event counter. The estimate of
the cache's latest path has moved by 38 ps between runs without a change to the cache, so margins
of this size can come and go with changes elsewhere in the design.

The macros are 48 of 256 x 256, 36 of 64 x 256, 8 of 256 x 128, 6 of 256 x 34 and 48 of 512 x 8,
and 82 register files of 32 x 46. The select tables take the 512 x 8 macros, three for each entry,
which is 24 bits with the tag.

Reset is kept off the predictor's stage valids, which removes a path from the reset input through
each predictor unit. The select table decides a read's kill and cover bits in the cycle after the
read, from registers.

Layout
------

Place and route runs each unit alone through the stock flow, because the whole IFU is far past the
flow's size. Each unit takes the same configuration (``syn/pnr/config.mk``) and constraint
template (``syn/pnr/unit.sdc``). The configuration also reads a file of a unit's own settings
where there is one (``syn/pnr/<unit>.mk``). The repair may swap a cell for its LVT twin of the
same footprint in every unit. The units' own settings are these:

.. list-table::
   :header-rows: 1

   * - Unit
     - Settings and why
   * - lk_btb
     - The 32 way RAMs are placed by hand (``lk_btb_macros.tcl``), each way in a column pair
       around its own channel, turned so that their address and enable pins face the middle, and
       the ``i_p0`` pins sit at the left end of the middle channel (``lk_btb_io.tcl``), because
       the lookup addresses arrive late and must reach all 32 RAMs in the cycle.
   * - lk_icache
     - The 36 data and tag RAMs are placed by hand in three columns on each side of an 80 um
       channel (``lk_icache_macros.tcl``), and the restart pins sit at the foot of that channel
       (``lk_icache_pins.tcl``), because bits 12 and 13 of the restart address arrive late and
       reach the row address of every RAM.
   * - lk_bp_sel
     - Pins two tracks apart, because at the default spacing the vias of neighbouring input pins
       on the die edge break the V3 and V4 cut-spacing rule.
   * - lk_ras_ind, lk_hist
     - Setup repaired with a margin of 20 ps. Their registered outputs (``o_ind``, ``o_p2``,
       ``o_p2_claim``) must reach the port 140 to 210 ps after the clock, and the hold buffers at
       BC take most of that, so without the margin the repair leaves these paths a few
       picoseconds short after routing. lk_hist also leaves its ports unbuffered, because a
       buffer at each end took about 30 ps of the 70 ps that its pass-through paths from
       ``i_p2_correct`` to ``o_p0`` have. The load of its inputs then falls on the driving unit's
       output cell, which only the assembled run times.

Each unit is synthesized for layout against ``syn/pnr/unit_synth.sdc``, which is the template
with reset untimed, because reset reaches every register unbuffered until placement builds its
tree. The period is 2,500 ps. The units' synthesis keeps 75 ps of it for layout as a setup
uncertainty, as ``make synth`` does, and the layout times against the whole period, with a hold
margin of 20 ps in the repair and no setup margin unless a unit's settings give one.

The assembled IFU has no clock tree above the units, so the units share one clock arrival
instead. After clock tree synthesis each unit's layout puts a chain of buffers between the clock
port and its tree (``syn/pnr/clock_root.tcl``) until the register that its port times count from
sees the clock at 500 ps at WC (``CLOCK_ARRIVAL_TARGET`` in ``config.mk``). The chain is kept
from later changes, and a unit whose tree is already deeper than the target fails. lk_btb's tree
is the deepest and takes one buffer. A port between two units counts from that register's clock
(``-reference_pin``), which therefore stands for the neighbour's flops at the same arrival. A port
that lk_ifu wires to one of its own ports (a hand-written table in ``unit.sdc``, and the reset
input of every unit) counts from the unit's clock port instead, as ``syn/lk_ifu.sdc`` times it
from the ideal clock, so the unit's layout pays for the 500 ps: its outputs lose it on setup, and
its inputs need that much delay before a register for hold. Synthesis has no tree and keeps the
latency table of ``syn/pnr/unit.sdc``.

Hold is checked against one figure on both sides of every net between units. Every unit input
assumes its earliest change 32 ps after the clock, which is the fastest clock-to-output of the
flow's flops at the fast corner (DFFHQNx1 at RVT, a 5 ps clock slew and 0.72 fF), and every unit
output has a minimum output delay of -32 ps, so it must not change before that time. The two unit
runs therefore leave no window of a net between them unchecked. The IFU's own ports use the same
32 ps for the earliest input, and the outputs must hold 32 ps after the clock, which covers the
largest hold time of that flop's data pin at the fast corner (31.7 ps). Each IFU input is driven by
a BUFx2 and each output drives 2.5 fF, four register inputs without their wire, so that neither
slews nor loads at the IFU's ports are ideal.

The port budgets come from ``make budgets``. It synthesizes the IFU with its ten units kept as
modules, each built in place with the times of the whole IFU (see ``tools/README.rst``), times that
netlist at the slow corner in OpenSTA without wires, with an ideal clock and with the 75 ps kept for
layout, and takes the arrival and the worst slack at every unit port bit. Each border time lies on
the delay-proportional stretch of the paths through it: the part before the border and the part
after it each count 100 ps beyond their logic, for the port buffer and the wire to the die edge, and
both are scaled until the worst path fills the span. Every bit gets two times. The synthesis time
fills the period less the 75 ps, and the layout time fills the whole period, so the 75 ps of a path
between two units is shared out between them in proportion to their parts of it. The time becomes
the arrival of the receiving unit's input and the deadline of the driving unit's output, rounded in
steps of 10 ps (inputs up, outputs down), so on every path between two units the two budgets add up
to no more than the period in layout, and to no more than the period less 75 ps in synthesis. An IFU
output keeps the IFU's deadline (1,500 ps, or 1,420 ps in synthesis after rounding), and IFU inputs
keep the IFU's input time (1,000 ps), which reset takes too. The table is ``syn/pnr/budgets.tcl``.

The table in ``syn/pnr/budgets.tcl`` was made by ``make budgets`` on the RTL of commit d8bede0,
before the present select tag and key and before the update queue's select writes waited on the
select hold. The unit layouts of the present RTL use it, because no port changed. That run gave a
kept-hierarchy netlist of 637,349 cells, a worst setup slack in OpenSTA of 104.4 ps with the 75 ps
kept, and a synthesis estimate that missed the 75 ps by 23 ps. ``make budgets`` was not run on the
present RTL. On the RTL of commit 74439b3 (the tag of the exit direction alone) it gave a netlist
of 643,099 cells, a worst setup slack of 122.9 ps with the 75 ps kept, and budgets that differ
from the table in 156 of its lines, which were neither committed nor used for layout.

177 bits on 46 of the data ports fall back to the fixed shares of ``syn/pnr/unit.sdc``, because
no timed path reaches or reads them (the driving unit ties them off, or no timed path of the IFU
reads them). They were not sorted further on this run. No output gets a minimum delay above its
maximum. In layout the outputs count from the reference register with a maximum delay of the
period less the deadline, which is never below 0 (it is 0 for the 2,500 ps deadline of an output
that no timed path reads), so it stays above the minimum of -32 ps.

``make pnr`` gives the table below on the present RTL. The ten units were run four at a time by
``make tools-pnr-unit TOP=<unit> FILELIST=rtl/lk_ifu.f PNR_BUILD=$(BUILD)/pnr PNR_CORES=2``, the
target that ``make pnr`` calls for one unit after another, and the table is that of ``make
tools-pnr-table``. All ten were laid out anew from the present RTL and settings, nine of them in one
run and lk_ftq once more after its setup margin was added. Slacks are the worst negative or least
positive slack in ps on the extracted parasitics, at the slow corner (WC) and the fast corner (BC).
Synth cells are the estimate of the unit's synthesis, cells the routed cells without fill, tap and
end cells. Minutes are synthesis, layout and proof, on a machine of 8 cores shared with other work.

Every unit has every net routed, no router DRC violation and its routed netlist proved equal to its
RTL (the proof ends with exit 0, with every macro compared at its pins), and hold is met at both
corners, by 0.4 ps at the least (lk_hist at WC). Seven units pass. Three miss setup at WC: lk_dec by
10.8 ps, lk_hist by 51.8 ps (total -209.8 ps) and lk_icache by 27.8 ps (total -82.4 ps), so
``make pnr`` fails. The reference register's clock arrives at 458 ps (lk_btb) to 493 ps (lk_itlb) at
WC after routing and at 251 to 275 ps at BC, against the target of 500 ps at WC that the chain is
sized for after clock tree synthesis. The synthesis estimates of the unit netlists that the
layouts start from miss 2,500 ps with the 75 ps kept in every unit but lk_itlb (3 ps to spare), by
1 ps (lk_align), 2 ps (lk_ras_ind), 12 ps (lk_dec), 27 ps (lk_bp_sel), 75 ps (lk_ftq), 81 ps
(lk_icache), 101 ps (lk_bp_dir), 123 ps (lk_hist) and 179 ps (lk_btb).

.. list-table::
   :header-rows: 1

   * - Unit
     - Synth cells
     - Cells
     - Macros
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Minutes
     - Worst path
     - Result
   * - lk_dec
     - 11,987
     - 15,488
     - 0
     - -10.8
     - 22.4
     - 83.0
     - 0.7
     - 9
     - WC: the IFU input ``i_uop_ready`` through the unit to ``o_inst_ready`` (to lk_align)
     - FAIL
   * - lk_itlb
     - 33,142
     - 38,372
     - 0
     - 38.1
     - 44.1
     - 163.4
     - 23.7
     - 4
     -
     - pass
   * - lk_align
     - 134,741
     - 155,991
     - 0
     - 26.8
     - 30.1
     - 116.8
     - 18.0
     - 31
     -
     - pass
   * - lk_ras_ind
     - 31,422
     - 34,379
     - 6
     - 16.7
     - 24.8
     - 94.3
     - 11.8
     - 4
     -
     - pass
   * - lk_hist
     - 142,709
     - 162,209
     - 18
     - -51.8
     - 0.4
     - 36.1
     - 1.0
     - 23
     - WC: the IFU input ``i_be_redirect`` through the unit to ``o_redirect`` (to the other units)
     - FAIL
   * - lk_ftq
     - 79,233
     - 94,712
     - 64
     - 2.9
     - 23.2
     - 95.0
     - 11.7
     - 13
     -
     - pass
   * - lk_bp_sel
     - 37,728
     - 49,899
     - 48
     - 12.3
     - 14.3
     - 52.9
     - 20.8
     - 9
     -
     - pass
   * - lk_bp_dir
     - 31,589
     - 38,628
     - 24
     - 10.8
     - 30.2
     - 64.9
     - 23.3
     - 20
     -
     - pass
   * - lk_icache
     - 82,414
     - 108,052
     - 36
     - -27.8
     - 22.7
     - 28.6
     - 2.6
     - 23
     - WC: ``i_restart`` bit 13 into the row address of a data RAM (64 x 256); also ``i_restart`` to ``o_fetch_ready`` at -15.1
     - FAIL
   * - lk_btb
     - 58,972
     - 75,255
     - 32
     - 30.9
     - 26.2
     - 96.4
     - 24.9
     - 30
     -
     - pass

The clock tree of every unit is built with a skew limit of 30 ps, which keeps the RAM and
register-file clock pins with the unit's registers (see ``tools/README.rst``).

lk_dec and lk_hist miss on paths that enter from an IFU input and leave for another unit within
the cycle: the rename stage's ready through lk_dec to the aligner, and the back end's redirect
through lk_hist to every unit. Such a path starts at the ideal clock, with the IFU's earliest input
time of 32 ps, and ends at a register that sits at the common clock arrival, so it needs about
250 ps of delay at BC for hold. At WC the same buffers take about 550 ps, and the budgets leave the
path only 180 ps beyond the clock arrival (arrival 1,010 ps, deadline 1,190 ps after the
reference register's clock), so hold at BC and setup at WC cannot both be met. In lk_dec a setup
margin of 20 ps was tried: setup then passed by 31.5 ps and hold at BC missed by 10.8 ps, so the
setting was not kept. lk_icache misses on the late bits of the restart address into the row
address of its data RAMs, which lie across the whole unit. The hand placement around a middle
channel brought the miss from -42.4 ps (automatic placement, same RTL before the start address
registers) to -21.7 ps in one run and -27.8 ps in this one, and the layouts of one netlist were seen
to move by 30 ps with pin placement alone.

``make pnr-ifu`` then times lk_ifu from the ten routed netlists with their extracted parasitics,
at both corners against ``syn/lk_ifu.sdc``, with ideal wires between the units and the clock ideal
up to each unit's clock port, so the only clock tree of each unit is its own, chain included. It
also reports the worst hold path out of a unit output into a register, which checks a net between
units with both trees in it. On the present layouts (the nine units of the table's run and the
lk_ftq run with its margin) it meets every check and exits 0. It ran 52 minutes beside other work,
and its timer held 13.7 GB.

.. list-table::
   :header-rows: 1

   * - Check
     - Worst slack (ps)
     - Worst path
   * - Setup WC
     - 11.8
     - The IFU input ``i_retire_ftq`` into lk_ftq's retire pointer register ``u_retire.ret_end_r``
   * - Setup BC
     - 309.5
     - The IFU input ``i_l2tlb_req_ready`` to the IFU output ``o_events``
   * - Hold WC
     - 33.6
     - The IFU input ``i_rst_n`` into lk_ifu's own reset register
   * - Hold BC
     - 9.8
     - lk_ifu's redirect event registers to the IFU output ``o_events``
   * - Hold WC out of a unit output
     - 91.9
     - lk_btb's ``p1_start_r`` into lk_bp_sel's ``btb_r``
   * - Hold BC out of a unit output
     - 39.4
     - lk_bp_sel's ``dir_r`` into a register file of lk_ftq

The mean register clock of the units runs from 422 ps (lk_btb) to 493 ps (lk_itlb) at WC and
from 224 ps (lk_btb) to 253 ps (lk_icache) at BC, so the units sit within 71 ps of each other at
WC and 29 ps at BC, against 106 to 500 ps before the common arrival. The paths on which lk_dec and
lk_hist miss their own checks pass here, because the budgets split each path between two units
and each unit's share is smaller than what the assembled path leaves. The wires between the units
are meant to have no parasitics. The run reports 6,236 drivers without parasitics and 13,162
partly without, which were not sorted into those wires and others.

Combinational crossings
~~~~~~~~~~~~~~~~~~~~~~~

A path that leaves one unit and enters another should start at a register (or a RAM read) of the
driving unit, or be a combinational crossing listed here, so that its budget can be split once.
These paths start at registers of the unit that drives them and are not crossings (cases 36 to
41 of the design review):

* lk_align reads the FTQ with a registered index.
* lk_ftq reads lk_hist's recovery row with a redirect index it registers itself.
* lk_bp_sel registers the target array's P1 result and the direction records of lk_bp_dir.
* The L0 in lk_btb compares a key registered from ``o_p0``.
* lk_hist's ``o_p1`` leaves its P1 register, without the redirect.

The list below is of the RTL at commit 5d246c7, with one row added for a crossing that a later
change made (lk_hist's ``i_sel_hold`` to ``o_sel_upd``). Each unit was synthesized alone as the layout flow
does, with ``syn/pnr/unit_synth.sdc``, ``DESIGN_NAME`` set to the unit so that its rows of the
budget table apply, and ``SYNTH_THROUGH=1`` (``DESIGN_NAME=<unit> make tools-synth TOP=<unit>
FILELIST=rtl/lk_ifu.f SDC_FILE=syn/pnr/unit_synth.sdc SYNTH_THREADS=1 SYNTH_THROUGH=1``, see
``tools/README.rst``), which lists every pair of an input and an output port that a path joins.
Every pair those runs listed is in a row of the table, and every input and output of a row is in
at least one listed pair of that row, although not every input of a row reaches every output.
lk_bp_dir, lk_btb and lk_ras_ind have none. Reset is untimed in these constraints, so paths from
``i_rst_n`` are not in the list. Reading the RTL, ``i_rst_n`` still gates ``o_block_ready`` and
``o_inst_valid`` of lk_align, ``o_inst_ready``, ``o_uop_valid`` and ``o_redirect`` of lk_dec,
``o_walk`` of lk_hist, ``o_fetch_ready``, ``o_probe_ready``, ``o_axi_arvalid`` and
``o_axi_rready`` of lk_icache, and ``o_miss_ready`` and ``o_l2_req_valid`` of lk_itlb.

The budget column gives the split that ``make budgets`` made: the earliest and latest input time
of the row's inputs and the earliest and latest deadline of its outputs, in ps after the clock
edge, over the bits that a timed path crosses (a row's ports also carry bits that are not on the
crossing, so a range can be wider than the crossing's own window). The slack column is the worst
slack of the row's pairs in that synthesis of the unit alone (report_checks, not the layout
estimate that synthesis prints).

.. list-table::
   :header-rows: 1
   :widths: 9 22 17 12 7 33

   * - Unit
     - From
     - To
     - Budget in / out (ps)
     - Slack (ps)
     - Why it stays combinational
   * - lk_align
     - ``i_ftq_rd``
     - ``o_block_ready``
     - 700-1550 / 1760
     - 278
     - A pair goes only with room for its instructions up to the predicted exit, and a block
       waiting in A2 for its prediction goes in the cycle the FTQ read turns valid.
   * - lk_align
     - ``i_inst_ready``
     - ``o_block_ready``
     - 1150 / 1760
     - 270
     - The room is worked out for both values of the decoder's ready, which picks one at the end.
   * - lk_dec
     - ``i_uop_ready``
     - ``o_inst_ready``
     - 1000 / 1140
     - 109
     - The output register takes a new bundle in the cycle rename takes the one it holds.
   * - lk_icache
     - ``i_block_ready``
     - ``o_fetch_ready``
     - 1770 / 2010
     - 76
     - A full fetch queue takes a new pair in the cycle its head leaves for align.
   * - lk_icache
     - ``i_redirect``, ``i_restart``
     - ``o_fetch_ready``, ``o_probe_ready``, ``o_tlb_miss``
     - 1450-2400 / 1190-2170
     - 39
     - The specification holds both readies low in a redirect or restart cycle, and a squashed
       block sends no ITLB miss.
   * - lk_itlb
     - ``i_lookup``, ``i_priv``
     - ``o_result``
     - 130-860 / 950-2080
     - 111
     - The translation and the PMP and PMA checks answer in the F1 cycle of the lookup, under the
       current privilege.
   * - lk_itlb
     - ``i_priv``
     - ``o_sv39``
     - 160-170 / 1570
     - 1,259
     - Sv39 is on for satp mode 8 in S and U mode only.
   * - lk_itlb
     - ``i_miss``, ``i_l2_resp_valid``, ``i_l2_resp``, ``i_l2_req_ready``, ``i_redirect``
     - ``o_miss_ready``
     - 1000-2180 / 2150
     - 167
     - A miss is accepted when its page is already held, outstanding or filled by this cycle's
       response, or when a request slot is free and the request register empties in this cycle,
       and never in an sfence.vma cycle.
   * - lk_itlb
     - ``i_l2_req_ready``
     - ``o_ev_miss``
     - 1000 / 1500
     - 477
     - The miss event pulses when the L2 TLB takes the request. This is also a path from the
       IFU input ``i_l2tlb_req_ready`` to the output ``o_events``.
   * - lk_ftq
     - ``i_align_rd_idx``
     - ``o_align_rd``
     - 250-320 / 690-1540
     - -15
     - The aligner needs the prediction in the cycle the block enters A1. The index leaves an
       align register, so the crossing is that register, the FTQ's read multiplexers and the
       aligner's room logic.
   * - lk_ftq
     - ``i_redirect``, ``i_restart``
     - ``o_fetch_req``
     - 1200-2350 / 1000-2200
     - 39
     - No fetch request is valid in a redirect or restart cycle.
   * - lk_ftq
     - ``i_redirect``
     - ``o_restart_ok``
     - 1200-2100 / 1720
     - 27
     - The restart is held in the redirect cycle when no FTQ entry is free.
   * - lk_ftq
     - ``i_redirect``, ``i_restart``, ``i_fetch_ready``, ``i_prefetch_enable``, ``i_p2_pred``
     - ``o_probe``
     - 650-2350 / 2190-2360
     - 112
     - Probes are dropped on a redirect, follow the fetch pointer as it moves and start behind
       the entry P2 writes.
   * - lk_bp_sel
     - ``i_p2``, ``i_p2_claim``, ``i_p2_snap``, ``i_ind``, ``i_ras_top``, ``i_pred_enable``,
       ``i_dual_enable``
     - ``o_correct``, ``o_l0_write``, ``o_sel_write``, ``o_l0_lone``, ``o_pred``, ``o_ras_op``
     - 130-1230 / 660-2330
     - -298
     - P2 is formed here from the P2 registers of lk_hist (pair, L0 claim, snapshot) and
       lk_ras_ind (indirect target, stack top), and the correction must reach lk_hist's P0
       multiplexer in the same cycle for the one-bubble override. The P2 valid also carries a
       redirect of the same cycle, which drops the pair. ``i_ind`` is not registered here
       as ``i_dir`` is, because the indirect table's P2 register is reset. ``o_ras_top`` is an observation point.
       The worst pair is ``i_pred_enable`` to ``o_l0_write``.
   * - lk_bp_sel
     - ``i_p2``, ``i_p2_claim``
     - ``o_l0_claim``
     - 150-1230 / 1850
     - 503
     - The L0 claim of the pair in P2 is taken up in that cycle, and the P2 valid carries the
       redirect.
   * - lk_bp_sel
     - ``i_ftq_wr_idx``
     - ``o_ras_op``
     - 760-1000 / 930-1870
     - 118
     - The stack action leaves with the FTQ index its block is written to in the same cycle.
   * - lk_bp_sel
     - ``i_dual_enable``
     - ``o_restart_c2``
     - 230 / 1100-2160
     - 904
     - The restart pair has a second block only while dual-block prediction is on.
   * - lk_hist
     - ``i_sel_hold``
     - ``o_sel_upd`` (valid bit)
     - 830 / 1530
     - not run
     - The update queue makes no select write in a cycle in which the select tables hold, and
       the hold is formed in that cycle from the table's registers. This row was added from the
       RTL, not from a run of the unit with ``SYNTH_THROUGH=1``.
   * - lk_hist
     - ``i_be_redirect_valid``, ``i_be_redirect``, ``i_dec_redirect``, ``i_align_redirect``
     - ``o_redirect``
     - 200-1220 / 1180-2090
     - -51
     - Redirects are arbitrated by age in the cycle they arrive, and a back-end redirect flushes
       the front end in that cycle.
   * - lk_hist
     - ``i_be_redirect_valid``, ``i_be_redirect``, ``i_dec_redirect``, ``i_align_redirect``,
       ``i_csr_valid``, ``i_csr``, ``i_satp_sv39``, ``i_ftq_restart_ok``
     - ``o_restart``
     - 200-1730 / 1870-2340
     - 39
     - Fetch of the target starts in the redirect cycle. Its canonical check follows the mode
       after the redirect, which a CSR write of the same cycle sets, and the restart waits for a
       free FTQ entry.
   * - lk_hist
     - ``i_be_redirect_valid``, ``i_be_redirect``, ``i_dec_redirect``, ``i_align_redirect``,
       ``i_ftq_restart_ok``
     - ``o_restart_read``
     - 200-1730 / 1740-2380
     - -2
     - The restart select entry is read in the redirect cycle, or when a held restart goes.
   * - lk_hist
     - ``i_l0``, ``i_p2_correct``, ``i_p2_pred``, ``i_restart_c2``, ``i_ftq_rd``
     - ``o_restart_read``
     - 710-2310 / 1740-2380
     - -210
     - The select keys of the pair in P0 leave with the restart read, formed for each source
       before the source mux; in the cycle after a redirect they come from the history
       recovered from the FTQ row (``i_ftq_rd``). The ``i_ftq_rd`` pair is the worst crossing
       of lk_hist alone.
   * - lk_hist
     - ``i_be_redirect_valid``, ``i_dec_redirect``, ``i_align_redirect``
     - ``o_p2``
     - 200-1220 / 140-1220
     - 173
     - A winning redirect drops the pair in P2 in its own cycle, before it writes the FTQ or
       corrects P0 (one valid bit).
   * - lk_hist
     - ``i_be_redirect_valid``, ``i_dec_redirect``, ``i_align_redirect``, ``i_l0``,
       ``i_p2_correct``, ``i_restart_c2``, ``i_ftq_stall``, ``i_sel_hold``
     - ``o_p0``
     - 200-2290 / 1750-2380
     - -27
     - The P0 multiplexer takes the L0 pair in the cycle after P1, a correction in its own cycle
       and the restart pair's second block in the cycle after the restart. A held lookup waits
       for the FTQ and the select tables' write buffers.
   * - lk_hist
     - ``i_be_redirect_valid``, ``i_dec_redirect``, ``i_align_redirect``, ``i_l0``,
       ``i_p2_correct``, ``i_p2_pred``, ``i_ftq_rd``
     - ``o_p0_snap``
     - 200-2310 / 1880-2360
     - -80
     - The snapshot of the pair in P0 is that of its source, with the history of the blocks P2
       writes in that cycle, or the history recovered from the FTQ row after a redirect.
   * - lk_hist
     - ``i_ftq_rd``
     - ``o_ras_recover``
     - 740-1720 / 280-2120
     - -39
     - The stack recovery takes the redirected instruction's actual type from the FTQ row in the
       cycle after the redirect, and adds its slot to the block start for a return address. The
       FTQ registers the redirect itself, so it could form this recovery and send it to
       lk_ras_ind, which was not tried.
   * - lk_hist
     - ``i_be_redirect_valid``, ``i_dec_redirect``, ``i_align_redirect``, ``i_l0``,
       ``i_p2_correct``, ``i_ftq_stall``, ``i_sel_hold``, ``i_dir_room``, ``i_btb_room``,
       ``i_ind_room``
     - ``o_dir_upd``, ``o_btb_upd``, ``o_ind_upd``
     - 200-2290 / 1360-2130
     - -14
     - An update starts only in a cycle without a second lookup and with room in its queue, so
       its valid bit follows this cycle's P0.
   * - lk_hist
     - ``i_be_redirect_valid``, ``i_dec_redirect``, ``i_align_redirect``
     - ``o_ev_redirect_be``, ``o_ev_redirect_dec``, ``o_ev_redirect_align``
     - 200-1220 / 2270-2300
     - 1,070
     - The event goes to a register in lk_ifu.

Two crossings start at a RAM read and pass P1 logic before the port, because the P2 register
sits in the receiving unit: ``o_p1_result`` of lk_btb (tag compare, way select and line adds)
and ``o_p1_dir`` of lk_bp_dir (provider and alternate per slot), both into lk_bp_sel. Both
have budget rows: ``o_p1_result`` is due at 1,200 to 2,350 ps and ``o_p1_dir`` at 1,320 to
2,370 ps over their timed bits, and lk_bp_sel takes them (``i_p1_btb``, ``i_p1_dir``) at 1,210 to
2,360 and 1,330 to 2,380 ps, each border time rounded up for the input and down for the output.

Gate-level run and equivalence
------------------------------

``make gls`` runs the kept-hierarchy netlist of the present RTL alone, with no RTL of the design
beside it, from every register and RAM read port unknown (73,308 register outputs and 228 macro
read ports). top_straight and top_reset_mid pass with the golden path and the predictor checks
(3,624 and 8,160 lookups, none differing from the reference model), and none of the 20 control
output bits is unknown in the last cycle of each reset, in the first cycle after it, or in any of
the 10,394 cycles out of reset of top_reset_mid.

``make equiv`` proves the same kept-hierarchy netlist in one run. Each of the ten unit modules is
proved against its RTL, and the top module against the RTL of lk_ifu with the ten units as boxes
compared at their pins, so the run decides the whole netlist. On the present RTL it fails. The run
with the default proof budget of 1,800 s and two proofs at a time proved ten of the eleven modules.
The lk_align proof ended without an answer (exit 2) from power-up and again in the proof after a
reset, which used up its budget, so ``make equiv`` exits 1 ("1 of 11 proofs failed after 4132 s").
The routed lk_align netlist of ``make pnr``, synthesized from the unit alone, is proved equal to
the RTL.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells
     - Seconds
     - Result
   * - lk_btb
     - 57,989
     - 66
     - proved
   * - lk_hist
     - 137,247
     - 1128
     - proved
   * - lk_icache
     - 83,700
     - 1106
     - proved
   * - lk_bp_sel
     - 40,274
     - 100
     - proved
   * - lk_ftq
     - 84,024
     - 204
     - proved
   * - lk_bp_dir
     - 31,603
     - 52
     - proved
   * - lk_align
     - 120,836
     - 2848
     - no answer (exit 2), from power-up and after reset
   * - lk_itlb
     - 38,639
     - 51
     - proved
   * - lk_ras_ind
     - 31,488
     - 108
     - proved
   * - lk_dec
     - 12,346
     - 12
     - proved
   * - lk_ifu, ten boxes
     - 77
     - 1
     - proved

The seconds include synthesizing each unit alone for the proof's hints. The routed netlist of each
unit layout is proved against its RTL by ``make pnr`` as well (the table above).
