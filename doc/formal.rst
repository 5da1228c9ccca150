Formal proofs
=============

Two units carry invariants that random simulation reaches only by luck: the current scheduler,
which must never let more current flow than the budget arbiter granted, and the wear leveler,
whose map from logical lines to rows must stay one-to-one whatever software loads into it. We
prove both with SymbiYosys, on the unit RTL as it is, with a harness around each unit that plays
its environment. ``make formal`` runs every proof through ``dv/formal/run.sh``, which fails unless
every task ends in PASS. A bounded or undecided result is reported as such and never counts as a
proof.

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
largest weight (the register rule), and pulse widths from 1 to 3 cycles. The scheduler has no
size parameter, so we keep it small from the outside. Only cells 0 to 15 may be set in a phase
mask, which is one chunk of the mask scan. All 292 cells are still in the design, and the
properties check that no other cell is ever pulsed.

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
   Progress                     Once a phase holds a grant, there are never more than 24 cycles in a
                                row without a pulse offered or running, or the phase ending
   ===========================  ======================================================================

Progress is stated as a safety property so that it can be proven outright. Every pulse carries at
least one cell and no cell is pulsed twice, so a phase of n cells ends within
n x (24 + W + 4) + 24 cycles of its first nonzero grant (W is the pulse width, and the 4 covers
the port stall and the done cycle). For 16 cells of width 3 that is 520 cycles.

Wear leveler
------------

Two copies of the wear leveler take the same register writes, so they hold the same map. Each
translates its own symbolic line (two constants LA1 and LA2, LA1 different from LA2) through the
pre-translate and grant ports, in the same cycles. HOST_EN and the writes are free. A write to
START or GAP may carry any value (GAP is stored clamped). Retirement entries can be written and
rewritten in place, valid or not. The first copy reads GAP back through its register port, so the
gap slot is known without looking inside.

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
   Table                        No two valid retirement entries hold the same slot or the same spare
   ===========================  ======================================================================

The proof is split in two. The table task proves the table invariant for a symbolic pair of
entries, which holds for every pair because the pair is arbitrary. The map task then assumes the
instances of that invariant it needs (the slot of each line hits at most one entry, and the two
entries hit hold different spares) and proves the rest. This keeps the map proof linear in the
table size. Its induction also uses three lemmas: GAP reads back at most 32,768, the two copies
hold equal START, GAP and table, and after a pre-translate the two registered sums differ by
LA1 - LA2.

Assumptions
-----------

We assume only what the specification asks of the environment:

* Software never writes a valid retirement entry whose slot or spare is held by another valid
  entry. Rewriting an entry with its own slot and a new spare is allowed, as the hardware does on
  a second retirement. The RTL does not refuse such a write, and two entries for one slot make the
  translation undefined (the spares are ORed), so the specification must state this rule for
  software when it restores the table.
* Weights are nonzero. With a weight of zero the scheduler uses one, so with MAX_REQUEST at zero
  it would ask for one unit, above MAX_REQUEST. The specification gives no range for the weights.
* Reset is applied in the first cycle only. Reset in mid-phase is left to simulation.
* The arbiter and the port keep to their protocols as listed above. Port stalls last at most two
  cycles, which only the progress bound depends on.

Results
-------

.. table:: Proof results

   ===============  ========================  ===============  =======================  ==========
   Task             Properties                Engine           Result                   Time
   ===============  ========================  ===============  =======================  ==========
   wear_lvl table   Table                     smtbmc yices     proven, k-induction 2    4 s
   wear_lvl map     all other wear leveler    smtbmc bitwuzla  proven, k-induction 2    18 s
   cur_sched bmc    all scheduler properties  abc bmc3         no failure to depth 30   191 s
   cur_sched prove  all scheduler properties  abc pdr          undecided, see below     stopped at
                                                                                        21 min
   ===============  ========================  ===============  =======================  ==========

Run times are wall-clock times on two cores with one task at a time. The depth of the bounded
check is counted in cycles from reset. A phase gets its first grant and its first pulses inside
that depth, because a one-line fault that puts one cell too many in each group fails the budget
property at cycle 20.

The unbounded proof of the scheduler is not finished, so ``make formal`` fails on it, and it is on
the known-issues list. In 21 minutes PDR proved these properties for every depth: request held,
request limit, request change, pulse in phase (all three parts) and phase end. It had not decided
budget, exactly once or progress. These three hold only to the bounded depth. The task has a
900 s limit, so CI ends it with an undecided result, which counts as a failure.

Left out
--------

* Phase masks beyond 16 cells, so groups that span several scan chunks, and pulse widths above 3.
* Reset during a phase or between a pre-translate and its grant.
* The sum over several controllers. The proofs cover one controller against its own grant.
* Gap moves and hardware retirements, which the wear leveler does not make yet. When they are
  added, the same harness must include the job completions that change the map.
* The format and MAP_SEQ outputs of the wear leveler.

A fault planted in the translation (the gap compare taking ``>`` in place of ``>=``) makes the map
task fail.

Properties in simulation
------------------------

Every proven property also runs as a concurrent assertion in simulation. Most were already in the
bound checkers of the two units. The progress bound was missing, so it is in
``dv/chk/lzf_formal_props_chk.sv``, bound by ``dv/chk/lzf_formal_props_bind.sv``. Its bound is 40
cycles there, because a full-width phase mask needs more scan cycles for one group. The unit
testbench of the sequencer (seed 1) passes with it.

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
   One-to-one                   ``lzf_wear_lvl_chk.a_xlate_pairs``, ``a_xlate_inverse``
   Row range                    ``lzf_wear_lvl_chk.a_row_range``
   Gap                          ``lzf_wear_lvl_chk.a_xlate_inverse``
   Retired rows, region         ``lzf_wear_lvl_chk.a_xlate_model``
   Table                        ``lzf_wear_lvl_chk.a_cam_unique``
   ===========================  =====================================================

The simulation assertions count units in flight from the cycle a pulse is accepted to its done
cycle, a wider window than pulse enable, so they are at least as strict.
