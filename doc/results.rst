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
     - 7.18
     - 3.84
     - 6
   * - loops_bits
     - 4.29
     - 6.10
     - 6
   * - straight
     - 7.88
     - 0.37
     - 6
   * - interp
     - 7.65
     - 0.13
     - 6
   * - recurse
     - 4.79
     - 2.40
     - 6
   * - ptrchase
     - 1.73
     - 13.17
     - 6
   * - sort
     - 0.98
     - 10.45
     - 6
   * - selfmod
     - 0.32
     - 0.00
     - 6
   * - vm_sv39
     - 4.36
     - 23.05
     - 7

The average fetch rate over the nine kernels is 4.35. Pooled over the set, 3.04% of second blocks
misselect (8,260 of 272,049), which we print for information only, because the target holds per
kernel. interp's dispatch jump is mispredicted on 10 of 5,412 dispatches (0.18%). A restart takes
three cycles to its first FTQ write, and a restart pair holds one block alone 0.20 (vm_sv39) to
1.00 (selfmod) times per restart.

Misselects
~~~~~~~~~~

Four kernels miss the 4% target. The released rule lets a select write set the valid bit only
when no conditional of the first block up to its exit has a weak counter.

On a design that was not kept, the rule also required agreement of provider and alternate. It
gave 5.38%, 11.44%, 8.31% and 15.04% on loops_bits, ptrchase, sort and vm_sv39 (``make rates``).

On a design that was not kept, and on sort's short build rather than the long build of the
table, 252 of 464 misselects came from a firm first block whose exit changed (a loop exit that the
lagged select row cannot see), 155 from a first block that turned weak after the entry was
written, and 57 from the same code with another update or target. No make target prints this
split.

On a design that was not kept, before the indirect, fault-target and restart-pair changes of the
release, ptrchase misselected 6.59% and vm_sv39 13.98% (``make rates``). The release predicts more
of ptrchase's indirect calls and gives 13.17%. Why the restart pair raised vm_sv39 was not
traced.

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

LAYOUT_TABLE

Gate-level run and equivalence
------------------------------

``make gls`` runs the kept-hierarchy netlist alone, with no RTL of the design beside it, from every
register and RAM read port unknown. top_straight and top_reset_mid pass with the golden path and
the predictor checks (3,639 and 8,315 lookups, none differing from the reference model), and none
of the 20 control output bits is unknown in the last cycle of each reset, in the first cycle after
it, or in any cycle out of reset.

EQUIV_TEXT
