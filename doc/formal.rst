Formal proofs
=============

Three units carry invariants that random simulation reaches only by luck. The current scheduler
must never let more current flow than the budget arbiter granted, also while its job is paused for
reads. The wear leveler's map from logical lines to rows must stay one-to-one whatever software
loads into it and whatever gap moves and retirements the line jobs make. The operation arbiter
lends a running line job's macro to reads and must still let the job go on. We prove them with
SymbiYosys, on the unit RTL as it is, with a harness around each unit that plays its environment.
The scheduler and wear leveler proofs are unbounded, and the arbiter proof is bounded.

``make formal`` runs every task of the ``.sby`` files in ``dv/formal`` through
``dv/formal/run.sh``, four tasks at once (``FORMAL_JOBS``), and fails unless every task ends in
PASS. Each task is also held to a wall-clock limit of 3,000 s (``FORMAL_TIMEOUT``), on top of the
same ``timeout`` option in its ``.sby`` file. The limit leaves room for the scheduler's induction,
which took up to 1,633 s while it shared the cores with the test runs. A bounded task passes when
no assertion fails up to its depth. An undecided, failed or timed-out result, a task
that leaves no status and a missing ``sby`` all fail the target. ``make ci`` runs ``formal`` beside
the unit, top-level and mutant runs, so the proofs add no time of their own unless they are the
longest job.

The harnesses are ``dv/formal/lzf_cur_sched_formal.sv``, ``dv/formal/lzf_wear_lvl_formal.sv`` and
``dv/formal/lzf_op_arb_formal.sv``, and their tasks are in the ``.sby`` file beside each. The proof
engines take immediate assertions only, so each property is written that way in the harness, with
flops in the harness for any history it needs, and most have a concurrent form in a bound checker
for simulation (see `Properties in simulation`_).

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
* The port may be lent to reads. Such a pause starts in any cycle with no pulse in flight and none
  accepted, and the port then accepts no pulse until the pause ends. This is what the scheduler
  sees of a pause inside a phase: the next group waits at the port, or is still being built in a
  current wait, while the request and the grant stand. The pause length is free, so the
  properties hold for any number of lent reads, and nothing here depends on the lending rules that
  bound it (see `Operation arbiter`_). A read lent in the last cycle of a pulse looks the same to
  the scheduler as a one-cycle stall followed by a pause.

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
   Pause output                 The command flag of the pause output is the pulse offered, and a
                                current wait has no pulse offered or in flight, in an open phase with
                                the request standing
   Request kept in a pause      In a pause, the request does not change while units are granted
   Pulse waiting in a pause     A pulse that waits for the port in a pause has a nonzero request and
                                grant, and its units fit the grant
   Return at phase end          The request falls only outside a pause, with no pulse offered or
                                flowing, once every cell of the phase was pulsed
   ===========================  ======================================================================

The last four properties are those of a grant held through a pause. The request-change property
already allows a request to fall to zero at any time, so without them a scheduler that returned
its units while a group waited for the port would pass. Such a fault (the request cleared while a
pulse waits) fails the pause properties and the return rule at once, and the older budget and
request-held properties only once the waiting pulse has gone to the port.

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
* No pulse is in flight during a pause.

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

Operation arbiter
-----------------

While a line job runs, the arbiter grants the macro to nothing else but may lend it to waiting
reads at the job's pause points, at most ``PAUSE_READS`` of them between two of the job's commands
unless the job waits for current. The harness gives the arbiter free inputs wherever its
neighbours may drive anything, and models the rest:

* Reads, retries, the oldest ready program job, the line buffer's full flag, MAP_SEQ, the
  translation and the decoder's room are free in every cycle. An AR that waits keeps its line, as
  AXI requires.
* The wear leveler's maintenance offer and its first flag are free. A restore is offered only with
  a valid REWRITE record, and the record and its line stay as they are while the restore runs,
  because map writes wait for the job and only a save writes the record.
* The sequencer shows its pause flags and its next command only while a job runs, from the cycle
  after the grant to its done pulse. A current wait is a pause point with no command raised, a
  command stays raised until the port takes it, and done comes with no command and no pause point.
  Which command comes next, and when, is free.
* The macro port model keeps the timing of ``lzf_macro_port`` with ``mac_ready`` high: the arbiter's
  sense goes first, a command is issued in the cycle after it is loaded, the next one is loaded
  tSENSE cycles after a sense's issue and W+1 cycles after a pulse's, and issue-ok rises a cycle
  before load-ok. Each job command is a sense or a pulse, chosen freely.
* The configuration is constant. HOST_EN, MAP_SYNC, MAP_ACK and READ_RUN_LIMIT are free, while
  PAUSE_READS is held to 0 to 3, tSENSE to 2 (the register's minimum) to 4 and the job's pulse width
  to 1 to 3, so that the longest command wait fits well inside the depth. The harness parameters
  ``PAUSE_MAX``, ``TSENSE_MAX`` and ``WIDTH_MAX`` set these ranges.

A job runs from its grant (``arb_pv_job_o.valid``) to the sequencer's done pulse, and a job command
is one that the port takes (load-ok with the command raised).

.. table:: Operation arbiter properties

   ===========================  ======================================================================
   Property                     Statement
   ===========================  ======================================================================
   One job                      While a job runs, no program job, restore, gap move or patrol job
                                starts and no line buffer entry is started
   Only lent reads              While a job runs, every decision is a read or retry, taken at a pause
                                point with PAUSE_READS nonzero
   Lend limit                   Outside a current wait, a read is lent only while fewer than
                                PAUSE_READS reads were lent outside current waits since the job's
                                last command
   Command wait                 From the first read lent after a job command, the job's next
                                command waits for the port at most PAUSE_READS x (tSENSE+1) + 1
                                cycles in all before the port takes it
   Restore line                 While a restore runs, no read or retry of its line (REWRITE.LA) is
                                granted
   Port free                    A granted read's sense is loaded by the port at once, never stacked
                                behind a job command
   Paused                       ``arb_paused_o`` is set from the grant of a lent read until the job's
                                next command or its done pulse
   ===========================  ======================================================================

The command wait follows from the lending rules and the port timing. A read lent in cycle d is
loaded in d+1 and issued in d+2, the port can take the next command in d+tSENSE+2, and a further
read lent in d+tSENSE+1 keeps it for another tSENSE+1 cycles. A job with its command raised is
never in a current wait, so a read is then lent only while the count since the job's last command,
which includes the reads of a current wait, is below PAUSE_READS. At most PAUSE_READS reads hold
the port while the command waits, and a command raised at the first of them waits from d to
d + PAUSE_READS x (tSENSE+1) at most, which is PAUSE_READS x (tSENSE+1) + 1 cycles. The formula
gives 37 at the reset values, which lie outside the proven ranges. The property counts only the
cycles in which the command is raised, so the time
the sequencer takes to raise it (an encode, a verify evaluation, a pulse group being built) is left
out, and so are the job's own pulse and sense, during which nothing is lent.

"No map change" is covered on the arbiter's side by the one-job property, since a map change comes
from a gap move, a restore or a register write, and the register file refuses map writes while a
job keeps BUSY set. The restore property holds only with the AR's line compared a cycle ahead,
which is why a new AR that appears during a restore is never lent in its first cycle.

The proof is bounded: every property holds in every run of up to 50 cycles from reset. The cover
task (depth 30) shows that the bound is tight and that the interesting runs are allowed: a command
that waits exactly PAUSE_READS x (tSENSE+1) + 1 cycles with PAUSE_READS 3 and tSENSE 4 (step 22), a
read lent during a restore (step 4), an AR of the restore's line held until the restore ends and
then granted (step 5), and a read lent in a current wait with the count already at PAUSE_READS
(step 7). Depth 50 leaves room for two full command waits after a job's grant.

Two banks
---------

With two banks the map and the arbiter each get proofs of their own beside the one-bank ones.

The map proof runs the same harness with ``BANKS`` = 2 in two more tasks of
``dv/formal/lzf_wear_lvl.sby``, ``table_banks`` and ``map_banks``. Each bank has its own START, GAP
and spare pointer, and the retirement table is keyed by bank and slot, so the properties of the
table and the map above are stated per bank: no bank and slot and no bank and spare twice among
the valid entries, every valid spare below its own bank's pointer, and the two copies of the map
translating two symbolic lines of either bank to different rows of their bank. The tasks run at
the full size of the map, not a reduced one. Writing the proof found a wrap move that could take a
bank's START to 16,384; the map unit now wraps it within the bank.

The arbiter proof of two banks (``dv/formal/lzf_op_arb_banks.sby``, harness
``lzf_op_arb_banks_formal.sv``) is the host-read property of the dual-bank review: no host read,
whether new, parked or a retry, is sensed in the job's bank outside a pause point, so never in the
job's source part nor between its last verify and its completion. The job's own source senses are
stream senses of its bank and are left out. The harness also keeps the restore's line: no read of
it is granted while the restore runs. The configuration is held to PAUSE_READS 0 to 3 and tSENSE
2 to 4 as in the one-bank arbiter proof. The task ``prove`` proves the properties by k-induction
at depth 20, ``bmc`` checks them to depth 30 and ``cover`` shows a lent read of the job's bank. The
proof found that an AR which was parked made the next AR look like the same waiting one, which
let a read of a restore's line through. An AR that may be parked no longer counts as waiting. Weakening the pause condition of the lending decision makes the proof fail.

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
  waiting for the port counts as offered. A pause adds its own length to the phase length bound.
* For the operation arbiter, the macro keeps ``mac_ready`` high and is powered, a waiting AR keeps
  its line, the REWRITE record stands while its restore runs, and the sequencer keeps to the pause
  flags of its interface (``job_pause_t``). PAUSE_READS, tSENSE and the pulse width are held to
  the small ranges above, and the configuration does not change during the run.

Results
-------

.. table:: Proof results

   ===============  ========================  ===============  =======================  ==========
   Task             Properties                Engine           Result                   Time
   ===============  ========================  ===============  =======================  ==========
   wear_lvl table   Table                     smtbmc yices     proven, k-induction 2    16 s
   wear_lvl map     all other wear leveler    smtbmc bitwuzla  proven, k-induction 2    249 s
   cur_sched prove  all scheduler properties  smtbmc bitwuzla  proven, k-induction 2    818 s
                    and invariants
   cur_sched cover  a phase with two or more  smtbmc bitwuzla  reached at cycle 29,     91 s
                    pulses and a split group                   and at cycle 26
                    and a pause between two
                    pulse groups
   op_arb bmc       all arbiter properties    smtbmc yices     no failure in 50 cycles  84 s
   op_arb cover     the four covers above     smtbmc yices     reached at cycles 4 to   3 s
                                                               22
   ===============  ========================  ===============  =======================  ==========

The times are from one ``make formal`` with ``FORMAL_JOBS=2``, which took 818 s in all, on a
machine whose load average fell from about 15 to 6 on eight cores during the run. The same
scheduler tasks took 1,045 s and 1,280 s when run one after the other beside the fault checks
below, at a load average of 18 to 25. Almost all of that cover time went into writing the two traces, because the solver was
asked for every signal of every step. The ``.sby`` files now set ``vcd_sim``, so the traces are
made by simulating the witness, and the cover task fell to 91 s. Run alone at a load average of
about 5, the extended scheduler proof took 634 s and its cover 58 s, while the proof of release 1.0
(the harness without the pause) took 488 s alone at a load average of 7 to 11. The pause model
therefore costs the induction roughly a third more time, as far as the two loads allow a
comparison. The arbiter's bounded check took 132 s at a load average of about 20, and 231 s at a
depth of 60.

Before write pausing, the scheduler proof took 276 s alone, and 1,508 s to 1,633 s in runs that
shared a loaded machine, while the cover took 179 s alone and 1,121 s to 1,643 s loaded. Those
figures and the limit of 3,000 s were set by the load more than by the proofs. The cover task shows
that the assumptions leave the interesting runs possible: a phase that is reported done after at
least two pulses, one of whose groups ended inside a chunk, and a pause of three cycles or more
between two pulse groups of one phase, in which the next group waits at the port and is then
accepted with the grant it had before the pause.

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
* For the operation arbiter: runs longer than 50 cycles, PAUSE_READS above 3, tSENSE above 4, a
  write of PAUSE_READS during a job, ``mac_ready`` held low, reset during a job, and the grant
  order and READ_RUN_LIMIT rules when no job runs. The formula of the command wait is proven only
  within those ranges, and the top-level tests measure it at tSENSE 2, 8 and 15. A k-induction of
  depth 24 on the same harness does not close (its step fails on the restore property), because
  the harness carries no invariants that tie its own flops to the arbiter's.
* The time a paused job takes to raise its next command. That belongs to the sequencer, and the
  top-level tests bound a read's latency end to end.

Seeded faults show that each new property can fail. Each fault was made in a copy of the unit and
checked by hand against the committed harness, with the arbiter's task as it is and the
scheduler's as a bounded check of 20 to 26 steps with masks of 16 cells and widths up to 3.

.. table:: Seeded faults

   ====================================================  =============================================
   Fault                                                 Properties that fail
   ====================================================  =============================================
   Lend count compared with ``<=`` in place of ``<``     Lend limit, Command wait
   Current wait taken from the pause point flag          Lend limit
   Free macro without the job-busy term                  One job, Only lent reads, Lend limit, Command
                                                         wait, Restore line, Port free, Paused
   No restore hit for an AR                              Restore line (AR)
   No restore hit for a retry                            Restore line (retry)
   Lending without the pause point term                  Only lent reads
   Lending room without the PAUSE_READS-zero term        Only lent reads
   Lending in the cycle the port takes a job command     Port free, Paused
   Paused flag not cleared by a job command              Paused
   Request cleared while a pulse waits for the port      Request kept in a pause, Pulse waiting in a
                                                         pause, Return at phase end, the budget and
                                                         request-held properties and six invariants 
   Pause command flag raised by a ready group            Pause output
   Current wait without the in-flight term               Pause output (at step 20, found with 24
                                                         steps after a check of 20 steps passed)
   ====================================================  =============================================

A fault planted in the translation (the gap compare taking ``>`` in place of ``>=``) makes the map
task fail. A retirement that stores spare SPARE_PTR + k in place of SPARE_PTR + k - 1 leaves the
table task unproven: its induction step fails on the spare-below-SPARE_PTR assertion.

The lowest invalid entry was first written as ``~valid & (valid + 1)``. With that form the table
task's induction produced a step in which two entries took the same retirement, which the
expression cannot give, so it was rewritten as a prefix chain of the valid bits and the task
proves. We did not find out which step of the flow mistranslated it.

Properties in simulation
------------------------

Every proven property also runs as a concurrent assertion in simulation, except the arbiter's
command wait and the scheduler's return rule, which are proven only, and the pause properties of
the scheduler, whose simulation forms are weaker (see the table). The simulation form of the
request kept in a pause lets the request fall to zero, because ``arb_paused_o`` can rise in the
last cycle of a phase's last pulse, before the request falls, while a pause of the harness starts
only with no pulse in flight. Most properties were already in the bound checkers of the units. The progress bound was missing, so it is in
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
   Pause output                 ``lzf_pv_chk.a_pause_command``, ``a_current_wait_is_point``
                                (the sequencer's side)
   Request kept in a pause      ``lzf_pause_chk.a_request_kept_in_pause`` (weaker)
   Pulse waiting in a pause     ``lzf_pause_chk.a_units_in_grant`` (units in flight only)
   One job                      ``lzf_arb_chk.a_one_job``
   Only lent reads              ``lzf_arb_chk.a_decision_in_job_is_lend``,
                                ``a_lend_at_pause_point``
   Lend limit                   ``lzf_arb_chk.a_lend_limit``
   Restore line                 ``lzf_arb_chk.a_lend_restore_line``
   Port free                    ``lzf_arb_chk.a_decide_when_free`` (the decision side)
   Paused                       ``lzf_arb_chk.a_paused``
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
