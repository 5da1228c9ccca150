Code coverage
=============

Line and branch coverage of the design is measured with Verilator, because the team's simulator
counts neither. The top-level testbench and the unit testbenches are built a second time with
coverage counters in the RTL, every test of the coverage lists is run once, and the data of all
runs is merged with ``verilator_coverage``. The figures below were measured by ``make coverage``
on the RTL before the flip engine, the maintenance jobs, the patrol, the power manager and the
telemetry unit landed. They have not been measured again since, so they describe that earlier
RTL and say nothing of the new units.

Build
-----

The coverage build takes the options of the normal Verilator build of ``dv/tb/run_top.sh`` plus
the following:

* ``--coverage-line``, which in Verilator also counts both arms of every ``if``, ``case`` item
  and ``?:`` (the branch points), and ``--coverage-user`` for the cover properties of the
  checkers. Toggle and expression coverage are off.
* ``dv/cov/coverage.vlt``, which turns coverage off in ``dv/tb``, ``dv/model`` and ``dv/chk``,
  so only ``rtl/`` is counted.
* C++ at ``-O1`` instead of ``-O2``, compiled by two jobs for the top level. The unit
  testbenches are built two at a time on one job each.

``COVERAGE=1 bash dv/tb/run_top.sh TEST SEED verilator`` runs one top-level test in this build.
The model goes to its own folder under ``build/top/verilator/``, so it never replaces the normal
Verilator build, and each run writes ``coverage.dat`` into ``build/top/coverage/TEST.SEED/``.
Without ``COVERAGE`` the script behaves as before.

The top-level coverage model compiled in 197 s on a quiet machine and in 226 s under a load
average of about 25, when the normal build (``-O2``, four jobs) took 245 s. In the latest run,
on a machine shared with other work, it took 479 s. The unit testbenches build and run in 34 to
57 s each, except ``tb_pv``, which takes about 6 minutes.

Running
-------

``make coverage`` runs ``dv/cov/run.sh``. It builds the top-level model with the first test,
runs the remaining tests of ``dv/cov/cov_tests.txt`` two at a time, then builds and runs the unit
testbenches of ``dv/cov/cov_units.txt``. It fails if any test fails or leaves no data. The
results go to ``build/coverage/``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``results.txt``, ``unit_results.txt``
     - verdict and run time of each test
   * - ``top.dat``, ``merged.dat``
     - merged data of the top-level tests, and of the top-level and unit tests
   * - ``summary_top.txt``, ``summary.txt``
     - points hit per RTL file, the cover properties, the points never hit, and the points hit
       in some module variants only
   * - ``report_top.txt``, ``report_merged.txt``
     - Verilator's own summary
   * - ``annotated/``
     - every RTL file with the count of each point (``%000000`` marks a point never hit)

In the latest run the top-level model and its first test took 479 s, and the other 33
top-level runs about 48 s after it (error_rate about 26 s, weights_verify 17 s). The unit builds
and runs took 436 s, so the whole target took about 16 minutes.

The list holds 34 runs of 29 tests of ``dv/tb/top_tests.txt``. reset_after_move is left out,
because it fails (no gap move is built) and a failing run fails the target. write_fail_limit was
left out for the same reason when these figures were taken. It has passed since the sequencer was
mended, and its program takes the same path as write_fail. The ordering and stress tests of the test plan (age_restore, fill_ladder,
zero_strobes and the others added with them) were not added to the list, and the figures below
do not include them. Of the unit testbenches, all six build and pass under Verilator without a
change to the RTL or the testbenches. Five are in the list. ``tb_models`` is left out because it
tests only the macro and budget models and holds no design code.

How points are counted
~~~~~~~~~~~~~~~~~~~~~~

Verilator puts a line point on each block of statements, not on each line, and none on a
continuous assignment. An ``assign`` with ``?:`` only gets branch points for its arms, and a
file made of assignments and instances gets no point at all (``lzf_pcmc.sv``,
``lzf_axi_burst.sv`` and the packages). ``lzf_clk_gate.sv`` has no point either. So the 317 line
points stand for about 7,000 lines of RTL, and a high percentage here says less than it would in
a statement-level tool.

``cov_summary.py`` counts a point once per place in the source (file, line, column, kind). The
point is hit when any instance, any module variant or any test hit it. Verilator's own summary
instead counts each module variant separately (481 of 483 line and 434 of 440 branch points for
the top-level tests). The difference matters for ``lzf_reg``, which has only two line and two
branch points but 78 variants at the top level. A register whose enable never rises shows up
only in the list of points hit in some variants only, under its instance name, or under the
variant name of that build where several instances share a variant (``REF_TABLEn`` and the
region codes of lzf_read_ref share one, ``SLEEP`` and ``AGE_THRESH1`` another).

Results
-------

Points hit of total, per RTL file, for the 34 top-level runs alone and with the five unit
testbenches added:

.. list-table::
   :header-rows: 1

   * - File
     - Line, top level
     - Branch, top level
     - Line, all tests
     - Branch, all tests
   * - lzf_age_order.sv
     - 2/2
     - 2/2
     - 2/2
     - 2/2
   * - lzf_axi_beat.sv
     - 2/2
     - 4/4
     - 2/2
     - 4/4
   * - lzf_axi_rd.sv
     - 33/33
     - 41/42 (97.6%)
     - 33/33
     - 41/42 (97.6%)
   * - lzf_axi_wr.sv
     - 20/20
     - 30/30
     - 20/20
     - 30/30
   * - lzf_bch_bm.sv
     - 11/11
     - 12/12
     - 11/11
     - 12/12
   * - lzf_bch_chien.sv
     - 10/10
     - 8/8
     - 10/10
     - 8/8
   * - lzf_cur_sched.sv
     - 42/43 (97.7%)
     - 39/40 (97.5%)
     - 42/43 (97.7%)
     - 39/40 (97.5%)
   * - lzf_dec_front.sv
     - 22/22
     - 2/2
     - 22/22
     - 2/2
   * - lzf_fifo.sv
     - 1/1
     - 2/2
     - 1/1
     - 2/2
   * - lzf_line_buf.sv
     - 28/28
     - 28/28
     - 28/28
     - 28/28
   * - lzf_line_dec.sv
     - 9/9
     - 6/6
     - 9/9
     - 6/6
   * - lzf_line_enc.sv
     - 10/10
     - 2/2
     - 10/10
     - 2/2
   * - lzf_macro_port.sv
     - 8/8
     - 6/6
     - 8/8
     - 6/6
   * - lzf_op_arb.sv
     - 6/6
     - 6/6
     - 6/6
     - 6/6
   * - lzf_pv_ladder.sv
     - 2/2
     - 4/4
     - 2/2
     - 4/4
   * - lzf_pv_popcount.sv
     - 8/8
     - none
     - 8/8
     - none
   * - lzf_pv_seq.sv
     - 32/33 (97.0%)
     - 36/38 (94.7%)
     - 32/33 (97.0%)
     - 37/38 (97.4%)
   * - lzf_ram.sv
     - 2/2
     - 2/2
     - 2/2
     - 2/2
   * - lzf_read_ref.sv
     - 6/6
     - 4/4
     - 6/6
     - 4/4
   * - lzf_reg.sv
     - 2/2
     - 2/2
     - 2/2
     - 2/2
   * - lzf_regs.sv
     - 45/45
     - 20/20
     - 45/45
     - 20/20
   * - lzf_rst_sync.sv
     - 1/1
     - 2/2
     - 1/1
     - 2/2
   * - lzf_wear_lvl.sv
     - 13/13
     - 10/10
     - 13/13
     - 10/10
   * - Total
     - 315/317 (99.4%)
     - 268/272 (98.5%)
     - 315/317 (99.4%)
     - 269/272 (98.9%)

Of the cover properties in the checkers, ``c_write_fail`` (a program that ends over the
retirement limit) is hit once at the top level, by write_fail, and 16 times by the unit testbench
of the sequencer. ``c_fill_retry`` (a fill read retried on the ladder) is hit only by that unit
testbench, 7 times, because fill_ladder is not in the top-level list.

Uncovered regions
-----------------

The parts that are not built (the subblock flip engine, gap moves, retirement jobs, scrub,
refresh, migration and the power manager) have no RTL, so they cannot show up as uncovered
points. They are missing all the same. The holes below are in the RTL that exists, by unit, with
the feature they belong to. Line numbers are those of the current sources.

Test holes at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests ref_buckets, ladder_saturate, slot_32768, weights_verify, write_fail and mixed_decode
were written for the holes of the previous measurement. On the same RTL the 28 earlier runs alone
reach 302 line and 265 branch points at the top level, and the six tests add the rest of
``lzf_regs`` (reads and writes of ``PV_LIMITS``, ``CUR_WEIGHT``, ``SCRUB``, ``SLEEP``, ``EPOCH``,
``AGE_THRESHn``, ``WEAR_THRESHn``, ``VERIFY_LO``, ``VERIFY_HI`` and ``REF_TABLEn``, and an
unmapped read), the grant to slot 32,768 in lzf_wear_lvl, the holding register of lzf_line_dec,
and ``c_write_fail``. lzf_pv_ladder and lzf_read_ref, which the previous measurement listed,
were already fully reached by the 28 earlier runs on the current RTL, so ladder_saturate and
ref_buckets add checks of the codes on the macro port there rather than points. One hole is left:

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Unit and place
     - What is not reached
     - Test that would reach it
   * - lzf_pv_seq line 654
     - The first verify sense of a round is always taken in the cycle it is offered, because the
       macro port was always free by then. tb_pv covers the wait with its own port model. This
       may be unreachable at the top level, since the arbiter starts a job only when the port can
       issue.
     - The macro model holding ``mac_ready`` low (its power-up) for some cycles just after a
       job has started.

Structural points
~~~~~~~~~~~~~~~~~

These points are not expected to be hit by any test:

* ``default`` arms of complete ``case`` statements: lzf_cur_sched line 607 and lzf_pv_seq line
  688.
* ``lzf_reg`` instances whose enable was high in every cycle of every run (``u_sweep`` in
  lzf_read_ref), and ``u_rewrite`` in lzf_wear_lvl, which only software restoring a ``REWRITE``
  record or the in-place rewrite (not built) would load.

Not decided
~~~~~~~~~~~

No test, unit or top level, reaches these, and whether a test could was not worked out:

* lzf_axi_rd line 382: a decoded line arriving for the slot whose line-buffer copy is still in
  the stage register (the ``?:`` arm with ``dec_stage_hit``).
* lzf_cur_sched line 585: a phase with no cells to pulse, which goes from the request straight
  to the return state.
* lzf_pv_seq line 684: in every run the popcount of ``PV_COUNT`` was valid in its first cycle,
  so the wait arm was never taken.
