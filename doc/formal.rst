Formal proofs
=============

Two units carry invariants that random simulation reaches only by luck: the current scheduler,
which must never let more current flow than the budget arbiter granted, and the wear leveler,
whose map from logical lines to rows must stay one-to-one whatever software loads into it and
whatever gap moves and retirements the line jobs make. We prove both with SymbiYosys, on the unit
RTL as it is, with a harness around each unit that plays its environment.

``make formal`` runs every task of the ``.sby`` files in ``dv/formal`` through
``dv/formal/run.sh``, four tasks at once (``FORMAL_JOBS``), and fails unless every task ends in
PASS. Each task is also held to a wall-clock limit of 3,000 s (``FORMAL_TIMEOUT``), on top of the
same ``timeout`` option in its ``.sby`` file. The limit leaves room for the scheduler's induction,
which took up to 1,633 s while it shared the cores with the test runs. A bounded, undecided, failed or timed-out result, a task
that leaves no status and a missing ``sby`` all fail the target. ``make ci`` runs ``formal`` beside
the unit, top-level and mutant runs, so the proofs add no time of their own unless they are the
longest job.

The harnesses are ``dv/formal/lzf_cur_sched_formal.sv`` and ``dv/formal/lzf_wear_lvl_formal.sv``,
and their tasks are in the ``.sby`` file beside each. The proof engines take immediate assertions
only, so each property is written that way in the harness, and its concurrent form sits in a
bound checker for simulation (see `Properties in simulation`_).

Current scheduler
-----------------

The harness gives the scheduler a free sequencer, a free budget arbiter and a model of the macro
port:

* The sequencer offers a phase (free row, kind and mask) whenever no phase is open, from the cycle
  after the previous phase ended.
* The arbiter grant is free within the level protocol of the specification. It is zero while the
  previous request was zero, it holds its value while the request stands, and otherwise it is zero
  or between the previous minimum and the previous request.
* The port accepts a pulse when it is idle, may stall for up to two cycles in a row, raises pulse
  enable for the width of the kind (cycles c+1 to c+W after a command in cycle c) and reports done
  in c+W+1.

The configuration is symbolic and constant: every weight from 1 to 255, MAX_REQUEST at least the
largest weight (the register rule), and pulse widths from 1 to 255 cycles. Phase masks are free
over all 292 cells. The harness parameters ``WINDOW`` and ``WIDTH_MAX`` can narrow the masks and
the widths for quicker experiments, but the proof runs without either restriction.

.. table:: Current scheduler properties

   ===========================  ======================================================================
   Property                     Statement
   ===========================  ======================================================================
   Budget                       While pulse enable is high, popcount(mask) x weight of its kind is at
                                most the grant
   Request held                 While pulse enable is high, the request is nonzero
   Request limit                The request never exceeds MAX_REQUEST
   Request change               The request changes only after a zero grant, or by falling to zero
   Pulse in phase               A pulse is offered only inside a phase, with its row and kind
   Exactly once                 A symbolic cell (any of the 292) is pulsed at most once in a phase,
                                only if the phase mask holds it, and at phase end exactly as often as
                                the mask says
   Phase end                    Done comes only for an open phase, with the request at zero and no
                                pulse enable
   Progress                     Once a phase holds a grant, there are never more than 30 cycles in a
                                row without a pulse offered or running, or the phase ending
   ===========================  ======================================================================

Progress is stated as a safety property so that it can be proven outright. The longest quiet
stretch is the build of the first group of a phase. It starts 9 cycles after the grant, when the
division ends, and takes at most one scan step per busy chunk plus the split cycle, so the bound
is 11 plus the number of busy chunks, and 30 for a full mask. Every pulse carries at least one
cell and no cell is pulsed twice, so a phase of n cells ends within n x (30 + W + 4) + 30 cycles
of its first nonzero grant (W is the pulse width, and the 4 covers the port stall and the done
cycle).

The properties alone are not inductive, because they say nothing about the scan state between
pulses. The harness therefore asserts invariants on the scheduler's own state, through
hierarchical names, and each of them is proven together with the properties:

* The state encoding is legal, a phase is open exactly outside the idle state (or in the cycle
  that reports done), and the captured row, kind, mask and weight are those of the open phase.
* The stages of the phase count, the per-chunk counts and the busy chunks agree with the phase
  mask once they are loaded, and the window count is the population count of the window.
* Before the first group, the window holds the first busy chunk. During the scan the window lies
  inside the current chunk and is not empty, and the group holds no cell of the window or of a
  later chunk.
* The cells of the group plus its room left equal the group size, and the group size times the
  weight is at most the grant. A pending split takes exactly the room left from inside the
  window, which holds more cells than that.
* The pulse offered and the pulse in flight hold at most the group size, in the phase's row and
  kind, and the port model's pulse enable and done match the scheduler's in-flight flag.
* The watched cell is in exactly one place while its phase runs: in the window, in a chunk not
  yet scanned, in the group, in the pulse offered, or already pulsed.
* The request is zero outside the grant, divide and pulse states and stands unchanged inside
  them, and the grant is held and at least the weight from the divide state on.
* In the divide state after s steps, the quotient register holds the unused dividend bits above
  the first s quotient bits, and those bits times the weight plus the remainder equal the top s
  bits of the grant, with the remainder below the weight.
* The quiet count is bounded in every state. While a group is built it plus the busy chunks
  still ahead is at most 8 (9 with a split pending) plus the busy chunks of the phase.

The harness registers start at their initial values, and an assertion ties them to those values
in the cycle before reset is released, because an induction step could otherwise start there from
any value.

Wear leveler
------------

Two copies of the wear leveler take the same register writes and the same job completions, so
they hold the same map. Each translates its own symbolic line (two constants LA1 and LA2, LA1
different from LA2) through the pre-translate and grant ports, in the same cycles. HOST_EN, the
register writes, the job completions, the region commands, the patrol request and the maintenance
start are free inputs. A write to START or GAP may carry any value (GAP is stored clamped), and
retirement entries and SPARE_PTR may be written with any value, valid or not, which the RTL accepts
or refuses by its own rules. A job completion may be of any kind with any destination slot and 0
to 2 spares, so every sequence of gap moves (through the wrap of GAP at 0), retirements,
re-retirements of a slot, REWRITE records and region commands is covered. The proof runs at the
full size of 32,769 slots and 64 spares, because the two symbolic lines and the symbolic pair of
entries keep it small. The first copy reads GAP back through its register port, so the gap slot
is known without looking inside.

.. table:: Wear leveler properties

   ===========================  ======================================================================
   Property                     Statement
   ===========================  ======================================================================
   One-to-one                   The two lines never translate to the same row
   Row range                    Every row is at most 32,832, every slot at most 32,768
   Gap                          No line translates to the gap slot or to the row of the gap slot
   Retired rows                 A retired slot goes to a spare row (32,769 and up), any other slot to
                                the row of its own number
   Region                       The region is slot[14:10], and slot 32,768 is in region 31
   Start-gap rule               The slot is (LA + START) mod 32,768, plus one at or past GAP, when
                                START and GAP did not change between the decision and the grant
   Move                         A gap move takes the line of its source slot (GAP-1, or 32,768 from
                                GAP 0) to the old gap slot, and every other line keeps its slot
   Table                        No two valid retirement entries hold the same slot or the same spare,
                                every valid spare is below SPARE_PTR, and SPARE_PTR is at most 64
   ===========================  ======================================================================

The proof is split in two. The table task proves the table invariant for a symbolic pair of
entries, which holds for every pair because the pair is arbitrary. It needs no assumption on
software, because the RTL refuses a retirement entry that repeats a valid slot or spare or whose
spare is not below SPARE_PTR, and a SPARE_PTR at or below a valid spare. The map task then assumes
the instances of that invariant it needs (the slot of each line hits at most one entry, and the
two entries hit hold different spares) and proves the rest. This keeps the map proof linear in the
table size. Its induction also uses three lemmas: GAP reads back at most 32,768, the two copies
hold equal START, GAP and table, and after a pre-translate the two registered sums differ by
LA1 - LA2. Both tasks are unbounded proofs by k-induction of depth 2.

Assumptions
-----------

We assume only what the specification asks of the environment:

* A job completion never falls in the cycle of a decision (the arbiter decides nothing while a job
  holds the macro) or of a map register write (the register file refuses map writes while a job
  keeps BUSY set). A job claims at most two spares.
* Weights are nonzero. With a weight of zero the scheduler uses one, so with MAX_REQUEST at zero
  it would ask for one unit, above MAX_REQUEST. The specification gives no range for the weights.
* Reset is applied in the first cycle only. Reset in mid-phase is left to simulation.
* The arbiter and the port keep to their protocols as listed above. Port stalls last at most two
  cycles, which only the phase length bound depends on. The quiet bound does not, because a pulse
  waiting for the port counts as offered.

Results
-------

.. table:: Proof results

   ===============  ========================  ===============  =======================  ==========
   Task             Properties                Engine           Result                   Time
   ===============  ========================  ===============  =======================  ==========
   wear_lvl table   Table                     smtbmc yices     proven, k-induction 2    10 s
   wear_lvl map     all other wear leveler    smtbmc bitwuzla  proven, k-induction 2    119 s
   cur_sched prove  all scheduler properties  smtbmc bitwuzla  proven, k-induction 2    276 s
                    and invariants
   cur_sched cover  a phase with two or more  smtbmc bitwuzla  reached at cycle 29      179 s
                    pulses and a split group
   ===============  ========================  ===============  =======================  ==========

Run times are wall-clock times with one task at a time. The wear leveler times are from a later
run that shared the machine with other jobs, in which the scheduler tasks took 731 s and 771 s, so
they are upper figures.

The first ``make formal`` of CI's form (two tasks at once, on a machine whose load average stayed
between 40 and 70 on eight cores) proved the wear leveler tasks in 42 s and 447 s, but both
scheduler tasks hit the limit of 1,800 s and failed, so the target failed as it must. The tasks
had used under four minutes of processor time between them by then. Run again alone, two at
once and with the limit raised to 2,700 s for the measurement, on the same loaded machine, the
scheduler proof passed in 1,633 s and the cover task in 1,121 s (588 s of processor time). The
proofs themselves did not change, so these are figures of the machine's load: the limit of
1,800 s holds only when the proofs get cores of their own, and CI should give them that. The cover task shows that the assumptions leave the interesting runs
possible: a phase that is reported done after at least two pulses, one of whose groups ended
inside a chunk.

The same invariants with narrower masks prove faster, which helps while they are being changed:
masks of 32 cells in 74 s and of 48 cells in 95 s (``-G WINDOW=n`` on ``read_slang``). A one-line
fault that lets the split take one cell more than the room left fails an invariant in a bounded
check at cycle 18, with masks of 16 cells and widths up to 3.

Left out
--------

* Reset during a phase or between a pre-translate and its grant.
* The sum over several controllers. The proofs cover one controller against its own grant.
* The format and MAP_SEQ outputs of the wear leveler, and the maintenance offer. These are checked
  in simulation only (``a_map_seq``, ``a_maint_offer``).
* Whether the moved line's data really sit in the destination row. That is the sequencer's copy,
  which the top-level tests check.

A fault planted in the translation (the gap compare taking ``>`` in place of ``>=``) makes the map
task fail. A retirement that stores spare SPARE_PTR + k in place of SPARE_PTR + k - 1 leaves the
table task unproven: its induction step fails on the spare-below-SPARE_PTR assertion.

The lowest invalid entry was first written as ``~valid & (valid + 1)``. With that form the table
task's induction produced a step in which two entries took the same retirement, which the
expression cannot give, so it was rewritten as a prefix chain of the valid bits and the task
proves. We did not find out which step of the flow mistranslated it.

Properties in simulation
------------------------

Every proven property also runs as a concurrent assertion in simulation. Most were already in the
bound checkers of the two units. The progress bound was missing, so it is in
``dv/chk/lzf_formal_props_chk.sv``, bound by ``dv/chk/lzf_formal_props_bind.sv``. It counts the
same cycles as the harness: from the first nonzero grant of a phase, restarted by a pulse offered,
by a pulse between its acceptance and its done cycle, and by the end of the phase. When a phase is
offered, the checker counts the busy chunks of its mask and asserts the proven bound of 11 plus
that count, which is 30 for a full mask. The top-level testbench binds it through the checker list.
The unit testbench of the sequencer does not list it, but with the checker added to its files seed 1
passes, and its phases reach the bound exactly: with 10 in place of 11 the assertion fails. The
group accounting invariants also run in simulation, in ``lzf_cur_chk``.

.. table:: Simulation assertions

   ===========================  =====================================================
   Property                     Assertion
   ===========================  =====================================================
   Budget                       ``lzf_cur_chk.a_units_within_grant``
   Request held                 ``lzf_cur_chk.a_request_drop_quiet``
   Request limit                ``lzf_cur_chk.a_request_cap``
   Request change               ``lzf_cur_chk.a_request_change_rule``
   Pulse in phase               ``lzf_cur_chk.a_pulse_in_phase``
   Exactly once                 ``lzf_cur_chk.a_pulse_once``, ``a_phase_covered``
   Phase end                    ``lzf_cur_chk.a_phase_done_quiet``
   Progress                     ``lzf_formal_props_chk.a_cur_progress``
   Group accounting             ``lzf_cur_chk.a_window_count``, ``a_split_partial``,
                                ``a_group_cells``, ``a_group_fits``
   One-to-one                   ``lzf_wear_lvl_chk.a_xlate_pairs``, ``a_xlate_inverse``
   Row range                    ``lzf_wear_lvl_chk.a_row_range``
   Gap                          ``lzf_wear_lvl_chk.a_xlate_inverse``
   Retired rows, region         ``lzf_wear_lvl_chk.a_xlate_model``
   Start-gap rule               ``lzf_wear_lvl_chk.a_xlate_model``, ``a_map_model``
   Move                         ``lzf_wear_lvl_chk.a_move_lands``, ``a_map_model``
   Table                        ``lzf_wear_lvl_chk.a_table_unique``, ``a_cam_unique``,
                                ``a_table_model``
   ===========================  =====================================================

The simulation assertions count units in flight from the cycle a pulse is accepted to its done
cycle, a wider window than pulse enable, so they are at least as strict.

``lzf_cur_chk`` is bound in the sequencer testbench (``make test-pv``) and in every top-level test,
``lzf_wear_lvl_chk`` in the arbiter and register testbenches (``make test-arb``,
``make test-regs``) and in every top-level test, and ``lzf_formal_props_chk`` in the top-level
tests only. The mutant run shows them firing. The scheduler rows 21 and 22 fail
``a_request_drop_quiet`` and ``a_phase_covered`` in ``test-pv`` and in ``budget_stress`` (row 21
also ``a_pulse_once`` in ``test-pv``). The retirement row 11 fails ``a_xlate_model`` in
``test-arb`` and in ``rand_map``, and the spare-pointer row 33 fails ``a_table_unique`` in
``test-regs`` and in ``spare_ptr_restore_refused``. No mutant has made ``a_cur_progress`` fire, so its only evidence
is the bound check above.
