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
table only when it does not build or its line is gone. When a module is split and a row's line
goes with it into another file, the row's file and line columns follow the line and nothing else
changes.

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
equivalent  Survived, listed with a reason in ``dv/mutants/equivalent.tsv``, and proved equal
            in this run: the faulty module is synthesized as its own top with its default
            parameters (``tools-synth``) and its netlist is checked against the RTL of an
            unchanged copy (``tools-prove``)
not_built   The copy does not build, so the row leaves the table
line_gone   The old text is no longer in the file, so the row leaves the table
timeout     No result within ``MUTANT_TIMEOUT`` seconds (900 by default), never a kill
error       The testbench did not start, the simulator crashed, or the test fails without
            the fault
=========== =================================================================================

The target fails unless every selected row is killed, waived or equivalent. Note that the runner
takes the one other line with the old text even when that line is a different statement, so
after a module is split or rewritten the rows are checked by hand before a run. Results go to
``build/mutants/report.tsv``. ``MUTANT_JOBS`` sets the number of parallel copies (``nproc`` by
default), and ``MUTANT_TREE=head`` copies the committed tree instead of the working tree.

Results
-------

``make mutants``, run within ``make test`` on commit ``5d246c7``, killed 26 of the 30 rows in
1,602 s. Every row's test passed on an unchanged copy and nothing failed to build. Row m06
survived and stays waived with its reason in ``dv/mutants/waivers.tsv``, and row m33 survived and
was proved equivalent again. The lines of m17 and m18 were gone, because the work that took reset
off the data paths removed them, so both rows left the table. ``draw.sh --add 2`` drew m39 and m40
from the RTL of ``5dc02f1`` to replace them, and a run of the two rows alone (``run.sh`` on a
table of the two) killed both in 119 s. The table below gives the result of each row under
the test it names.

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
     - ``lk_dec.sv:193``
     - ``1'b0 to 1'b1``
     - top_straight
     - killed
   * - m02
     - lk_icache
     - control
     - ``lk_icache_queue.sv:421``
     - ``index +1``
     - top_selfmod
     - killed
   * - m03
     - lk_dec
     - control
     - ``lk_dec_lane.sv:384``
     - ``flip literal bit 0``
     - dec_seed1
     - killed
   * - m04
     - lk_icache
     - data
     - ``lk_icache_check.sv:83``
     - ``shift part-select``
     - top_selfmod
     - killed
   * - m05
     - lk_dec
     - control
     - ``lk_dec_rvc.sv:183``
     - ``flip literal bit 0``
     - dec_seed1
     - killed
   * - m06
     - lk_icache
     - control
     - ``lk_icache_meta.sv:35``
     - ``drop !``
     - top_selfmod
     - waived
   * - m07
     - lk_icache
     - data
     - ``lk_icache_queue.sv:387``
     - ``index +1``
     - top_selfmod
     - killed
   * - m08
     - lk_dec
     - data
     - ``lk_dec_rvc.sv:160``
     - ``flip literal bit 0``
     - dec_seed1
     - killed
   * - m09
     - lk_itlb
     - control
     - ``lk_itlb.sv:218``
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
     - ``lk_ftq_retire.sv:92``
     - ``&& to ||``
     - top_recurse_irq_stall
     - killed
   * - m13
     - lk_hist
     - control
     - ``lk_hist_rec.sv:78``
     - ``drop !``
     - top_ptrchase
     - killed
   * - m14
     - lk_bp_sel
     - control
     - ``lk_bp_sel.sv:409``
     - ``== to !=``
     - top_sort
     - killed
   * - m15
     - lk_itlb
     - control
     - ``lk_itlb.sv:80``
     - ``>= to >``
     - itlb_seed1
     - killed
   * - m20
     - lk_align
     - data
     - ``lk_align_predecode.sv:72``
     - ``1'b0 to 1'b1``
     - align_seed1
     - killed
   * - m21
     - lk_align
     - data
     - ``lk_align_predecode.sv:60``
     - ``index +1``
     - align_seed1
     - killed
   * - m22
     - lk_align
     - data
     - ``lk_align_predecode.sv:38``
     - ``shift part-select``
     - top_straight
     - killed
   * - m25
     - lk_align
     - control
     - ``lk_align_start.sv:154``
     - ``swap ?: operands``
     - top_straight
     - killed
   * - m26
     - lk_itlb
     - data
     - ``lk_itlb.sv:357``
     - ``index +1``
     - itlb_seed1
     - killed
   * - m27
     - lk_ras_ind
     - data
     - ``lk_ras_ind_stack.sv:215``
     - ``+ to -``
     - top_recurse
     - killed
   * - m31
     - lk_align
     - data
     - ``lk_align_check.sv:167``
     - ``index +1``
     - top_straight
     - killed
   * - m32
     - lk_align
     - data
     - ``lk_align_predecode.sv:65``
     - ``index +1``
     - align_seed1
     - killed
   * - m33
     - lk_hist
     - data
     - ``lk_hist_ghist.sv:98``
     - ``'0 to '1``
     - top_ptrchase
     - equivalent
   * - m34
     - lk_hist
     - data
     - ``lk_hist_updq.sv:148``
     - ``index +1``
     - top_ptrchase
     - killed
   * - m35
     - lk_dec
     - data
     - ``lk_dec_rvc.sv:145``
     - ``flip literal bit 0``
     - dec_seed1
     - killed
   * - m36
     - lk_dec
     - control
     - ``lk_dec_lane.sv:282``
     - ``!= to ==``
     - top_straight
     - killed
   * - m37
     - lk_dec
     - control
     - ``lk_dec_lane.sv:219``
     - ``== to !=``
     - dec_seed1
     - killed
   * - m38
     - lk_align
     - data
     - ``lk_align_check.sv:170``
     - ``index +1``
     - top_straight
     - killed
   * - m39
     - lk_icache
     - control
     - ``lk_icache_fill.sv:240``
     - ``index +1``
     - top_selfmod
     - killed
   * - m40
     - lk_bp_sel
     - control
     - ``lk_bp_sel_fp.sv:200``
     - ``& to |``
     - top_sort
     - killed

The line column gives the line where each row was drawn or, for the rows below that moved with a split, the line it was followed to at that time.
Later edits have moved many of these lines inside their files, and the runner finds the old text
there, as described above, so a line number can be older than the RTL. Rows m32 to m35 were drawn with
``make mutants-draw ADD=4`` from the RTL of commit ``cae28ab``, after four data rows had left the
table, so the table again holds 15 control and 15 data rows.

Three of the four new rows survived their first run.

* m32 moves bit 4 of the c.j offset in the align predecode from ``i_raw[11]`` to ``i_raw[12]``.
  top_straight passed with it, and the align testbench (align_seed1) fails at cycle 73 on the
  target of a predecoded block.
* m35 turns the case item of c.srai (``2'b01``) into that of c.srli (``2'b00``) in the compressed
  expander. top_straight passed with it, and the decode testbench (dec_seed1) fails at cycle
  10050 on a c.srai.
* m33 sets the default of ``below_mask`` in ``lk_hist_ghist.sv`` to all ones. The loop right
  below it assigns every bit of the mask, because the mask is ``SLOTS`` bits wide and the loop
  runs over all slots, so the default is never seen. The row is listed in
  ``dv/mutants/equivalent.tsv``, and the run proved the synthesized faulty ``lk_hist_ghist`` equal
  to the unchanged RTL. As a check that this proof can fail, the same steps on m06 (with its
  waiver taken away, on a copy of the table) ended not equivalent.

Rows m32 to m35 were also run once from a trial draw on a copy of the table before they were
written to it. The draw is fixed by its random source and the commit, so the rows are the same.

Rows that moved
~~~~~~~~~~~~~~~

The cache unit was split along its stages, and the recovery entries of the history unit went
into a module of their own, so the lines of four rows now lie in another file of the same unit.
Only their file and line columns were changed.

.. list-table::
   :header-rows: 1
   :widths: 8 32 32

   * - Row
     - Drawn at
     - Followed to at the split
   * - m02
     - ``lk_icache.sv:591``
     - ``lk_icache_queue.sv:357``
   * - m04
     - ``lk_icache.sv:342``
     - ``lk_icache_check.sv:83``
   * - m07
     - ``lk_icache.sv:557``
     - ``lk_icache_queue.sv:323``
   * - m13
     - ``lk_hist_ghist.sv:190``
     - ``lk_hist_rec.sv:78``

The text of m13 (``if (!i_rst_n) begin``) still stands once in ``lk_hist_ghist.sv``, but there it
is the reset of the history registers, not the reset of the recovery pointers and exit bits that
the row was drawn on. The runner would have taken that other branch, so the row was followed by
hand into ``lk_hist_rec.sv``. The reset branch of m18 (the P2 result registers of ``lk_btb.sv``)
moved five lines down, to line 229, and because the same text stands four times in that file its
line column was changed to match. It has since moved to line 252 with the update write buffers,
and its column follows it again. It then went with those registers into ``lk_bp_sel.sv`` (line
199), and its file and line columns followed it there. It left the table when that branch came to test the unit's
registered reset (see below). The load of the same registers (m12) was
renamed on the way, so m12 left the table, and m38 was drawn with ``make mutants-draw ADD=1``
from the RTL of ``c2e795a`` to replace it. A run of m18 and m38 alone (``run.sh`` on a table of
the two rows) killed both: m18 with top_interp on an assertion of the RAM wrapper, reached
through the unknown result, and m38 with top_straight on the golden path. Rows m36 and m37 were
drawn with ``draw.sh --add 2`` to replace m23 and m28. m37 survived its top-level run (top_straight), its test column names the decode
testbench, and a run of the decode rows (``run.sh lk_dec``) killed all seven. The other rows whose lines moved inside their own file (m06,
m09, m11, m14, m17, m26, m28) were found by the runner. The text of each stood once in its
file when it was drawn and stands once there now.

Rows that left the table
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 6 12 9 27 46

   * - Row
     - Unit
     - Class
     - Line
     - Reason
   * - m16
     - lk_ftq
     - data
     - ``lk_ftq.sv:141``
     - Line gone. The next-block step moved into the FTQ package with a renamed pointer type,
       and packages are not drawn from.
   * - m19
     - lk_bp_sel
     - data
     - ``lk_bp_sel.sv:126``
     - Line gone. The L0 write was rewritten as a choice between the pair, fill and override
       writes.
   * - m24
     - lk_bp_sel
     - data
     - ``lk_bp_sel_fp.sv:152``
     - Line gone. The near-line mux was rewritten with candidate targets for every slot class.
   * - m29
     - lk_hist
     - data
     - ``lk_hist_updq.sv:118``
     - Line gone. The update queue was rewritten with one queue per table.
   * - m30
     - lk_bp_dir
     - data
     - ``lk_bp_dir.sv:136``
     - Line gone. The base counter step was rewritten with the tagged tables.
   * - m12
     - lk_btb
     - data
     - ``lk_btb.sv:255``
     - Line gone. The target array's P2 result registers moved into lk_bp_sel as ``btb_r``,
       loaded from lk_btb's P1 result.
   * - m23
     - lk_ras_ind
     - control
     - ``lk_ras_ind_table.sv:69``
     - Line gone. The indirect table's write data now goes through the update write buffer.
   * - m28
     - lk_bp_dir
     - control
     - ``lk_bp_dir.sv:108``
     - Line gone. Updates no longer borrow copy 0 for their reads, so the read enable changed.
   * - m17
     - lk_itlb
     - control
     - ``lk_itlb.sv:310``
     - Line gone. The L2 TLB request valid is no longer gated with the reset input, because
       the unit registers its reset and closes its ports from that register.
   * - m18
     - lk_btb
     - control
     - ``lk_bp_sel.sv:199``
     - Line gone. The reset branch of the P2 result registers now tests the unit's registered
       reset, so the text on the raw reset input no longer stands in the file.

Ten rows survived the first run of the first draw, when each row's test was the top-level run of
its unit. Their test column names the unit or cluster test that catches them: the decode and ITLB
testbenches (m03, m05, m08, m15, m26), the interpreter kernel (m23), the update and L0 checks of
the predictor-cluster testbench (m19 and m29, both gone since), and the align testbench (m20,
m21).

Deliberate test bugs
--------------------

The faults in this section are deliberate test bugs. They are not part of the mutant draw, they
are not rows of ``dv/mutants/mutants.tsv``, and they count toward no mutant figure. Each one breaks
exactly the behaviour that one directed test was written for, to show that the test can fail at
all. They are kept in ``dv/mutants/test_bugs.tsv`` in the same columns as the mutant table, and
``make test-bugs`` runs them with ``dv/mutants/run.sh`` on copies under ``build/test_bugs/``
(``TEST_BUG_JOBS`` copies at a time, two by default, and ``TEST_BUG_UNITS`` to pick rows by
unit). As for a mutant, each test first runs on an unchanged copy, and only a failure through the
testbench counts. A build error or a wall-clock time-out never does.

``make test-bugs`` on commit ``e6c06d4`` ran all twenty rows in one run. Every test passed on an
unchanged copy and failed on each of its bugs through the testbench, in 59 s for the faulted
copies. Earlier, ``make test-bugs`` on the RTL of commit ``db2e000`` passed the tests of the first
four rows on unchanged copies and failed each of them on its bug, in 80 s. Every test failed
through its own check, and ``top_dispatch_pairs`` also through the reference model.

.. list-table::
   :header-rows: 1
   :widths: 6 18 22 16 18 20

   * - Bug
     - Line
     - Old text
     - New text
     - Test
     - What the test reported
   * - t01
     - ``lk_hist.sv:330``, the L0-off bit ignored
     - ``assign o_l0_enable       = !fectl_r[FECTL_L0_OFF];``
     - ``assign o_l0_enable       = 1'b1;``
     - ``top_fectl_mid_l0``
     - Failed: "block 00800002e0 written without a correction while the L0 is off" at cycle
       2233, 228 such errors (``lk_meet_mon``)
   * - t02
     - ``lk_hist.sv:332``, the prefetch-off bit ignored
     - ``assign o_prefetch_enable = !fectl_r[FECTL_PREFETCH_OFF];``
     - ``assign o_prefetch_enable = 1'b1;``
     - ``top_fectl_mid_prefetch``
     - Failed: "probe of line 002000053 taken while prefetch is off" at cycle 2925, 63 such
       errors (``lk_meet_mon``)
   * - t03
     - ``lk_itlb.sv:390``, every sfence.vma flushes every entry
     - ``if (sfence_kill[e] || fill_kill[e]) begin``
     - ``if (sfence || fill_kill[e]) begin``
     - ``top_sfence_spare``
     - Failed: ``spared_by_va``, ``spared_by_asid`` and ``spared_by_both``, each required, were
       reached 0 times, and the L2 TLB model refused 180 requests such as one for VPN 0040601
       ASID 5, which its newest leaf covers
   * - t04
     - ``lk_ras_ind_table.sv:180``, the indirect table never hits
     - ``p2_result_r[k].hit <= p1_read_r[k] && (match != '0);``
     - ``p2_result_r[k].hit <= 1'b0;``
     - ``top_dispatch_pairs``
     - Failed: 368 of the 400 dispatches in the measured window mispredicted, where none may
       be, and the reference model found 2,661 of 19,530 lookups different

   * - t05
     - ``lk_hist.sv:212``, the stack action of align and decode redirects ignored
     - ``winner.ras_op      = internal.ras_op;``
     - ``winner.ras_op      = RAS_NONE;``
     - ``top_callret``
     - Failed: "state recovered after the align redirect of cycle 1123 (restart 0080000240,
       FTQ 6.0): stack pointer 0 expected 1; stack[1] 0000000000 expected 0080000046" at
       cycle 1166 (``lk_be_bfm`` with ``lk_recover_mon``)
   * - t06
     - ``lk_hist_ghist.sv:237``, the history pointer restored one bit ahead
     - ``ptr_r    <= restored.snap.ptr;``
     - ``ptr_r    <= restored.snap.ptr + 1'b1;``
     - ``top_callret``
     - Failed: "state recovered after the redirect of cycle 1056 (RD_TRAP ftq 0.0 slot 1)
       (restart 0000000080000068): history pointer 1 expected 0" at cycle 1059
       (``lk_be_bfm`` with ``lk_recover_mon``)
   * - t07
     - ``lk_icache.sv:112``, ``rready`` closed one cycle early, so it is open in E
     - ``assign o_axi_rready = open_r && axi_rready;``
     - ``assign o_axi_rready = i_rst_n && axi_rready;``
     - ``top_reset_traffic``
     - Failed: "rready during reset" (``lk_ifu_mon``). On the copy of ``eab398a`` it also gave
       "R beat taken in R+6" at the edge that ends E (``lk_reset_traffic_mon``)
   * - t08
     - ``lk_ifu.sv:392``, ``arvalid`` closed one cycle late, so it is open in R
     - ``assign o_axi_arvalid      = i_rst_n && icache_arvalid;``
     - ``assign o_axi_arvalid      = icache_arvalid;``
     - ``top_reset_traffic``
     - Failed: "arvalid while i_rst_n is low" (``lk_ifu_mon``). On the copy of ``eab398a`` it
       also gave "o_axi_arvalid high in R" (``lk_reset_traffic_mon``), on the AR that waited
       from R-1
   * - t16
     - ``redirect_meet_target.S:74``, the old target left as it was, so align raises nothing
       behind the stale jump
     - ``sw s6, 0(a1)``
     - ``sw s5, 0(a1)``
     - ``top_redirect_meet_target``
     - Failed: "meeting dec_after_align reached 0 times, fewer than the 10 required", with
       ``be_on_wrong_target`` at 530
   * - t17
     - ``lk_be_bfm.sv:508``, the plusarg of the wrong-target aim misspelt, so the back end aims
       at nothing
     - ``void'($value$plusargs("AT_WRONG_TARGET=%d", at_wrong_target));``
     - ``void'($value$plusargs("AT_WRONG_TARGETS=%d", at_wrong_target));``
     - ``top_redirect_meet_target``
     - Failed: "meeting be_on_wrong_target reached 0 times, fewer than the 100 required", with
       ``dec_after_align`` at 41

   * - t09
     - ``tb_lk_itlb.sv:356``, the ITLB model fills the entry after the one the victim counter
       names
     - ``return victim;``
     - ``return (victim + 1) % ITLB_ENTRIES;``
     - ``itlb_seed1``
     - Failed: "port 0 va_hi 0 vpn 0003000 (leaf level 0 asid 5 g 0, priv 1, asid 5): miss,
       expected a hit" at cycle 41962, the first fill by the counter, 46 errors
   * - t10
     - ``tb_lk_itlb.sv:370``, the ITLB model's victim counter never advances
     - ``victim = (victim + 1) % ITLB_ENTRIES;``
     - ``victim = victim;``
     - ``itlb_seed1``
     - Failed: "vpn 0003001 ... miss, expected a hit" at cycle 41986, the second fill by the
       counter, 1,718 errors, among them 16 misses whose request count the model got wrong
   * - t11
     - ``tb_lk_itlb.sv:355``, the ITLB model passes over invalid entries once the counter has
       been used
     - ``for (int i = 0; i < ITLB_ENTRIES; i++) if (!slot_valid[i]) return i;``
     - ``for (int i = 0; i < ITLB_ENTRIES; i++) if (!slot_valid[i] && victim_fills == 0) return i;``
     - ``itlb_seed1``
     - Failed: "vpn 0003038 (miss ...): hit, expected a miss" at cycle 43493, after the sfence
       of three entries, and the count of fills to a lower invalid entry (1 of 3), 46 errors
   * - t12
     - ``tb_lk_itlb.sv:343``, the ITLB model installs misaligned superpage leaves
     - ``return !r.fault && r.level != 2'd0 && (r.ppn & mask) != '0;``
     - ``return 1'b0;``
     - ``itlb_seed1``
     - Failed: "vpn 7f9ed9a (leaf level 2 asid 5 g 0 ...): fault FAULT_PAGE, expected
       FAULT_NONE" at cycle 4390, in the first Sv39 phase, 3,610 errors
   * - t13
     - ``tb_lk_itlb.sv:481``, the ITLB model lets a misaligned leaf cover a miss in its response
       cycle
     - ``if (!l2_resp_valid || in_sfence_cycle || misaligned(l2_resp)) return 0;``
     - ``if (!l2_resp_valid || in_sfence_cycle) return 0;``
     - ``itlb_seed1``
     - Failed: "L2 request for VPN 00009a0 without a miss" at cycle 43850, one for each of the
       four directed cases, and the count of misses under a misaligned leaf
   * - t14
     - ``tb_lk_itlb.sv:354``, the ITLB model ignores an overlapping entry
     - ``for (int i = 0; i < ITLB_ENTRIES; i++) if (slot_valid[i] && overlaps(slots[i], e)) return i;``
     - ``for (int i = 0; i < ITLB_ENTRIES; i++) if (1'b0) return i;``
     - ``itlb_seed1``
     - Failed: "vpn 0003050 (miss ...): hit, expected a miss" at cycle 43631, in the overlap
       rounds, and the count of fills over an overlapping entry (0 of 1), 9 errors
   * - t15
     - ``tb_lk_itlb.sv:1393``, no redirect before the lookups that follow a misaligned leaf
     - ``send_redirect(branch);``
     - ``step();``
     - ``itlb_seed1``
     - Failed: "VPN 0000812 under a misaligned leaf hit after the redirect" at cycle 43860, the
       requested page and the one missed in the response cycle in each of the four cases (8
       errors), and the count of lookups after the redirect

   * - t18
     - ``tb_pred.sv:162``, the update queue shown no direction room while a full FTQ holds the
       lookups
     - ``.i_dir_room         (dir_upd_room),``
     - ``.i_dir_room         (dir_upd_room && !ftq_stall),``
     - ``pred_cluster_s1``
     - Failed: "direction write of block 0080003012 waited in cycle 3531 with room and no lookup
       in the way" at cycle 3533, 6,114 such breaks (``lk_upd_room_mon``). Every other check of
       the run passed
   * - t19
     - ``tb_pred.sv:163``, the update queue shown target-array room in every cycle
     - ``.i_btb_room         (btb_upd_room),``
     - ``.i_btb_room         (1'b1),``
     - ``pred_cluster_s1``
     - Failed: "target-array update started without room" at cycle 1245, 114 breaks
       (``lk_upd_room_mon``), and the reference model reported 113 mismatches
   * - t20
     - ``lk_upd_room_mon.sv:255``, the checker takes a two-row buffer for one row deep
     - ``if (held_row[b].valid && back_row[b].valid && held_row[b].row != back_row[b].row)``
     - ``if (back_row[b].valid)``
     - ``pred_cluster_s1``
     - Failed: "target-array room is high with a buffer at its depth" at cycle 1049, 1,192
       breaks (``lk_upd_room_mon``)

Rows t09 to t15 are faults of the ITLB testbench, not of the RTL. Rows t09 to t14 each make its
model wrong about one replacement or misaligned-leaf rule, so the unchanged design must fail the
test, which shows that the test holds the design to that rule. Row t15 leaves out the redirect
that clears the fault records, so the records of a misaligned leaf still answer when the test
requires a miss, which shows that the check of those lookups can see a hit. No row shows the
check that a misaligned leaf's page fault answers in the cycle after its response: a fault in
the model cannot make a correct design answer late, so that check has only been seen to pass.
``make
test-bugs TEST_BUG_UNITS=tb_lk_itlb`` on the testbench of commit ``a7a5145`` ran the seven rows
in 13 s, after ``itlb_seed1`` passed on its unchanged copy, and failed the test on each of them
with the reports given in the rows.

Rows t05 and t06 were added with the whole-state check of the recovered history and stack.
``make test-bugs TEST_BUG_UNITS=lk_hist`` on commit ``9d5ea4b`` ran rows t01, t02, t05 and t06
in 88 s. Each test passed on its unchanged copy and failed on its bug, t01 and t02 with the first
reports given in the table and t05 and t06 with the ones in their rows. In t05 the recovery after
the align redirect of the first call to 0x240 left out the call's push. In t06 every recovery
moves the pointer one bit further from the count of history bits, while reads and writes of the
history stay consistent with each other. With the whole-state check taken out of the faulty
copies (``u_be.recover`` left unset), top_callret passed on both bugs, so the first-block check
and the other checkers do not see them. ``make test-bugs`` on commit ``b8e0eca`` then ran all
six rows in 135 s and failed every test on its bug, after each had passed on its unchanged copy.

Rows t07 and t08 shift the closing of one AXI handshake by a cycle. They were added with
``top_reset_traffic``, which at first failed on the unchanged design because two of the
design's assertions fired on the retire and the R beat offered in E, so ``make test-bugs``
could judge neither row. They were then run by hand, each on a copy of commit ``eab398a`` with
its line changed, against a run of the unchanged commit. Each faulty copy failed on the reports
given in its row, which the unchanged run did not give. The two assertions now judge their
antecedents only out of reset, and the unchanged run passes. ``lk_ifu_mon`` catches t07 in
every run with a reset, since it requires ``rready`` low in E whether or not a beat is offered.
t08 is caught only when an AR is pending in R. With ``arready`` low in 50% of cycles it was
missed, and at 80% it was caught by an AR raised in R itself, which the ports of a correct
design cannot show. The run therefore holds ``arready`` low in 95% of cycles and requires an
AR waiting from R-1 (``+REQUIRE_RESET_AR``), and with that t08 was caught. ``make test-bugs
TEST_BUG_UNITS="lk_icache lk_ifu"`` on commit ``2614a0b``, after the assertion fix, ran both
rows in 45 s. The test passed on its unchanged copy and failed on each bug.

Rows t16 and t17 are faults in the stimulus of ``top_redirect_meet_target``, not in the RTL. Each
takes away one of the two meetings that the run was written for, the align redirect behind a stale
jump (t16) and the back-end redirect aimed at the stale jump's bundle (t17), and shows that the run
fails with its own message when the meeting is not reached. t17 also shows that without the aim no
back-end redirect meets such a bundle in this program at seed 53. Neither row shows that the run
catches a decoder that keeps its redirect after the back end's or drops it after align's, and no RTL
row for that has been run. ``make test-bugs TEST_BUG_UNITS=tb`` on commit ``7bb5cb6`` ran both rows,
whose unit is ``tb``, in 41 s. The test passed on its unchanged copy (``be_on_wrong_target`` 438,
``dec_after_align`` 46) and failed on each bug.

Rows t18 to t20 were added with the room-rule checker of the table updates. They break the
testbench, not the design. t18 hides the direction room from the update queue whenever the FTQ is
full, so the queue holds its direction writes while the lookups wait, as an update path that waits
for held lookups would. t19 lets the queue start target-array writes that its unit refused, and
t20 puts the wrong depth into the checker itself. ``make test-bugs TEST_BUG_UNITS="tb_pred
lk_upd_room_mon"`` ran the three rows in 44 s on commit ``28fdc01``, where they were numbered t09
to t11, and in 37 s on the merge ``1d49042``, each time after the kernels were built. The test
passed on its unchanged copy and failed on each bug with the reports in the table, the same in
both runs. In t18 no other check of ``tb_pred`` noticed the held writes.

The first four bugs were also run on two earlier designs, ``1818e01`` and, for the first three,
``a262f60`` (lines 276, 278 and 377), and failed there in the same way. The fourth was also run
on a copy of the indirect-table work alone, with the same result.

Three more deliberate test bugs show that the corner counts of the reference model can fail the
runs that require them. They change a copy of the model, of the predictor testbench or of a
directed program rather than a line of RTL, so they are not rows of ``dv/mutants/test_bugs.tsv``
and ``make test-bugs`` does not run them. Each was run once by hand with the arguments of its
test: c01 on a copy of the program beside the original, removed afterwards, and c02 and c03 on
copies in the build folder named by file lists of their own.

.. list-table::
   :header-rows: 1
   :widths: 8 36 16 40

   * - Bug
     - Change in the copy
     - Test
     - What the test reported
   * - c01
     - ``ind_fallback.S``: the second of the three passes leaves ``s3`` at 0, so the long
       conditional is never taken there (the program's own sums changed to match)
     - ``top_ind_fallback``
     - Failed: "meeting ind_over_cond reached 0 times, fewer than the 1 required" at cycle
       10685, with ``zero_sel_fills`` still 775
   * - c02
     - ``tb_pred_pkg.sv``: ``AGE_HOPS`` 0, so the aging gadget's block follows the loop exit
       directly and its lookup's snapshot and link depend on whether the exit redirected
     - ``pred_cluster_aging``
     - Failed: "aging gadget never aged u in T1" and the same for T2 (0 each, T3 3, T4 6)
   * - c03
     - ``lk_pred_model.sv``: a fill counts for ``zero_sel_fills`` only when the entry read has
       its valid bit set, which an all-zero entry never has
     - ``top_ind_fallback``
     - Failed: "meeting zero_sel_fills reached 0 times, fewer than the 1 required", with
       ``ind_over_cond`` still 16 and 0 lookups different from the model
