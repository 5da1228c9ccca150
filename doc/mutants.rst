Mutants
=======

The rows of ``dv/mutants/mutants.tsv`` are deliberate test bugs. Each is a one-line fault that
``dv/mutants/run.sh`` applies to a copy of the source tree, never to the product, and no switch
in the RTL selects one. A row names two tests: the unit test of the file (a ``make`` target) and
a top-level test whose stimulus reaches the mutated line. Both must catch the fault, so a row is
killed only when its unit test and its top-level test each report a failure. A test catches a
mutant when it reports FAIL, including on its own cycle watchdog, or when an assertion or
``$error`` fires in simulation. A build error is never a catch. No run is held to a wall-clock
limit, so a loaded machine cannot change a verdict: every testbench ends on its own cycle
watchdog.

``make mutants`` runs every row of the units listed in ``dv/mutants/ci_units.txt``, one row per
core (``MUTANT_JOBS`` sets another count), and fails unless every row is killed. It prints one
line per row with the verdict of each test and of the row, and writes the same table to
``build/mutants/results.tsv``. The logs of each row stay in ``build/mutants/logs/m<row>``.
``dv/mutants/run.sh <build folder> <jobs> <row> ...`` runs only the rows given.

Table
-----

.. list-table::
   :header-rows: 1

   * - Column
     - Contents
   * - id
     - Row number, never reused (the header line ``# last row`` keeps the last one drawn)
   * - unit
     - Unit of ``dv/mutants/units.tsv`` the row was drawn for
   * - class
     - ``control`` or ``data`` (see below)
   * - file, line
     - The mutated file and the line number at the draw
   * - old text, new text
     - The statement as drawn (leading space removed) and its mutated form
   * - unit test
     - ``make`` target of the unit testbench, or ``-`` for the top module, which has none
   * - top-level test
     - Test of ``dv/tb/top_tests.txt`` or ``dv/tb/top_tests_banks.txt``, run with seed 1 unless
       written as ``name:seed``
   * - banks
     - ``2`` runs the top-level test in the two-bank build (``BANKS=2`` of ``run_top.sh``), and an
       empty or missing column runs it with one bank. Any other value gives the row NO-VERDICT.

A row whose line acts only with two banks names a two-bank unit test (``test-arb_banks`` or
``test-front_banks``) and a two-bank top-level test with ``2`` in the banks column. A line that acts
only with one bank, such as the one-bank branch of a ``BANKS`` generate, names one-bank tests.

The line is found again by its text, and the recorded number only picks among equal lines. The
top-level test runs with its cycle watchdog set from ``dv/mutants/top_cycles.tsv``, about twice
the cycles of a clean run plus a margin, so a mutant that hangs the controller fails on the
watchdog within seconds. A test is stopped at its first failure, because the failures of a
mutant tend to repeat until the watchdog.

Verdicts
--------

.. list-table::
   :header-rows: 1

   * - Verdict
     - Meaning
   * - CAUGHT
     - The test reported FAIL or an assertion or ``$error`` fired
   * - SURVIVED
     - The test passed
   * - BUILD-ERROR
     - The mutated tree did not compile
   * - NO-VERDICT
     - The run ended with neither PASS nor FAIL
   * - NONE
     - No unit test (the top module)
   * - GONE
     - The row's line is no longer in the file, so nothing ran
   * - EQUIVALENT
     - The row is listed in ``equivalent.tsv`` and its proof passed (no test runs)
   * - PROOF-FAILED
     - The row is listed in ``equivalent.tsv`` and its proof failed
   * - WAIVED
     - The row is listed in ``waived.tsv`` and was not killed

The row is KILLED when the top-level test is CAUGHT and the unit test is CAUGHT or NONE. The run
passes when every row is KILLED, EQUIVALENT or WAIVED, with at most two rows in ``waived.tsv``.

How rows are drawn
------------------

``dv/mutants/draw.sh <unit> [seed]`` draws rows for every file of a unit that has no control row
or no data row in the table yet, one row of each missing class, from that file. The candidate
lines are the statements of the file (continuous and blocking assignments, nonblocking
assignments, conditional expressions, if conditions, returns and input port connections) that
hold one of a fixed list of operators. Declarations of constants and types, output ports and
parameter overrides are never drawn. A line that holds none of the operators can still be drawn
with one of the fallback operators, which negate an if condition or invert the value assigned or
connected. A control line mentions control state (valid, ready, state, count, grant, an enable,
a reset, a branch condition, a legality check and similar words), and a data line does not.
``shuf`` picks the line and then the operator from a random source seeded with the unit's name,
the file and the class, so a draw can be repeated.

The table is committed before any run. Later draws only add rows, and a row leaves the table only
when it does not build or its line is gone. The top-level test of a new row starts as the unit's
default from ``units.tsv`` and is then chosen from what the mutated line does, before the run.

A draw can be kept to the lines that a change touched. With ``--since <commit>`` the candidates
are only the lines that ``git diff`` shows as added or changed in the working tree since that
commit, and with ``--lines <list>`` only those of a list file, one ``file:line`` or
``file:first-last`` a line with the names under ``rtl/``. The statement rules, the classes and
the operators are the same. Every file of the unit with lines in the set then gets one row of
each class, whether or not it has rows already, or, with a class and a file, only that class in
that file. ``--rows <n>`` draws n rows of each class and file, each from the lines not drawn
before it. The first row uses the usual random stream and row k the stream of the same key
with ``-k`` appended, so a draw of one row is the same with or without the option. Without
these options the script draws exactly as before. For example, the first two control rows of
write pausing in the arbiter were drawn with
``bash dv/mutants/draw.sh --since 9440cda --rows 2 op_arb lzf-pause control lzf_op_arb.sv``.

Replacing a row whose line changed
----------------------------------

When a file is rewritten, a row whose old text is no longer in it is reported as GONE and
``make mutants`` fails. The row is replaced in one commit:

1. Delete the row from the table and add it to the list below with the reason.
2. Draw its replacement in the same file and class with a new seed, for example
   ``bash dv/mutants/draw.sh host_front lzf-host_front-2 data lzf_line_buf.sv``.
3. Choose the new row's top-level test from its line and commit the table.
4. Run ``make mutants`` (or ``run.sh`` with the new row's id).

Without a file, ``draw.sh <unit> <seed> <class>`` draws from all the unit's files, which is how
the rows before the per-file draws were replaced.

A row whose line only changed its form, with the same statement and the same fault, follows the
line instead: its line number and both texts are updated in place. Rows 19, 90 and 105 did so
when the units took the bank. Row 19's phase command gained the bank field, row 90's retry became
the one-bank view ``rd_retry`` of the per-bank retry offers, and row 105's port connection was
realigned. Rows 28 and 104 kept their text, but their files grew, so that the recorded line
number came to pick another of the equal lines; their numbers now point at the statements they
were drawn from (the clear of the region pass when HOST_EN falls, and the ladder restart of a read
in the decoder). pause_retry, the top-level test of row 104, no longer catches the fault there, so
the row now names pause_retry_own_line, which does.

Survivors
---------

A row that survives gets a new or stronger test, or it is proven equivalent. A proof is listed in
``dv/mutants/equivalent.tsv`` and run by ``dv/mutants/equiv/run.sh`` in place of the tests. The
proof elaborates the unit with Yosys, flattens it, maps it to single-bit gates and removes dead
logic, then asserts that no cell reads the nets that the mutated line drives. Because the mutated
line changes nothing but those nets, no output of the unit can then depend on it. The same query
must find readers of a live net of the unit, which guards against a query that selects nothing.
The dead net must not be a constant in the proof's top, because the clean-up folds a constant
into the cells that read it, and the query then finds no reader even where there is one. A
net that a constant drives is therefore proven dead at the input port of the unit that reads it.

A fault that is read but cannot change a result, such as one inside a function, is proven by
comparison instead. Its row in ``equivalent.tsv`` gives ``=`` for the nets and ``-`` for the live
net. The proof elaborates the top twice, once from the files as they are and once with the
row's mutation applied, flattens both, and requires Yosys (``equiv_make``, ``equiv_simple`` and
``equiv_induct``) to prove every output and flop of the two equal. It fails when the mutation
changes nothing in the file or when nothing is compared. A file whose name holds a folder is
taken from the top of the tree, so a small wrapper in ``dv/mutants/equiv`` can put a package
function on free inputs, which covers every call of it.

At most two rows may be waived instead, each with its reason in ``dv/mutants/waived.tsv``. A
waived row still runs and is reported.

Files without rows
------------------

Every file of ``rtl/lzf_pcmc.f`` has a control row and a data row, with two exceptions.
``lzf_codec_tables_pkg.sv`` holds only the generated constant tables of the codec.
``lzf_reg.sv`` has a control row but no data row: its only data statements are the loads of the
reset value and of ``d``, whose only applicable operator is the inversion, and an inverted value
does not build for the enumerated payloads that some units keep in it (rows 67 and 83). It is
listed in ``dv/mutants/no_rows.tsv``, which the per-file draw skips. The files ``lzf_pcmc.sv``, ``lzf_rst_sync.sv`` and ``lzf_clk_gate.sv`` are instantiated only at the
top level, so their rows have no unit test and are judged by their top-level test alone.

Rows that left the table
------------------------

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Reason
   * - 6
     - macro port
     - Its line (the pulse-length counter load) was rewritten when the port learned to hold a
       command until the macro is ready. Row 23 was drawn in its place.
   * - 13
     - register file
     - Its line (the write-error sum) now names the reference unit's own write error, since the
       region program counts and ages became writable map registers. Row 24 was drawn in its
       place (``draw.sh regs lzf-regs-2 control``).
   * - 12
     - wear leveler
     - Its line (the constant that held the map still before line jobs could change it) went
       when job completions began to change the map. Row 33 was drawn in its place
       (``draw.sh wear_lvl lzf-wear_lvl-2 data``).
   * - 36, 67, 83
     - read front end, flop
     - No build: an inverted enumerated value (``~RS_FREE``, and ``~RESET_VALUE`` and ``~d`` in
       ``lzf_reg``, which holds enumerated types in some units). Row 82 was drawn in the place
       of row 36 (``draw.sh host_front lzf-host_front-2 control lzf_axi_rd.sv``). Row 83 was drawn
       in the place of row 67 and did not build either.
   * - 3, 4
     - operation arbiter
     - Their lines (the free-macro condition and the picked job's LA) were rewritten when the
       arbiter learned the maintenance grants. Rows 34 and 35 were drawn in their place, both
       control rows because no statement of the arbiter held a data line under the rules of
       that time (``draw.sh op_arb lzf-op_arb-2 control`` and
       ``draw.sh op_arb lzf-op_arb-3 control``).
   * - 9
     - read references
     - Its line (the epoch tick from a compare with the shifted EPOCH_SHIFT) went when the tick
       began to come from a decode of EPOCH_SHIFT. It was one of the two waived rows. Row 84 was
       drawn in its place (``draw.sh read_ref lzf-read_ref-2 control lzf_read_ref.sv``).
   * - 40
     - read front end
     - Its line (the R slot pick) went when R and B began to share one oldest-ready pick
       (``lzf_oldest_pick``). Row 85 was drawn in its place
       (``draw.sh host_front lzf-host_front-3 data lzf_axi_rd_out.sv``). Rows 86 and 87 are the
       per-file draw of the new module.
   * - 85
     - read front end
     - It survived both tests because its line selected byte lanes that nothing read (R carries
       whole beats). The select was removed from the RTL, so the line went. Row 88 was drawn in
       its place (``draw.sh host_front lzf-host_front-4 data lzf_axi_rd_out.sv``).
   * - 76
     - top
     - Its line (ARREADY gated by the power manager's host-open signal in ``lzf_pcmc.sv``) went
       when the AR and AW gates moved into the front end, which now takes the host-open signal
       as an input. Row 89 was drawn in its place (``draw.sh top lzf-top-2 control``).
   * - 116
     - operation arbiter
     - No build: its line is the elaboration guard of ``lzf_op_arb_stream.sv``, and the mutated
       condition stops every two-bank elaboration with ``$fatal``. Row 136 was drawn in its place
       (``draw.sh --since bcf816d op_arb lzf-banks-2 control lzf_op_arb_stream.sv``).
   * - 69, 106
     - primitives, read front end
     - Their lines (the read of ``lzf_ram``, and the R beat offset at the read address that
       followed the late pick) changed when the read data store got a second read port for the
       decoded slot. Row 137 was drawn in the place of row 69
       (``draw.sh prims lzf-prims-2 data lzf_ram.sv``) and drew the same inversion on the read of
       each port. Row 138 was drawn in the place of row 106
       (``draw.sh host_front lzf-host_front-5 data lzf_axi_rd_out.sv``).

Row 24 of the register file names a line in ``lzf_telemetry.sv``, because the telemetry counters
moved into their own unit after it was drawn. Rows 33 and 75 are caught by the testbench of
another unit than the one they were drawn for (the register testbench holds the wear leveler's
register port, and the arbiter testbench the users of the slot's region).

Results
-------

The table holds 143 rows. The last full run (``dv/mutants/run.sh`` over every row, as ``make
mutants`` runs it, with one job) was made before rows 90 to 96 were drawn. It took 774 s of
wall-clock time on a machine that other jobs kept loaded, and passed. Every unit test caught its row (70 rows, the six rows of the top module
having no unit test and row 50 running its proof instead), and the top-level tests caught 76
rows, so 76 rows are killed. Row 50 is proven equivalent and no row is waived. A row
costs one unit test and one top-level test, which is stopped at its first failure, so the time
falls about in proportion to the jobs.

Before that run, the rows new since the earlier full run (84, 86, 87, 88 and 89) and row 28
were run alone with ``run.sh``, and all six were killed. Row 28 is caught at the top
level by ``scrub_pass_host_en``, which clears HOST_EN inside a migration pass and a rewrite-all
pass. With the fault each cut pass counts: MIGRATE of region 0 clears with MIGRATE_DONE, and
AGE1 falls to the epochs of the pass. Row 89 replaces row 76, whose line left the top module.
The earlier full run, on 75 rows (before rows 9 and 40 left and rows 84 to 88 were drawn),
killed 72 rows and waived rows 9 and 28.

The first run of the table left 19 rows alive at the top level, and each was handled as follows.

* Codec rows 15, 17, 18, 51, 53, 72 and 73 had been given ``rand_errors``, whose errors are bus
  error bursts, not cell errors, so their lines were never reached. They now name
  ``rand_damage``, whose correctable lines need the solver, and rows 15 and 49 name
  ``mixed_decode`` for its back-to-back reads. The patrol, retirement, ladder and telemetry rows
  11, 28, 31, 32, 59 and 60 moved the same way, to ``rand_map`` (retired slots under random
  traffic), ``scrub_host_en_clear``, ``flip_visible_invisible`` and ``fill_ladder``.
* Rows 20, 31, 49, 52 and 75 survived their tests and got new top-level tests in
  ``dv/tb/tb_top_tests_mut.svh``: ``even_pad_t2`` (cell 274 with a wrong even bit at t=2 is no
  residual), ``resid_overflow_pop`` (the overflow flag of the residual log stays set until the
  log is empty), ``even_error_t4_tail`` (a clean t=4 read is not counted as corrected, and an
  error in the last t=4 check cell is corrected) and ``gap_move_wrap_t4`` (the move from
  slot 32,768 reads in the format of region 31). Each passes on the RTL and kills its row.
* Row 50 stops the sequence count of the decoder, which only the codec checker reads. Its proof
  shows that no cell of ``lzf_line_dec`` reads the count.
* Rows 9 and 28 were waived: the epoch one cycle longer, and a region pass not spoiled by
  clearing HOST_EN. Row 9 later left with its line, and row 28 is now killed by
  ``scrub_pass_host_en``.
* Rows 36, 67 and 83 did not build and left the table.

.. list-table:: Rows and verdicts of the last run
   :header-rows: 1

   * - Row
     - File
     - Class
     - Top-level test
     - Unit test
     - Top-level
     - Row
   * - 1
     - ``lzf_line_buf.sv``
     - control
     - ``rand_traffic``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 2
     - ``lzf_axi_rd.sv``
     - data
     - ``retry_ladder``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 5
     - ``lzf_macro_port.sv``
     - control
     - ``smoke``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 7
     - ``lzf_line_enc.sv``
     - control
     - ``smoke``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 8
     - ``lzf_line_enc.sv``
     - data
     - ``rand_errors``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 10
     - ``lzf_read_ref.sv``
     - data
     - ``ref_buckets``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 11
     - ``lzf_wear_lvl.sv``
     - control
     - ``rand_map``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 14
     - ``lzf_regs_cfg.sv``
     - data
     - ``retry_ladder``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 15
     - ``lzf_line_dec.sv``
     - control
     - ``mixed_decode``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 16
     - ``lzf_dec_front.sv``
     - data
     - ``mixed_decode``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 17
     - ``lzf_bch_chien.sv``
     - control
     - ``rand_damage``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 18
     - ``lzf_bch_bm.sv``
     - data
     - ``rand_damage``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 19
     - ``lzf_pv_seq.sv``
     - control
     - ``smoke``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 20
     - ``lzf_pv_seq.sv``
     - data
     - ``even_pad_t2``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 21
     - ``lzf_cur_sched.sv``
     - control
     - ``budget_stress``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 22
     - ``lzf_cur_sched.sv``
     - data
     - ``budget_stress``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 23
     - ``lzf_macro_port.sv``
     - data
     - ``smoke``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 24
     - ``lzf_telemetry.sv``
     - control
     - ``telemetry``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 25
     - ``lzf_flip_eng.sv``
     - control
     - ``flip_random``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 26
     - ``lzf_flip_eng.sv``
     - data
     - ``flip_random``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 27
     - ``lzf_scrub.sv``
     - control
     - ``migrate_by_wear``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 28
     - ``lzf_scrub.sv``
     - data
     - ``scrub_pass_host_en``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 29
     - ``lzf_pwr_mgr.sv``
     - control
     - ``sleep_wake_ar``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 30
     - ``lzf_pwr_mgr.sv``
     - data
     - ``sleep_wake_ar``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 31
     - ``lzf_telemetry.sv``
     - control
     - ``resid_overflow_pop``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 32
     - ``lzf_telemetry.sv``
     - data
     - ``flip_visible_invisible``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 33
     - ``lzf_wear_lvl.sv``
     - data
     - ``spare_ptr_restore_refused``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 34
     - ``lzf_op_arb.sv``
     - control
     - ``read_flood``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 35
     - ``lzf_op_arb.sv``
     - control
     - ``map_sync_hold``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 37
     - ``lzf_axi_rd_pace.sv``
     - control
     - ``rand_traffic``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 38
     - ``lzf_axi_rd_pace.sv``
     - data
     - ``perf_corrected``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 39
     - ``lzf_axi_rd_out.sv``
     - control
     - ``smoke``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 41
     - ``lzf_axi_wr.sv``
     - control
     - ``rand_traffic``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 42
     - ``lzf_axi_wr.sv``
     - data
     - ``rand_traffic``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 43
     - ``lzf_line_buf.sv``
     - data
     - ``rand_traffic``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 44
     - ``lzf_axi_burst.sv``
     - control
     - ``bad_burst``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 45
     - ``lzf_axi_burst.sv``
     - data
     - ``bad_burst``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 46
     - ``lzf_axi_beat.sv``
     - control
     - ``rand_traffic``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 47
     - ``lzf_axi_beat.sv``
     - data
     - ``wrap_combine``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 48
     - ``lzf_op_arb.sv``
     - data
     - ``rand_map_moves``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 49
     - ``lzf_dec_front.sv``
     - control
     - ``even_error_t4_tail``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 50
     - ``lzf_line_dec.sv``
     - data
     - ``rand_errors``
     - -
     - -
     - EQUIVALENT
   * - 51
     - ``lzf_bch_bm.sv``
     - control
     - ``rand_damage``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 52
     - ``lzf_bch_chien.sv``
     - data
     - ``even_error_t4_tail``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 53
     - ``lzf_bch_pkg.sv``
     - control
     - ``rand_damage``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 54
     - ``lzf_bch_pkg.sv``
     - data
     - ``mixed_decode``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 55
     - ``lzf_pv_job.sv``
     - control
     - ``smoke``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 56
     - ``lzf_pv_job.sv``
     - data
     - ``smoke``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 57
     - ``lzf_pv_popcount.sv``
     - control
     - ``smoke``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 58
     - ``lzf_pv_popcount.sv``
     - data
     - ``budget_stress``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 59
     - ``lzf_pv_ladder.sv``
     - control
     - ``fill_ladder``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 60
     - ``lzf_pv_ladder.sv``
     - data
     - ``fill_ladder``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 61
     - ``lzf_maint_job.sv``
     - control
     - ``gap_move_walk``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 62
     - ``lzf_maint_job.sv``
     - data
     - ``migrate_mixed``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 63
     - ``lzf_regs.sv``
     - control
     - ``telemetry``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 64
     - ``lzf_regs.sv``
     - data
     - ``telemetry``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 65
     - ``lzf_regs_cfg.sv``
     - control
     - ``ref_buckets``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 66
     - ``lzf_reg.sv``
     - control
     - ``smoke``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 68
     - ``lzf_ram.sv``
     - control
     - ``rand_traffic``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 69
     - ``lzf_ram.sv``
     - data
     - ``rand_traffic``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 70
     - ``lzf_age_order.sv``
     - control
     - ``per_id_order``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 71
     - ``lzf_age_order.sv``
     - data
     - ``per_id_order``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 72
     - ``lzf_fifo.sv``
     - control
     - ``rand_damage``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 73
     - ``lzf_fifo.sv``
     - data
     - ``rand_damage``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 74
     - ``lzf_pkg.sv``
     - control
     - ``ladder_saturate``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 75
     - ``lzf_pkg.sv``
     - data
     - ``gap_move_wrap_t4``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 77
     - ``lzf_pcmc.sv``
     - data
     - ``ref_buckets``
     - none
     - CAUGHT
     - KILLED
   * - 78
     - ``lzf_rst_sync.sv``
     - control
     - ``reset_mid_traffic``
     - none
     - CAUGHT
     - KILLED
   * - 79
     - ``lzf_rst_sync.sv``
     - data
     - ``smoke``
     - none
     - CAUGHT
     - KILLED
   * - 80
     - ``lzf_clk_gate.sv``
     - control
     - ``rand_traffic``
     - none
     - CAUGHT
     - KILLED
   * - 81
     - ``lzf_clk_gate.sv``
     - data
     - ``idle_activity``
     - none
     - CAUGHT
     - KILLED
   * - 82
     - ``lzf_axi_rd.sv``
     - control
     - ``rand_traffic``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 84
     - ``lzf_read_ref.sv``
     - control
     - ``ref_buckets``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 86
     - ``lzf_oldest_pick.sv``
     - control
     - ``per_id_order``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 87
     - ``lzf_oldest_pick.sv``
     - data
     - ``rand_traffic``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 88
     - ``lzf_axi_rd_out.sv``
     - data
     - ``rand_traffic``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 89
     - ``lzf_pcmc.sv``
     - control
     - ``rand_traffic``
     - none
     - CAUGHT
     - KILLED

Rows for write pausing
~~~~~~~~~~~~~~~~~~~~~~

Rows 90 to 96 were drawn from the lines that write pausing added or changed since commit
``9440cda``, the last one before write pausing, with the seed ``lzf-pause`` in every
draw and one draw per file and class, for example
``bash dv/mutants/draw.sh --since 9440cda pv_seq lzf-pause data lzf_pv_seq.sv``. The arbiter
holds most of the lending logic, so it was drawn with ``--rows 2``. The front-end files and the
telemetry unit that write pausing also touched were left out, because they were being
rewritten for timing at the time of the draw, and so were the files that only carry its types,
ports and status bit (``lzf_pkg.sv``, ``lzf_pcmc.sv``, ``lzf_regs.sv`` and ``lzf_axi_wr.sv``).

Five of the classes asked for have no candidate among the changed lines, so no row was drawn for
them:

* ``lzf_pv_seq.sv`` data: every changed statement of the pause flag names state, start or valid,
  so all are control lines.
* ``lzf_pv_job.sv`` control and data: its one changed line is a field of a struct literal
  (``map_hold``), which is not a statement that the draw takes.
* ``lzf_cur_sched.sv`` data: both statements of the pause output name state or valid.
* ``lzf_regs_cfg.sv`` control: the changed lines are the ARB register's type, reset value, load
  and outputs, and the read-back terms, written as ``|=``, which the draw does not take. None of
  them names control state.

Each row names a pause test that reaches its line, and those tests got cycle watchdogs in
``top_cycles.tsv`` from clean runs with seed 1. The rows were run with
``bash dv/mutants/run.sh <build folder> 2 90 91 92 93 94 95 96``. On the first run rows 90 and 95
survived, each on one of its two tests, and neither is equivalent:

* Row 90 makes the restore's hold of its own line's retries apply to every retry during a
  restore, and outside a restore to any retry of the last restored line. The arbiter testbench
  caught it, but ``pause_maint`` did not, because none of its reads retried. ``pause_maint`` now
  ends with an uncorrectable read of the restored line once the restore has completed, which must
  sense its own row three times with two ladder steps. With the fault the retry is granted with
  the fields of the new read, and the front end's checker fails. The arbiter testbench also
  gained ``test_pause_restore_retry``: a restore lends to a retry of another line, and no new
  read is lent ahead of a waiting retry. The top-level tests do not yet check this part of the
  fault.
* Row 95 leaves the grant and divide states out of the current wait, so a job waiting for its
  grant no longer lends past PAUSE_READS. ``pause_tight_budget`` caught it by the read latency bound, but
  the sequencer testbench did not look at the flag. It now ends with ``test_grant_wait_pause``,
  four jobs under a budget stand-in that grants rarely, and requires that every cycle in which
  the job waits for a grant at a pause point shows the current wait. The first cycle of a
  request is left out, because the scheduler raises it a cycle before it waits.

On the second run all seven rows were killed (116 s with two jobs).

.. list-table:: Rows of write pausing and their verdicts
   :header-rows: 1

   * - Row
     - File
     - Class
     - Top-level test
     - Unit test
     - Top-level
     - Row
   * - 90
     - ``lzf_op_arb.sv``
     - control
     - ``pause_maint``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 91
     - ``lzf_op_arb.sv``
     - control
     - ``pause_phases``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 92
     - ``lzf_op_arb.sv``
     - data
     - ``pause_maint``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 93
     - ``lzf_op_arb.sv``
     - data
     - ``pause_off``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 94
     - ``lzf_pv_seq.sv``
     - control
     - ``pause_phases``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 95
     - ``lzf_cur_sched.sv``
     - control
     - ``pause_tight_budget``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 96
     - ``lzf_regs_cfg.sv``
     - data
     - ``pause_cfg_change``
     - CAUGHT
     - CAUGHT
     - KILLED

Rows for write pausing in the read front end and telemetry
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Rows 97 to 113 cover the files that were left out of the first draw: the front-end files that
write pausing changed (the own-line view of the line buffer and the holding of reads and retries
of a line under program), the later timing change of the AR acceptance, and the PAUSE_COUNT
counter and STATUS.PAUSED in the telemetry unit. They were drawn in the same way, from the lines
changed since ``9440cda`` with the seed ``lzf-pause``, one draw per file and class, for example
``bash dv/mutants/draw.sh --since 9440cda --rows 2 host_front lzf-pause data lzf_line_buf.sv``.
``lzf_line_buf.sv`` and ``lzf_axi_rd.sv`` changed the most and were drawn with ``--rows 2``. The
other files (``lzf_axi_rd_out.sv``, ``lzf_telemetry.sv``, ``lzf_oldest_pick.sv``,
``lzf_age_order.sv`` of the flop unit and ``lzf_axi_rd_pace.sv``) got one row of each class.
``lzf_oldest_pick.sv`` has no data row, because every changed statement names take, hold or
valid, so all are control lines.

The top-level test of each row was chosen from its line before the run. The line buffer rows go
to ``pause_own_line`` (the view of a partial entry over the job's full entry) or to
``pause_retry_own_line`` (the line of the running job, which holds retries of that line). The
read slot rows go to ``pause_retry_own_line``, ``pause_retry`` and ``rand_traffic``, the rows
of the R room pace (row 102 is its AR offer input) to ``perf_clean``, the R pick and age rows to ``per_id_order`` and ``rand_traffic``, and
the telemetry rows to ``pause_phases``, which reads PAUSE_COUNT with lending on and off.
``pause_own_line``, ``pause_retry_own_line``, ``pause_retry`` and ``perf_clean`` got cycle
watchdogs in ``top_cycles.tsv`` from clean runs with seed 1.

The rows were run with ``bash dv/mutants/run.sh <build folder> 2 97 98 ... 113``. On the first
run every unit test caught its row and only row 103 survived, on ``pause_retry_own_line``. It is
not equivalent. Its line notes a restart in a read slot whose sense is still on its way when a
job completes on its line, and without it the decode goes back to pending at the next ladder
step instead of step 0 (see the microarchitecture). In ``pause_retry_own_line`` the job
completes while the retry waits in the slot, which takes the other branch, and a host program
never completes with a sense of its own line on its way, because reads of the line are served
from the line buffer or held. A gap move can, because a read of the moving line is lent and
senses the source. ``pause_retry_own_line`` now ends with such a move, with tSENSE 3 and a line
with two odd-bit errors, which keep it uncorrectable at every step, and one even-bit error, which
sends its decode through the solver. A first version used nine even-bit errors instead, and in a
Verilator run of the test they were miscorrected into an OKAY read with wrong data.
Two reads of the line are kept open through the move, so one is lent after the move's last pulse
and is still in the decoder when the move completes. With LADDER_STEPS 1 every read that reaches
the new row must sense it at step 0 and then at step 1, so the test requires equal numbers of
both after the move, and it requires a read of the source after the last pulse. With the fault
the late read senses the new row only at step 1. The watchdog of the test was set again from
its longer clean run (2,024 cycles).

On the second run all seventeen rows were killed (61 s with two jobs).

.. list-table:: Rows of write pausing in the read front end and telemetry, and their verdicts
   :header-rows: 1

   * - Row
     - File
     - Class
     - Top-level test
     - Unit test
     - Top-level
     - Row
   * - 97
     - ``lzf_line_buf.sv``
     - control
     - ``pause_retry_own_line``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 98
     - ``lzf_line_buf.sv``
     - control
     - ``pause_own_line``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 99
     - ``lzf_line_buf.sv``
     - data
     - ``pause_own_line``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 100
     - ``lzf_line_buf.sv``
     - data
     - ``pause_retry_own_line``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 101
     - ``lzf_axi_rd.sv``
     - control
     - ``rand_traffic``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 102
     - ``lzf_axi_rd.sv``
     - control
     - ``perf_clean``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 103
     - ``lzf_axi_rd.sv``
     - data
     - ``pause_retry_own_line``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 104
     - ``lzf_axi_rd.sv``
     - data
     - ``pause_retry``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 105
     - ``lzf_axi_rd_out.sv``
     - control
     - ``per_id_order``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 106
     - ``lzf_axi_rd_out.sv``
     - data
     - ``rand_traffic``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 107
     - ``lzf_telemetry.sv``
     - control
     - ``pause_phases``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 108
     - ``lzf_telemetry.sv``
     - data
     - ``pause_phases``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 109
     - ``lzf_oldest_pick.sv``
     - control
     - ``rand_traffic``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 110
     - ``lzf_age_order.sv``
     - control
     - ``per_id_order``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 111
     - ``lzf_age_order.sv``
     - data
     - ``per_id_order``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 112
     - ``lzf_axi_rd_pace.sv``
     - control
     - ``perf_clean``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 113
     - ``lzf_axi_rd_pace.sv``
     - data
     - ``perf_clean``
     - CAUGHT
     - CAUGHT
     - KILLED

Rows for two banks
~~~~~~~~~~~~~~~~~~

Rows 114 to 136 were drawn from the lines that the two-bank work added or changed since commit
``bcf816d``, the last one before it, with the seed ``lzf-banks`` and one draw per file and class,
for example ``bash dv/mutants/draw.sh --since bcf816d wear_lvl lzf-banks data lzf_map_xlate.sv``.
The files are those of the arbiter (``lzf_op_arb.sv`` and ``lzf_op_arb_stream.sv``, which joined
the arbiter's unit in ``units.tsv``), the macro port, the wear leveler and its three map units,
``lzf_maint_job.sv``, the sequencer, the patrol, the power manager and the register file. The
read front end (``lzf_axi_rd*.sv`` and ``lzf_line_buf.sv``) was left out because it was still
being changed at the time of the draw. The other files that the work touched (``lzf_pkg.sv``,
``lzf_pcmc.sv``, ``lzf_pv_job.sv``, ``lzf_pv_ladder.sv``, ``lzf_cur_sched.sv``, ``lzf_axi_wr.sv``,
``lzf_oldest_pick.sv`` and ``lzf_telemetry.sv``) were not drawn either.

Two of the classes asked for have no candidate among the changed lines:

* ``lzf_pwr_mgr.sv`` data: every changed statement but one names state or ready. The exception,
  the fan-out of the power-down flag to the banks, holds no operator, and its aligned ``=`` is
  not taken by the fallback.
* ``lzf_regs.sv`` control: the changed lines are the DUAL_BANK flag and the VERSION read-back
  item. The flag names no control state, and a case item is not a statement that the draw takes.

Row 116 did not build and left the table (see above). Four rows mutate a ``BANKS`` condition or
a line of a one-bank branch (114, 118, 132 and 135), so they act only with one bank and name
one-bank tests. Rows 115, 117 and 136 act only with two banks, in the stream decisions of the
arbiter, and name ``test-arb_banks`` and a two-bank top-level test. Rows 127 and 129 act with
either count. Row 127 is reached by the map restores of ``rww_map_restore``, and row 129 by the
restore that software starts in part (e) of ``rww_park``. ``rww_regs`` checks
VERSION with either count, so row 135 runs it with one bank. Every top-level test that a row
names passes on the clean tree with its seed. The tests new to mutant runs got
cycle watchdogs in ``top_cycles.tsv`` from clean runs with seed 1, after the rows were run. No
verdict below came from a watchdog except that of row 114, whose test already had one.

The rows were run with ``bash dv/mutants/run.sh <build folder> 3 <rows>`` in four runs (rows 114,
130 and 131 in 58 s, the other nineteen in 368 s, then the changed rows in 79 s and 24 s, all
with three jobs on a machine with a load of about 30). Every unit test but those of rows 115 and
125 caught its row. The first choice of top-level test survived on rows 128, 129, 132, 134 and
135, and each got another test chosen from its line. ``retire_spare`` ends before any move reads
the retirement table, so row 128 now runs ``move_retires_gap``, which catches it. ``smoke``
checks no VERSION bit, so row 135 now runs ``rww_regs``, which does. For the other three no test
was found that catches the fault at the time. These five rows survived, and each was a missing
check or a mis-chosen test, not an equivalent mutant. Each has since got the check it lacked:

* Row 115 (``lzf_op_arb.sv`` line 336, the job's entry into the stream decisions, inverted)
  moves a due job to the other bank, so the job blocks the reads of the free bank and lets those
  of its own bank pass. ``rww_job_bank`` catches it by its bound on reads of the job's bank.
  ``test-arb_banks`` now runs a job-hold test that offers a host job of bank 1 beside a stream of
  reads of either bank, at several tSENSE and READ_RUN_LIMIT values (0 included). Beside reads of
  bank 0 the job must be granted at most one cycle later than alone, after at most the one read
  decided in its first ready cycle. Beside reads of bank 1 at most READ_RUN_LIMIT reads may pass
  it. The fault delays the job's grant behind reads of bank 0 (7 cycles after its offer at
  tSENSE 8, against 1 alone), which the first check catches in three of the four settings. In
  the last run the row's unit test first failed an earlier R room bound, which the same fault
  breaks only with some random streams.
* Row 125 (``lzf_map_xlate.sv`` line 165, the region step of a line past the gap, made ``+ 0``)
  keeps the last line of a region in that region when the gap shifts it into the first slot of
  the next one. The start-gap model of the wear leveler's checker compares the region, but
  neither ``test-arb`` nor ``rand_map_moves`` translated such a line, and ``gap_move_walk`` and
  ``migrate_mixed`` pass with the fault too. ``test-arb`` now reads two such lines in each map of
  its translation test (base slot 1,024 k - 1 at or past GAP), checked against its own start-gap
  model. The new top-level test ``region_past_gap`` sets REGIONk-1 to t=2 and REGIONk to t=4,
  then reads and writes the lines of base slots 1,024 k - 2 to 1,024 k with a random START and a
  GAP below them. It requires every program to be stored in the format of its slot's region, and
  the row now names it. Both tests catch the fault, through the checker's start-gap model and
  their own checks.

* Row 129 (``lzf_maint_job.sv`` line 386, the REWRITE line after a map write, inverted) holds
  programs and lent reads of the wrong line during a restore that software started.
  ``test-arb`` catches it, and ``rww_map_restore`` does not. ``rww_park`` catches it in its part
  (e), where the read of the restore's line returns the old data. The row first named
  ``rww_map_restore`` because ``rww_park`` failed on the clean tree in its part (c), and
  ``run.sh`` would have counted that failure as the catch. ``rww_park`` now passes on the clean
  tree with seed 1 (29,311 cycles), so the row names it with two banks and is killed. Its
  watchdog in ``top_cycles.tsv`` is 78,622 cycles.
* Row 132 (``lzf_scrub.sv`` line 199, the bank generate made true for one bank) lets the patrol
  of a one-bank build flip its bank at the end of every pass, so the second pass carries bank 1.
  ``test-scrub`` catches it. No one-bank top-level test ran the patrol past its last slot, so
  ``patrol_retired_slot`` now runs a second pass. After the checks of the first pass it sets
  tSENSE to 2 and SCRUB_IDLE to 0, lets the patrol run past slot 32,768, and requires that the
  second pass visits the slots in order with the retired slots at their spares, that no command
  reaches either retired slot's own row, that the table and SPARE_PTR are unchanged and that the
  lines read back. Under the fault these checks still pass, because the maintenance job of a
  one-bank build takes every visit as bank 0, so the retired slots keep their spares. What
  catches the row is the slot range assertion of the patrol's checker (``a_req_slot_range`` in
  ``lzf_scrub_chk.sv``), which fires at the first visit of the second pass, now that the test
  gets there. We did not find another effect of the fault at the pins. The lap makes the test
  about 460,000 cycles long (its watchdog is now 942,342) and about 80 s on a loaded machine.
* Row 134 (``lzf_pwr_mgr.sv`` line 165, the end of a wake-up on T_PWRUP or ``mac_ready``) ends
  a wake-up as soon as the macro is ready, so the block opens to AXI before T_PWRUP has passed.
  ``test-pwr`` catches it. The macro is still not used early, because the usable flag keeps its
  own condition, so ``power_down_mac_ready_early`` needed a check of the AXI side. It now
  requires that no AR or AW handshake happens from the fall f of ``mac_power_down`` to u, the
  first cycle at or after f + T_PWRUP with ``mac_ready`` high, because the block is in Run only
  from u + 1 (the Wake-up section of ``interface.rst``). An AR or AW must also be held in at
  least one wake, so that the check is not empty. Under the fault an AW is taken two cycles
  after the fall with T_PWRUP 40.

``make mutants`` runs these rows (their units are in ``ci_units.txt``). A last run of the 22 rows
with the final table (``run.sh <build folder> 3 114 ... 136``) gave the verdicts below in 269 s
with three jobs, about 37 s of one job per row, so the rows add about 100 s to ``make mutants``
on eight cores. Rows 115 and 125 were run again with their new checks (``run.sh <build folder> 2
115 125``, 64 s with two jobs), and rows 129, 132 and 134 once theirs were in (``run.sh <build
folder> 2 129 132 134``, 85 s with two jobs), and the table gives those verdicts. The second pass
of ``patrol_retired_slot`` makes row 132 the longest of the rows, at about 80 s.

.. list-table:: Rows for two banks and their verdicts
   :header-rows: 1

   * - Row
     - File
     - Class
     - Top-level test
     - Unit test
     - Top-level
     - Row
   * - 114
     - ``lzf_op_arb.sv``
     - control
     - ``rand_map_moves``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 115
     - ``lzf_op_arb.sv``
     - data
     - ``rww_job_bank`` (two banks)
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 117
     - ``lzf_op_arb_stream.sv``
     - data
     - ``rww_phases`` (two banks)
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 118
     - ``lzf_macro_port.sv``
     - control
     - ``smoke``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 119
     - ``lzf_macro_port.sv``
     - data
     - ``smoke``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 120
     - ``lzf_wear_lvl.sv``
     - control
     - ``rand_map_moves``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 121
     - ``lzf_wear_lvl.sv``
     - data
     - ``retire_spare``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 122
     - ``lzf_map_regs.sv``
     - control
     - ``spare_ptr_restore_refused``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 123
     - ``lzf_map_regs.sv``
     - data
     - ``telemetry``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 124
     - ``lzf_map_xlate.sv``
     - control
     - ``rand_map_moves``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 125
     - ``lzf_map_xlate.sv``
     - data
     - ``region_past_gap``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 126
     - ``lzf_map_jobs.sv``
     - control
     - ``retire_spare``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 127
     - ``lzf_map_jobs.sv``
     - data
     - ``rww_map_restore`` (two banks)
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 128
     - ``lzf_maint_job.sv``
     - control
     - ``move_retires_gap``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 129
     - ``lzf_maint_job.sv``
     - data
     - ``rww_park`` (two banks)
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 130
     - ``lzf_pv_seq.sv``
     - control
     - ``rand_damage``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 131
     - ``lzf_pv_seq.sv``
     - data
     - ``rand_damage``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 132
     - ``lzf_scrub.sv``
     - control
     - ``patrol_retired_slot``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 133
     - ``lzf_scrub.sv``
     - data
     - ``scrub_patrol``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 134
     - ``lzf_pwr_mgr.sv``
     - control
     - ``power_down_mac_ready_early``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 135
     - ``lzf_regs.sv``
     - data
     - ``rww_regs``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 136
     - ``lzf_op_arb_stream.sv``
     - control
     - ``rww_job_bank`` (two banks)
     - CAUGHT
     - CAUGHT
     - KILLED

Rows for the map's sums and the second store port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Rows 139 to 152 were drawn after the map began to form LA + START beside every retry and parked
offer, and the read data store got a read port for the decoded slot. Rows 141 to 152 come from
the lines changed since commit ``6a21fa6``, the last one before that work, with one draw per unit
and the unit's default seed, ``bash dv/mutants/draw.sh --since 6a21fa6 <unit>`` for the units
wear_lvl, op_arb, host_front, prims, pkg and top. ``lzf_axi_rd_park.sv`` had been in no unit of
``units.tsv``, so it never had a row. It joined host_front, and its rows 139 and 140 came from
the plain draw of the files without rows (``bash dv/mutants/draw.sh host_front``) before the
restricted draws. Rows 137 and 138 replace rows 69 and 106 (see above).

Eight of the classes asked for have no candidate among the changed lines:

* ``lzf_wear_lvl.sv`` control: the changed lines are the new ports and their connections, and
  none names control state.
* ``lzf_op_arb_stream.sv`` control and data: the changed statements are the pick's output, a
  struct literal that the fallback does not take, and the sink of unused signals.
* ``lzf_axi_rd_out.sv`` control: the store address, the two offsets and the copy words name no
  control state.
* ``lzf_axi_rd_park.sv`` control and data: the changed lines are output ports, the adder's
  return, which holds no operator, and output assignments whose aligned ``=`` the fallback does
  not take.
* ``lzf_ram.sv`` control: the read of each port is its only changed statement.
* ``lzf_pcmc.sv`` control: the changed lines connect the new ports and split out the offers'
  LAs, and none names control state.

Row 149 drew the same line and inversion as row 137, because the read of each port is the only
data statement of ``lzf_ram.sv``. Both stay in the table.

Rows 139, 141, 146 and 152 act only with two banks and name two-bank tests. Row 139 inverts the
line captured for a parked read that completes from the job's entry, which part (c) of
``rww_park`` reaches. Rows 141 and 152 invert the arbiter's pick on its way into the map, which
the one-bank map does not read. Row 146 swaps the job's captured line and the store's decoded
slot on the store read for a decoded line. ``rww_random`` reaches it with reads of lines that
have a program waiting in the line buffer, whose bytes the R beat takes from the store. It passes
on the simulator with seed 1 (109,952 cycles, so its watchdog is 239,904). Its known failure is
under Verilator only. Row 144 loads the sums for a retry or parked offer only when both are
offered, so with one bank a retry that comes alone is translated from old sums, and the row names
``retry_ladder``. Row 150 inverts every LA + START. The map
stays one to one, so reads still return their data, and only the start-gap model of the wear
leveler's checker sees the wrong slots. That checker is bound in ``test-arb`` and at the top
level, and ``test-pv``, the package's default, does not call the function, so the row names
``test-arb``.

The first run (``bash dv/mutants/run.sh build/mutants 3 139 ... 152``) took 127 s with three jobs
on a machine with a load of about 19. It killed eleven of the fourteen rows, and rows 137 and
138 had been killed in a run of their own (19 s with two jobs). Row 145 writes a parked pick in
the one-bank branch of the arbiter, which no one-bank map reads either, but both of its tests
fail on ``a_slot_pick_one_bank`` of the arbiter's checker, which requires a one-bank pick of zero.
Three rows survived:

* Row 141 (``lzf_wear_lvl.sv`` line 126, the pick inverted on its way to the translation)
  translates, for example, a parked read of bank 1 from the retry sum of bank 0. ``rww_park``
  catches it, and ``test-arb_banks`` did not reach it, because its two-bank part runs the arbiter
  against a stand-in for the translation and no unit testbench translated reads with two banks.
  That part of ``tb_arb`` now also holds a two-bank ``lzf_wear_lvl``, which takes the arbiter's
  decision and pick and the AR, retry, parked and job offers of the stand-in front end. Its
  outputs go nowhere, and the stand-in still serves the arbiter. The bound checker compares each of its
  translations with the start-gap model, and ``a_xlate_model`` fires under the fault.
* Row 140 (``lzf_axi_rd_park.sv`` line 141, the one-bank flag that the retry of bank 1 is older
  set to 1) cannot change any behaviour. With one bank the arbiter is the only reader of the net
  in ``lzf_pcmc.sv``, and its one-bank build leaves the input unused. The net is a constant, so
  the proof is on the arbiter: no cell of ``lzf_op_arb`` reads ``rd_arb_retry_older_i``. The
  one-bank stand-in arbiter of ``tb_front`` does not read the flag either, so both tests pass.
* Row 151 (``lzf_pkg.sv`` line 562, the propagate bits below the span inverted in
  ``prefix_add``) cannot change a sum. Those bits belong to groups that already reach bit 0, and
  with no carry into bit 0 the propagate of such a group never reaches a generate bit. The row is
  proven by comparison on ``lzf_prefix_add_equiv``, which puts ``prefix_add`` on two free 16-bit
  operands, and all 16 sum bits are proven equal. The same proof fails when ``generate_next`` is
  inverted instead (11 of the 16 bits are not proven).

``make mutants`` runs these rows, because their units are in ``ci_units.txt``. The last run of
the sixteen rows with the final table and testbench
(``bash dv/mutants/run.sh build/mutants 3 137 ... 152``) passed in 68 s with three jobs and gave
the verdicts below: fourteen rows killed and two proven equivalent. The unit tests are
``test-front`` for the one-bank rows of the read front end and the primitives,
``test-front_banks`` for rows 139 and 146, ``test-arb`` for the rows of the map and the arbiter
and for row 150, and ``test-arb_banks`` for row 141.

.. list-table:: Rows for the map's sums and the second store port, and their verdicts
   :header-rows: 1

   * - Row
     - File
     - Class
     - Top-level test
     - Unit test
     - Top-level
     - Row
   * - 137
     - ``lzf_ram.sv``
     - data
     - ``rand_traffic``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 138
     - ``lzf_axi_rd_out.sv``
     - data
     - ``rand_traffic``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 139
     - ``lzf_axi_rd_park.sv``
     - control
     - ``rww_park`` (two banks)
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 140
     - ``lzf_axi_rd_park.sv``
     - data
     - ``rand_traffic``
     - -
     - -
     - EQUIVALENT
   * - 141
     - ``lzf_wear_lvl.sv``
     - data
     - ``rww_park`` (two banks)
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 142
     - ``lzf_map_xlate.sv``
     - control
     - ``rand_map_moves``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 143
     - ``lzf_map_xlate.sv``
     - data
     - ``rand_map_moves``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 144
     - ``lzf_op_arb.sv``
     - control
     - ``retry_ladder``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 145
     - ``lzf_op_arb.sv``
     - data
     - ``read_flood``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 146
     - ``lzf_axi_rd.sv``
     - control
     - ``rww_random`` (two banks)
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 147
     - ``lzf_axi_rd.sv``
     - data
     - ``rand_traffic``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 148
     - ``lzf_axi_rd_out.sv``
     - data
     - ``rand_traffic``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 149
     - ``lzf_ram.sv``
     - data
     - ``rand_traffic``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 150
     - ``lzf_pkg.sv``
     - control
     - ``rand_map_moves``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 151
     - ``lzf_pkg.sv``
     - data
     - ``retry_ladder``
     - -
     - -
     - EQUIVALENT
   * - 152
     - ``lzf_pcmc.sv``
     - data
     - ``rww_park`` (two banks)
     - none
     - CAUGHT
     - KILLED

Rows for the R pacing of parked reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Rows 153 to 155 were drawn after the R room of a parked read became one carry-save sum per decode
outcome, and a free booking of the one-bank controller began to load while an AR is offered.
Rows 153 and 154 come from ``draw.sh --since 5f36c14 host_front lzf-host_front-pace ""
lzf_axi_rd_pace.sv`` and act only with two banks, so they name ``test-front_banks`` and a
two-bank top-level test. Row 155 comes from ``draw.sh --lines`` over the two lines of the booking
load, for the control class, and keeps the unit's one-bank tests. Row 153 first named
``rww_park``, whose parked reads never met an AR taken in the cycle before the room is formed, and
survived there. It now names ``rww_random``, which catches it. ``bash dv/mutants/run.sh
build/mutants 3 153 154 155`` took 40 s, and ``bash dv/mutants/run.sh build/mutants 2 153`` 11 s
for the second test of row 153.

.. list-table:: Rows for the R pacing of parked reads and their verdicts
   :header-rows: 1

   * - Row
     - File
     - Class
     - Top-level test
     - Unit test
     - Top-level
     - Row
   * - 153
     - ``lzf_axi_rd_pace.sv``
     - control
     - ``rww_random`` (two banks)
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 154
     - ``lzf_axi_rd_pace.sv``
     - data
     - ``rww_park`` (two banks)
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 155
     - ``lzf_axi_rd_pace.sv``
     - control
     - ``rand_traffic``
     - CAUGHT
     - CAUGHT
     - KILLED

Row 102 inverts the AR valid into the R pacing, which since release 1.2 also loads a free
booking of the one-bank controller. With that change ``perf_clean``, its top-level test until
then, no longer caught it (``make ci`` of the release candidate): every line of that test decodes
within its window, so the lost bookings change no beat of it. The row now names ``rand_traffic``,
whose checker stops it at once (``bash dv/mutants/run.sh build/mut102 1 102``, 9 s, killed).

Rows for the repairs after release 1.2
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Rows 156 to 158 each put back, on a copy, the fault of one repair made after release 1.2, so that
the tests written for it are shown to catch it. Row 156 gives a host program SLVERR exactly when
its residual is within the code, which the sequencer checker's cause property catches. Row 157
lets a patrol visit start while MAP_SYNC holds the map, as the RTL did before the repair. Row 158
marks a read as served from its line-buffer copy only when the copy holds the whole line, as
before the repair; the front end testbench catches it with a one-beat read of a word that a held
one-beat write covers. ``bash dv/mutants/run.sh build/mut_new 3 156 157 158`` killed all three.

.. list-table:: Rows for the repairs after release 1.2 and their verdicts
   :header-rows: 1

   * - Row
     - File
     - Class
     - Top-level test
     - Unit test
     - Top-level
     - Row
   * - 156
     - ``lzf_pv_job.sv``
     - control
     - ``residual_slverr``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 157
     - ``lzf_maint_job.sv``
     - control
     - ``patrol_lag_reset_verify``
     - CAUGHT
     - CAUGHT
     - KILLED
   * - 158
     - ``lzf_axi_rd.sv``
     - data
     - ``lbcopy_uncorr``
     - CAUGHT
     - CAUGHT
     - KILLED
