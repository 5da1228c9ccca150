Code coverage
=============

Line and branch coverage of the design is measured with Verilator, because the team's simulator
counts neither. The top-level testbench and the unit testbenches are built a second time with
coverage counters in the RTL, every test of the coverage lists is run once, and the data of all
runs is merged with ``verilator_coverage``. The figures below were measured by ``make coverage``.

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

The top-level coverage model compiled in 197 s on a quiet machine and in 226 s on the same
machine under a load average of about 25. The normal build (``-O2``, four jobs) took 245 s under
that load, so coverage no longer costs much. The 30 minutes seen once before were not
reproduced. The unit testbenches build and run in 25 to 35 s each, except ``tb_pv``, which
takes about 3 minutes.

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

From a clean build under that load the top-level model took 226 s and the 28 top-level runs
49 s (error_rate alone about 20 s). The unit builds and runs took 239 s. With the top-level model
already built, the whole target took 4 min 36 s.

Every test of ``dv/tb/top_tests.txt`` runs under Verilator and is in the list, except
reset_after_move. It fails under Verilator as on the team's simulator, for its known reason (no
map change happens because gap moves are not built), and a failing run does not count. Of the unit testbenches, all six build and pass under Verilator without a change
to the RTL or the testbenches. Five are in the list. ``tb_models`` is left out because it tests
only the macro and budget models and holds no design code.

How points are counted
~~~~~~~~~~~~~~~~~~~~~~

Verilator puts a line point on each block of statements, not on each line, and none on a
continuous assignment. An ``assign`` with ``?:`` only gets branch points for its arms, and a
file made of assignments and instances gets no point at all (``lzf_pcmc.sv``,
``lzf_axi_burst.sv`` and the packages). ``lzf_clk_gate.sv`` has no point either. So the 310 line
points stand for about 7,000 lines of RTL, and a high percentage here says less than it would in
a statement-level tool.

``cov_summary.py`` counts a point once per place in the source (file, line, column, kind). The
point is hit when any instance, any module variant or any test hit it. Verilator's own summary
instead counts each module variant separately (450 of 466 line and 393 of 420 branch points for
the top-level tests). The difference matters for ``lzf_reg``, which has only two line and two
branch points but 78 variants at the top level. A register whose enable never rises shows up
only in the list of points hit in some variants only, under its instance name, or under the
variant name of that build where several instances share a variant (``REF_TABLEn`` and the
region codes of lzf_read_ref share one, ``SLEEP`` and ``AGE_THRESH1`` another).

Results
-------

Points hit of total, per RTL file, for the 28 top-level runs alone and with the five unit
testbenches added:

.. list-table::
   :header-rows: 1

   * - File
     - Line, top level
     - Branch, top level
     - Line, all tests
     - Branch, all tests
   * - lzf_axi_beat.sv
     - 2/2
     - 4/4
     - 2/2
     - 4/4
   * - lzf_axi_rd.sv
     - 34/34
     - 44/46 (95.7%)
     - 34/34
     - 44/46 (95.7%)
   * - lzf_axi_wr.sv
     - 20/20
     - 26/26
     - 20/20
     - 26/26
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
     - 35/36 (97.2%)
     - 35/36 (97.2%)
     - 35/36 (97.2%)
     - 35/36 (97.2%)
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
     - 30/30
     - 30/30
     - 30/30
     - 30/30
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
   * - lzf_pv_popcount.sv
     - 8/8
     - none
     - 8/8
     - none
   * - lzf_pv_seq.sv
     - 34/35 (97.1%)
     - 35/38 (92.1%)
     - 34/35 (97.1%)
     - 37/38 (97.4%)
   * - lzf_ram.sv
     - 2/2
     - 2/2
     - 2/2
     - 2/2
   * - lzf_read_ref.sv
     - 6/7 (85.7%)
     - 5/6 (83.3%)
     - 6/7 (85.7%)
     - 5/6 (83.3%)
   * - lzf_reg.sv
     - 2/2
     - 2/2
     - 2/2
     - 2/2
   * - lzf_regs.sv
     - 32/45 (71.1%)
     - 16/18 (88.9%)
     - 45/45
     - 18/18
   * - lzf_rst_sync.sv
     - 1/1
     - 2/2
     - 1/1
     - 2/2
   * - lzf_wear_lvl.sv
     - 11/11
     - 7/8 (87.5%)
     - 11/11
     - 8/8
   * - Total
     - 294/310 (94.8%)
     - 252/262 (96.2%)
     - 307/310 (99.0%)
     - 257/262 (98.1%)

Of the cover properties in the checkers, ``c_write_fail`` (a program that ends over the
retirement limit) is never hit at the top level. The unit testbench of the sequencer hits it
15 times.

Uncovered regions
-----------------

The parts that are not built (the subblock flip engine, gap moves, retirement jobs, scrub,
refresh, migration and the power manager) have no RTL, so they cannot show up as uncovered
points. They are missing all the same. The holes below are in the RTL that exists, by unit, with
the feature they belong to. Line numbers are those of the current sources.

Test holes at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~

These are reachable through the ports and a user of the block relies on them, but no top-level
test reaches them.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Unit and place
     - What is not reached
     - Test that would reach it
   * - lzf_read_ref (``offset_code``, lines 164 to 167), lzf_regs variant of ``REF_TABLEn``,
       lzf_read_ref ``u_codes``
     - No region ever leaves age bucket 0 and wear bucket 0, so the per-region reference codes
       are never reloaded, and no ladder offset saturates at 0 or 63. ``REF_TABLEn``, ``EPOCH``,
       ``AGE_THRESHn`` and ``WEAR_THRESHn`` are never written at the top level, and ``PCOUNTn``
       and ``AGEn``, which lzf_read_ref holds, are never read (the last arm of the read-data
       select, lzf_regs line 444). tb_arb covers the reload, and no test reaches the saturation.
     - A reference-bucket test: small ``EPOCH`` and thresholds, distinct ``REF_TABLEn`` entries,
       enough programs in one region to cross a wear threshold, then check ``mac_cmd_refs`` of
       every read sense against the expected bucket and read ``PCOUNTn`` and ``AGEn``. Add ladder
       offsets of -63 and +63 to retry_ladder on lines whose codes sit near the ends.
   * - lzf_wear_lvl line 239
     - A grant to slot 32,768, which the specification places in region 31, never happens.
       reset_mid_traffic sets GAP but never touches the line whose base slot is 32,767.
     - GAP below 32,768 and the line with base slot 32,767 (LA 32,767 - START), with region 31 at
       t=4, written and read back. The end-of-test check then finds the line in row 32,768 with
       the t=4 format.
   * - lzf_regs lines 393 to 405 (all but 395, 396 and 404), the ``lzf_reg`` instances ``u_pv_limits``, ``u_cur_weight``,
       ``u_verify_lo``, ``u_verify_hi``, ``u_scrub``, ``u_sleep``, ``u_epoch``
     - The top-level tests never read or write ``PV_LIMITS``, ``CUR_WEIGHT``, ``SCRUB``,
       ``SLEEP``, ``EPOCH``, ``AGE_THRESHn``, ``WEAR_THRESHn``, ``VERIFY_LO``, ``VERIFY_HI`` or
       ``REF_TABLEn``. tb_regs covers their fields, but no test runs traffic on values other than
       the reset values, so the current check never sees other weights or request limits, and
       program-and-verify never runs with other verify references or round limits.
     - budget_stress with non-default ``CUR_WEIGHT`` (weights and ``MAX_REQUEST``), and a
       program test with tighter ``VERIFY_LO``/``VERIFY_HI`` and lower ``PV_LIMITS`` rounds.
   * - lzf_pv_seq cover ``c_write_fail``
     - No program ends over the retirement limit at the top level, so B SLVERR for a program left
       uncorrectable by stuck cells and the ``WRITE_FAIL`` cause are not tested end to end.
     - Stuck cells injected in the macro model on one row beyond what the code corrects, with
       no spare (``SPARE_PTR`` 64): B SLVERR and ``WRITE_FAIL``. Within the code: B OKAY and
       ``WRITE_FAIL``.
   * - lzf_line_dec, ``lzf_reg`` instance ``u_hold``
     - A clean line and a corrected line never leave the decoder in the same cycle at the top
       level, so the holding register is never loaded. tb_codec covers it.
     - perf_corrected or timing with a stream mixing clean and corrected lines at tSENSE 2.
   * - lzf_pv_seq lines 633 and 651
     - The fill read and the first verify sense of a round are always taken in the cycle they
       are offered, because the macro port was always free by then. tb_pv covers the wait with
       its own port model. This may be unreachable at the top level, since the arbiter starts a
       job only when the port can issue.
     - The macro model holding ``mac_ready`` low (its power-up) for some cycles just after a
       job has started.

Structural points
~~~~~~~~~~~~~~~~~

These points are not expected to be hit by any test:

* ``default`` arms of complete ``case`` statements: lzf_cur_sched line 505 and lzf_pv_seq line
  685.
* lzf_axi_rd line 587: saturation of the 12-bit R pacing counter.
* ``lzf_reg`` instances whose enable was high in every cycle of every run (``u_sweep`` in
  lzf_read_ref), and ``u_rewrite`` in lzf_wear_lvl, which only software restoring a ``REWRITE``
  record or the in-place rewrite (not built) would load.

Not decided
~~~~~~~~~~~

No test, unit or top level, reaches these, and whether a test could was not worked out:

* lzf_axi_rd line 369: a decoded line arriving for the slot whose line-buffer copy is still in
  the stage register (the ``?:`` arm with ``dec_stage_hit``).
* lzf_cur_sched line 483: a phase with no cells to pulse, which goes from the request straight
  to the return state.
* lzf_pv_seq line 681: in every run the popcount of ``PV_COUNT`` was valid in its first cycle,
  so the wait arm was never taken.
