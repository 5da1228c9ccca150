Mutants
=======

The rows of ``dv/mutants/mutants.tsv`` are deliberate test bugs. Each is a one-line fault that
``dv/mutants/run.sh`` applies to a copy of the source tree, never to the product, before it runs
the unit test named in the row. A mutant is killed when that test reports a failure or an
assertion fires in simulation, including the testbench's own cycle watchdog. A build error or a
wall-clock time-out is not a kill. ``make mutants`` runs every row of the units listed in
``dv/mutants/ci_units.txt`` and fails unless all of them are killed.

How rows are drawn
------------------

``dv/mutants/draw.sh <unit>`` draws the two rows of a unit when its RTL first lands: one line that
mentions control state (valid, ready, state, count and similar words) and one that does not. The
candidate lines are the statements of the unit's files that hold one of a fixed list of
operators, and ``shuf`` picks the line and then the operator from a random source seeded with the
unit's name, so a draw can be repeated. The table is committed before any run. Later draws only
add rows, and a row leaves the table only when it does not build or its line is gone.

Units and rows
--------------

The 15 units of the architecture each get two rows, 30 in all, and every unit now has RTL and
its rows in CI. The telemetry counters, causes and logs moved from the register file into their
own unit after the register file's rows were drawn, so row 24 of the register file names a line
that now sits in ``lzf_telemetry.sv``. A row names the test that must catch it, which is the
unit's test target unless the row says otherwise (row 33, a spare-pointer check of the wear
leveler, is caught by the register testbench, which holds the wear leveler's register port).

Rows that left the table:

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
   * - 3, 4
     - operation arbiter
     - Their lines (the free-macro condition and the picked job's LA) were rewritten when the
       arbiter learned the maintenance grants. Rows 34 and 35 were drawn in their place. Every
       statement of the new arbiter mentions control state, so the data draw found no line and
       both new rows are control rows (``draw.sh op_arb lzf-op_arb-2 control`` and
       ``draw.sh op_arb lzf-op_arb-3 control``).

Results
-------

Every row in CI is killed by its unit test (``make mutants``): 30 of 30 in the run of the
table as it stands, with the rows of the flip engine, the patrol, the power manager and the
telemetry unit in it. One sequencer mutant (row 20,
counting the even bit of cell 274 as a residual at t=2) survived its first run and was killed
after a directed case was added to ``dv/tb/tb_pv.sv`` (two data cells and cell 274 stuck with a
wrong even bit at t=2, which the code still corrects).
