Code coverage
=============

Line and branch coverage of the design is measured with Verilator, because the team's simulator
counts neither. Verilator builds the top-level testbench twice, with one bank and with two, and
each unit testbench once, with coverage counters in the RTL and the covergroups of
``dv/chk/cover.f`` compiled in. The same builds give the verdicts of ``make test-verilator`` and
the data of ``make coverage``, so no test runs twice. Each run writes ``coverage.dat`` beside its
log, and ``make coverage`` merges the data of every run of both configurations with
``verilator_coverage`` and judges the merged figures.

Build
-----

The Verilator build of ``dv/tb/run_top.sh`` (engine ``verilator``) and of ``dv/cov/run_unit.sh``
uses these options on top of ``--binary --timing --assert``:

* ``--coverage-line``, which in Verilator also counts both arms of every ``if``, ``case`` item
  and ``?:`` (the branch points), and ``--coverage-user`` for the covergroups and the cover
  properties of the checkers. Toggle and expression coverage are off.
* ``dv/cov/coverage.vlt``, which turns line and branch coverage off in ``dv/tb``, ``dv/model``
  and ``dv/chk``, so only ``rtl/`` is counted. Covergroups and cover properties are counted
  wherever they are.
* C++ at ``-O1``, compiled in as many groups of files as there are compile jobs
  (``VERILATOR_JOBS``). The sequencer's unit testbench is compiled at ``-O0``.

Verilator turns every initial process into one C++ function, with every task that the process
calls inlined into it, but compiles a class method on its own. The top-level testbench used to
call every test from its one main process, so that function held all 15,000 lines of tests and
the helpers they call, once per call. Both Verilator itself and the C++ compiler spent most of the
build on it. Each top-level test is now called through a class method (``doc/test_plan.rst``,
Running), and the sequencer's testbench runs its jobs from one process that takes them in turn,
so no generated function holds more than one test or job. (A class in the sequencer's testbench
made Verilator lose the calls of its submodule into the budget model, hence the process there.)

The two-bank model is built by ``BANKS=2 dv/tb/run_top.sh`` into ``build/top_banks/``, with
``dv/tb/banks2.f`` added to the file lists. That list defines ``LZF_BANKS`` as 2, which sets the
testbench's ``BANKS`` parameter and selects the two-bank binds of ``dv/chk/lzf_cov_bind.sv``. The
unit tests arb_banks and front_banks are the arbiter's and the front end's testbenches built from
``dv/tb/arb_banks.f`` and ``dv/tb/front_banks.f``, which add the same define, each into a folder of
its own.

A build is redone only when one of its sources is newer than the model.

Running
-------

``make test-verilator`` runs ``dv/cov/run_tests.sh`` over the one-bank list
``dv/tb/top_tests.txt``, the two-bank list ``dv/tb/top_tests_banks.txt`` and the unit
testbenches of ``dv/cov/units.txt`` (all eight with one bank, ``tb_models`` included although it
holds no design code, and arb_banks and front_banks). Of the ``VJOBS`` jobs, one or two (two from
six jobs up) build and run the unit testbenches, one job each. The rest, two at least, compile the
two top-level models side by side, each on half of them, because Verilator's own step is
single-threaded and each compile job takes one group of files. The runs of a model are queued as
soon as its build is done, two-bank runs first when both are ready, and a pool runs them, taking
over each job that a build or the unit testbenches give back (``xargs`` adds one command at a time
for each ``SIGUSR1``), so that no more than ``VJOBS`` jobs run at any time. ``VJOBS`` is 3 by
default, and ``.ci/run`` sets it to the number of cores. Verdicts and run times go to
``build/verilator/results.txt`` (kind ``top`` for one bank, ``banks`` for two, ``unit``), and the
lists of the run to ``build/verilator/lists.txt``. A top-level test named in
``dv/tb/known_failing.txt`` is run and reported but does not fail the target, as on the
simulator, in either configuration. A unit testbench that fails always fails the target.

``make coverage`` first makes ``test-verilator``, then runs ``dv/cov/run.sh`` on the data it
left (``make coverage-report`` judges the data already there). The script counts the runs against
the lists in ``lists.txt`` and fails if any run failed, is missing or left no data (a known
failing test is left out of the data, and reported), if a record of the data cannot be parsed, if a
file of ``rtl/lzf_pcmc.f`` is missing from the data and is not listed in
``dv/cov/no_points.txt``, if any file or the total is below 90% of its line points or of its
branch points, or if a covergroup bin was missed and is not listed in
``dv/cov/cover_waivers.txt``. An exclusion in ``dv/cov/exclusions.txt`` that no longer matches a
point fails it too. The results go to ``build/coverage/``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``merged.dat``
     - merged data of every run
   * - ``summary.txt``, ``summary.rst``
     - points hit per RTL file, the excluded points, the cover properties, the points never
       hit, and the points hit in some module variants only
   * - ``cover_points.txt``, ``cover_points.rst``
     - every covergroup bin with its count, and whether it was hit, missed or listed
   * - ``annotated/``
     - every RTL file with the count of each point (``%000000`` marks a point never hit)

``bash dv/tb/run_top.sh TEST SEED verilator`` runs one top-level test in the same build (with
``BANKS=2`` in the two-bank build) and
``bash dv/cov/run_unit.sh UNIT SEED`` one unit testbench, each leaving ``coverage.dat`` beside
its log.

How points are counted
~~~~~~~~~~~~~~~~~~~~~~

Verilator puts a line point on each block of statements, not on each line, and none on a
continuous assignment. An ``assign`` with ``?:`` only gets branch points for its arms, and a file
made of assignments and instances gets few points or none. So about 400 line points stand for
about 10,700 lines of RTL, and a high percentage here says less than it would in a
statement-level tool. The files without points are listed in ``dv/cov/no_points.txt``:
``lzf_pkg.sv``, ``lzf_bch_pkg.sv`` and ``lzf_codec_tables_pkg.sv`` (constants, types and
functions, which Verilator counts in their callers) and ``lzf_axi_burst.sv`` (assignments only).

``cov_summary.py`` counts a point once per place in the source (file, line, column, kind). The
point is hit when any instance, module variant or test hit it, so the figures do not grow with
the number of instances or testbenches. A register whose enable never rises shows up only in the
list of points hit in some variants only, under its instance name.

Verdicts
--------

Every top-level test of ``dv/tb/top_tests.txt`` (145 runs of 137 tests) passed under Verilator
with ``--assert`` in the CI run of commit ``e755219``, as it does on the simulator, and so did the
eight one-bank unit testbenches. No test needed a change to run there.

The two-bank runs do not pass under Verilator yet. With the macro port checker as it stands, every
two-bank top-level run but rww_regs, and the unit test arb_banks, stops on ``a_arb_sense_taken`` of
bank 1 (100 failed assertions, so the run leaves no data). The cause is in the checker, not in the
RTL: Verilator shares the hidden register of a ``$past`` or ``|=>`` between the iterations of a
generate loop when its operand is a net declared in the loop, so bank 1 was checked against the
sense granted to bank 0. The fix keeps each bank's last-cycle values in flops of the checker and
writes those properties with ``|->`` only. With that checker applied, the two-bank runs give:

.. list-table::
   :header-rows: 1

   * - Run
     - Verdict under Verilator
   * - banks_perf_clean, banks_perf_corrected, banks_idle_activity, rww_latency, rww_progress
     - pass
   * - banks_error_rate
     - passes, with its counts inside three sigma
   * - rww_job_bank, rww_park
     - fail as on the simulator (``dv/tb/known_failing.txt``): a bank-1 read 38 cycles after
       ARVALID against 36, and a parked load completed from the entry after the program's first
       pulse
   * - rww_regs, rww_phases, rww_moves_both, rww_retire, rww_map_restore, rww_migrate,
       rww_sleep, rww_reset, rww_random
     - pass (rww_phases, which fails at seed 1 on the simulator, passes here)
   * - rww_wrap, seed 1
     - fails: the test times out after 3,000,000 cycles (1,074 s of processor time, 2 GB), while
       it passes on the simulator; not yet investigated
   * - rww_wrap, seed 2
     - not finished in the time of the measurement
   * - front_banks
     - passes
   * - arb_banks
     - passes with the fixed checker and its testbench's job timing (190 s, build included)

The times below come from two runs of ``bash .ci/run`` on clean clones, taken side by side on
one machine of eight cores: one confined to six cores (commit ``e755219``) and one to the other
two (commit ``6e2c4ac``, whose top-level build ran on one compile job). Both shared the machine
with each other and with other work, at load averages of 20 to 55, so the times are upper bounds.
In CI the Verilator build runs at a lower priority than the proofs and the equivalence jobs. They
are from before the two-bank runs joined the coverage.

.. list-table::
   :header-rows: 1

   * - Step
     - Six cores
     - Two cores
   * - top-level model: Verilator, then C++
     - 1,940 s: 834 s and 1,076 s on six compile jobs
     - 4,047 s on one compile job
   * - unit testbenches, build and run, one job each
     - 66 s (pwr) to 1,247 s (regs); pv 1,117 s
     - 26 s (pwr) to 1,357 s (pv)
   * - 145 top-level runs after the build (``Verilator runs took``, build included)
     - 2,735 s on six jobs
     - 5,529 s on two jobs

The two-bank model and its runs were timed on their own with the steps of ``make test-verilator``
(the build of ``BANKS=2 dv/tb/run_top.sh`` with ``VERILATOR_BUILD_ONLY=1``, then each run), three
jobs at most, on a machine of eight cores shared with other work at load averages of 25 to 70:

.. list-table::
   :header-rows: 1

   * - Step
     - Time
   * - two-bank top-level model on two compile jobs
     - 2,251 s (Verilator 102 s, C++ 2,136 s); 2,563 s with the fixed checker
   * - one-bank top-level model on one compile job, beside it
     - 3,904 s (Verilator 215 s, C++ 3,661 s)
   * - two-bank unit tests, build and run
     - front_banks 141 s, arb_banks 118 s (failing)
   * - two-bank top-level runs, processor time of the run
     - rww_regs 0.8 s, rww_retire 2.3 s, banks_perf_clean 3.0 s, rww_moves_both 4.2 s,
       banks_idle_activity 6.3 s, banks_perf_corrected 7.0 s, rww_park 7.1 s, rww_latency 14.4 s,
       rww_job_bank 28.8 s, rww_progress 75.7 s, banks_error_rate 80.0 s, rww_phases 110.1 s,
       rww_sleep 0.8 s, rww_reset 17.3 s, rww_random 39.9 s, rww_map_restore 74.3 s, rww_migrate
       245.6 s; rww_wrap seed 1 1,074 s to its time-out, seed 2 unfinished
   * - one-bank unit testbenches, build and run
     - pwr 41 s, scrub 114 s, regs 204 s, codec 236 s, front 278 s, models 287 s, arb 310 s,
       pv 1,212 s

The two-bank model compiles to about as much C++ as the one-bank model, about 2,200 processor
seconds of the compiler, so it roughly doubles the build work of ``make test-verilator``. Alone on
an idle machine of eight cores, with eight compile jobs, the one-bank build of commit ``375147f``
took 336 s, 60 s in Verilator and 269 s in the C++ compiler, with at most 0.85 GB in Verilator and
7.1 GB over the eight compiles (sampled every 3 s). A group of files compiled on fewer jobs takes
more memory: a compile job of the two-bank model on two jobs held up to 3.9 GB. Two builds side by
side at three or four jobs each stay within the 24 GiB of a CI machine.

To keep the longest chain of CI short, ``make ci`` starts both top-level builds (``make
verilator-models``) at the start, beside the quick checks, and ``dv/cov/run_tests.sh`` queues the
runs of each model as soon as its own build is done.

Before the tests were called through class methods, the one function that held them made the
build the longest step of CI: 2,408 s of a CI run on eight cores, and in a run on a loaded machine
Verilator alone had not finished after 40 minutes. The sequencer's testbench took 1,791 s to build
(955 s in Verilator) and now takes about 470 s.

Results
-------

Points hit of total per RTL file, over every top-level test of the list and every unit
testbench, with the excluded points left out, on the RTL of release 1.1 (commit ``4e826fb``).
The data are those of the CI run of ``make ci`` at commit ``94ce7ea``. Every file and the total
are above 90% of their line and branch points. ``lzf_pcmc.sv``
holds only instances and wires and has no point.

.. list-table::
   :header-rows: 1

   * - File
     - Line
     - Branch
   * - lzf_age_order.sv
     - 2/2 (100.0%)
     - 2/2 (100.0%)
   * - lzf_axi_beat.sv
     - 2/2 (100.0%)
     - 4/4 (100.0%)
   * - lzf_axi_rd.sv
     - 21/21 (100.0%)
     - 29/30 (96.7%)
   * - lzf_axi_rd_out.sv
     - 2/2 (100.0%)
     - 12/12 (100.0%)
   * - lzf_axi_rd_pace.sv
     - 10/10 (100.0%)
     - 12/12 (100.0%)
   * - lzf_axi_wr.sv
     - 16/16 (100.0%)
     - 28/28 (100.0%)
   * - lzf_bch_bm.sv
     - 11/11 (100.0%)
     - 12/12 (100.0%)
   * - lzf_bch_chien.sv
     - 10/10 (100.0%)
     - 10/10 (100.0%)
   * - lzf_clk_gate.sv
     - 1/1 (100.0%)
     - 2/2 (100.0%)
   * - lzf_cur_sched.sv
     - 43/43 (100.0%)
     - 39/40 (97.5%)
   * - lzf_dec_front.sv
     - 20/20 (100.0%)
     - 8/8 (100.0%)
   * - lzf_fifo.sv
     - 1/1 (100.0%)
     - 2/2 (100.0%)
   * - lzf_flip_eng.sv
     - 7/7 (100.0%)
     - 2/2 (100.0%)
   * - lzf_line_buf.sv
     - 45/45 (100.0%)
     - 38/38 (100.0%)
   * - lzf_line_dec.sv
     - 13/13 (100.0%)
     - 4/4 (100.0%)
   * - lzf_line_enc.sv
     - 10/10 (100.0%)
     - 2/2 (100.0%)
   * - lzf_macro_port.sv
     - 8/8 (100.0%)
     - 6/6 (100.0%)
   * - lzf_maint_job.sv
     - 8/8 (100.0%)
     - 10/10 (100.0%)
   * - lzf_oldest_pick.sv
     - 10/10 (100.0%)
     - 10/10 (100.0%)
   * - lzf_op_arb.sv
     - 4/4 (100.0%)
     - 10/10 (100.0%)
   * - lzf_pv_job.sv
     - 5/5 (100.0%)
     - 8/8 (100.0%)
   * - lzf_pv_ladder.sv
     - 2/2 (100.0%)
     - 4/4 (100.0%)
   * - lzf_pv_popcount.sv
     - 8/8 (100.0%)
     - none
   * - lzf_pv_seq.sv
     - 33/33 (100.0%)
     - 44/44 (100.0%)
   * - lzf_pwr_mgr.sv
     - 7/7 (100.0%)
     - 14/14 (100.0%)
   * - lzf_ram.sv
     - 2/2 (100.0%)
     - 2/2 (100.0%)
   * - lzf_read_ref.sv
     - 13/13 (100.0%)
     - 16/16 (100.0%)
   * - lzf_reg.sv
     - 2/2 (100.0%)
     - 2/2 (100.0%)
   * - lzf_regs.sv
     - 13/13 (100.0%)
     - 4/4 (100.0%)
   * - lzf_regs_cfg.sv
     - 15/15 (100.0%)
     - 10/10 (100.0%)
   * - lzf_rst_sync.sv
     - 1/1 (100.0%)
     - 2/2 (100.0%)
   * - lzf_scrub.sv
     - 12/12 (100.0%)
     - 18/18 (100.0%)
   * - lzf_telemetry.sv
     - 14/14 (100.0%)
     - 18/18 (100.0%)
   * - lzf_wear_lvl.sv
     - 28/28 (100.0%)
     - 22/22 (100.0%)
   * - Total
     - 399/399 (100.0%)
     - 406/408 (99.5%)

Merged with two banks
~~~~~~~~~~~~~~~~~~~~~

``make coverage`` in ``bash .ci/run`` at commit ``58bd68c`` merged every unit testbench, the
one-bank list and the two-bank list under Verilator. rww_random, a known failure under Verilator,
was left out of the data. The merge covers 453 of 453 line points and 494 of 496 branch points
(99.6%), with every file at 90% or more of both. ``lzf_op_arb_stream.sv`` has 6 of 6 line and 10
of 10 branch points, and every point that was excluded for want of the two-bank runs is hit. The
two branch points not hit are ``lzf_axi_rd``'s stage hit and ``lzf_cur_sched``'s phase with no
cells, which cannot be reached (see Uncovered). Of the 251 covergroup bins, 244 were hit and the
7 missed are listed in ``dv/cov/cover_waivers.txt``. The split of the wear leveler moved its
points into ``lzf_map_regs.sv``, ``lzf_map_xlate.sv`` and ``lzf_map_jobs.sv``, each at 100% of
both, and left ``lzf_wear_lvl.sv`` with none. That run failed its coverage step only because
``dv/cov/no_points.txt`` did not yet list that file, and ``make coverage-report`` on the same data
passes with the entry.

``bash .ci/run`` at commit ``a871983``, which holds the RTL of release 1.2 and the testbench in
which rww_random passes under Verilator, merged the same runs with rww_random in them. It covers
451 of 454 line points and 500 of 502 branch points. Its coverage step failed on
``lzf_axi_rd_pace.sv`` alone, at 17 of 20 line points: the three arms of the case statement in
``room_of``, the function that picks the R room of a parked read, showed no count, while the case
statement above them was counted 4,569,552 times. One of the three arms is taken at every count,
so Verilator 5.052 loses the count of an arm that leaves the function through ``return``. The
three arms are now excluded with that reason, and ``make coverage-report`` on the same data
passes: 451 of 451 line points, 500 of 502 branch points (the two above), and 244 of 251 bins
with the 7 missed listed.

``bash .ci/run`` at commit ``b762990``, which holds release 1.2 with its repairs and their tests,
covers 453 of 453 line points (the two more than at ``a871983`` are in ``lzf_axi_rd.sv``, the only
file whose statements the repairs changed), 500 of 502 branch points (the two above), and 244
of 251 bins with the 7 missed listed. The word mask of a burst is a function of ``lzf_pkg``, to
which Verilator gives no point, so its INCR and WRAP arms are not counted; ``lbcopy_uncorr``
reads through both.

Exclusions
~~~~~~~~~~

``dv/cov/exclusions.txt`` leaves these points out of the figures:

* lzf_pwr_mgr line 169, the ``default`` arm of the power state case. The four states fill the
  two-bit code.
* lzf_pv_seq line 705, the ``default`` arm of the sequencer state case. After reset the state
  register only loads the twelve named states. From a random start (random_init) it can hold one
  of the four unused codes until the reset reaches it, but the three seeds of the list did not
  draw one.
* lzf_axi_rd_pace lines 371 to 373, the three arms of the case in ``room_of``. The function is
  called from a continuous assignment and every arm ends in ``return``. Verilator counts the case
  statement but none of the arms, although one of them is taken each time.

An exclusion names its point by file, line number, kind and Verilator's comment, as
``cov_summary.py`` keys the points, so the exclusions depend on their line numbers and must be
moved with any change of the RTL above them. An exclusion that matches no point fails the coverage
run, so a moved line is noticed rather than counted against the file. One that lands on another
point of the same kind by chance would not be noticed, which is why the comment is given where
Verilator writes one.

The ``default`` arm of the current scheduler's state case (lzf_cur_sched line 631) is not
excluded, because random_init seed 1 reaches it in the same way, with the state flops at an unused
code before the reset.

Until the two-bank runs joined the coverage, eight further points were excluded because only two
banks reach them: the age pick of the parked and retry offers (``lzf_axi_rd_park``), the bank of a
command in the macro port, and the booking, work count and window of a parked read's grant in the
R pacing (``lzf_axi_rd_pace``). ``lzf_op_arb_stream.sv``, which only the two-bank build
instantiates, was listed as holding no point. These exclusions are gone, and the points count like
any other.

Cover points
------------

The covergroups of the test plan are counted from ``merged.dat`` by ``dv/cov/cover_report.py``,
because ``get_coverage()`` returns 0 under Verilator. Coverpoints and crosses are counted as
separate bins. In the same CI run 147 of 152 bins are hit. The 5 missed ones cannot be hit, and
each is listed in ``dv/cov/cover_waivers.txt`` with its reason.

.. list-table::
   :header-rows: 1

   * - Group
     - Bins hit
     - Missed
   * - ``job_cg``
     - 26 of 29
     - host with an uncorrectable source, move and restore not programmed (none can happen)
   * - ``retire_cg``
     - 5 of 6
     - a claim past the last spare (cannot happen)
   * - ``gap_cg``
     - 4 of 4
     -
   * - ``half_cg``
     - 16 of 16
     -
   * - ``ladder_cg``
     - 39 of 39
     -
   * - ``wake_cg``
     - 16 of 17
     - light sleep left for a cleared PD_EN (cannot happen)
   * - ``flip_cg``
     - 7 of 7
     -
   * - ``lend_cg``
     - 26 of 26
     -
   * - ``count_cg``
     - 5 of 5
     -
   * - ``own_cg``
     - 3 of 3
     -

The ladder bins of steps 1 to 8 with a clean or corrected line come from retry_recovers, the
wakes from light sleep by a due patrol and by a cleared SLEEP_EN from light_sleep_patrol. The
restore of an uncorrectable copy comes from restore_src_uncorr, and all eight subblocks flipped
from flip_all_eight.

The retired and write-fail outcomes of the maintenance jobs come from the tests of
``dv/tb/tb_top_tests_retire.svh``: a patrol save and a restore that retire from patrol_retires
and restore_retires (move_retires_gap hits the move that retires its row), and a move, a patrol
save and a restore that end in a write fail from move_write_fail, patrol_write_fail and
restore_write_fail. restore_retire_map_sync also hits restore_x_retired.

The covergroups of write pausing (``dv/chk/lzf_pause_cov.sv``) follow the job from the macro
port. The restore bins come from pause_maint. Its first restore finds a cell of level 10 sensed
at 01, so it runs SET, RESET and partial-SET rounds, and reads of other lines wait through all of
them. The read held from before the restore's pre-read to after its last command comes from the
second restore, whose line is read during the restore's source sense of the gap row.

A claim past the last spare cannot happen. A job claims a spare only while SPARE_PTR plus the
spares it has already claimed is below 64, and SPARE_PTR cannot move while the job runs. Software
can write it only while HOST_EN and STATUS.BUSY are clear, and a job keeps BUSY set from its start
to its completion, which is the only other place where SPARE_PTR advances. So SPARE_PTR plus the
job's spares never passes 64.

Two banks
~~~~~~~~~

With two banks, the job covergroups of ``lzf_job_cov`` take the gap, START and spare pointer of
the bank of each job result, so the places are those of one bank (the top slot is 16,384, the last
spare 32), and ``job_cg``, ``retire_cg`` and ``gap_cg`` gain the bank of the job as a coverpoint,
crossed with the kind, the spare pointer and the place of the move. With one bank only the bank-0
bins are hit. The pause covergroups follow one macro port and are bound in the one-bank build only.
Their two-bank counterparts are these:

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Group
     - Sampled in
     - Bins
   * - ``free_cg``
     - lzf_pcmc, every host read sensed in the free bank while a job runs
     - job kind (host, move, patrol, restore) crossed with the job's phase (source part, pre-read,
       RESET, SET and partial-SET rounds), the job's bank crossed with the phase, and a read
       during a rerun on a spare
   * - ``job_bank_cg``
     - lzf_pcmc, every host read sensed in the job's bank while the job runs (a lent read)
     - job kind, and the job's bank crossed with the phase of the program part
   * - ``park_grant_cg``
     - lzf_pcmc, every parked read granted
     - granted at a pause point of its bank's job (lent) or once its bank is free, crossed with the
       bank
   * - ``park_cg``
     - lzf_axi_rd_park, parked slots
     - a parked read completed from the job's entry, the fourth parked read (the park limit), and a
       parked read of the running restore's line

``lzf_bank_cov`` follows the job from its grant to its done pulse, with its kind and bank from the
grant. The phase is the source part (the fill read or source sense with its ladder steps) up to the
job's first verify sense, then the pre-read, and after each pulse the kind of that pulse. A
program command on another row than the job's first one starts a rerun on a spare. Both modules
bind to unit ports and to the nets between the units, so they need no change when a unit's
inside does.

Uncovered
---------

These points of the RTL are hit by no test, unit or top level:

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Unit and place
     - What is not reached
     - Reason
   * - lzf_axi_rd line 483
     - The ``?:`` arm with ``dec_stage_hit``: a decoded line arriving for the slot whose
       line-buffer copy is still in the stage register.
     - Cannot be reached. The stage holds a copy for at most two cycles after its grant: the
       cycle after the grant, and one more only when a decoded line of another slot takes the
       store port in that cycle, because senses, and so decodes, are at least tSENSE+1 (3)
       cycles apart. The slot's own decoded line needs its sense (tSENSE, at least 2 cycles)
       and the decode after it, so it always arrives after the copy has left the stage.
   * - lzf_cur_sched line 609
     - A phase with no cells to pulse, which goes from the request straight to the return state.
     - Cannot be reached. The sequencer issues a phase only when the flag of its kind
       (``any_q`` in ``lzf_pv_seq``) is set, and that flag is taken from the same cell mask
       one cycle before the issue, with nothing changing the mask in between. A second write
       that finds every cell at its new target issues no phase at all, as flip_empty_write
       shows.
   * - lzf_read_ref line 146
     - The saturating arm of a PCOUNTn restore that lands in the cycle of a program of its
       region, with the restored count at its maximum. Verilator counts the arm as hit since
       pcount_saturate, because it evaluates the assignment whenever the restored value changes.
     - The case cannot happen. A PCOUNTn write is accepted only with HOST_EN clear and BUSY
       clear, and the only programs that complete with HOST_EN clear belong to jobs that were
       running when it was cleared, which keep BUSY set through the cycle of their count. The
       accepted write lands one cycle after its access, so at least two cycles after the count.
       pcount_saturate writes PCOUNT2 again and again from the moment HOST_EN is cleared in a
       program of region 2: the access in the cycle of the count is refused, and the first
       accepted write lands five cycles after the count (the testbench's APB master starts an
       access every four cycles). It restores 0xFFFFFF, which may take the arm in
       Verilator's count, because the assignment is evaluated whenever the restored value
       changes.

At the top level alone the figures are 391 of 396 line points (98.7%) and 394 of 402 branch points
(98.0%). Besides the points above, the top-level tests miss a few register-file arms (``lzf_regs``
line 187, ``lzf_regs_cfg`` lines 126, 290, 298 and 299), the patrol's ``lzf_scrub`` line 132 and two
arms of ``lzf_axi_rd`` (lines 473 and 484), which the unit testbenches reach, and ``lzf_pv_seq``
line 652 (the first verify sense of a round waiting for the macro port), which only tb_pv reaches
with its own port model. At the top level the arbiter starts a job only when the port can issue, so
that wait may be unreachable there. age_saturate was written for the saturating arm of an AGEn
restore (``lzf_read_ref`` line 135), sleep_idle_zero for the idle count that is already at
SLEEP_IDLE (``lzf_pwr_mgr`` line 104), and both are now hit. region_last_slot was written for
the region of a line whose slot sum is the last slot of a region and lies past the gap
(``lzf_map_xlate`` line 165): with START 0 and GAP 100, line 1023 sits in slot 1024, and the test
checks that it is stored in region 1's format and counted in PCOUNT1.

Expression coverage
-------------------

Most of the arbiter is continuous assignments, the lending decision of write pausing among them,
so ``lzf_op_arb.sv`` carries only 4 line points and 10 branch points. To see whether the terms
of those assignments are exercised, the five units that write pausing changed (``lzf_op_arb``,
``lzf_pv_seq``, ``lzf_cur_sched``, ``lzf_line_buf`` and ``lzf_axi_rd``) are also measured with
Verilator's expression coverage. This is a report beside the line and branch gate, not a gate
of its own, and it is not part of ``make ci``.

For every condition built from ``&&``, ``||``, ``!`` and the bits of a reduction, Verilator
places one point on each combination of terms that decides the value on its own. For
``a && b`` the points are ``(a==0) => 0``, ``(b==0) => 0`` and ``(a==1 && b==1) => 1``. A point
that is never hit names a term that no test set to the value that would have decided the
expression.

``make coverage-expr`` runs ``dv/cov/run_expr.sh``. It runs ``dv/cov/run_tests.sh`` over the
one-bank list and the unit list of ``make test-verilator`` (``VJOBS`` jobs), without the
two-bank list, with ``VERILATOR_FLAGS`` set to ``--coverage-expr`` and ``BUILD/coverage_expr`` as
its build folder, so the one-bank top-level testbench and every unit testbench get a build of their
own beside those of the line and branch coverage.
The data of every run are merged by ``verilator_coverage --filter-type expr``, which keeps the
expression points only, and annotated into ``BUILD/coverage_expr/report/annotated``.
``dv/cov/expr_summary.py`` then counts the points of the five files, once per place in the
source and term combination, whatever the instance or testbench, and lists the points never
hit in ``summary.txt``. The script fails if a run failed, is missing or left no data, if a
record cannot be parsed, or if one of the five files has no expression point in the data. A test
named in ``dv/tb/known_failing.txt`` is left out of the data, as in ``make coverage``. The
script does not judge the figures. ``bash dv/cov/run_expr.sh report`` reports the data already there.

The script leaves every other design file out of its build's coverage (a generated
``coverage_off`` list), because with every file counted the top-level model was still compiling
after 110 minutes. With the five files only, the top-level build took 2,913 s and the runs of both
lists 3,675 s on three jobs, beside a CI run.

Results
~~~~~~~

``make coverage-expr`` at commit ``6bc80a7``, whose RTL is that of release 1.1 (``4e826fb``),
passed every run of both lists and gives these expression points, hit of total:

.. list-table::
   :header-rows: 1

   * - File
     - Expression points
   * - lzf_op_arb.sv
     - 176/176 (100.0%)
   * - lzf_pv_seq.sv
     - 173/184 (94.0%)
   * - lzf_cur_sched.sv
     - 91/92 (98.9%)
   * - lzf_line_buf.sv
     - 183/184 (99.5%)
   * - lzf_axi_rd.sv
     - 173/178 (97.2%)
   * - Total
     - 796/814 (97.8%)

The 18 points not hit are these. In ``lzf_pv_seq`` all 11 belong to the parity of the unused tag
fields (``unused_tag``, line 747), which only keeps the lint quiet. In ``lzf_line_buf`` the one
point is the release of a held entry with MAP_SYNC cleared while its map number is not yet due
(line 171), which belongs to the map hold of release 1.0. The other six are on lines of the read
path and the current scheduler: the stage hit of the decoded line (``lzf_axi_rd`` line 391) and
the phase with no cells (``lzf_cur_sched`` line 596), both unreachable as Uncovered explains, and
the retry offer from slots 4 to 7 (``lzf_axi_rd`` line 287, four points), in the table below.

Terms of the pause logic
~~~~~~~~~~~~~~~~~~~~~~~~

The pause logic is made of these terms:

* in ``lzf_op_arb``, the lending decision (``job_load``, ``lend_free``, ``lend_room``,
  ``lend_allowed``, ``lend_retry``, ``lend_sense``, ``lend_decide``), its inputs (the job's
  ``point``, ``current_wait`` and ``command`` flags, ``PAUSE_READS``, the lent-read count, the
  port's issue-ok and load-ok, the decoder's room, and the restore holds ``retry_restore_hit``,
  ``sense_restore_hit``, ``ar_wait_q`` and ``ar_restore_q``), and the state it keeps
  (``lend_count_q``, ``restore_run_q``, ``paused_q``);
* in ``lzf_pv_seq``, the pause point (``program_part_q``, ``pause_state_d``) and its flag
  register, and the flags sent to the arbiter;
* in ``lzf_cur_sched``, ``current_wait`` and the command flag, and the request and grant that a
  pause leaves held (``request_load``, ``grant_seen``, ``return_end``, ``pulse_accept``);
* in ``lzf_line_buf``, the own-line view: the running job's line (``running``,
  ``prog_line``), ``lb_rd_acc_prog_o`` and the view over a full entry below
  (``below_full``, ``view_full``);
* in ``lzf_axi_rd``, a new read of the running job's line waiting at acceptance
  (``lb_rd_acc_prog_i``) and a retry of it held (``slot_prog_q``, ``retry_open``).

A first measurement, of the unit testbenches alone, left these terms of the pause logic set one
way only. The table says which test sets them now, or why they cannot be reached:

.. list-table::
   :header-rows: 1
   :widths: 16 40 44

   * - File
     - Term
     - Which test sets it, or why it cannot be reached
   * - lzf_op_arb.sv
     - ``lend_retry`` at 1 (line 226), and with it the retry acknowledge and ``lend_decide``
       through a lent retry (lines 229 and 233): a retry lent at a pause point.
     - tb_arb ``test_pause_retry``: six retries arrive while a host job runs in a saturating
       read stream, and every one is acknowledged during the job. The top-level test
       pause_retry was written for the same case, but its data are not in this measurement.
   * - lzf_op_arb.sv
     - ``lend_count_q`` at its top value (line 399), which stops the count from wrapping.
     - tb_arb ``test_pause_count_top``: a current wait of 2,704 cycles lends 301 reads, the
       count reaches 255, and after the wait the checks of the testbench see no more than
       ``PAUSE_READS`` reads lent before the next command.
   * - lzf_line_buf.sv
     - The middle-entry term of ``below_full`` at 0 (line 460): an older entry of the line with
       another entry of the line between it and the reading entry.
     - tb_front ``own_line_over_held``: a job's entry held for MAP_ACK, a second job of the line
       in program above it and a partial write on top. Reads of the line are served from the
       view without a sense.
   * - lzf_cur_sched.sv
     - ``phase_cells == 0`` in the request state (line 596), the phase with no request.
     - Cannot be reached, as the entry of ``lzf_cur_sched`` under Uncovered explains.
       ``request_load`` is set both ways.
   * - lzf_axi_rd.sv
     - The retry offer with ``retry_open`` of slots 4 to 7 at 1 (line 287).
     - The top-level test slots_retry, written after this measurement. A retry waits in the slot
       of its read, and slots are taken lowest free first, so it needs five or more reads open
       and a failing one among the last four slots. slots_retry puts a failing read behind 0 to
       7 open reads in turn. The expression build of ``make coverage-expr``, run on seed 1 of
       slots_retry alone, hit the term for slots 4 to 7 (102, 120, 120 and 84 times). The full
       expression run was not repeated, so the figures above are those without the test.

Every other expression point on the lines of these terms was hit in the measurement above. Each new test
passes on the simulator (``make test-arb``, ``make test-front``) and under Verilator with
expression coverage (``dv/cov/run_unit.sh`` with ``VERILATOR_FLAGS=--coverage-expr``), where the
points it was written for are hit.
