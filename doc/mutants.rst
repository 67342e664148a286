Mutant runs
===========

A mutant is a deliberate one-line fault in the RTL of a unit, put there only to see whether the
tests notice it. The faults are kept in ``dv/mutants/mutants.tsv`` as the old text of a line, its
new text and the test expected to catch it. Each fault is applied to a copy of the tree under
``build/mutants/<id>/``, so rtl/ never holds one.

Drawing lines
-------------

``dv/mutants/draw.sh`` (``make mutants-draw``) takes the units' files ``rtl/units/lk_*.sv`` as
committed at ``HEAD`` and keeps every line that a fault operator can change. Comments, blank
lines, declarations, module and function headers, instance connections, loop headers, labelled
generate conditions, assertions and everything under ``ifndef SYNTHESIS`` are left out, and so are
the lint sinks (``unused_*``). The candidates are listed in file and line order and shuffled once
with ``shuf --random-source=<(yes langkawi)``.

A line counts as control when it holds an ``if`` or ``case`` selector, a ``?:``, a comparison or
a logical operator, when it is a case item, when it sets a one-bit constant, when it lies in a
reset branch, or when the name it assigns contains a control word (valid, ready, en, flush, stall,
hit, miss, redirect, state, count, ptr, sel and the like). Every other line is data.

Rows are taken in shuffled order: first one control and one data line of each of the ten units,
then further lines, at most four per unit, until there are 15 of each class. The test of a row is
chosen by its unit:

============ ======================= ============ =======================
Unit         Test                    Unit         Test
============ ======================= ============ =======================
lk_hist      top_ptrchase            lk_ras_ind   top_recurse
lk_ftq       top_recurse_irq_stall   lk_itlb      top_vm_sv39_lat
lk_btb       top_interp              lk_icache    top_selfmod
lk_bp_dir    top_loops               lk_align     top_straight
lk_bp_sel    top_sort                lk_dec       top_straight
============ ======================= ============ =======================

The table is committed before any run. When a test added later catches a surviving row, that row's test column names the new test. No other field of a row changes. ``make mutants-draw ADD=N``
appends N rows from the same shuffled order, class with fewer rows first, and a row leaves the
table only when it does not build or its line is gone.

Fault operators
---------------

The fault of a line is the first operator of this list that applies to it, at its first place in
the line:

#. ``==`` to ``!=``, then ``!=`` to ``==``
#. ``&&`` to ``||``, then ``||`` to ``&&``
#. ``<`` to ``<=``, ``<=`` to ``<``, ``>`` to ``>=``, ``>=`` to ``>`` (comparisons only, never a
   nonblocking assignment)
#. ``+`` to ``-``, then ``-`` to ``+`` (binary, spaced)
#. ``1'b1`` to ``1'b0``, then ``1'b0`` to ``1'b1``
#. drop a ``!``, then drop a ``~``
#. swap the two operands of a one-line ``?:``
#. ``&`` to ``|``, ``|`` to ``&``, ``^`` to ``|`` (binary, spaced)
#. ``'1`` to ``'0``, then ``'0`` to ``'1``
#. invert bit 0 of a sized binary literal
#. move a constant part-select by one bit (down, or up when it starts at bit 0) on the right-hand
   side
#. add one to a plain index on the right-hand side (``[k]`` to ``[k + 1]``)

Running
-------

``make mutants`` runs ``dv/mutants/run.sh`` on the units listed in ``MUTANT_UNITS``, all ten
today. For every row it copies the tree without build/ and .git, checks the old text at its line
(or, after edits above it, at the one other line that holds exactly that text), writes the new
text and builds the copy, with the simulator's build target (``tools-sim-build``) where
``tools/tools.mk`` has one and with the lint elaboration of the design otherwise. Then it runs
the row's make target from ``dv/tests/tests.list`` in the copy with ``BUILD`` inside it. Kernel images and golden traces are built once into
``build/mutants/base`` and copied in. Each test is also run once on an unchanged copy, and a row
whose test fails there is reported as an error.

=========== =================================================================================
Result      Meaning
=========== =================================================================================
killed      The test failed through the testbench: an ``$error``, a failed assertion, a
            golden-path mismatch or the cycle watchdog
survived    The test passed with the fault in place
waived      Survived, and listed with a reason in ``dv/mutants/waivers.tsv`` (at most two)
not_built   The copy does not build, so the row leaves the table
line_gone   The old text is no longer in the file, so the row leaves the table
timeout     No result within ``MUTANT_TIMEOUT`` seconds (900 by default), never a kill
error       The testbench did not start, the simulator crashed, or the test fails without
            the fault
=========== =================================================================================

The target fails unless every selected row is killed or waived. Results go to
``build/mutants/report.tsv``. ``MUTANT_JOBS`` sets the number of parallel copies (``nproc`` by
default), and ``MUTANT_TREE=head`` copies the committed tree instead of the working tree.

Results
-------

``make mutants`` at commit ee1c4b1, on the committed tree (``MUTANT_TREE=head``), killed 19 of the
30 rows and 11 survived. Nothing failed to build, no line was gone (m11 had moved from line 369
to 371), and there was no time-out. The run took 460 s with eight parallel jobs on a machine busy
with other work. Three earlier runs, at commits c3b932e and bf8fac0, gave the same result for
every row, the fastest in 147 s.

.. list-table::
   :header-rows: 1
   :widths: 6 12 9 27 21 17 8

   * - Row
     - Unit
     - Class
     - Line
     - Fault
     - Test
     - Result
   * - m01
     - lk_dec
     - control
     - ``lk_dec.sv:145``
     - ``1'b0 to 1'b1``
     - top_straight
     - killed
   * - m02
     - lk_icache
     - control
     - ``lk_icache.sv:591``
     - ``index +1``
     - top_selfmod
     - killed
   * - m03
     - lk_dec
     - control
     - ``lk_dec_lane.sv:386``
     - ``flip literal bit 0``
     - top_straight
     - survived
   * - m04
     - lk_icache
     - data
     - ``lk_icache.sv:342``
     - ``shift part-select``
     - top_selfmod
     - killed
   * - m05
     - lk_dec
     - control
     - ``lk_dec_rvc.sv:183``
     - ``flip literal bit 0``
     - top_straight
     - survived
   * - m06
     - lk_icache
     - control
     - ``lk_icache_meta.sv:38``
     - ``drop !``
     - top_selfmod
     - survived
   * - m07
     - lk_icache
     - data
     - ``lk_icache.sv:557``
     - ``index +1``
     - top_selfmod
     - killed
   * - m08
     - lk_dec
     - data
     - ``lk_dec_rvc.sv:160``
     - ``flip literal bit 0``
     - top_straight
     - survived
   * - m09
     - lk_itlb
     - control
     - ``lk_itlb.sv:258``
     - ``== to !=``
     - top_vm_sv39_lat
     - killed
   * - m10
     - lk_ras_ind
     - data
     - ``lk_ras_ind_stack.sv:209``
     - ``- to +``
     - top_recurse
     - killed
   * - m11
     - lk_ftq
     - control
     - ``lk_ftq.sv:369``
     - ``&& to ||``
     - top_recurse_irq_stall
     - killed
   * - m12
     - lk_btb
     - data
     - ``lk_btb.sv:228``
     - ``index +1``
     - top_interp
     - killed
   * - m13
     - lk_hist
     - control
     - ``lk_hist_ghist.sv:190``
     - ``drop !``
     - top_ptrchase
     - killed
   * - m14
     - lk_bp_sel
     - control
     - ``lk_bp_sel.sv:106``
     - ``== to !=``
     - top_sort
     - killed
   * - m15
     - lk_itlb
     - control
     - ``lk_itlb.sv:80``
     - ``>= to >``
     - top_vm_sv39_lat
     - survived
   * - m16
     - lk_ftq
     - data
     - ``lk_ftq.sv:141``
     - ``+ to -``
     - top_recurse_irq_stall
     - killed
   * - m17
     - lk_itlb
     - control
     - ``lk_itlb.sv:246``
     - ``&& to ||``
     - top_vm_sv39_lat
     - killed
   * - m18
     - lk_btb
     - control
     - ``lk_btb.sv:225``
     - ``drop !``
     - top_interp
     - killed
   * - m19
     - lk_bp_sel
     - data
     - ``lk_bp_sel.sv:126``
     - ``index +1``
     - top_sort
     - survived
   * - m20
     - lk_align
     - data
     - ``lk_align_predecode.sv:69``
     - ``1'b0 to 1'b1``
     - top_straight
     - survived
   * - m21
     - lk_align
     - data
     - ``lk_align_predecode.sv:57``
     - ``index +1``
     - top_straight
     - survived
   * - m22
     - lk_align
     - data
     - ``lk_align_predecode.sv:35``
     - ``shift part-select``
     - top_straight
     - killed
   * - m23
     - lk_ras_ind
     - control
     - ``lk_ras_ind_table.sv:69``
     - ``swap ?: operands``
     - top_recurse
     - survived
   * - m24
     - lk_bp_sel
     - data
     - ``lk_bp_sel_fp.sv:152``
     - ``'0 to '1``
     - top_sort
     - killed
   * - m25
     - lk_align
     - control
     - ``lk_align_start.sv:149``
     - ``swap ?: operands``
     - top_straight
     - killed
   * - m26
     - lk_itlb
     - data
     - ``lk_itlb.sv:322``
     - ``index +1``
     - top_vm_sv39_lat
     - survived
   * - m27
     - lk_ras_ind
     - data
     - ``lk_ras_ind_stack.sv:215``
     - ``+ to -``
     - top_recurse
     - killed
   * - m28
     - lk_bp_dir
     - control
     - ``lk_bp_dir.sv:54``
     - ``|| to &&``
     - top_loops
     - killed
   * - m29
     - lk_hist
     - data
     - ``lk_hist_updq.sv:118``
     - ``index +1``
     - top_ptrchase
     - survived
   * - m30
     - lk_bp_dir
     - data
     - ``lk_bp_dir.sv:136``
     - ``+ to -``
     - top_loops
     - killed

None of the survivors is equivalent, so none was given to an equivalence checker. Each one either
changed the run (more redirects or cycles than the same run without the fault) or has an input
that tells it apart:

* m03, m05 and m08 change the decode of fcvt from an integer, c.ldsp and c.subw. The top-level
  runs compare the PC and encoding of each instruction, not its decoded fields, and no kernel holds
  an fcvt. dec_seed1 and dec_seed2 kill all three.
* m15 drops the middle VPN field of a 1 GiB leaf, and m26 takes the page level of the neighbouring
  entry in an sfence.vma by address. The kernels map 4 KiB and 2 MiB pages only, and the back-end
  model sends every sfence.vma as a full flush. itlb_seed1, itlb_seed2 and itlb_random_init kill
  both.
* m23 keeps the indirect table from learning. top_recurse makes no indirect jump. top_interp and
  all four pred_cluster runs kill it.
* m06 makes the replacement tree point at the way just used in the upper pair of ways. Four lines
  in one set, then a hit on way 2, a hit on way 0 and a fifth line, evicts way 2 instead of
  way 3. The twelve icache runs and top_selfmod all pass with it, so none of them checks the
  victim way against the tree.
* m19 writes the second block's history update into the first block's slot of an L0 entry. The
  claim is checked and corrected in P2, so only time is lost (top_sort takes 50003 cycles
  instead of 46612). Of the four pred_cluster runs only pred_cluster_s2 fails with it, on a
  stimulus check (an interrupt it never got to send), not on a wrong prediction.
* m20 and m21 give a wrong target to a JAL and to a c.j in predecode. The back end redirects on
  the wrong ``pred_next``, so the run recovers (top_straight 26 redirects instead of 15 with m20,
  top_interp 399 instead of 391 with m21).
* m29 trains the indirect table with the next block's target. The prediction monitor feeds the
  model from the RTL's own table update ports, so predictions still agree, and top_interp passes at 47970 cycles instead of
  19388.
