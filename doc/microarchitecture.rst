Microarchitecture
=================

The controller is a set of units around one resource, the macro port. The operation arbiter hands
the port to one user at a time: a host read for one sense, or the program-and-verify sequencer for a
whole line job. Every sensed line passes through the decoder and is pushed, tagged with its
consumer, to the read slots or the sequencer. Everything runs on one clock, and every flop outside
the RAM wrapper is an ``lzf_reg`` with an explicit enable, so that the idle activity can be counted.

Units
-----

.. list-table:: Units of lzf_pcmc
   :header-rows: 1
   :widths: 22 20 58

   * - Unit
     - Module
     - Job
   * - Read front end
     - ``lzf_axi_rd`` with ``lzf_axi_rd_pace``, ``lzf_axi_rd_out``, ``lzf_axi_burst``,
       ``lzf_axi_beat``
     - AR acceptance and burst legality, 8 read slots, line-buffer lookups at acceptance and at
       grant, merge of the copied bytes with the decoded line, retries, R room, beat lanes, R
       per-ID order, telemetry events
   * - Write front end
     - ``lzf_axi_wr`` with ``lzf_axi_burst``, ``lzf_axi_beat``
     - AW and W acceptance, 4 write slots, line-buffer open one cycle after the AW handshake, beat
       strobes narrowed to the address window, B per-ID order, B release on job completion or,
       for a job that changed the map under MAP_SYNC, when the line buffer releases its entry
   * - Oldest-ready pick
     - ``lzf_oldest_pick``
     - choice of the next R burst or B response: oldest ready slot whose ID no older open slot
       holds, held until the last transfer, with the decoded line as a late candidate for R; one
       instance in ``lzf_axi_rd_out`` and one in ``lzf_axi_wr``
   * - Age order
     - ``lzf_age_order``
     - age matrix of a slot pool, two in each oldest-ready pick (every slot, and the older slots
       of the same ID) and one for the line-buffer entries
   * - Line buffer
     - ``lzf_line_buf``
     - 4 entries of one line with byte mask, merge count, started flag and age order; oldest
       ready job, full flag, the two read lookups over the line's entries and the running job's
       line; entries held, still readable, until MAP_ACK covers the map change of their job
   * - Operation arbiter
     - ``lzf_op_arb``
     - grant of the macro one cycle ahead, pre-translation request, reference selection, sense
       command for reads, host and maintenance job grants to the sequencer, patrol acknowledge
   * - Wear leveler
     - ``lzf_wear_lvl`` with ``lzf_map_regs``, ``lzf_map_xlate``, ``lzf_map_jobs``,
       ``lzf_maint_job``
     - ``lzf_map_regs``: START, GAP, SPARE_PTR, REWRITE, region and retirement tables, their APB
       writes, write errors and readback. ``lzf_map_xlate``: translation of host and job
       accesses. ``lzf_map_jobs``: map changes of job completions, MAP_SEQ, and in
       ``lzf_maint_job`` the gap-move count and the next maintenance job with its two
       translations. ``lzf_wear_lvl`` only connects the three
   * - Read references
     - ``lzf_read_ref``
     - region program counts and ages, buckets, per-region reference codes, ladder offsets
   * - Patrol
     - ``lzf_scrub``
     - patrol position and idle count, visit requests, region passes and their ages, migration
       starts and ends, uncorrectable patrol reports
   * - Macro port
     - ``lzf_macro_port``
     - command timing, pulse enable, sense capture and broadcast; takes no command while the
       power manager marks the macro unusable
   * - Encoder
     - ``lzf_line_enc``
     - flip, Gray map, SEC-DED and BCH check bits, one cycle
   * - Decoder
     - ``lzf_line_dec`` with ``lzf_dec_front``, ``lzf_bch_bm``, ``lzf_bch_chien``
     - syndromes, zero bypass, SEC-DED correction, BCH solver with two Chien units, unflip and
       unmap
   * - Sequencer
     - ``lzf_pv_seq`` with ``lzf_pv_job``, ``lzf_pv_ladder``, ``lzf_pv_popcount``,
       ``lzf_flip_eng``
     - line jobs: fill read through the retry ladder, encode, pre-read, SET, RESET and
       partial-SET phases with verify, flip choice, residual count, retirement and reruns, job
       results
   * - Current scheduler
     - ``lzf_cur_sched`` with ``lzf_pv_popcount``
     - current request and grant, packing of pulse groups within the grant
   * - Register file
     - ``lzf_regs`` with ``lzf_regs_cfg``
     - APB slave, wait state, side doors to the units, configuration flops
   * - Telemetry
     - ``lzf_telemetry``
     - error counters, error-address log, residual log and totals, interrupt causes and ``irq``
   * - Power manager
     - ``lzf_pwr_mgr`` with four ``lzf_clk_gate``
     - clock enables of the unit groups, light sleep, macro power-down, power-up wait and the
       usable flag of the macro port
   * - Wrappers
     - ``lzf_reg``, ``lzf_ram``, ``lzf_fifo``, ``lzf_clk_gate``, ``lzf_rst_sync``
     - flop with enable and reset value, flop-array RAM, FIFO, clock gate, reset synchronizer

Register file
-------------

``lzf_regs`` decodes the APB bus and answers from four places. The configuration registers sit
in ``lzf_regs_cfg``, which keeps them in flops and drives them to the units as one packed
``cfg_t``. The map registers live in the wear leveler's ``lzf_map_regs``, the region counters in
``lzf_read_ref`` and the telemetry registers in ``lzf_telemetry``. ID, VERSION, STATUS and MAP_SEQ are read-only words
that the bus decode forms itself. The ID and release constants are in ``lzf_pkg``
(``LZF_ID_VALUE``, ``LZF_VERSION_MAJOR``, ``LZF_VERSION_MINOR``), so a release changes only
those lines.

The register file forwards the word address of every APB cycle (``reg_unit_addr_o``), and each
unit answers with its combinational read data and a hit for its own addresses. A write to a unit
register gets one wait state. In the setup phase the hit pulls ``pready`` low for the first
access cycle, in which the register file merges the write data under PSTRB with the unit's read
data and stores the word, the word address and a unit-write flag in flops. In the second access
cycle it raises the write strobe of ``reg_unit_wr_o`` with that word and address, so a unit
writes whole words and its decode and checks start at flops rather than at PADDR.
The wear leveler compares the word with the 64 retirement entries and with SPARE_PTR in that
cycle, and answers a duplicate entry, a valid spare at or above SPARE_PTR or a SPARE_PTR at or
below a valid spare, like a write while ``HOST_EN`` is set, with its write error. It stores a GAP
above 32,768 or a SPARE_PTR above 64 as that limit. The read references
refuse writes while ``HOST_EN`` is set in the same way. Their write strobe is decoded from PADDR
late in the cycle, so they register an accepted counter write and apply it one cycle later,
before the next APB access can read it. A count in that cycle is added to the written value, and
the sweep reads a write that has not landed yet, so the counters and the codes follow the write
in the same cycles as if it had landed at once. The register file itself refuses unit writes
while the block is busy, and then does not raise the write strobe.

The telemetry side door is narrower and has no wait state. The register file passes the access
strobes, the word address and the low IRQ_W bits of the write data with their strobe mask, and
the telemetry answers in the same cycle with its read data, a hit, and whether the register is
read-only. A read of LOG_POP or RESID_POP pops its FIFO with the access strobe.

Telemetry
---------

The telemetry unit counts read events into the four error counters and pushes line addresses into
the error log, an ``lzf_fifo`` of 8. A patrol report that meets a host report in one cycle waits
in a one-entry register and is pushed in the next cycle without a host push. Patrol reports come
one per patrol job, so that register never has to hold two. Residual events push a formatted
RESID_POP word into a second ``lzf_fifo`` of 8 and add their full counts into two saturating
totals. The interrupt line is a flop whose next value is computed from the next values of
IRQ_STATUS and IRQ_ENABLE, so ``irq`` moves in the same cycle as those registers.
PAUSE_COUNT is a saturating counter of the arbiter's lent-read event (``arb_tel_lend``), one per
read lent by a line job.

Power manager
-------------

``lzf_pwr_mgr`` runs on the free clock and drives the enables of four ``lzf_clk_gate``
instances in ``lzf_pcmc``: front end, macro port, decoder and line jobs. The gate latches its
enable while the clock is low and ANDs it with the clock, so an enable formed in cycle c gates
the rising edge at the end of cycle c. Each group's enable is the OR of the requests that reach
the group in this cycle (AR and AW valid for the front end, a command offered to the macro port,
a captured sense for the decoder, a job grant for the sequencer) and the group's own idle
outputs, plus the same term registered, which gives the group one more edge after its work ends.
The first three cycles after reset are clocked everywhere, so that start-up flags such as the
front end's ``alive_q`` are set. The macro port has no state of its own during the power-up
wait, so its clock stays gated then.

The sleep state machine has four states (Run, light sleep, power-down, wake-up). The quiet
count is an ``lzf_reg`` that counts only while SLEEP_EN is set and stops at SLEEP_IDLE, so in a
long idle spell it makes no flop activity. In sleep the power manager closes the host port by
masking AR and AW valid into the front end and ARREADY and AWREADY out of it, in ``lzf_pcmc``.

The power manager alone drives ``mac_power_down`` and counts the power-up wait, and tells the
macro port with one signal, ``pwr_mp_usable``, whether it may use the macro. The flag is cleared
by reset and by the entry into power-down. An 8-bit counter runs while the flag is low and the
macro is powered, from zero in the first cycle after reset or after ``mac_power_down`` falls, and
the flag rises at the end of the first cycle in which the counter has reached T_PWRUP and
``mac_ready`` is high. After a power-down this is the same edge that moves the state machine from
wake-up to Run. The counter clears itself once the flag is up, so it is quiet in Run.

While the flag is low the macro port withdraws its issue-ok promise and its sense and pulse
readies, so no source hands it a command. We need this because the macro may raise ``mac_ready``
before T_PWRUP cycles are over, and a command loaded then would be taken early. The port's own
handshake with the macro is unchanged. The block enters power-down only when it is quiet, so the
command flop is empty when the flag falls, and the port's checker asserts that no command is on
the pins while the flag is low. ``lzf_pcmc`` only connects the two units.

Synthesis maps ``lzf_clk_gate`` to the PDK's integrated clock gate, and the synthesis lint reads
the wrapper as a black box, because its latch is the only intended one.

Read path
---------

The read front end is ``lzf_axi_rd``, which holds the read slots, the AR acceptance, the grant copy,
the data store and the retries. Three modules sit inside it. ``lzf_axi_burst`` checks an AR
against the one-line rule, ``lzf_axi_rd_pace`` keeps the R room counts that decide whether a
sense AR may be taken, and ``lzf_axi_rd_out`` chooses the slot that goes to R (through
``lzf_oldest_pick``), builds its beats (with ``lzf_axi_beat``) and holds the R output and skid
registers. A clean read runs through these cycles, counted from the AR handshake.

.. list-table:: Clean read, cycle by cycle
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Action
   * - 0
     - Decision. ``lzf_axi_rd`` offers the read to the arbiter when ARVALID is high, the burst is
       legal, HOST_EN is set, the line buffer's view of the line is not full, the line is not
       that of a running host job and a read slot is free.
       The arbiter answers from registered state whether it grants that read in the next cycle, and
       the handshake happens only then. The wear leveler registers LA + START for the line that
       the arbiter will grant next. The AXI read is known only late in the cycle, after the burst
       checks, so the wear leveler adds START to the AR's LA and to the LA of every retry offer
       (and, with two banks, every parked offer) in parallel, and the arbiter's pick of a retry
       only selects a finished sum. A program job's sum is not computed here at all: every
       line-buffer entry holds its own LA + START in a register, redone in the cycle after START
       moves (no job is offered in that cycle), and the buffer offers the picked entry's sum. The
       wear leveler registers the candidate sums whenever anything is offered, because the
       decision settles too late to enable all of their bits, and registers with the decision only
       whether the AXI read was taken. It applies that choice in cycle 1, the only cycle whose
       translation is used.
   * - 1
     - Grant. The wear leveler finishes the translation (GAP compare, +1, region, retirement CAM).
       Each registered sum is compared with GAP and gives its region for both outcomes, so the
       pick and the compare only select on the way to the reference lookup.
       The read reference unit returns the region's precomputed codes plus the ladder offset. The
       arbiter sends the sense command to the macro port, and the read front end copies the
       line buffer's view of the line, with its byte mask, into the slot.
   * - 2
     - The sense command is on the macro pins and the macro takes it, with ``mac_ready`` high.
   * - 2+tSENSE
     - The levels are valid and are captured at the end of the cycle.
   * - 3+tSENSE
     - The decoder front computes the syndromes, the zero check, the SEC-DED correction, the unflip
       and the unmap into its output register.
   * - 4+tSENSE
     - The result is valid for one cycle. The read front end merges it with the slot's copied bytes,
       selects the first beat and loads it into the R output register.
   * - 5+tSENSE
     - The first R beat is on the bus.

The macro port accepts the next command in cycle 3+tSENSE, so the arbiter decides in cycle
1+tSENSE for a command in cycle 3+tSENSE, and clean reads run every tSENSE+1 cycles. The port drives
the pins from its command flops, ``mac_cmd_valid`` included, and keeps them until a cycle with
``mac_ready`` high. While a command waits there the port withdraws its promise to the arbiter, so no
read is granted and no sense AR is accepted.

ARREADY is kept to a short cone. It depends on the AR's own fields only through the burst check
of ``lzf_axi_burst`` and the line buffer's acceptance lookup (the view of the line and the line
under host program), and on registered state otherwise: the slot states, the grant stage, the R
room counts and the arbiter's answer. The handshake then drives no data input and no wide update,
and every register that an accepted AR writes gets its data without it.

* The request fields (ID, line, offset, length, size and burst) follow an offered AR into every
  free slot.
* The status that the AR leaves in its slot (sensing, or done for a hit or an error burst, and the
  error flag) is formed from the burst check and the lookup, because an accepted AR that is legal
  and misses the line buffer is always a sense AR. The handshake is the last term of the write
  enable of the lowest free slot, which is the slot that every AR takes.
* The two age matrices of the R pick (``lzf_oldest_pick``) write the rows of the lowest free
  slot whenever an AR is offered. Every reader masks the rows and columns of a free slot, and the
  cycle of the take writes them once more, so they need no handshake at all.
* ``lzf_axi_rd_pace`` registers the beats and window of every offered AR, and the handshake only
  sets the taken and sense flags beside them. The window tracker that a sense AR would take is
  loaded in the same way, and the handshake sets its valid bit.

The beat offsets and lanes of a burst are worked out from the slot's registered fields at each
beat, and the counts add an accepted AR's beats and window a cycle later, as described below.

Every R output comes from a flop. The beat logic (slot choice, merge and beat select) feeds an
output register with a skid register behind it, and its ready is the registered "skid empty", so
RREADY reaches only those two registers. When RREADY falls, the beat fired in that cycle parks in
the skid register and the beat logic stops one cycle later. With RREADY high the skid register
stays empty, and bursts follow each other without a gap. A read slot is freed when its last beat
enters the output stage, but the master still counts the read as open until RLAST, so an RLAST
waiting in either register keeps a slot booked and no more than 8 reads are ever open.

R and B are chosen by one module, ``lzf_oldest_pick``, with one instance in ``lzf_axi_rd_out`` and
one in ``lzf_axi_wr``. It holds the age matrix of its slot pool (``lzf_age_order``) and a second
one that keeps, for every slot, the older slots that had its ID when it was taken. A slot is blocked
while one of those is still open, so no ID is compared on the way to the choice. The oldest ready
slot that is not blocked wins, and the choice then holds on its slot until the last beat of the R
burst, or the B response, is taken. The write front end also orders W by the pick's age matrix.

For R the line leaving the decoder is a late candidate, because whether it finishes is known only
after the retry decision. The data store has two read ports for it: one at the held or the oldest
finished slot, and one at the decoded slot. Each port's word is selected by its own slot's offset,
so no read address waits for the late pick, and the retry decision only selects between two
finished words at the end of the beat logic. A failed line needs no
store data, because its beats carry zeros. The pick also reads its own registered copy of the open
and done slot states, which keeps the state decode off the path to the store address. None of this
costs a cycle, and a clean read still has its first beat at tSENSE+5.

A 64-byte read needs 8 R cycles, so below tSENSE 7 the macro delivers lines faster than R can send
them. To keep the first beat at tSENSE+5 for every read, ``lzf_axi_rd`` offers a sense AR to the
arbiter (and accepts it) only when R will be free for it in cycle 4+tSENSE. It keeps two counts.
The work count holds the beats that the beat logic still owes, including those of sensed lines that
are booked and not yet decoded, and it drops by one with every beat fired. The window count holds
the cycles to the end of the last booked window. A sense AR may go when both counts end by cycle
3+tSENSE, and then books cycles 4+tSENSE to 3+tSENSE+len+1. The handshake settles late in the
cycle, so an accepted AR's beats and window are registered as they are and added to the count
registers one cycle later. Acceptance reads the counts with that pending AR included, so no
decision sees a stale count. Because the booked windows do not
overlap, the beat logic then finishes everything owed before the new window, in whatever order it
serves the slots, as long as it never idles with work ready. A read that needs no sense (a full
line-buffer hit or an error burst) is accepted at once and adds its beats. That can delay reads
already booked, but never later ones. Beats that cannot go, while R stalls or a finished read waits
for an older read of its ID, stay in the work count. At tSENSE 8 the counts are 10 and 11 in the
decision cycle of a clean stream, so they never hold a read back there and the macro keeps its
pace of one sense every 9 cycles. At tSENSE 2 or 5, reads go every 8 cycles and R is busy every
cycle. With R backpressure the latency is not promised.

A line that misses its window (through the solver, or on a retry) is charged once. Two trackers,
one per booked sense on its way, count down to the cycle in which the line would leave the decoder.
If the line is not there, its booked beats leave the work count, and they come back when the line
finishes later. Whether a line leaves the decoder is known only after the retry decision,
late in the cycle, so the next work count is formed for both outcomes and the decision only
selects. Two trackers are enough because senses are at least tSENSE+1 cycles apart and a
line is due tSENSE+4 cycles after its AR. A stream of corrected 64-byte reads at tSENSE 8 runs at
about one read every 9.3 cycles at t=2 and 9.5 at t=4 (one every 16 to 17 cycles when the window
was charged as well).

While a sense AR waits for R room the arbiter sees no read request, so it may give the free macro
to a ready program job instead. Retries are not paced, because their lines are counted when they
finish.

The booked window assumes that the macro takes the sense in cycle 2. When ``mac_ready`` is low then,
the port holds the command and reports each held cycle of a host sense to the read front end one
cycle later (``mp_rd_stall`` with the slot). For every such cycle ``lzf_axi_rd_pace`` stops the
tracker of that slot and the window count for one cycle, so the window starts at the same distance
from the handshake with the macro as it would have from cycle 2. Because no read is granted while a
command waits, the held read is always the last one booked, and moving the window count moves only
its window. A read held for s cycles gets its first beat at tSENSE+5+s, and the reads accepted
after it keep tSENSE+5. Without the shift the tracker would drop the held line as late and a later
read could be booked into the cycles that the held line then takes. A held retry stops the window
count as well, which costs at most a few cycles of acceptance.

A read whose line is changed by a line job between two attempts restarts its ladder. The sequencer
drives ``pv_line_event`` with the line in the done cycle of every job that programmed, moved or
rewrote a line in place, and every read slot of that line whose last attempt was granted earlier is
marked. A slot waiting for its retry has its step cleared at once, and a retry offered in that very
cycle goes to the arbiter with step 0. A slot whose sense is still on its way notes a restart, and
when its decode comes back uncorrectable it goes back to pending at step 0 instead of the next
step. For example, with LADDER_STEPS at 2, a read that failed at step 0 and whose line is then
rewritten by a host program senses the new row at step 0 again, not with the offsets of step 1,
which could miscorrect the new content into a clean decode. A restarted read at the last step
retries as well, so a read never ends uncorrectable on a ladder climbed over an older row.

Line-buffer lookups
~~~~~~~~~~~~~~~~~~~

A line can have several entries in the line buffer. An AW merges only into the entry of its line
whose job has not started, and once that job starts the next AW to the line opens a new entry, so
the entries of one line are opened one after another and only the youngest can be unstarted. Below
it there can be the entry of the running job and entries whose jobs have completed but that are
held for MAP_ACK. Both are full: a job's entry is full once its fill read has merged, which is
before its program part begins.

Both read lookups see the line through a view of these entries. Each byte comes from the youngest
entry whose mask holds it, and the view's mask is the union of the masks. The acceptance lookup
reports a hit when the youngest entry is full, or when it is partial and the entry just below it is
full. The second case is the read-back of a store behind a program. Say job J programs line X from
a full entry, and firmware stores 4 bytes to X (a younger partial entry E2) and then loads X. The
load finds E2 over J's entry, is accepted at once like a full-entry hit, and returns the 4 new
bytes with the rest of the line from J's entry. It needs no sense, so it never reads the row that J
is writing, and the ARs behind it are not held for the program. This holds whether or not the job
lends the macro, and with PAUSE_READS at 0 as well. J's entry stays readable until the cycle in
which J completes, so a read in that cycle is still served from the view. From the next cycle the
line has only E2, the read needs a sense and gets J's data from the array under E2's bytes.

The grant lookup takes the same view, so a read that needs a sense copies every byte that any entry
of the line holds, and the decoded line fills the rest. When the view is full the decode status does
not matter and the read completes cleanly.

Everything in the view except the line compare is computed from flops: which entries share a line,
which entry is the youngest of its line, the bytes that each entry gives to the view (its mask less
the masks of the younger entries of its line), and whether the view of the youngest is full. A
lookup therefore compares the AR's line with the 4 entries and selects bytes with the compare
results, which is a shorter path to ARREADY and to the data store than the youngest-entry pick of
release 1.0, where the compare results of all entries took part in the pick.

The line of a running host job is never sensed by a host read, because its row is half written once
the program part begins. Two cases are not covered by the view:

* The job's entry is still partial while its fill read runs. The line buffer flags an acceptance
  lookup that finds the running job's line (``lb_rd_acc_prog``), and the read front end neither
  offers that AR to the arbiter nor takes it. The fill merges before the first pause point, after
  which the view is full and the AR is taken as a hit.
* A read that was accepted before the job started and is waiting for a retry. The line buffer
  drives the running job's line (``lb_rd_prog_line``), every read slot compares it with its own line
  into a flop, and a retry of that line is not offered until the job completes. The compare lags
  the job's start by a cycle, which does no harm because a job lends the macro only from its
  pre-read. When the job completes, its line event restarts the retry at ladder step 0.

Reads of lines under a gap move, refresh or migration are not affected: those jobs have no entry,
and their source slot does not change.

A line with a nonzero even syndrome goes through the solver and comes out later, tagged, possibly
after later clean lines. The decoder tells the arbiter whether it has room for one more sensed line,
and the arbiter grants no read, retry or job source read without it. Results are pushed without
backpressure, so every consumer must take them.

Grant order
-----------

When the macro is free the arbiter grants, in order: a pending retry, a new read, a pending restore
job or gap move, the oldest ready program job, and a patrol job. A new read yields to a ready
program job after READ_RUN_LIMIT reads have passed it, or when the line buffer is full. It yields to
a ready restore or move in the same way, with a count of its own (``maint_pass_count_q``) that
clears when the restore or move starts or stops being ready, and at once when READ_RUN_LIMIT is 0.
The restore or move still goes before every program and patrol job. So a read that waits behind a
line job is granted in the cycle after that job's done pulse, before the restore or move that the
job made ready, unless a retry waits or a program is due. A read and a restore or move decided in
the same cycle leave the grant to the read by the priority of the grant register's input, so the
restore or move needs no read term of its own.

Reads never pass the restore of a REWRITE record that software wrote back, because the reset before
it may have cut an earlier run of that restore short and left slot S half programmed. The arbiter
tells the two apart by the rise of ``wl_arb_rewrite_valid``: a record that appears while HOST_EN is
set comes from a save, and ``rewrite_saved_q`` marks it until the record clears or HOST_EN falls.
A record written over APB appears while HOST_EN is clear. A program
job held by MAP_SYNC is not ready in any of these rules, and neither is the program of the line
whose slot is being rewritten in place (its LA is compared with the LA of the REWRITE slot, which
the wear leveler keeps in a register). A job grant takes two cycles like a read:
the job's LA is pre-translated in cycle 0, and in cycle 1 the job, with its translation, goes to the
sequencer and the line-buffer entry stops merging. The macro then belongs to the sequencer until it
reports the job done, after the last command has finished on the port, except for the reads that
the job lends at its pause points (see `Write pausing`_).

Maintenance grants
~~~~~~~~~~~~~~~~~~

A maintenance job needs two translations, and neither comes from an LA that arrives late in the
cycle, so the wear leveler works them out ahead of time in ``lzf_maint_job`` and offers the job to
the arbiter from flops. The host read path (LA + START registered in the decision cycle, GAP compare
and CAM in the grant cycle) is left as it was.

.. list-table:: Maintenance offer
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Action
   * - c
     - The pick changes (a restore or move became ready, a patrol request arrived) or the map
       changed. The pick is registered: kind, source slot and destination slot.
   * - c+1
     - Both slots go through their own copy of the retirement CAM, their regions and the format
       are looked up, and the LA is worked out from its slot (one less past the gap, minus START).
       The result is registered as a complete ``job_grant_t``.
   * - c+2
     - The offer is valid, as long as nothing changed in c+1.

The offer drops for two cycles after every change, so the arbiter never decides on a stale one, and
a change in the decision cycle drops it in the grant cycle, where the grant is then dropped as it is
for a host job whose entry stopped being ready. A restore or move stops host programs from the
cycle it becomes ready (``wl_arb_maint_first``, from flops), while its offer is still being built.
Reads that wait go on in those cycles, and when none waits at most three cycles of the free macro
are lost per such job. The patrol visit
carries its request's slot into the REWRITE record through a register loaded at the grant, so the
sequencer's result only needs the destination slot.

The gap-move count, MAP_SEQ and the REWRITE record change in the done cycle of a job, together
with the retirement of the destination slot: the slot's own entry when it has one, else the
lowest-numbered invalid entry, found with a parallel prefix over the valid bits (six levels for
64 entries).

Line jobs
---------

The sequencer is split in three units. ``lzf_pv_seq`` runs the programs themselves (source read,
encode, verify senses, phases, residual counts), ``lzf_flip_eng`` picks the flip flags after a
first write, and ``lzf_pv_job`` holds the grant and decides, per job kind, where the job reads,
whether and where it programs, and what it reports in its done cycle.

The sequencer reads the entry from the line buffer. A partial entry first gets a fill read, whose
decoded line is merged under the entry's byte mask and written back into the entry. The line is
encoded (one cycle), the row is pre-read with both verify reference sets, and the SET, RESET and
partial-SET phases follow, each a cell mask and a pulse kind handed to the current scheduler. The
scheduler requests current, packs the cells of the phase into pulses that fit the grant, issues
them to the macro port and reports the phase done once every cell has been pulsed once and the
request is lowered. Verify senses are tagged so that their raw levels go only to the sequencer.
On completion the sequencer frees the entry, which releases the B responses of every write merged
into it, and counts the program for the region.

After the last phase of the first write, the flip engine takes the target levels and the last
verify and returns the flags three cycles later. If any flag is set, the line goes through the
encoder again with those flags and the second write starts at the phase decision, from the verify
levels that the first write left in the verify registers. Its target is the new encoding, so a
cell that now reads at its new target gets no pulse. After the second write (or a first write
without flags) the residual counts of the last verify are final and ``lzf_pv_job`` judges them.

.. list-table:: Program steps
   :header-rows: 1
   :widths: 26 74

   * - Step
     - Cycles
   * - Encode
     - 2, request and result
   * - Pre-read
     - two senses of tSENSE+1 each, first write only
   * - Phase and verify
     - per round: the decision (2), the phase in the scheduler, then two verify senses
   * - Flip choice
     - 3 after the last decision of the first write, overlapping the residual count
   * - Residual count
     - 3 after the last decision, from the popcount pipeline

Flip engine
~~~~~~~~~~~

``lzf_flip_eng`` sees the 256 data cells only. A cell is stuck when either verify sense differs
from its target, and it is judged by the sense that differs (the low one when both do), as the
residual count does. Inverting the even bits of a subblock inverts the even bit of each target and
keeps its odd bit, so a stuck cell whose even bit is wrong now is right after the flip, and one
whose even bit is right becomes wrong. Subblock j is flipped when its count of the first kind is
larger than its count of the second.

.. list-table:: Flip engine pipeline
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Registers
   * - 1
     - two 256-bit masks: stuck with a wrong even bit, stuck with a right even bit
   * - 2
     - two 6-bit counts per subblock
   * - 3
     - the eight compares, into the flag register, with the result valid

.. list-table:: Flip engine ports
   :header-rows: 1
   :widths: 30 14 56

   * - Port
     - Direction
     - Meaning
   * - ``pv_flip_start_i``
     - in
     - one-cycle start, never again before the result
   * - ``pv_flip_target_i``
     - in
     - target levels of the first write, held until the result
   * - ``pv_flip_verify_lo_i``, ``pv_flip_verify_hi_i``
     - in
     - levels of the last verify, held until the result
   * - ``flip_pv_valid_o``
     - out
     - one-cycle result, three cycles after the start
   * - ``flip_pv_flags_o``
     - out
     - flip flags, held until the next result

A cell stuck at the level of its old target is not stuck for the engine, because the first write
found it at its target. If its subblock flips, the cell is off its new target and stays as a
residual stuck cell of the second write. For example, with cell 101 stuck with a wrong even bit
and cell 105 stuck at its target, subblock 3 holds one stuck cell, wrong now and right after the
flip, so it flips. The second write moves cell 101 nowhere (it now reads at its target) and finds
cell 105 off target, which leaves one residual even bit.

Fill reads
~~~~~~~~~~

The fill read runs in ``lzf_pv_ladder`` and climbs the retry ladder exactly as a host read does.
Step 0 senses with the region's codes from ``lzf_read_ref``. While the decode is uncorrectable and
the step is below LADDER_STEPS, the row is sensed again at the next step k, whose references are
the region's codes plus the signed offsets of LADDERk-1, saturating at 0 and 63. So with
LADDER_STEPS at 2 a row is sensed at most three times, and with LADDER_STEPS at 0 only once. The
first decode that is not uncorrectable ends the fill read, and its line is the one merged. If the
decode at step LADDER_STEPS is still uncorrectable, the job ends there: no line is encoded, every
write of the entry gets B SLVERR and the sequencer raises the FILL_FAIL cause. The step travels in
the sense tag, as for host reads.

A fill retry differs from a host retry in two ways. It is no new grant, because the job owns the
macro and keeps the translation of its grant, so the next sense goes out in the cycle after the
decode. It also needs no check of the decoder's room: the job's grant had room for one line,
nothing but the fill read has been sensed since, and older lines only leave the decoder. Fill
reads, retried or not, never reach the error counters or the error log, because the read front
end ignores decodes tagged for a job.

The ladder unit holds its own sense command. The verify senses use the sequencer's, and the two
commands are never valid together, so the sequencer hands the port whichever is valid.

Current scheduler
-----------------

``lzf_cur_sched`` takes one phase at a time from the sequencer and runs it through a short fixed
sequence. The phase mask, row and kind are captured, and the cell weight of the kind is looked up.
A three-stage population count gives the number of cells, and in the same cycles the count of
every 16-cell chunk of the mask and the set of busy chunks are noted. The request is the cell
count times the weight, capped at MAX_REQUEST and raised to one weight if it is smaller. The
product is registered before the cap, so the request cycle starts from flops.

.. list-table:: Phase sequence
   :header-rows: 1
   :widths: 22 78

   * - Step
     - Cycles
   * - Count
     - 3, from the phase handshake
   * - Request
     - 1, the request and its minimum are loaded (a phase without cells goes straight to return)
   * - Grant
     - until the arbiter grants
   * - Divide
     - 8, the grant is divided by the weight, one quotient bit a cycle, to give the group size
       in cells
   * - Pulse
     - the groups are built and issued one after another
   * - Return
     - 1 or 2, the request is zero and we wait for the grant to fall before reporting the phase
       done

A group is built by scanning the mask one chunk at a time, while the previous pulse runs. The
current chunk sits in the window register with its cell count beside it, and a pointer moves over
the busy chunks, so empty chunks cost nothing. In a scan step, one compare of the window count
against the room left in the group decides between two cases:

* The whole window fits. It is ORed into the group, the room shrinks by its count and the next
  busy chunk is loaded. The group is ready when no room is left or when the scan ends.
* The window does not fit. The cells whose running count within the window is at most the room
  left are registered in this step, and taken in the next one, and the group is then full. The
  rest stays in the window for the next group.

Splitting the partial take over two cycles keeps the running count of the window out of the loop
through the window register, which was the longest path of the controller when it was done in one
cycle. For example, with a weight of 4 and a grant of 128, a group holds 32 cells. On a full mask
a group that starts on a chunk boundary takes two whole chunks in two cycles. One that starts with
the last 6 cells of a chunk takes those, a whole chunk and then 10 cells of the third chunk over
two cycles, which is four cycles.

A ready group moves to the pulse register in the cycle after the port reports the previous pulse
done. When the port takes each pulse at once, the next group is ready in time if its scan steps
fit in the pulse width plus two cycles. At the default settings that holds on full masks for every
kind (a partial-SET group of 128 cells needs at most 10 steps against the 10 cycles of an 8-cycle
pulse), but a sparse mask or a short pulse leaves gaps between the pulses. The request falls
after the done of the last pulse, and the phase is reported done once the grant is back at zero.

Write pausing
-------------

A line job lends the macro to waiting reads between its own commands. The sequencer and the
scheduler say from flops when the job is at a pause point, the arbiter decides the lent read
exactly like a read on a free macro, and the job's next command simply waits at the port, which
always takes the arbiter's sense first. Nothing in the job is stopped or saved, so its state is
held by construction.

.. list-table:: Pause state of the job (``job_pause_t``, ``pv_arb_pause``)
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Meaning in this cycle
   * - point
     - the job is in its program part between two commands, no sense result is owed to it and it
       is not inside a verify pair
   * - current_wait
     - a pause point at which the scheduler waits for its current grant, or builds the next pulse
       group with no pulse on the port
   * - command
     - the job's next sense or pulse is waiting for the port

Sequencer
~~~~~~~~~

``program_part_q`` is set when the pre-read's first sense is taken and cleared at the next job
start, so the source part (fill read or source sense, with the ladder) never pauses.
``pause_state_q`` is registered from the next state, so it describes the cycle it is in. It is
set in the states that lie between two commands of the program part:

* ``PV_PROGRAM`` and ``PV_ENCODE``, which only pause in a rerun on a spare or before a second
  write, because the first pass through them comes before the pre-read;
* ``PV_VERIFY_LO``, while the first sense of a verify pair waits for the port;
* ``PV_PHASE``, while the scheduler runs the phase.

``PV_VERIFY_HI`` and ``PV_VERIFY_WAIT`` are left out, so nothing gets between the two senses of a
pair or in front of a result the job waits for. So are ``PV_DECIDE``, ``PV_CLASSIFY`` and
``PV_COUNT``: after the last verify the job has no further command, and lending there would only
delay its done. After each other verify the first pause point is therefore the cycle the phase
reaches the scheduler, two cycles after the pair's second result.

Inside ``PV_PHASE`` a pulse on the port needs no mask of its own. The port raises its issue-ok
only in the last cycle of the pulse enable (wait counter at 1), so a read decided then is on the
pins in the second cycle after the pulse, and this is exactly what the latency bound of tSENSE +
W + 2 assumes. The scheduler shows a current wait in ``CS_GRANT``, ``CS_DIVIDE`` and
``CS_PULSE`` while no pulse is in flight, none waits in ``pulse_q`` and the group register is not
ready. After a grant the divide and the first group's scan take 10 to 20 cycles, and between
groups of a sparse mask the scan can outlast a short pulse. The job could not use the macro in
those cycles, so a read lent then costs it at most the one sense that may still run when its group
is ready. ``pulse_q.valid`` gives the waiting pulse.

Arbiter
~~~~~~~

The lending decision reuses the free-macro decision with ``job_busy_q`` set. It needs the port's
issue-ok, no grant in flight, a pause point, decoder room and a waiting retry or read (retries
first). The port's issue-ok already comes one cycle early (wait counter at 1), and in that cycle
the port loads nothing, so the lent sense wins the next cycle even if the job's command is waiting.
When the port is idle (wait counter at 0) and the job's command is valid, the port takes that
command in the decision cycle itself, so we don't lend then (``job_load``, from the port's sense
ready and the command flag). Every input is a flop or a short term of flops, so the AR handshake
still depends only on registered state and an AR is accepted only when it will be granted next
cycle.

``lend_count_q`` counts the reads lent since the job's last command. It clears when the port takes
a job command and at job start, and saturates at 255. A read is lent while the count is below
PAUSE_READS as the register is in that cycle, or in a current wait whatever the count, and never
with PAUSE_READS at 0. Writing 0 or a lower value therefore takes effect at the next decision, and
a count left above a lowered limit just waits for the job's next command.

A restore rewrites slot S in place, so while one runs (``restore_run_q``) a retry or new read of
the REWRITE line is not lent. Such a retry waits and new reads are lent past it, and the retries
behind it wait with it, because the front end offers one retry at a time. A held AR stays at the
head of the AR channel, which keeps the ARs behind it in order. The AR's line is compared with the
REWRITE line a cycle ahead and registered (``ar_restore_q``, with ``ar_wait_q`` marking an AR that
waited), so ARREADY still depends on flops only and an undriven AR line reaches no output. AXI
keeps a waiting AR's line stable, so the registered compare holds, and a new AR that appears during
a restore is lent from its second cycle. Reads of a moved or saved line
sense the unchanged source slot and may go, and reads of a line under host program are served
from the line buffer at acceptance.

Lent reads count neither towards READ_RUN_LIMIT (``pass_count_q``) nor towards the maintenance
pass count, and the START addition marks a new read as the pick even when a program job is due,
because no job can start in a pause. ``paused_q`` (STATUS.PAUSED) is set by a lent read and cleared
by the job's next command or its done.

The lend decision settles late in the cycle, behind the AR checks, so the telemetry unit registers
the lend pulse and PAUSE_COUNT counts it one cycle after the grant decision.

Current scheduler
~~~~~~~~~~~~~~~~~

The scheduler needs no change of behaviour. Its request and grant stay up through a pause inside
a phase, and the next group, already built, waits in ``pulse_q`` until the port takes it, so
there is no new arbitration and no repacking. Units still return only between phases, after the
last pulse has ended, and the request changes only while the grant is zero. The units sit idle
for at most PAUSE_READS times tSENSE+1 cycles per pause, 36 at the reset values.

For example, at tSENSE 8 with PAUSE_READS 2 and two reads waiting, between two pulse groups of a
phase (cycle e is the last cycle of the first group's pulse enable):

.. list-table:: A pause between two pulse groups
   :header-rows: 1
   :widths: 18 82

   * - Cycle
     - Action
   * - e
     - The port's issue-ok rises, so read R1 is decided and accepted.
   * - e+1
     - The port takes R1's sense and reports the pulse done. R1 is on the pins in e+2.
   * - e+3
     - The scheduler has moved group 2 into ``pulse_q``, where it waits.
   * - e+9
     - The port's wait counter is at 1 and the count is 1, so R2 is decided.
   * - e+18
     - The count is 2, so nothing is lent. Group 2 is taken in e+19 and is on the pins in e+20,
       16 cycles later than without the pause (the first two of R1's cycles were idle anyway).

The power manager needs no change either. A paused job is still a running job, so the sequencer
and the scheduler are not idle, the job group's clock stays enabled and sleep or power-down entry
waits for the job to complete. The top-level pause checker asserts that the block stays awake
while STATUS.PAUSED is set.

Job interface
-------------

Every line job, host or maintenance, goes to the sequencer as one ``job_grant_t`` pulse from the
arbiter and ends with one done cycle, in which the sequencer drives ``pv_arb_done``,
``pv_job_done`` (line-buffer entry and B release, host jobs only), ``pv_job_result`` (toward the
wear leveler, the arbiter and the scrub unit) and, where the job changed a line's array content,
``pv_line_event`` (toward the read front end). The grant carries two translations. ``xl`` is the
destination and the format the line is written in, and ``src`` is the row that a maintenance job
reads, with the region whose read references it uses.

.. list-table:: Job kinds
   :header-rows: 1
   :widths: 14 28 28 30

   * - Kind
     - Source (``src``)
     - Destination (``xl``)
     - Done
   * - ``JOB_HOST``
     - the line-buffer entry, filled from ``xl.row`` when partial
     - the line's row, the region's format
     - B release, line event, program count
   * - ``JOB_MOVE``
     - slot GAP-1, or slot 32,768 when GAP is 0, at its row
     - slot GAP at its row, in the destination region's format
     - GAP and START change, line event
   * - ``JOB_PATROL``
     - the visited slot S at its row
     - the gap row, in the format of S's region
     - ``saved`` set when the line was programmed into the gap row, which sets REWRITE
   * - ``JOB_RESTORE``
     - the gap row
     - slot REWRITE.SLOT at its row, in its region's format
     - REWRITE cleared, line event

The job-kind control sits in ``lzf_pv_job``. It holds the grant for the whole job, points the
source read at ``xl.row`` for a host job and at ``src.row`` for a maintenance job, drives
``pv_ref_region`` with the region of that row, and registers every output of the done cycle.

A maintenance job senses its source with the source region's references and climbs the retry
ladder like a fill read. A move or restore whose source stays uncorrectable programs the sensed
levels as they are, without encoding or flipping, and reports ``src_uncorr``. A patrol job whose
source is uncorrectable programs nothing and reports ``src_uncorr``. Otherwise a patrol job
programs the gap row when the grant's ``rewrite_all`` is set, when the line's corrected bits (odd
plus even) reach REFRESH_BITS (nonzero), or when the grant's ``migrating`` is set and the line
decoded at t=2. The corrected bits count 1 for a corrected odd half and ``even_bits`` for a
corrected even half.

Every program, of every kind, runs the flip engine after its first write and counts its residual
stuck cells. A program over the retirement limit reruns on spare row 32,769 + ``wl_pv_spare_ptr``
+ k for the k-th rerun (k = 0 or 1) while that spare exists, and its result reports in
``spares`` how many spares it claimed. The wear leveler then writes the destination slot's
retirement entry with the last of them and advances SPARE_PTR by ``spares``, in the same map
change as any GAP, START or REWRITE change of the job. A rerun repeats the pre-read, the first
write, the flip choice and the second write on the spare, with the line of the source read (the
source is not read again). The job that ends with residual stuck cells drives ``pv_resid_event``
in its done cycle, with the counts and flags of its last program. ``pv_job_done.map_hold`` is set
when CTRL.MAP_SYNC is set and the job claimed a spare.

The scrub unit asks for a patrol visit with ``scrub_arb_patrol``, held until
``arb_scrub_patrol_ack``, and reads its outcome from ``pv_job_result``. It asks the wear leveler
for region format changes with ``scrub_wl_region``, writes region ages through ``scrub_ref_age``,
and reports uncorrectable visits and finished migrations to the telemetry with
``scrub_tel_uncorr`` and ``scrub_tel_migrate_done``.

Patrol
------

``lzf_scrub`` holds the patrol's position (the slot register), the idle count, the state of the
pass over the current region and the region command port. It sits on the free-running clock,
because its idle count decides when the block must wake, and it follows the epoch steps of the read
references, which keep counting in sleep. Its outputs are decoded from its own flops and the configuration,
except the request's valid, which also compares the slot with GAP.

The patrol has three states. In *waiting* it counts idle cycles. When the count has reached
SCRUB_IDLE and the current slot is not the gap, it registers the visit's flags and moves to
*requested*, where ``scrub_arb_patrol`` is valid. The arbiter's ack moves it to *running*, and
the ``JOB_PATROL`` result in ``pv_job_result`` moves it back to waiting with the next slot. The
idle count restarts at the ack and rests at zero while the patrol is off, so a paused patrol
toggles no flop. A slot that is the gap is stepped over in one cycle, in waiting or requested.

.. list-table:: Ports of lzf_scrub beyond clock, reset and configuration
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``busy_i``
     - in
     - STATUS.BUSY, the same expression that the register file reads
   * - ``s_axi_arvalid_i``, ``s_axi_awvalid_i``
     - in
     - the AXI address valids, straight from the ports
   * - ``wl_scrub_gap_i``
     - in
     - GAP
   * - ``wl_scrub_format_i``, ``wl_scrub_migrate_i``
     - in
     - FORMAT and MIGRATE of every region
   * - ``ref_scrub_age_bucket_i``, ``ref_scrub_wear_bucket_i``
     - in
     - registered age and wear bucket of every region
   * - ``ref_scrub_epoch_i``
     - in
     - the cycle of an epoch step
   * - ``scrub_arb_patrol_o``, ``arb_scrub_patrol_ack_i``
     - out, in
     - visit request {valid, slot, rewrite_all, migrating} and its ack at job start
   * - ``pv_job_result_i``
     - in
     - job outcome, of which the patrol reads the ``JOB_PATROL`` results (``src_uncorr``, ``la``)
   * - ``scrub_wl_region_o``
     - out
     - region command {valid, region, op}, one cycle
   * - ``scrub_ref_age_o``
     - out
     - age write {valid, region, age} at the end of a rewrite-all pass, one cycle
   * - ``scrub_tel_uncorr_o``
     - out
     - uncorrectable visit {valid, la}, one cycle, for the error log and SCRUB_UNCORR
   * - ``scrub_tel_migrate_done_o``
     - out
     - MIGRATE_DONE cause, in the cycle of the REGION_MIGRATE_DONE command
   * - ``scrub_pwr_due_o``
     - out
     - the idle count has reached SCRUB_IDLE with the patrol enabled
   * - ``scrub_pwr_idle_o``
     - out
     - the patrol is between lines: no visit requested or running

The request's valid is the requested state qualified by the patrol's enable and by a compare of
the slot with GAP, so the request drops in the cycle in which SCRUB_PAUSE is set, HOST_EN is cleared
or a gap move makes its slot the gap. This is the one exception to holding a request until its
ack. The arbiter may have picked the visit one cycle ahead, so we take an ack that comes after the
request dropped as the start of that visit, with the slot and flags still in their registers. A gap
move cannot race an ack, because the move holds the macro and no grant is decided in the cycle in
which it completes. The slot therefore only changes while no ack can be on its way.

Region passes
~~~~~~~~~~~~~

The pass register holds four flags and an epoch count. *fresh* is set when the patrol enters a
region (out of reset it stands at slot 0, so region 0 is fresh) and cleared when the first visit
in the region starts. That start makes the pass *active* and copies the visit's ``rewrite_all``
and ``migrating`` flags, which were taken from the region's age bucket and MIGRATE bit when the
request was raised. Later visits of an active pass inherit ``rewrite_all``. Clearing HOST_EN clears
*active*, so the rest of the region is visited without rewrite-all and the pass ends without
effect. The epoch count runs only in an active rewrite-all pass, and saturates.

A pass ends when the slot register steps out of the region, after a result or a gap skip. For
slot 32,768 the next slot is 0, and the region function maps 32,768 to region 31. An active
rewrite-all pass then registers the age write with the count plus a step in that cycle, and
``lzf_read_ref`` adds a step in the landing cycle, so the age equals the steps since the first
visit started. An active pass that began migrating, in a region whose MIGRATE is still set, leaves
a done request for the command port.

Region commands
~~~~~~~~~~~~~~~

One command is outstanding at a time. A done request goes first, otherwise the lowest region that
is worn to MIGRATE_WEAR, at t=2 and not migrating, found by a priority encoder over the 32 flops of
the region bits and buckets. The register file passes MIGRATE_WEAR as its two low bits and a
``migrate_off`` flag from bit 2, which blocks every start, so values 4 to 7 mean never. After a command we wait until the wear leveler's region bits show it
(FORMAT and MIGRATE set after a start, MIGRATE clear after a done) before the next, so a region
that still looks worn is not started twice. Clearing HOST_EN drops both the wait and a done
request that has not gone out. The wear leveler takes each command in its valid cycle.

Read references for the patrol
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sweep of ``lzf_read_ref`` already computes the buckets of one region per cycle. It also stores
them in two bucket registers per region, enabled only when they change, which the patrol reads. The
epoch step is exported as it is. The patrol's age write takes the age register of its region. A
counter restore over APB landing in the same cycle wins over it, and it wins over the epoch step.

Two banks
---------

With ``BANKS`` = 2 the units keep their one-bank structure and gain the bank where the map, the
port or the read slots need it. Every unit that changes takes the parameter ``BANKS`` (1 or 2,
default 1) from ``lzf_pcmc``, and with one bank every new input is constant and every new output
is unused, so the logic that remains is that of one bank. The package gives the bank of a line
(``la_bank``), the bank-local LA + START (``la_plus_start``), the region of a bank slot
(``bank_slot_region``) and the sizes of one bank. An LA keeps its 15 bits and carries the bank in
bit 14, so every interface that passes an LA (the REWRITE line, line events, the log) needs no
new field. Slots and rows are numbered within their bank, and ``xlate_t``, ``sense_cmd_t``,
``pulse_cmd_t``, ``patrol_req_t`` and ``job_result_t`` carry the bank beside them.

Interfaces between units
~~~~~~~~~~~~~~~~~~~~~~~~

The tables list the signals between units that are new or that change shape with the bank.
Arrays are packed and indexed by bank. With one bank index 0 carries the one-bank signal.

.. list-table:: Read front end and arbiter
   :header-rows: 1
   :widths: 30 12 58

   * - Signal
     - Type
     - Meaning
   * - ``rd_arb_sense`` (read front end out)
     - ``rd_sense_req_t``
     - the AR at the handshake that needs a sense, as with one bank; its bank is LA bit 14
   * - ``arb_rd_sense_ok`` (arbiter out)
     - ``[BANKS-1:0]``
     - bit b: an AR of bank b at the handshake is granted in the next cycle. Formed from
       registered state only, so the read front end selects the bit with the AR's address bit 20
       and ARREADY depends on registered state and that bit
   * - ``arb_rd_park_ok`` (arbiter out)
     - ``[BANKS-1:0]``
     - bit b: a line job holds bank b, so an AR of bank b that needs a sense and is not granted
       next cycle may be parked (from flops). Constant 0 with one bank
   * - ``rd_arb_retry`` (read front end out)
     - ``rd_sense_req_t [BANKS-1:0]``
     - per bank, the oldest pending retry that may go: not the line of ``arb_rd_hold``, and not
       the line of a running host program, as with one bank
   * - ``rd_arb_retry_older``
     - ``logic``
     - both retries valid and bank 1's is the older
   * - ``arb_rd_retry_ack`` (arbiter out)
     - ``[BANKS-1:0]``
     - the offered retry of bank b is granted (at most one bit set)
   * - ``rd_arb_park`` (read front end out)
     - ``rd_sense_req_t [BANKS-1:0]``
     - per bank, the oldest parked read that may go (not the line of ``arb_rd_hold``), offered
       only while R has a window for it, so that its grant can book it. Constant invalid with one
       bank
   * - ``rd_arb_park_wait`` (read front end out)
     - ``[BANKS-1:0]``
     - bit b: a parked read of bank b that may go waits, with or without R room. A job holds at a
       pause point for one of its bank, which stops the other bank's reads from booking R until
       the read's window comes, and a job is not decided while one of its bank waits. Constant 0
       with one bank
   * - ``rd_arb_park_older``
     - ``logic``
     - both parked offers valid and bank 1's is the older
   * - ``arb_rd_park_ack`` (arbiter out)
     - ``[BANKS-1:0]``
     - the offered parked read of bank b is granted; its R window is booked in this cycle, which
       counts as its handshake
   * - ``arb_rd_hold`` (arbiter out)
     - ``line_event_t``
     - valid while a restore runs, with the REWRITE line; no retry or parked read of it is offered

.. list-table:: Arbiter and map
   :header-rows: 1
   :widths: 30 12 58

   * - Signal
     - Type
     - Meaning
   * - ``arb_wl_pre_host``
     - ``logic``
     - the decided read is the AR at the handshake (``rd_wl_host_la``), as with one bank
   * - ``arb_wl_pre_retry``
     - ``logic``
     - the decided read is a retry or a parked read, the one that ``arb_wl_slot_pick`` names
   * - ``arb_wl_slot_pick``
     - ``slot_pick_t``
     - which offer the decided retry or parked read is (``park``, ``bank``); the map forms LA +
       START beside each of ``rd_wl_retry_la`` and ``rd_wl_park_la`` and this only selects
   * - ``rd_wl_retry_la``, ``rd_wl_park_la``
     - ``la_t [BANKS-1:0]``
     - LA of each bank's retry offer and parked offer (the LA fields of ``rd_arb_retry`` and
       ``rd_arb_park``)
   * - ``arb_wl_pre_load``
     - ``logic``
     - some offer is valid (an AR, a retry, a parked read, a job or a maintenance job); the map
       registers its sums on this, a superset of the decision, and the decision registers only
       ``arb_wl_pre_host``
   * - ``wl_xlate``
     - ``xlate_t``
     - translation with its bank; slot and row are the bank's
   * - ``wl_lb_start`` (map out)
     - ``la_t [BANKS-1:0]``
     - START of each bank, below 16,384 with two banks; the line buffer forms
       ``la_plus_start(la, start[la_bank(la)])``
   * - ``wl_pv_spare_ptr`` (map out)
     - ``[BANKS-1:0][SPARE_W:0]``
     - each bank's spare pointer; the sequencer uses its job's bank
   * - ``wl_scrub_gap`` (map out)
     - ``slot_t [BANKS-1:0]``
     - each bank's GAP

.. list-table:: Arbiter, macro port, sequencer and scheduler
   :header-rows: 1
   :widths: 30 12 58

   * - Signal
     - Type
     - Meaning
   * - ``arb_mp_sense``
     - ``sense_cmd_t``
     - the granted read with its bank, a stream sense
   * - ``pv_mp_sense``
     - ``sense_cmd_t``
     - the job's sense in its bank: with source SRC_JOB a stream sense (fill read, source sense
       and their ladder steps), with SRC_VERIFY a command of the program part
   * - ``cs_mp_pulse``
     - ``pulse_cmd_t``
     - the job's pulse in its bank
   * - ``mp_arb_issue_ok`` (port out)
     - ``[BANKS-1:0]``
     - bit b: bank b's port can load a command in the next cycle, as with one bank
   * - ``mp_arb_stream_ok`` (port out)
     - ``logic``
     - the stream's spacing allows a stream sense to load in the next cycle: no stream sense is
       loaded and waiting for ready, and the last one was taken at least tSENSE + 1 cycles
       before the cycle it would be taken in. Constant 1 with one bank, where the port's own
       timing gives the same spacing
   * - ``arb_mp_hold`` (arbiter out)
     - ``logic``
     - the port loads no command of the job in this cycle, because a read of the job's bank is
       waiting for the next opening and an R window at a pause point (at most max(tSENSE, 7)
       cycles per lent read, and the cycle after them only when the read is granted in it), or
       because the job's stream sense waits while the decoder has no room. A stream
       sense of the job follows no decision of the arbiter that checked the decoder's room, so
       the hold keeps it from overrunning the decoder. Constant 0 with one bank
   * - ``mp_pv_sense_ready``
     - ``logic``
     - the job's sense loads in this cycle; for a stream sense this also needs the stream's
       spacing and no read loading in either bank
   * - ``mp_sense`` (port out)
     - ``sense_res_t``
     - stream captures (SRC_HOST and SRC_JOB), toward the decoder and the sequencer. With one
       bank it also carries the verify captures, as before
   * - ``mp_verify`` (port out)
     - ``sense_res_t``
     - captures of the job's SRC_VERIFY senses, toward the sequencer. With one bank it is the
       same capture as ``mp_sense``
   * - ``pv_arb_pause.stream``
     - ``logic``
     - from flops: the job's next command is a stream sense that waits for the port. The arbiter
       decides no read while it is set, so the job's source sense takes the next opening

.. list-table:: Line buffer and read front end
   :header-rows: 1
   :widths: 30 12 58

   * - Signal
     - Type
     - Meaning
   * - ``lb_rd_full``
     - ``line_event_t``
     - the first cycle in which the running host program's entry is full (its start with a full
       entry, or the merge of its fill read), with the job's LA. Constant invalid with one bank
   * - ``lb_rd_full_line``
     - ``lb_line_t``
     - in that cycle the job's entry with the younger entry of its line laid over it; parked reads
       of the line complete from it as line-buffer hits accepted in that cycle

.. list-table:: Macro and power
   :header-rows: 1
   :widths: 30 12 58

   * - Signal
     - Type
     - Meaning
   * - ``mac_*``
     - ``[BANKS-1:0]`` arrays
     - the macro ports of the top, bank b at index b, driven by the macro port's channel b
   * - ``mac_ready`` (power manager in)
     - ``[BANKS-1:0]``
     - a wake-up ends with every bit high in the same cycle
   * - ``mac_power_down`` (power manager out)
     - ``[BANKS-1:0]``
     - every bit equal
