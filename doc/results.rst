Measured results of release 1.0
================================

Each table below is of the released RTL of release 1.0 and names the make target that measured
it. Where it helps to explain a figure of the release, the text also reports measurements on
designs that were not kept. Each such paragraph says so and names the make target that took the
figure, where one did.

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
     - 6.90
     - 1.76
     - 6
   * - loops_bits
     - 4.21
     - 3.73
     - 6
   * - straight
     - 7.85
     - 0.02
     - 6
   * - interp
     - 7.64
     - 0.06
     - 6
   * - recurse
     - 4.37
     - 2.38
     - 6
   * - ptrchase
     - 1.68
     - 3.95
     - 6
   * - sort
     - 0.98
     - 2.22
     - 6
   * - selfmod
     - 0.32
     - 0.00
     - 6
   * - vm_sv39
     - 3.57
     - 1.86
     - 7

Every kernel is below the 4% misselect target, ptrchase only just (3.95%). The average fetch rate
over the nine kernels is 4.17, loops gives 6.90 and straight 7.85, against targets of 4.0 and 6.5.
Pooled over the set, 0.59% of second blocks misselect (1,389 of 234,267), which we print for
information only, because the target holds per kernel. interp's dispatch jump is mispredicted on
10 of 5,412 dispatches (0.18%). A restart takes three cycles to its first FTQ write, and a restart
pair holds one block alone 0.19 (vm_sv39) to 1.00 (loops, selfmod) times per restart. The table
was measured by ``make rates`` on the RTL with the select confidence count at level 7 and the link
in the select row (commit 5d246c7), and gives the same figures as the kept rows of the rule
table below.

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
     - 94
     - 1
     - 35
     - 4
     - 0
     - 2
     - 54
   * - loops_bits
     - 340
     - 0
     - 40
     - 2
     - 48
     - 0
     - 250
   * - straight
     - 0
     - 1
     - 0
     - 0
     - 0
     - 1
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
     - 271
     - 0
     - 107
     - 10
     - 11
     - 8
     - 135
   * - ptrchase
     - 351
     - 3
     - 41
     - 9
     - 0
     - 32
     - 272
   * - sort
     - 186
     - 21
     - 12
     - 25
     - 10
     - 37
     - 123
   * - selfmod
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - vm_sv39
     - 116
     - 2
     - 4
     - 0
     - 0
     - 3
     - 111

"Alias" counts entries last written for a pair from another block, or for a restart pair not by
a restart at the same target. "First changed" counts entries written by the same block whose next
block has since changed. "Exit changed" and "turned weak" count entries written for the same first
block whose code now differs while it is firm or weak, and "long target" a SEL_LONG code that met
another second-block target. A fifth cause, the same code with another history update, counts 0
on every kernel. No misselect of the set falls outside these causes (the unnamed
column of ``make rates`` is 0 on every kernel). Most remaining misselects are on ordinary pairs
whose first block's next block changed since the write, and most of those were looked up with
other newest history bits or another path history than at the write (ptrchase 319 of 351), so a
longer key could tell them apart.

Misselects
~~~~~~~~~~

The figures in this section up to the confidence count are of the design at commit db2e000 and
earlier designs, none of which was kept. On db2e000 four kernels missed the 4% target. Its rule
let a select write set the valid bit only when no conditional of the first block up to its exit
had a weak counter.

On a design that was not kept, the rule also required agreement of provider and alternate. It
gave 5.38%, 11.44%, 8.31% and 15.04% on loops_bits, ptrchase, sort and vm_sv39 (``make rates``).

On a design that was not kept, and on sort's short build rather than the long build of the
table, 252 of 464 misselects came from a firm first block whose exit changed (a loop exit that the
lagged select row cannot see), 155 from a first block that turned weak after the entry was
written, and 57 from the same code with another update or target. No make target prints this
split.

On a design that was not kept, before the indirect, fault-target and restart-pair changes of the
release, ptrchase misselected 6.59% and vm_sv39 13.98% (``make rates``). The release predicts more
of ptrchase's indirect calls and gives 13.17%.

Confidence count and link
~~~~~~~~~~~~~~~~~~~~~~~~~

After the release, each select entry got a confidence count, and the select row took the lookup's
link (see the specification's Select tables and Select writes). Every rule below was measured with
``make rates`` on the whole set while the reference model still followed the release rule, so each
of those runs reported model mismatches and failed, and its figures only served to compare rules.
"Level" is the count at which an ordinary and a restart entry name a second block, and "link" says
whether the row takes the link. Misselects in percent of second blocks:

.. list-table::
   :header-rows: 1

   * - Rule
     - loops
     - loops_bits
     - straight
     - interp
     - recurse
     - ptrchase
     - sort
     - selfmod
     - vm_sv39
   * - Release (firm rule)
     - 3.84
     - 6.10
     - 0.37
     - 0.13
     - 2.40
     - 13.17
     - 10.45
     - 0.00
     - 23.05
   * - 2 bits, level 1 and 1
     - 3.84
     - 5.01
     - 0.37
     - 0.13
     - 2.24
     - 13.17
     - 10.30
     - 0.00
     - 23.05
   * - 2 bits, level 2 and 2
     - 3.79
     - 4.52
     - 0.41
     - 0.05
     - 2.02
     - 9.31
     - 6.74
     - 0.00
     - 12.20
   * - 2 bits, level 2 and 3
     - 3.78
     - 4.50
     - 0.35
     - 0.05
     - 2.01
     - 9.60
     - 6.01
     - 0.00
     - 14.00
   * - 2 bits, level 3 and 3
     - 3.91
     - 4.53
     - 0.24
     - 0.06
     - 1.96
     - 7.82
     - 4.75
     - 0.00
     - 2.85
   * - 2 bits, level 3 and 3, T2 fold in place of T1
     - 4.97
     - 6.38
     - 0.42
     - 0.06
     - 1.93
     - 6.00
     - 7.48
     - 0.00
     - 1.68
   * - 2 bits, level 3 and 3, link
     - 3.79
     - 4.62
     - 0.22
     - 0.05
     - 2.13
     - 7.55
     - 4.22
     - 0.00
     - 1.34
   * - 3 bits, level 5 and 5, link
     - 3.86
     - 4.42
     - 0.02
     - 0.06
     - 2.26
     - 5.41
     - 2.79
     - 0.00
     - 0.65
   * - 3 bits, level 7 and 7, link (kept)
     - 1.76
     - 3.73
     - 0.02
     - 0.06
     - 2.38
     - 3.95
     - 2.22
     - 0.00
     - 1.86
   * - 3 bits, level 7 and 7, no link
     - 1.65
     - 4.59
     - 0.02
     - 0.06
     - 1.85
     - 3.86
     - 2.67
     - 0.00
     - 1.86
   * - 3 bits, level 7 and 3, link
     - 1.76
     - 3.76
     - 0.02
     - 0.06
     - 2.37
     - 3.96
     - 2.83
     - 0.00
     - 2.12

The fetch rates of the same runs. The redirect latency was 6 on every kernel but vm_sv39 (7) in
every run, and also 7 on selfmod with level 7 and no link.

.. list-table::
   :header-rows: 1

   * - Rule
     - loops
     - straight
     - Average
     - vm_sv39
   * - Release (firm rule)
     - 7.18
     - 7.88
     - 4.35
     - 4.36
   * - 2 bits, level 3 and 3
     - 7.10
     - 7.87
     - 4.34
     - 4.57
   * - 2 bits, level 3 and 3, T2 fold in place of T1
     - 7.02
     - 7.88
     - 4.40
     - 5.31
   * - 2 bits, level 3 and 3, link
     - 7.09
     - 7.87
     - 4.41
     - 5.16
   * - 3 bits, level 5 and 5, link
     - 6.99
     - 7.87
     - 4.37
     - 5.12
   * - 3 bits, level 7 and 7, link (kept)
     - 6.90
     - 7.85
     - 4.17
     - 3.57
   * - 3 bits, level 7 and 7, no link
     - 6.91
     - 7.85
     - 4.16
     - 3.46
   * - 3 bits, level 7 and 3, link
     - 6.91
     - 7.85
     - 4.20
     - 3.85

With the reference model following the kept rule, ``make rates`` passed on every kernel with no
mismatch and gave exactly the figures of the kept rows, with 0.59% of second blocks misselected
when pooled over the set (1,389 of 234,267).

The count does most of the work. An entry that a data-dependent branch sends one way or the other
rarely finds the same code eight times in a row, so it stops naming a second block. The T2 fold
spread loops and loops_bits over more rows and raised their misselects, so it was dropped. The link
lowered the figure on five kernels and raised it slightly on loops_bits and recurse, and it was
kept. Level 7 is the first measured level at which every kernel is below 4%, although ptrchase
(3.95%) is only just below. Without the link, level 7 leaves loops_bits at 4.59%. A lower restart level changed little and raised sort, so both levels
are 7. Higher levels cost loops 0.28 instructions per cycle against the release, because a loop
exit now leaves the pairs of its loop without a second block for eight passes. vm_sv39's fetch rate
moves by more than a point between rules whose misselects differ little, which we did not trace.

Restart pairs and vm_sv39
~~~~~~~~~~~~~~~~~~~~~~~~~

The restart pair did not raise vm_sv39's misselects. We ran the vm_sv39 long build with the
arguments that ``make rates`` gives it (``make run PROG=sw/vm_sv39.c LONG=1 SEED=1 STALL=0
RESOLVE=14 IRQ_EVERY=0``) on the release, on the two lines the release merged, on the commit they
started from, and on copies of the release and of the restart line with the restart pair's second
block tied off. The copies were made for this experiment alone.

.. list-table::
   :header-rows: 1

   * - Design
     - Misselects
     - Second blocks
     - Misselect %
     - Mispredicts at 0x40000020
     - Restarts
   * - Before both lines
     - 1,573
     - 11,250
     - 13.98
     - 865
     - 648
   * - Restart and indirect-path line
     - 1,115
     - 5,193
     - 21.47
     - 392
     - 177
   * - Same, restart second block tied off
     - 1,449
     - 6,747
     - 21.48
     - 502
     - 300
   * - Update link, fence.i and firm-rule line
     - 1,125
     - 6,453
     - 17.43
     - 493
     - 268
   * - Release
     - 1,672
     - 7,254
     - 23.05
     - 550
     - 353
   * - Release, restart second block tied off
     - 1,103
     - 4,995
     - 22.08
     - 380
     - 176

With or without the restart pair's second block, each design misselects about as often. The rise
came with the other changes on both lines, and each of them also cut the mispredicts of the
data-dependent branch at 0x40000020 from 865 to between 380 and 550. That branch sits in the
checksum loop, whose block at 0x4000000a either loops to itself or exits to 0x40000024 on a bit of
the data. A trace of the release's select writes over the last two thirds of the run put 1,880 of
its 1,935 misselects on pairs predicted from those two blocks, and 1,810 of those had a firm first
block. The trace came from a display added to a copy of the RTL for this purpose. We read this as follows, without a run that tests it. Once the tagged tables follow
the data at 0x40000020, the predicted exit of the loop block changes from pass to pass, and a
select row of nine history bits cannot follow it, while the firm rule lets those predictions
through. The confidence count stops them (1.86% on vm_sv39 with the kept rule).

Restart
~~~~~~~

On a design that was not kept, a restart lookup in the redirect cycle itself was built with the
snapshot before each block in flops beside the recovery entries (about 9,600 registers) and
synthesized twice at full size (``make synth``). It missed 2,500 ps by 98 ps and then 54 ps on the
path from the redirect input through arbitration, the snapshot mux and the select key into a
select-table RAM address, so the released restart takes three cycles.

The released restart pair holds a second block from a select entry keyed by the restart target.
Without it a restart pair holds one block by construction (1.00 per restart). With it, lone-block
pairs fall to between 0.20 and 0.83 per restart on each kernel but selfmod (``make rates``).

On designs that were not kept, adding the restart pair alone raised vm_sv39's fetch rate from 3.54
to 5.09 (``make rates``), against 4.36 on the release. Its branch at 0x40000020 was then
mispredicted 392 times instead of 865, with no difference from the reference model. Why the
restart pair has that effect on the direction tables was not traced.

Overrides and fence.i
~~~~~~~~~~~~~~~~~~~~~

P2 overrides cost sort 17,578 cycles (wrong_start 8,116, sel_invalid 6,351, l0_miss 2,747,
wrong_history 363, long_miss 1) and ptrchase 15,444 (``make rates``).

Two L0 rules were measured on designs that were not kept. A history term in the L0 key raised
sort's overrides from 6,643 to 11,871, because 64 entries cannot hold a key per history. A strike
bit that holds a key's pair until a second wrong write lowered the average fetch rate from 3.79 to
3.73 in one form, and in the other left it within 0.01 of 3.79, slightly below (``make rates``).

selfmod spends 62.6 cycles on each fence.i round of 20 instructions. About 40 of them run from the
fence.i redirect to the first micro-op, of which the three refills the round needs take the L2
latency and R beats shared with unneeded bursts. About 7 go to delivering up to the fence.i, and 14
to the back end resolving it. 7.63 of the 10.63 refills of a round deliver nothing, because
prefetch probes run down the fall-through path of the block behind the fence.i, which does not
retire and so does not train. Stopping prefetch at a fence.i, not fetching a block's half-line past
its exit and giving fetch reads priority over install writes were not done.

Table updates take predictor cycles only on loops (288 of 14,992), recurse (685 of 21,375),
vm_sv39 (481 of 26,193), sort (108) and loops_bits (2).

Synthesis
---------

``make synth`` builds the whole IFU flat at the slow corner against 2,500 ps, with 75 ps kept for
layout as a setup uncertainty. The released RTL gives 656,008 cells, 71,331 registers and
296,672 um^2, and meets the clock with 8 ps beyond the 75 ps kept (83 ps at 2,500 ps). The latest
path runs from the redirect input into a select-table RAM address (a 512 x 8 macro). The macros are
48 of 256 x 256, 36 of 64 x 256, 8 of 256 x 128, 6 of 256 x 34 and 32 of 512 x 8, and 82 register
files of 32 x 46.

The select confidence count and the link in the select row came after that release. On that RTL
``make synth`` gave 646,186 cells, 71,222 registers and 298,383 um^2 and missed the 75 ps by 19 ps.
Its latest path ran inside the cache, from the fetch queue's ``f1_id_r`` to the fill unit's
``set_hi_r``, and the redirect input reached the select RAM address with 60 ps to spare. We then
formed the select keys of each P0 source before the source mux, picked the redirect's restart key
last and let a RAM copy keep a read's address through a drain of its bank (see the architecture).
With those changes alone the latest path ran from the redirect input through the P2 correction's
choice of history states and the link's subtraction into the select write buffer (``pend_r``), and
missed by 58 ps. The keys of a correction are now formed for both of its state choices, and the P2
check only picks one.

The present RTL gives 640,520 cells, 71,221 registers and 298,287 um^2, and meets the clock with
19 ps beyond the 75 ps kept. The latest path is again the cache path above. The redirect input
reaches the select write buffer with 54 ps and the select RAMs' write enables with 68 ps to spare,
and the select RAM addresses are no longer among the worst paths listed. The macros are those of
the release, except that the select tables now take 48 of 512 x 8, three for each 19-bit entry. The
cache path moved by 38 ps between these runs without a change to the cache, so margins of this
size can come and go with changes elsewhere in the design.

Reset is kept off the predictor's stage valids, which removes a path from the reset input through
each predictor unit. On a design that was not kept, with that change alone, ``make synth`` missed
the 75 ps by 27 ps on the path from the redirect input into the select table's kill registers.
The released select table decides a read's kill and cover bits in the cycle after the read, from
registers, and gives the same outputs in every cycle as the form that decided them in the read
cycle (``make rates`` prints the same lines on both designs).

Layout
------

Place and route runs each unit alone through the stock flow, because the whole IFU is far past the
flow's size. Each unit takes the same configuration (``syn/pnr/config.mk``) and constraint
template (``syn/pnr/unit.sdc``). The configuration also reads a file of a unit's own settings
where there is one, and only lk_bp_sel has one (``syn/pnr/lk_bp_sel.mk``). It places that unit's
pins two tracks apart, because at the default spacing the vias of neighbouring input pins on the
die edge break the V3 and V4 cut-spacing rule. Each unit is synthesized for layout against
``syn/pnr/unit_synth.sdc``, which is the template with reset untimed, because reset reaches every
register unbuffered until placement builds its tree.

The port budgets come from ``make budgets``. It synthesizes the IFU with its ten units kept as modules,
times that netlist at the slow corner and takes the worst path through every unit port. A
positive slack on that path is shared equally among the units it crosses, and a negative one in
proportion to each unit's delay on it, because the kept-module netlist misses the clock by about
1,200 ps in its own estimate and an equal share left short segments a deficit larger than
themselves. The time at each border becomes the arrival of the receiving unit's input and the
deadline of the driving unit's output, so on such a path the two budgets add up to no more than
the period. The table is ``syn/pnr/budgets.tcl``. 57 of 180 data ports keep fixed shares, because
their worst path crosses a fan-out that synthesis leaves unbuffered.

``make pnr`` gives the table below on the released RTL. Slacks are the worst negative or least
positive slack in ps, at the slow corner (WC) and the fast corner (BC). Every unit has every net
routed, no router DRC violation and its routed netlist proved equal to its RTL, and hold is met
at both corners. Two units meet setup. Eight miss it, each on a path that enters or leaves
through a port, and three of them miss at the fast corner as well.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Worst path
     - Result
   * - lk_dec
     - 18,748
     - 0
     - 115.5
     - 52.5
     - 157.2
     - 30.9
     -
     - pass
   * - lk_itlb
     - 38,893
     - 0
     - 19.4
     - 86.8
     - 269.6
     - 46.8
     -
     - pass
   * - lk_bp_sel
     - 40,150
     - 32
     - -107.9
     - 75.3
     - 271.0
     - 34.7
     - ``i_btb`` to ``o_correct``, a path through the unit on the fixed shares
     - miss
   * - lk_bp_dir
     - 45,551
     - 24
     - -137.1
     - 47.3
     - 77.4
     - 24.6
     - ``i_p0_snap`` into a tagged-table RAM address
     - miss
   * - lk_ras_ind
     - 38,260
     - 6
     - -184.5
     - 72.4
     - 80.4
     - 20.5
     - ``i_recover`` into the stack's live bits
     - miss
   * - lk_ftq
     - 111,187
     - 64
     - -237.4
     - 53.5
     - 130.7
     - 35.3
     - ``i_hist_rd_idx`` to ``o_hist_rd``, a register-file read through the unit
     - miss
   * - lk_btb
     - 91,310
     - 32
     - -256.5
     - 56.4
     - -168.7
     - 34.6
     - ``i_upd`` into a way's RAM
     - miss
   * - lk_align
     - 136,967
     - 0
     - -362.3
     - 55.6
     - -322.6
     - 33.8
     - ``i_block`` to ``o_ftq_rd_idx``, a path through the unit
     - miss
   * - lk_icache
     - 110,749
     - 36
     - -396.7
     - 67.9
     - 2.0
     - 36.6
     - ``i_tlb_result`` into the fill buffer's line register
     - miss
   * - lk_hist
     - 163,568
     - 18
     - -858.9
     - 58.8
     - -824.3
     - 34.2
     - ``i_rst_n`` to the valid bit of ``o_p1``, through redirect arbitration
     - miss

The misses come from the budgets more than from the units. The whole IFU synthesized flat meets
2,500 ps with 83 ps to spare, but the kept-module netlist that the budgets are taken from misses
by 1,206 ps, and its deficit is handed out to the units on its paths. A path that only passes
through a unit (lk_align, lk_ftq, lk_bp_sel) gets an input arrival and an output deadline from two
different worst paths, so its own window can be far shorter than it would be on the whole die.
lk_hist's worst path starts at reset, which gates the stage valids of the back-end, decode and
align redirects before they reach arbitration, and the reset input arrives 1,000 ps into the
cycle, the budget of every IFU input. We did not
build per-path budgets, registers on these ports, or a redirect arbitration without the reset
term, so the layout target is not met for these eight units.

The table above is from the RTL before reset was registered in each unit. Since that change no
unit gates a valid, an enable or an output with reset, and the layout has not been run again. A
synthesis of lk_hist alone against ``syn/pnr/unit.sdc``, which times reset as the layout does
(``make tools-synth TOP=lk_hist FILELIST=rtl/lk_ifu.f SDC_FILE=syn/pnr/unit.sdc`` with
``DESIGN_NAME=lk_hist``), shows the change. Before it, the estimate missed the clock by 884 ps and
the latest path ran from ``i_rst_n`` to ``o_p1``. After it, the estimate misses by 640 ps and the
latest path runs from the align redirect (``i_align_redirect``) through arbitration to ``o_p1``.
No path from ``i_rst_n`` or from the reset register is among the worst paths of the report, whose
worst slack is -285 ps (``i_ftq_rd`` to ``o_ras_recover``). lk_hist therefore still misses the
unit budget, now on its redirect and recovery ports.

For three outputs of lk_hist (``o_ev_redirect_align`` and two more) the deadline leaves less than
the clock latency, so the minimum output delay lies above the maximum, and the timer warns that it
takes both as given.

Combinational crossings
~~~~~~~~~~~~~~~~~~~~~~~

A path that leaves one unit and enters another should start at a register (or a RAM read) of the
driving unit, or be a combinational crossing listed here, so that its budget can be split once.
Since the release, six kinds of path that went straight through a unit were moved, none of them
adding a cycle (cases 36 to 41 of the design review):

* lk_align reads the FTQ with a registered index (``i_block`` to ``o_ftq_rd_idx`` is gone).
* lk_ftq reads lk_hist's recovery row with a redirect index it registers itself
  (``i_hist_rd_idx`` to ``o_hist_rd`` is gone, with the port).
* lk_bp_sel registers the target array's P1 result (``i_btb`` to ``o_correct`` is gone) and, in
  the same way, the direction records of lk_bp_dir (the paths from ``i_dir`` to ``o_correct``,
  ``o_pred`` and the other P2 outputs are gone).
* The L0 in lk_btb compares a key registered from ``o_p0`` (``i_p1`` and ``i_l0_enable`` to
  ``o_l0`` are gone).
* lk_hist's ``o_p1`` leaves its P1 register, without the redirect (the paths from the redirect
  inputs to ``o_p1`` are gone).

We found the remaining paths by synthesizing each unit alone as the layout flow does, with
``syn/pnr/unit_synth.sdc`` and ``DESIGN_NAME`` set to the unit so that its budget rows apply, and
with ``SYNTH_THROUGH=1`` (``make tools-synth``, see ``tools/README.rst``), which lists every pair
of an input and an output port that a path joins. lk_bp_dir, lk_btb and
lk_ras_ind have none. The table lists the others. Reset is untimed in these constraints, so paths
from ``i_rst_n`` are not in the list. Reading the RTL, ``i_rst_n`` still gates ``o_block_ready``
and ``o_inst_valid`` of lk_align, ``o_inst_ready``, ``o_uop_valid`` and ``o_redirect`` of lk_dec,
``o_walk`` of lk_hist, ``o_fetch_ready``, ``o_probe_ready``, ``o_axi_arvalid`` and
``o_axi_rready`` of lk_icache, and ``o_miss_ready`` and ``o_l2_req_valid`` of lk_itlb. The unit
layouts in the table above are of the released RTL. ``make pnr`` and ``make budgets`` were not
run on these changes, so the budget table has no rows for the new ports and still has rows for
the two ports that are gone, which ``syn/pnr/unit.sdc`` skips with a message.

.. list-table::
   :header-rows: 1
   :widths: 10 26 18 46

   * - Unit
     - From
     - To
     - Why it stays combinational
   * - lk_align
     - ``i_ftq_rd``
     - ``o_block_ready``
     - A pair goes only with room for its instructions up to the predicted exit, and a block
       waiting in A2 for its prediction goes in the cycle the FTQ read turns valid.
   * - lk_align
     - ``i_inst_ready``
     - ``o_block_ready``
     - The room is worked out for both values of the decoder's ready, which picks one at the end.
   * - lk_dec
     - ``i_uop_ready``
     - ``o_inst_ready``
     - The output register takes a new bundle in the cycle rename takes the one it holds.
   * - lk_icache
     - ``i_block_ready``
     - ``o_fetch_ready``
     - A full fetch queue takes a new pair in the cycle its head leaves for align.
   * - lk_icache
     - ``i_redirect``, ``i_restart``
     - ``o_fetch_ready``, ``o_probe_ready``, ``o_tlb_miss``
     - The specification holds both readies low in a redirect or restart cycle, and a squashed
       block sends no ITLB miss.
   * - lk_itlb
     - ``i_lookup``, ``i_priv``
     - ``o_result``
     - The translation and the PMP and PMA checks answer in the F1 cycle of the lookup, under the
       current privilege.
   * - lk_itlb
     - ``i_priv``
     - ``o_sv39``
     - Sv39 is on for satp mode 8 in S and U mode only.
   * - lk_itlb
     - ``i_miss``, ``i_l2_resp_valid``, ``i_l2_resp``, ``i_l2_req_ready``, ``i_redirect``
     - ``o_miss_ready``
     - A miss is accepted when its page is already held, outstanding or filled by this cycle's
       response, or when a request slot is free and the request register empties in this cycle,
       and never in an sfence.vma cycle.
   * - lk_itlb
     - ``i_l2_req_ready``
     - ``o_ev_miss``
     - The miss event pulses when the L2 TLB takes the request. This is also a path from the
       IFU input ``i_l2tlb_req_ready`` to the output ``o_events``.
   * - lk_ftq
     - ``i_align_rd_idx``
     - ``o_align_rd``
     - The aligner needs the prediction in the cycle the block enters A1. The index now leaves an
       align register, so the crossing is that register, the FTQ's read multiplexers and the
       aligner's room logic.
   * - lk_ftq
     - ``i_redirect``, ``i_restart``
     - ``o_fetch_req``
     - No fetch request is valid in a redirect or restart cycle.
   * - lk_ftq
     - ``i_redirect``
     - ``o_restart_ok``
     - The restart is held in the redirect cycle when no FTQ entry is free.
   * - lk_ftq
     - ``i_redirect``, ``i_restart``, ``i_fetch_ready``, ``i_prefetch_enable``, ``i_p2_pred``
     - ``o_probe``
     - Probes are dropped on a redirect, follow the fetch pointer as it moves and start behind
       the entry P2 writes.
   * - lk_bp_sel
     - ``i_p2``, ``i_p2_claim``, ``i_p2_snap``, ``i_ind``, ``i_ras_top``, ``i_pred_enable``,
       ``i_dual_enable``
     - ``o_correct``, ``o_l0_write``, ``o_sel_write``, ``o_l0_lone``, ``o_pred``, ``o_ras_op``
     - P2 is formed here from the P2 registers of lk_hist (pair, L0 claim, snapshot) and
       lk_ras_ind (indirect target, stack top), and the correction must reach lk_hist's P0
       multiplexer in the same cycle for the one-bubble override. The P2 valid also carries a
       redirect of the same cycle, which drops the pair. ``i_ind`` could move as ``i_dir`` did,
       but the indirect table's P2 register is reset. ``o_ras_top`` is an observation point.
   * - lk_bp_sel
     - ``i_p2``, ``i_p2_claim``
     - ``o_l0_claim``
     - The L0 claim of the pair in P2 is taken up in that cycle, and the P2 valid carries the
       redirect.
   * - lk_bp_sel
     - ``i_ftq_wr_idx``
     - ``o_ras_op``
     - The stack action leaves with the FTQ index its block is written to in the same cycle.
   * - lk_bp_sel
     - ``i_dual_enable``
     - ``o_restart_c2``
     - The restart pair has a second block only while dual-block prediction is on.
   * - lk_hist
     - ``i_be_redirect_valid``, ``i_be_redirect``, ``i_dec_redirect``, ``i_align_redirect``
     - ``o_redirect``
     - Redirects are arbitrated by age in the cycle they arrive, and a back-end redirect flushes
       the front end in that cycle.
   * - lk_hist
     - ``i_be_redirect_valid``, ``i_be_redirect``, ``i_dec_redirect``, ``i_align_redirect``,
       ``i_csr_valid``, ``i_csr``, ``i_satp_sv39``, ``i_ftq_restart_ok``
     - ``o_restart``, ``o_restart_read``
     - Fetch of the target starts in the redirect cycle. Its canonical check follows the mode
       after the redirect, which a CSR write of the same cycle sets, the restart waits for a free
       FTQ entry, and the restart select entry is read in that cycle.
   * - lk_hist
     - ``i_be_redirect_valid``, ``i_dec_redirect``, ``i_align_redirect``
     - ``o_p2``
     - A winning redirect drops the pair in P2 in its own cycle, before it writes the FTQ or
       corrects P0 (one valid bit).
   * - lk_hist
     - ``i_be_redirect_valid``, ``i_dec_redirect``, ``i_align_redirect``, ``i_l0``,
       ``i_p2_correct``, ``i_restart_c2``, ``i_ftq_stall``, ``i_sel_hold``
     - ``o_p0``
     - The P0 multiplexer takes the L0 pair in the cycle after P1, a correction in its own cycle
       and the restart pair's second block in the cycle after the restart. A held lookup waits
       for the FTQ and the select tables' write buffers.
   * - lk_hist
     - ``i_l0``, ``i_p2_correct``, ``i_p2_pred``, ``i_restart_c2``
     - ``o_restart_read``
     - The select keys of the pair in P0 leave with the restart read, formed for each source
       before the source mux. This row was added from the RTL after the select key change and
       was not listed by a synthesis run.
   * - lk_hist
     - ``i_be_redirect_valid``, ``i_dec_redirect``, ``i_align_redirect``, ``i_l0``,
       ``i_p2_correct``, ``i_p2_pred``, ``i_ftq_rd``
     - ``o_p0_snap``
     - The snapshot of the pair in P0 is that of its source, with the history of the blocks P2
       writes in that cycle, or the history recovered from the FTQ row after a redirect.
   * - lk_hist
     - ``i_ftq_rd``
     - ``o_ras_recover``
     - The stack recovery takes the redirected instruction's actual type from the FTQ row in the
       cycle after the redirect, and adds its slot to the block start for a return address. It
       is now the worst path of lk_hist alone (the unit misses its clock by 590 ps in the
       estimate). The FTQ registers the redirect itself, so it could form this recovery and send
       it to lk_ras_ind, which was not tried.
   * - lk_hist
     - ``i_be_redirect_valid``, ``i_dec_redirect``, ``i_align_redirect``, ``i_l0``,
       ``i_p2_correct``, ``i_restart_c2``, ``i_ftq_stall``, ``i_sel_hold``, ``i_dir_room``,
       ``i_btb_room``, ``i_ind_room``
     - ``o_dir_upd``, ``o_btb_upd``, ``o_ind_upd``
     - An update starts only in a cycle without a second lookup and with room in its queue, so
       its valid bit follows this cycle's P0.
   * - lk_hist
     - ``i_be_redirect_valid``, ``i_dec_redirect``, ``i_align_redirect``
     - ``o_ev_redirect_be``, ``o_ev_redirect_dec``, ``o_ev_redirect_align``
     - The event goes to a register in lk_ifu.

Two crossings start at a RAM read and pass P1 logic before the port, because the P2 register
moved into the receiving unit: ``o_p1_result`` of lk_btb (tag compare, way select and line adds)
and ``o_p1_dir`` of lk_bp_dir (provider and alternate per slot), both into lk_bp_sel. In the
synthesis estimate of each unit alone, on the fallback output shares, ``o_p1_result`` has 28 ps
to spare and ``o_p1_dir`` misses by 21 ps, while lk_bp_sel meets its clock with 13 ps to spare
(it missed by 13 ps on ``i_dir`` to ``o_correct`` before). These two need budget rows.

Gate-level run and equivalence
------------------------------

``make gls`` runs the kept-hierarchy netlist alone, with no RTL of the design beside it, from every
register and RAM read port unknown. top_straight and top_reset_mid pass with the golden path and
the predictor checks (3,639 and 8,315 lookups, none differing from the reference model), and none
of the 20 control output bits is unknown in the last cycle of each reset, in the first cycle after
it, or in any cycle out of reset. This run was made before reset was registered in each unit and
has not been made again since.

``make equiv`` proves the same kept-hierarchy netlist in one run. Each of the ten unit modules is
proved against its RTL, and the top module against the RTL of lk_ifu with the ten units as boxes
compared at their pins, so the run decides the whole netlist. All eleven proofs ended equivalent
from power-up, with registers free, none needing the retry after reset, in 2,637 s with two proofs
at a time.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells
     - Seconds
     - Result
   * - lk_btb
     - 57,304
     - 119
     - proved
   * - lk_hist
     - 135,695
     - 1,222
     - proved
   * - lk_icache
     - 85,105
     - 1,545
     - proved
   * - lk_bp_sel
     - 43,265
     - 181
     - proved
   * - lk_ftq
     - 77,287
     - 407
     - proved
   * - lk_bp_dir
     - 32,179
     - 87
     - proved
   * - lk_align
     - 118,874
     - 881
     - proved
   * - lk_itlb
     - 33,553
     - 124
     - proved
   * - lk_ras_ind
     - 31,536
     - 216
     - proved
   * - lk_dec
     - 12,040
     - 29
     - proved
   * - lk_ifu, ten boxes
     - 19
     - 2
     - proved

The seconds include synthesizing each unit alone for the proof's hints. The routed netlist of each
unit layout is proved against its RTL by ``make pnr`` as well (the table above).
