Testbench models of the macro and the current budget
====================================================

The testbench replaces the two things that sit outside the controller: the phase-change macro and
the chip-level current arbiter. The macro model is a C array model behind a thin SystemVerilog
wrapper (``lzf_macro_model``) that owns the port timing and the protocol checks. The budget model
(``lzf_budget_model``) is plain SystemVerilog. Both report a protocol violation with ``$error``,
so a test that breaks the protocol fails on the simulator.

Macro model
-----------

Each ``lzf_macro_model`` instance creates its own array in C (a handle per instance), so two
controllers have two independent macros. The array has ROWS rows of 292 cells, 32,833 by default
and 16,417 for one bank of the dual-bank macro. Every cell holds
its programmed level, a resistance drawn when it was last pulsed, its own drift exponent, the
model time of its last pulse, a pulse count and a program count.

A sense compares each cell's present resistance with the thresholds of the three reference codes
of the command. The threshold of code c is R(c) = 10^(3 + 4c/63) ohm, and a cell reads 11 when
R < R(r0), 10 when R < R(r1), 01 when R < R(r2), and 00 otherwise, tested in that order.

Levels and spread
~~~~~~~~~~~~~~~~~

The level means are those of Table 1 of "Multi-tiered reliability of MLC PRAM". A pulse draws the
resistance log-normally: log10 R is Gaussian around log10 of the mean, with the standard deviation
of the level in decades.

.. table:: Levels of the macro model

   =====  ===========================  ===========  =====================
   Level  State                        Mean         Deviation (decades)
   =====  ===========================  ===========  =====================
   00     RESET, amorphous             2300 kOhm    0.17
   01     intermediate                 46 kOhm      0.05
   10     intermediate                 15 kOhm      0.008
   11     SET, crystalline             10 kOhm      0.004
   =====  ===========================  ===========  =====================

The paper (section 3) gives a deviation of 0.17 for every level. Read as decades of log10 R, that
is sensible for the RESET level but not for the others, because levels 10 and 11 are only 0.18
decades apart and would overlap by about a third. We keep 0.17 for RESET and give the other levels
tighter spreads, chosen so that the mean of each level lies about four deviations inside the band
that the reset values of VERIFY_LO and VERIFY_HI accept for it. A single pulse then lands in its
verify band all but a few times in 100,000, so verify retries happen, but rarely. ``set_spread`` changes
any of the four values, for example to the paper's 0.17 everywhere.

Backdoor loads (``load_row``, ``load_all``) place each cell at exactly the mean of its level.

Pulses
~~~~~~

A pulse takes effect when ``mac_pulse_en`` falls, on every cell of its mask.

* RESET: the cell goes to level 00 and its program count N is incremented. The drawn resistance is
  then lowered by the stuck-SET drop (below).
* SET ramp: the cell goes to level 11.
* Partial-SET step: the cell moves one level toward SET (00 to 01, 01 to 10, 10 to 11) and draws a
  new resistance from that level. With the overshoot probability (default 0.001) it moves one
  level further instead. A step on a cell at 11 changes nothing.

A pulse that is held below the minimum width for its kind, or that the model's own reset cuts
short, acts on a random half of its cells. That is what the controller sees after a reset in
mid-pulse: the line it was programming may be partly changed.

Stuck-SET drop
~~~~~~~~~~~~~~

Repeated cycling lowers the RESET resistance (section 3 of the paper). After a RESET pulse the
resistance is R = R_drawn - a N^b, with a = 151,601 ohm and b = 0.16036, where N is the cell's
program count, that is the number of RESET pulses it has had plus any wear preset with
``set_wear``. The result is not allowed below 10 kOhm. With the read code r2 = 40 (346 kOhm) a
mean cell starts to read 01 somewhere between 10^6 and 10^7 programs:

.. table:: RESET level after N programs (median)

   ==========  ===========
   N           R
   ==========  ===========
   1           2148 kOhm
   10^4        1636 kOhm
   10^6        910 kOhm
   10^7        290 kOhm
   ==========  ===========

Drift
~~~~~

Levels 00, 01 and 10 drift upward with the usual power law, R(t) = R0 (t/t0)^nu for t > t0, where
t is the time since the cell was last pulsed or loaded and t0 = 1 s. The SET level does not drift.
The drift coefficient has the paper's mean of 0.11, and each cell draws its own nu from a Gaussian
whose deviation is 40 % of the mean (clipped at zero), again as in section 3 of the paper. For
example, a level-10 cell at 15 kOhm reaches the r1 threshold of code 22 (24.9 kOhm) after about
100 s with the mean coefficient, so about half the level-10 cells read 01 at that age.

Model time is counted in seconds. It advances by a programmable number of seconds per clock cycle
(0 by default, so nothing drifts unless a test asks for it) and by whatever a test adds with
``advance_time``. ``set_age`` sets the age of one row or of every row directly.

Stuck cells
~~~~~~~~~~~

``set_stuck`` fixes a cell at a level. The cell then reads at the mean of that level whatever is
pulsed or loaded, and it does not drift. Its pulses are still counted. A level of -1 releases it.

Raw bit errors
~~~~~~~~~~~~~~

For the error-rate run the model can add persistent errors at a given raw bit error rate p. Each
time a row is loaded (``load_row``, or every row at ``load_all``), every odd bit and every even bit
of the row is chosen to be wrong with probability p, independently, from a seeded hash of the seed,
the row and its load count. The errors are applied to every read of that row after the level has
been sensed. The level is split into its odd and even bits (odd = L[1], even = L[1] ^ L[0]), the
chosen bits are flipped, and the bits are mapped back to a level. A read therefore shows the same
errors until the row is loaded again, and pulses do not change them. ``set_raw_ber`` must be called
before the rows are loaded.

Initial contents
~~~~~~~~~~~~~~~~

A new instance holds the encoded all-zero line at t=2 in every row. Its check bits are zero and its
pad cells are at SET, so cells 0 to 274 are at 00 and cells 275 to 291 at 11. ``load_all`` gives
every row another line and clears every count, stuck cell and wear preset, as for a fresh macro.
The model's ``rst_n`` resets only the port. The array keeps its contents through it, as a real
macro does.

Port timing
~~~~~~~~~~~

The wrapper follows the macro port of the interface specification. In the tables below, c is the
cycle of the command.

.. table:: Macro port timing of the model

   ======================  ===================================================================
   Event                   Behaviour
   ======================  ===================================================================
   Sense in cycle c        ``mac_ready`` low in c+1 to c+tSENSE, levels valid in c+tSENSE only
   Pulse in cycle c        ``mac_ready`` low from c+1 to the first cycle with pulse enable low
   Power-down              ``mac_ready`` low while high and for T_PWRUP cycles after it falls
   Model reset             ``mac_ready`` low in reset and for T_PWRUP cycles after it
   Ready-low window        ``mac_ready`` low while idle, see below
   ======================  ===================================================================

A command is taken in the cycle in which ``mac_cmd_valid`` and ``mac_ready`` are both high. To
test a controller against a slow macro, ``set_ready_stalls(percent, max)`` (or the plusarg
``+MAC_READY_STALL=percent,max``) opens ready-low windows while the port is idle: in each idle
cycle a window starts with the given chance and lasts 0 to ``max`` cycles, drawn uniformly.
``ready_stall_windows`` counts them.

Outside its valid cycle ``mac_levels`` is X, or zero under Verilator. The units in flight
(``mac_units_in_flight``) are the number of cells in the pulse mask times the weight of the
pulse kind, in every cycle where ``mac_pulse_en`` is high during a pulse, and zero otherwise.

Protocol checks
~~~~~~~~~~~~~~~

Each of the following is an error. In expect-error mode (``set_expect_errors(1)``) it is printed
and counted but does not fail the test, which is how the self-test proves that each check fires.

* a command while ``mac_power_down`` is high;
* ``mac_cmd_valid`` falling, or a command field changing, while the command waits for
  ``mac_ready``;
* X on ``mac_cmd_valid``, on the operation or row of a command, on the references of a sense, or
  on the kind or mask of a pulse;
* a row at or above ROWS (above 32,832 by default), or pulse kind 3;
* ``mac_pulse_en`` high without a pulse command, or during a sense;
* ``mac_pulse_en`` not raised in the cycle after a pulse command;
* ``mac_pulse_en`` held longer than the width of the kind (T_RESET, T_SET, T_PSET);
* ``mac_pulse_en`` held for fewer cycles than the minimum of the kind;
* ``mac_power_down`` raised while a sense or pulse is in progress;
* the first command after ``mac_power_down`` falls, taken fewer than T_PWRUP cycles after the
  fall.

Ready comes back T_PWRUP cycles after power-down falls, so the last check fires only when a test
gives ready back earlier with ``set_pwrup_ready``, which is how it proves that the controller
counts T_PWRUP itself rather than only waiting for ready.

A reset of the controller in mid-pulse drops the pulse enable early, which is a legal event for
the controller but breaks the minimum width. A test that does this calls
``set_abort_allowed(1)`` first, and the model then counts such pulses (``aborted_pulses``) instead
of flagging them. A reset in the cycle after the pulse command cuts the pulse before its enable
rises. With aborts allowed this is counted the same way and changes no cell.

Parameters and functions
~~~~~~~~~~~~~~~~~~~~~~~~

.. table:: Parameters of lzf_macro_model

   ========================================  =========  ===================================================
   Parameter                                 Default    Meaning
   ========================================  =========  ===================================================
   SEED                                      1          seed of the instance's random draws
   ROWS                                      32833      rows of the array, 16417 for one bank of two
   T_SENSE                                   8          sense latency, as TIMING0.T_SENSE
   T_PWRUP                                   16         power-up time, as TIMING0.T_PWRUP
   T_RESET, T_SET, T_PSET                    4, 24, 8   largest pulse width of each kind, as TIMING1
   MIN_T_RESET, MIN_T_SET, MIN_T_PSET        2, 12, 4   smallest pulse width of each kind
   RESET_WEIGHT, SET_WEIGHT, PSET_WEIGHT     4, 2, 1    units per cell of each kind, as CUR_WEIGHT
   NAME                                      "macro"    name in messages
   ========================================  =========  ===================================================

Rows and cells are numbered from 0 and levels use the port codes (0 RESET to 3 SET). A row of -1
means every row where noted.

.. table:: Functions of lzf_macro_model

   ================================================================  ==============================================
   Function                                                          Effect
   ================================================================  ==============================================
   ``load_all(levels_t levels)``                                     fresh macro, every row holds ``levels``
   ``load_row(int row, levels_t levels)``                            one row at the level means, age 0
   ``levels_t peek_row(int row, ref_set_t refs)``                    levels a sense would return now
   ``real peek_resistance(int row, int cell_index)``                 present resistance in ohm
   ``set_stuck(int row, int cell_index, int level)``                 stuck cell, -1 releases it
   ``set_raw_ber(real p, int unsigned seed)``                        raw errors for rows loaded afterwards
   ``set_age(int row, real seconds)``                                age of a row, or of every row with -1
   ``advance_time(real seconds)``                                    move model time forward
   ``set_time_scale(real seconds_per_cycle)``                        model seconds per clock cycle
   ``real model_time()``                                             present model time in seconds
   ``set_spread(int level, real sigma_log10)``                       deviation of a level in decades
   ``set_drift(real nu, real nu_sigma_ratio, real t0_seconds)``      drift law (0.11, 0.4, 1.0)
   ``set_overshoot(real p)``                                         partial-SET overshoot probability
   ``set_wear(int row, int cell_index, int unsigned count)``         program count, -1 for every cell or row
   ``int unsigned pulses(int row, int cell_index)``                  pulses a cell has received
   ``int unsigned program_count(int row, int cell_index)``           N of the stuck-SET drop
   ``int unsigned raw_flips(int row, int cell_index)``               raw errors of a cell (bit 1 odd, bit 0 even)
   ``real threshold(int code)``                                      R(code) in ohm
   ``set_timing(sense, pwrup, reset_width, set_width, pset_width)``  follow TIMING0 and TIMING1
   ``set_min_widths(reset_width, set_width, pset_width)``            minimum pulse widths
   ``set_weights(reset_weight, set_weight, pset_weight)``            follow CUR_WEIGHT
   ``set_pwrup_ready(int cycles)``                                   ready returns this long after power-down falls, -1 for T_PWRUP
   ``int unsigned last_pwrup_gap()``                                 cycles from the last power-down fall to the next command
   ``set_expect_errors(bit on)``                                     count violations instead of failing
   ``set_abort_allowed(bit on)``                                     accept pulses cut short by a reset
   ``int unsigned errors()``                                         violations seen
   ``int unsigned aborted_pulses()``                                 pulses cut short and accepted
   ``int unsigned sense_commands()``, ``pulse_commands()``           commands taken
   ================================================================  ==============================================

When a test changes TIMING0, TIMING1 or CUR_WEIGHT in the controller it must make the same change
in the model, or the model will flag the new widths or report wrong units in flight.

Budget model
------------

``lzf_budget_model`` arbitrates one budget of current units between CONTROLLERS current ports
(two in the top-level testbench). It follows the level protocol of the current port:

* The grant is registered. A grant given in cycle k+1 is between ``cur_req_min`` and
  ``cur_req_units`` of cycle k (a minimum of zero counts as one).
* Once nonzero, a grant stays constant until the request falls to zero, and it falls to zero in
  the next cycle.
* Controllers whose request is waiting are served round robin, starting after the one granted
  last. A waiting controller whose minimum does not fit in the free units holds back those behind
  it, so a large minimum is never starved by smaller ones. A minimum larger than the whole budget
  can never be served and holds back nobody.
* A grant is never below the minimum, so a budget of 6 with two RESET minimums of 4 serves one
  controller at a time instead of giving each 3.

The size of a new grant depends on the policy: greedy (0, the default) grants the request or the
free units if fewer, minimum (1) grants exactly the minimum, and random (2) grants a random size
in between and withholds all grants in a random quarter of the cycles.

Every cycle the model checks that the sum of the units in flight does not exceed the budget, that
each controller's units in flight do not exceed its grant, that a controller changes a held
request only by dropping it to zero, and that a nonzero request's minimum is not above the
request. A request that rises from zero, or changes in the cycle after a zero grant, is legal. It
also checks its own grants against the rules above. With the watchdog set to K cycles, a
controller that holds a nonzero request for more than K cycles without a grant is an error.

.. table:: Parameters and functions of lzf_budget_model

   ==================================  =========================================================
   Name                                Meaning
   ==================================  =========================================================
   CONTROLLERS                         number of current ports (default 2)
   BUDGET                              units shared by all ports (default 64)
   WATCHDOG                            progress watchdog in cycles, 0 off (default)
   SEED                                seed of the random policy
   ``set_budget(int unsigned)``        new budget, used for new grants and for the check
   ``set_policy(int)``                 0 greedy, 1 minimum, 2 random
   ``set_watchdog(int unsigned)``      watchdog in cycles, 0 off
   ``set_expect_errors(bit)``          count violations instead of failing
   ``errors()``                        violations seen
   ``peak_in_flight()``                largest sum of units in flight seen
   ``grants(int)``                     grants given to a port
   ``longest_wait(int)``               longest wait of a port for a grant, in cycles
   ==================================  =========================================================

Ports: ``cur_req_units``, ``cur_req_min`` and ``cur_grant_units`` are packed arrays of ``units_t``,
one element per controller, and ``units_in_flight`` takes each macro model's
``mac_units_in_flight``.

Use in the testbench
--------------------

In the top-level testbench each controller drives its own macro model, and the two current ports
meet in one budget model whose ``units_in_flight`` come from the two macro models. The macro models
and the budget model take the testbench's power-on reset, not the controllers' resets, because a
controller reset must not reset the macro or the arbiter.

* Error-rate run: ``set_raw_ber(1.55e-3, seed)``, then ``load_row`` each line encoded by the
  reference encoder, then read every line once. With drift off and levels at their means the only
  errors are the chosen ones.
* Stuck cells: ``set_stuck`` on the destination row before a write, at the level that makes the
  cell visible or invisible for the data written.
* Drift and the read references: load lines, ``advance_time`` or ``set_age``, and read with the
  region's age bucket. ``set_time_scale`` ties model time to simulated cycles instead.
* Worn rows: ``set_wear`` on a row before writing it, so that its RESET cells land near or below
  r2.
* Reset in mid-pulse: ``set_abort_allowed(1)`` on that controller's macro model before the reset.
* Budget near the minimum: ``set_budget(6)`` with both controllers in RESET phases and the
  watchdog set.

The self-test ``tb_models`` (file list ``dv/tb/models.f``, which also lists the C files) drives
the pins of two macro models and the budget models directly, with fixed seeds, on the simulator and
on Verilator. It checks the sense and pulse timing, the four distributions, the step and overshoot
rate, stuck cells, the stuck-SET drop at 10^6 and 10^7 programs, drift growing with age, the
raw-error rate on 20,000 cells at 1.55e-3 and 1e-2 (within three deviations for each half), pulses
cut short, every protocol check in expect-error mode, the grant rules, round robin, the order rule
with three ports and a random run of two protocol-correct controllers, also at a budget of 6. The
four-state checks of X on the command pins run only on the simulator, because Verilator has no X.

Two banks
~~~~~~~~~

A controller built with BANKS = 2 drives one macro model per bank, each with ROWS = 16,417 and
its own seed, so each bank has its own port timing and its own protocol checks. Rows are numbered
within the bank (slots 0 to 16,384, then spares 16,385 to 16,416), and a row from 16,417 up is
flagged as out of range.

The reference model takes the same map once it is told the bank count with
``lzf_txn_set_banks(inst, 2)``, which puts its registers at the two-bank reset values and is kept
through ``lzf_txn_reset``. LA bit 14 then selects the bank, and each bank translates with its own
START, GAP and spare pointer (START1, GAP1 and SPARE_PTR1 for bank 1) and its own 16 regions.
Retirement entries match on both BANK and SLOT. For example, with START1 = 16,383 and GAP1 = 0,
LA 16,385 (line 1 of bank 1) sits in slot 1 of bank 1, and a wrap move of bank 1 sets GAP1 to
16,384 and START1 to 0. ``lzf_txn_translate_bank`` returns the bank beside the row, and the
maintenance calls have ``_bank`` forms (``gap_move``, ``slot_row``, ``slot_la``, ``patrol_next``,
``map_check``). Without a bank they act on bank 0, except ``lzf_txn_map_check``, which checks every
bank, so with one bank every result is the one of release 1.1. The read rules of a running job are
unchanged. Only a read of the job's own line follows the rule of the job's kind, and every other
read, in either bank, is checked as a plain read.
