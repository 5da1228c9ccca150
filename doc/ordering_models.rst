Ordering models
===============

Four Murphi models check the ordering rules of the host front end, the line
buffer and the operation arbiter before their RTL. The message model
(``dv/murphi/lzf_order_msg.m``) follows transactions as messages between the
master, the front end, the line buffer, the arbiter and the line jobs. The
pipeline model (``dv/murphi/lzf_order_pipe.m``) follows the arbiter cycle by
cycle, with the acceptance decision one cycle ahead of the grant and the AW
registered one cycle ahead of the line buffer. The pause model
(``dv/murphi/lzf_order_pause.m``) adds write pausing to the read and job path,
and the bank model (``dv/murphi/lzf_order_bank.m``) the second bank of release
1.2. All four run under Rumur, outside CI, in two sets::

   make model          # dv/murphi/run.sh build/murphi short
   make model-long     # dv/murphi/run.sh build/murphi long

The script generates each model variant, compiles it, runs it, and exits
nonzero on any error, deadlock, failed liveness property, cover property that
is never reached, or run that does not decide within its limit. It also runs
every review fix turned off, and fails if the model does not catch the fault
with the expected error. ``make model`` holds the seeded faults and the
smaller runs, and ``make model-long`` the larger ones. The table of each
model below gives the set of every run. In ``make model`` building takes
longer than checking, so the seeded faults compile with ``-O0`` and the runs
with ``-O1``. ``make model-long`` compiles with ``-O2``.

Each checker runs on one thread and has a limit of 300 s of CPU time
(``MURPHI_TIME_LIMIT``). We count CPU time rather than wall time so that the
verdict does not depend on the load of a shared machine. A checker that gets
less than a quarter of a core is stopped at four times the limit of wall
time, and that fails the run as well. Every run must decide within half of
its limit, so with 150 s to spare, and the script warns when a run comes
past that. ``MURPHI_THREADS`` gives the checkers more threads, which spend
the same CPU limit faster, and ``MURPHI_ONLY=pause`` runs only the variants
whose names start with ``pause``.

.. list-table:: Model sets
   :header-rows: 1

   * - Target
     - Runs
     - CPU time
     - Wall time
   * - ``make model``
     - 21
     - 223 s (3 min 43 s)
     - 471 s (7 min 51 s)
   * - ``make model-long``
     - 18
     - 880 s (14 min 40 s)
     - 1175 s (19 min 35 s)

The times were measured with one thread per checker on a shared machine of
eight cores, the set times at a load of 45 to 55 and the times of the runs
below at 30 to 45. A process gets well under a core there, so the wall times
are about twice the CPU times, and the CPU time of one run differed by up to
a fifth between measurements (pause_host took 50 s and 59 s). The times of
the runs are CPU times of the checker alone. The set times include
generating and compiling each variant, which takes 1 to 15 s of CPU time in
``make model`` (Rumur alone takes about 7 s for the bank model) and 5 to 30 s
in ``make model-long``. On a core of its own a set takes about its CPU time,
so ``make model`` fits in five minutes there.

Message model
-------------

The model is sized where requests collide: two IDs, two lines of two byte
groups each, two read slots, two write slots and two line-buffer entries. The
array has the two start-gap slots, the gap and one spare row. Each rule is
one message or one step of a unit, and a handler that receives a message its
state does not expect raises an error (a W beat for an entry whose job has
started, a sense result for a slot that is not sensing, a job completion with
a merged write still missing WLAST).

It contains:

* AR held on the channel until accepted. An AR with a full line-buffer entry
  completes from the entry at once, also while a job holds the macro. An AR
  that needs a sense is accepted only together with its grant.
* AW accepted into a free write slot once the AW before it has found its
  entry. In a later step it merges into the line's entry whose job has not
  started, or opens a free entry, with a per-entry count of writes still
  missing WLAST. A read can be accepted, granted or completed in between and
  does not see the write. W beats follow AW order, one beat per byte group,
  and start after the AW has found its entry.
* The grant order of the plan: gap move, then a retry, then a new read unless
  a program job is ready and has been passed over ``READ_RUN_LIMIT`` times or
  the buffer is full, then the oldest ready program job. The block now lets
  up to ``READ_RUN_LIMIT`` reads pass a due move as well. The model keeps the
  move first, which is one of the orders the block can take. A read that
  passes the move is translated at its grant with the map before the move,
  as a read granted before the move became due would be.
* Host jobs with a fill read for partial entries, and a program that can leave
  too many stuck cells, which claims the spare, reruns on it and writes the
  retirement table at completion.
* A gap move due after a host program, copying slot GAP-1 to GAP (slot 2 to 0
  when GAP is 0, which increments START).
* MAP_SYNC with MAP_ACK written by software only while no read is outstanding,
  so a held program must not stop reads.
* R and B with per-ID order, and a master whose W data wait on its own
  outstanding reads, including an AR still waiting on the channel.
* Uncorrectable host reads with a one-step ladder, and uncorrectable fill
  reads that complete the job with SLVERR for every merged write.

Every write carries a value unique within a round. For each byte group we keep
the values whose AW has been accepted and the values overwritten by a write
acknowledged with OKAY. A read may return a value whose write was accepted
before the R burst, and never one that had been overwritten by an acknowledged
write before its AR. A value from the wrong line, or from a row that a failing
program left behind, is an error. R and B are also checked against a per-ID
count of AR and AW, and invariants check the missing-WLAST counts, one
mergeable entry per line and the bijection of the map. The liveness property
asks that from every state the block can drain. When everything has drained,
the round ends: the array is relabelled with each line's initial value and the
budgets start again, while the map keeps its state.

Two steps at the end of a round keep rounds from multiplying the state space
without leaving any behaviour out. The per-ID counts of AR, R, AW and B start
again from 0, which is exact because every R and B has been sent (the model
checks that). The lines are also renamed to LA + START, so START is 0 at the
start of every round. Nothing is in flight then, and the rules see a line
only through equality and LA + START, so a round that starts with START 1
behaves as one with the lines swapped and START 0. In
msg_map_r1w2 as it ran before (without W data waiting on reads and without
the liveness property) the counts cut the state space from 24.2 million
states to 2.2 million, and the renaming halves that to 1.1 million.

One run with every feature does not finish in five minutes, so ``run.sh``
runs the model in the variants below. A variant sets the number of reads and
writes per round (``MAXR``, ``MAXW``) and turns on the features it covers.

.. list-table:: Message model runs
   :header-rows: 1

   * - Variant
     - Features
     - Reads, writes per round
     - States
     - CPU time
     - Set
   * - msg_host_r2w1
     - W waiting on R
     - 2, 1
     - 8,654
     - 1 s
     - ``make model``
   * - msg_host_r1w2
     - W waiting on R
     - 1, 2
     - 59,932
     - 3 s
     - ``make model-long``
   * - msg_errors_r2w1
     - uncorrectable reads and fills
     - 2, 1
     - 35,988
     - 4 s
     - ``make model``
   * - msg_errors_r1w2
     - uncorrectable reads and fills
     - 1, 2
     - 136,678
     - 6 s
     - ``make model-long``
   * - msg_map_r2w1
     - W waiting on R, move, retirement, MAP_SYNC
     - 2, 1
     - 227,302
     - 12 s
     - ``make model-long``
   * - msg_map_r1w2
     - W waiting on R, move, retirement, MAP_SYNC
     - 1, 2
     - 1,617,894
     - 106 s
     - ``make model-long``
   * - msg_map_errors_r1w1
     - move, retirement, MAP_SYNC, uncorrectable reads and fills
     - 1, 1
     - 51,966
     - 3 s
     - ``make model``

msg_map_r1w2 is the largest run. Before the two steps above it took 1,273 s
of wall time on one core, far past its limit. It now runs with W data
waiting on reads and with the liveness property, which it had left out.

The model leaves out:

* more than two reads or two writes in flight within one round, and two
  reads together with two writes in one round;
* the 8 read slots, 4 write slots and 4 entries of the design, and the read
  run limit above one;
* narrow and wrapping bursts (a write is one or two byte groups), W beats
  before their AW, error bursts and HOST_EN;
* decoder room, solver latency and the order in which decoded lines return;
* scrub, refresh and migration jobs, region formats, and a second retirement
  of the same slot (there is one spare);
* the MAP_SEQ value itself (only whether software has acknowledged the last
  change).

Pipeline model
--------------

One rule is one clock cycle. Its parameters are the inputs of that cycle (a
new AR, an AW handshake for a whole line or part of one, the WLAST of the
oldest write still owed data, and a program that leaves too many stuck
cells). The body computes every stage from the registers at the start of the
cycle and updates them at the edge:

* AW: the handshake fills the AW register, which is possible while a write
  slot is free and the register is empty or empties in this cycle. In the
  next cycle the registered AW merges into the entry of its line whose job
  has not started or opens a free entry, and it stays in the register while
  neither is possible. The write then waits for its WLAST, which brings its
  data (a full write makes the entry full).
* Cycle 0: the acc lookup, acceptance of full-entry hits, the decision of the
  next grant (move, read, oldest ready job) and LA + START registered. An
  entry taking a merge in this cycle is not ready.
* Cycle 1: translation from the registered sum with the current GAP and
  retirement table, the grant lookup, and the start of the sense or job. A
  job starts only while its entry is still the oldest ready one, otherwise
  the grant is dropped and the arbiter decides again.
* The sense holds the macro for two cycles and the job for two cycles (the
  lengths do not change the ordering). A job updates the array, the map and
  the line buffer at the edge of its done pulse.

It checks that every translation at grant equals the translation of the
current map, that a sense reads the row holding its line, that no grant finds
the macro busy, that a job never starts or runs with a merged write missing
WLAST, that no W beat reaches an entry whose job has started, that a full-hit
read copies a full entry of its line, the map bijection, one unstarted entry
per line, and that the line buffer and the AW register can always drain.

Once a wrap move has changed START, the lines are renamed to LA + START,
which sets START back to 0. The rules see a line only through equality and
through LA + START, so the renamed state behaves as the old one does, and a
sum registered with a stale START stays stale (the second counterexample is
still found). This halves the state space and leaves nothing out.

The pipeline model (pipe, in ``make model-long``) has 401,791 states and
takes 72 s of CPU time. It leaves out read slots and the R channel, B and the
write slots' wait for it (two write slots are modelled, each held from the AW
handshake to WLAST), W beats other than the last, retries, MAP_SYNC, decoder
room, the read run limit, the fill read (a job is a fixed number of cycles)
and data values.

Pause model
-----------

The pause model follows the read and job path of release 1.1 at message
level, at the smallest size where a paused job meets reads of its own line and
of the other one: two lines of two byte groups, two read slots, two
line-buffer entries, the three start-gap slots and one spare row, and one or
two IDs. One line job runs at a time, a host program, a gap move, or the save
and restore of an in-place rewrite. Its source part (fill read or source
sense) is one step. Its program part is a fixed script of commands: a pre-read
pair, a pulse after a current grant, and a verify pair, then a rerun of the
script on the spare when the program leaves too many stuck cells. The pulse
turns the row it programs into garbage until the job completes.

It contains:

* Reads that never stop: the master presents a new AR whenever the channel is
  empty, so a job that lends the macro without a bound would show up in the
  state space rather than end.
* Pause points as the specification defines them: between two commands of the
  program part, never before the second sense of a pair, and in the grant
  wait before the pulse. At a pause point a lendable read goes before the
  job's next command, retries first.
* The lending count, restarted by each command of the job and compared at or
  above ``PAUSE_READS``, which software can write to any value from 0 to 2 at
  any time. A grant wait lends whatever the count.
* The hit rule of 1.1: an AR whose youngest entry is full, or partial over the
  full entry of a started job, is served at acceptance with the younger bytes
  laid over the older ones. Other reads copy the youngest entry at grant.
* The restore's hold on the reads of slot S, and the hold on retries of a
  host program's line (see the counterexamples below).
* Uncorrectable senses with a one-step ladder for host reads and fill reads.

The checks are the data rule of the message model (a read returns a value
whose write was accepted before the R burst and never one overwritten by a
write acknowledged before its AR, and never garbage), R in AR order per ID,
and these invariants:

* a sensing read owns the macro, and during a job only a lent read does;
* no read is granted on the row that the running job programs;
* lent reads only at pause points, and never between the senses of a pair;
* outside grant waits a job lends at most ``PAUSE_READS`` reads per command
  (at most 2, the largest value the model writes);
* an AR that could be lent (another line, nothing else waiting,
  ``PAUSE_READS`` at least 1) waits through at most one command of the job,
  a verify pair counting as one, which is the shape of the latency bound;
* the job's row stays its slot's row, the map stays a bijection, one unstarted
  entry per line, a host program's entry is full in its program part, and no
  mapped row holds garbage except under the running job.

Progress under the endless read stream follows from the bounded lending
count, the finite script and the absence of deadlock, given a current grant
that comes eventually. The liveness property asks that from every state the
running job can complete. Cover properties make each run reach its scenarios
(a read lent in a grant wait, a laid-over hit, a read of the moved line from
the source, a held retry, ``PAUSE_READS`` lowered below the count), so that a
check cannot pass by never meeting its case.

.. list-table:: Pause model runs
   :header-rows: 1

   * - Variant
     - Features
     - States
     - CPU time
     - Set
   * - pause_host
     - host programs with reruns, two writes per round, one ID
     - 1,027,026
     - 50 s
     - ``make model-long``
   * - pause_host_ids
     - host programs, one write per round, two IDs
     - 279,613
     - 15 s
     - ``make model-long``
   * - pause_writes
     - host programs, ``PAUSE_READS`` written at any time
     - 153,222
     - 15 s
     - ``make model``
   * - pause_errors
     - host programs, uncorrectable reads and fills
     - 265,890
     - 11 s
     - ``make model-long``
   * - pause_moves
     - host programs and the gap moves they make due
     - 744,710
     - 30 s
     - ``make model-long``
   * - pause_rewrites
     - host programs, save and restore
     - 744,618
     - 31 s
     - ``make model-long``
   * - pause_maint_errors
     - gap moves, save and restore, uncorrectable reads, no writes
     - 1,234,062
     - 53 s
     - ``make model-long``

One run with every feature and two IDs does not finish in five minutes, so
the features are split as above. ``PAUSE_READS`` is fixed at 1 in every run
but pause_writes, which covers 0 to 2 and every change between them.

The pause model leaves out:

* the AW and W channels, B and the write slots (a write enters the line
  buffer whole and is acknowledged when its job completes), MAP_SYNC and
  HOST_EN;
* decoder room, R pacing and the cycle timing of the one-cycle-ahead decision
  (the pipeline model covers the decision for 1.0, not its pause input);
* the current budget, the sibling and the grant held through a pause (the
  grant arrives once per program script and is taken as fair);
* more than one pulse group or round per phase, flips and second writes (they
  add commands and pause points of the same kind), and more than one rerun;
* the patrol's choice of slots and refresh rules (a save may take any line
  slot), and the ladder restart at step 0 after a job has rewritten the line
  (a retry is one more sense);
* ``PAUSE_READS`` above 2, reads of more than two lines, and more than two
  writes in a round.

Bank model
----------

With two banks a line job holds only its own bank, and reads of the other
bank go on beside it. The bank model follows that path at message level. It
is a sibling of the pause model rather than an extension, so that the pause
runs keep their size, and it reuses the pause model's job script, line buffer
and data check. Bank 0 holds one line and bank 1 two, each bank with its own
START, GAP and start-gap slots (two in bank 0, three in bank 1), and bank 1
has one spare row. Lines have two byte groups. Gap moves, saves and restores
run in bank 1, host programs in bank 1 or, in bank_host, in both banks.

The model is scaled down from the design as follows.

.. list-table:: Bank model scaling
   :header-rows: 1

   * - Quantity
     - Design
     - Model
   * - Lines per bank
     - 16,384
     - 1 in bank 0, 2 in bank 1
   * - Read slots, of which parked at most
     - 8, 4
     - 2, 1 (3, 2 in the restore runs)
   * - Line-buffer entries
     - 4
     - 2
   * - Spares per bank
     - 32
     - none in bank 0, 1 in bank 1
   * - ``PAUSE_READS``, ``READ_RUN_LIMIT``
     - 4, 8 at reset
     - 1, 1
   * - Ladder steps
     - up to 8
     - 1

A park limit of one in two slots keeps the design's ratio, so a full set of
parked reads still leaves a slot for a read of the free bank. The restore
runs take two of three slots, the fewest in which one parked read can pass
another.

It contains:

* One sense stream. A host read, a fill read or a job's source sense holds it
  from its grant to its result, whichever bank it senses, so there is at most
  one stream sense per opening. The commands of the job's program part go to
  its own bank's port and not through the stream.
* The order at each opening: the job's source sense and its ladder retries
  first, then at a pause point the reads of the job's bank (retries oldest
  first, then the oldest parked read that may go, then the AR), then the
  reads of the free bank (retries, parked reads and the AR, each the oldest
  that may go). At a pause point the job holds for a read of its bank while
  the stream is busy, and only while an R window is free.
* Reads of the free bank granted as if no job ran, in the source part as well
  as in the program part. A job waits only for reads of its own bank, and
  ``READ_RUN_LIMIT`` counts only those.
* Parked reads. An AR of the job's bank that cannot be lent at once is
  accepted as a parked read while the park limit allows, and otherwise waits
  at the handshake with every AR behind it. A parked read is lent at a pause
  point of its bank or granted once the job has completed, and it forms
  LA + START and looks up the line buffer at that grant.
* A read of the program's line that arrives during the fill read is parked,
  and it completes from the job's entry, with the younger entries laid over
  it, when the fill merges. A read of the restore's line stays parked until
  the restore completes, and the parked reads behind it pass it.
* The completion cycle. A read decided in the cycle in which a job completes
  forms LA + START with the map before the completion and is translated with
  the map after it. Reads of the free bank are decided there, reads of the
  job's bank are not.
* R windows (``R_WINDOWS``). The master can hold R at any time, and a read is
  granted only while R is free, because its window is booked at its grant.
* Uncorrectable senses with a one-step ladder for host reads, fill reads and
  the source senses of moves and saves. A source that stays uncorrectable is
  copied as sensed.

The checks are those of the pause model (data, R in AR order per ID, no read
on the row under program, the map and the garbage rows, deadlock and the
liveness of the job), and these:

* one stream sense at a time, and no command of the job while a stream sense
  is in its bank, so a bank never has two operations at once;
* no host read (new, parked or retry) sensed in the job's bank outside a
  pause point, so never in its source part nor between its last verify and
  its completion;
* the job's source sense is passed by no host read;
* at most the park limit of parked reads, and no read of the program's line
  still parked once its fill has merged;
* a parked read that may go (any read but one of the restore's line) and is
  first in line is never passed by a job command at a pause point with a
  free R window;
* the map of each bank stays a bijection onto that bank's own rows.

We check the map and the garbage rows where they change (at a pulse and at a
completion) rather than in every state, which roughly halves the run time.

.. list-table:: Bank model runs
   :header-rows: 1

   * - Variant
     - Features
     - States
     - CPU time
     - Set
   * - bank_host
     - host programs in both banks with reruns, R held by the master, one
       write per round
     - 374,688
     - 11 s
     - ``make model-long``
   * - bank_host_two_writes
     - host programs in bank 1, two writes per round, no reruns
     - 835,688
     - 28 s
     - ``make model-long``
   * - bank_errors
     - host programs without reruns, uncorrectable reads and fill reads, one
       write per round
     - 323,640
     - 12 s
     - ``make model-long``
   * - bank_moves_ids
     - gap moves, two IDs, no writes
     - 366,228
     - 12 s
     - ``make model-long``
   * - bank_moves_errors
     - gap moves, uncorrectable reads and source senses, no writes
     - 636,264
     - 19 s
     - ``make model-long``
   * - bank_restore_parked
     - save and restore, three read slots with two parked, reads of bank 1
       only
     - 265,005
     - 10 s
     - ``make model-long``

Generating and compiling a bank variant takes longer than most of its runs,
so the features are grouped into six runs rather than split further.

The bank model leaves out:

* moves, saves and restores in bank 0, moves due in both banks at once, and a
  bank out of spares beside one that has some;
* ``PAUSE_READS`` other than 1 and writes of it, ``READ_RUN_LIMIT`` above 1,
  and more than two parked reads;
* decoder room and the timing of openings, so also the wait of at most tSENSE
  for the stream and the job-bank latency bound (the top-level tests measure
  them). An R window is free or not as the master decides, and the model
  books none ahead;
* the one-cycle-ahead decision outside the completion cycle, and the
  translation stage;
* AW, W, B, MAP_SYNC, HOST_EN, the patrol, sleep, power-down and reset;
* what the pause model leaves out of the job (flips, second writes, more than
  one rerun, pulse groups and the current budget).

Rules the models fixed
----------------------

The plan left these points open. The models need each of them, and they are
rules of the specification.

#. A read accepted on a full-entry hit copies its data from the youngest full
   entry of its line in the cycle of acceptance (``lb_rd_acc_line``). From
   release 1.1 a younger partial entry laid over the full entry of a started
   job is a hit as well, and its bytes come first (see the pause model). Copying
   in the next cycle through the grant lookup is wrong (see the first
   counterexample).
#. The LA + START register used at grant must hold the START in effect in the
   grant cycle. The model makes no decision in the cycle of ``pv_arb_done``,
   which costs one cycle after each line job. Forming the sum from the START
   that the completing move writes is an equal alternative.
#. An entry that takes a merge is not offered as a job in that cycle, and a
   granted job starts only while its entry is still the oldest ready one. A
   write that merges in the grant cycle therefore drops the grant, and the
   arbiter decides again. Refusing merges into an entry from the cycle in
   which it is selected would close the same hazard.
#. A held program (MAP_SYNC) is not ready in any rule of the arbiter,
   including the full-buffer exception. This is in the plan, and the model
   shows the deadlock without it.
#. The full-buffer exception applies only when a program job is ready, also
   when the master's W data wait on an AR that has not been accepted yet.
#. A retry does not use the acc lookup. It is granted with the grant lookup
   and translated again, so a gap move that completes between the failed sense
   and the retry is taken into account.
#. A host program whose fill read failed does not count toward the gap-move
   interval, because it programmed nothing.
#. A read returns, for every byte, the value of a write whose AW was accepted
   before the R burst, and never a value overwritten by a write that had been
   acknowledged before the AR. A read can return data of a write whose B has
   not been sent (from the line buffer). The models do not check that two
   reads overlapping one write see it in the same order.
#. B of a write is released when the job of its entry completes, then in AW
   order per ID, so a write in a later job can delay B of a younger write with
   the same ID. R follows AR order per ID in the same way.
#. (Pause model) No read is lent whose line translates to the slot that the
   running job programs. For a restore that is the line of slot S, new ARs and
   retries alike. For a host program only a retry can meet it, because a new
   AR of its line is served from the line buffer, but a retry of a read
   accepted before the job started must wait for the job (see the first pause
   counterexample). Retries are offered oldest first, so a retry behind a
   held one waits with it, while new reads are still lent. A line-buffer hit
   of the restored line needs no grant and is served.
#. (Pause model) The lending count restarts with each command of the job and
   also counts the reads lent in a grant wait. A verify pair is one command
   for the latency bound, because nothing may be lent between its senses.
#. (Pause model) At a pause point a lendable read always goes before the
   job's next command. If the job may go first, a read that arrives as a
   pause has used up its reads waits through two commands, not one.
#. (Bank model) A job is granted only when no stream sense is in flight in
   its bank. Without that, a read of that bank granted just before the job
   still senses during the job's source part. Nothing breaks, but the
   property that no host read is sensed in the job's bank outside a pause
   point fails, and the job's first command must wait for the bank anyway.
#. (Bank model) Retries are offered oldest first within each bank. The rule
   that a retry behind a held one waits with it applies in the job's bank,
   so a retry of the free bank never waits for a job in the other bank.
#. (Bank model) A parked read forms LA + START again at its decision and does
   not keep the sum of its acceptance. A sum kept from before a wrap move in
   its bank is mixed with the GAP after it (see the counterexamples).

Counterexamples
---------------

Every review fix and every rule above was turned off in turn, except pause
rule 2 and bank rules 1 and 2, which have no seeded fault. Each row gives the shortest trace Rumur
found, the fix and the directed test it becomes. The first two pause rows are
cases that the plan's own rules let through, and the specification now holds
such retries. The other pause rows and the bank rows are seeded faults that
show the models catch what the reviews found.

The seeded faults run in ``make model``, each caught within 11 s of CPU
time, except pipe_fault_done_bubble. Its trace needs a wrap move, which lies
deep in the search, so it runs in ``make model-long`` (35 to 44 s).

.. list-table::
   :header-rows: 1

   * - Model and fault
     - Trace
     - Fix
     - Directed test
   * - Pipeline, full-hit data copied at cycle 1
     - Entry E0 (line 1, full) starts its job while an AR for line 1 arrives
       and an AW for line 1 is taken. Next cycle the AR hits E0 and is
       accepted, and the registered AW opens E1 with a partial mask. At cycle
       1 of the read the grant lookup returns E1, so the read gets a partial
       line. (Another trace copies after E0's job has completed and finds no
       entry.)
     - Rule 1
     - An AW to line L taken in the cycle E0's job starts, so that it opens a
       partial entry in the next cycle, an AR to L accepted in that next
       cycle, and an AR to L in the cycle before E0's done pulse. Both reads
       return E0's data.
   * - Pipeline, decision in the done cycle
     - A gap move from GAP 0 completes (START becomes 1, GAP 2). In the same
       cycle the arbiter decides a job for line 0 and registers
       LA + START = 0 with the old START. The grant translates to slot 0
       instead of slot 1.
     - Rule 2
     - GAP_INTERVAL 1, GAP restored to 0, a host write that makes the move
       due, and a write and a read to the other line queued to be granted
       right after the move. Both reach the right slot (read back after a
       reset and map restore).
   * - Pipeline, job started after a merge in the grant cycle
     - E0 (line 1, full) is ready, and the arbiter selects it in the cycle in
       which a second AW for line 1 is taken. In the grant cycle the
       registered AW merges into E0, and the job starts all the same, with a
       write missing WLAST.
     - Rule 3
     - Two AWs to one line, the second taken in the cycle the first's entry
       is selected, with its W beats delayed. The job starts only after the
       second WLAST, both writes land, and B follows in AW order.
   * - Message, R1 (entry ready before every WLAST)
     - Two AWs to line 0 merge into one entry, the first's WLAST makes it
       ready, the job starts and the second's W beat arrives.
     - Ready only when every merged write has delivered WLAST
     - Two pipelined AWs to one line with the second's W delayed, and a run of
       8-byte stores to one line.
   * - Message, R2 (reads held while the buffer is full)
     - An AR to line 0 waits on the channel. An AW to line 0 whose W waits on
       that read opens E0, an AW to line 1 opens E1 and fills the buffer. No
       job is ready, reads are held, and nothing can move.
     - Full-buffer exception only with a ready job
     - A master whose W data wait on its own R data, as deep as the buffer.
   * - Message, held job counted as ready
     - A map change advances MAP_SEQ. Two writes fill the buffer, one is
       ready but held by MAP_SYNC, and an AR waits. Reads are held by the
       full-buffer rule, and software writes MAP_ACK only after its read
       returns.
     - Rule 4
     - MAP_SYNC set, a gap move or retirement, a full buffer with a held
       program, and software that acknowledges only after its read returns.
   * - Pause, retry of a host program's line lent
     - An AR of line 0 is accepted and sensed before a partial write to line
       0 has been programmed, and decodes as uncorrectable. Its retry waits
       while the program of line 0 is granted, and at the first pause point
       after the pre-read the retry is lent and senses the row under program.
     - Pause rule 1
     - pause_retry_own_line in the test plan
   * - Pause, retry of the restored line lent
     - A save of slot 0 completes, an AR of line 0 passes the ready restore
       and decodes as uncorrectable, READ_RUN_LIMIT sends the restore ahead
       of its retry, and the retry is lent at the restore's first pause point,
       on slot 0.
     - Pause rule 1
     - pause_restore_retry in the test plan
   * - Pause, AR of the restored line lent
     - The restore of slot 1 is granted, an AR of line 1 arrives, and after
       the pre-read it is lent and senses slot 1.
     - Hold of the restore's line (in the plan)
     - A read of the line under restore, in the write-pausing tests
   * - Pause, count compared for equality (W4)
     - With ``PAUSE_READS`` 2 a paused program lends two reads, software
       writes 1, and the count of 2 never equals the register again, so the
       job lends a third read and would go on for ever.
     - Count compared at or above the register
     - ``PAUSE_READS`` written to 0 and lowered during a job under a read
       stream
   * - Pause, own-line read held (W3)
     - A full write to line 0 starts its program, a partial write opens a
       younger entry, and an AR of line 0 is held as an own-line read while
       the job issues its pre-read pair and its pulse.
     - The younger entry laid over the job's entry at acceptance
     - Store then load of a line in mid-program, with and without a pause
   * - Pause, job command ahead of a lendable read
     - An AR of line 1 waits while the program of line 0 issues its pre-read
       pair, and at the pause point the job takes its pulse first.
     - Pause rule 3
     - The read-latency measurement of the test plan
   * - Pause, lent read inside a verify pair
     - A read is lent between the two senses of the pre-read.
     - Pause points exclude the second sense of a pair (in the plan)
     - The read-latency measurement, which the bound rests on
   * - Bank, parked read of the program's line held to completion (D1)
     - A partial write to line 1 in bank 1 starts its program with a fill
       read, and an AR of line 1 is parked. The fill merges, and the read
       stays parked as a held own-line read for the whole program.
     - Parked reads of the program's line complete from the job's entry when
       the fill merges
     - Store then load of a line in bank 1 during its fill read, with bank-0
       reads streaming
   * - Bank, oldest parked read picked although it may not go (D1)
     - The restore of slot 0 is granted, and ARs of line 1 (slot 0) and then
       line 2 are parked. At the first pause point the oldest parked read is
       the restore's own, so nothing is lent and the job issues its pulse
       past the read of line 2.
     - The oldest parked read that may go is picked
     - A read of a restore's line with parked reads behind it
   * - Bank, read of the job's bank decided in the completion cycle (D2)
     - Two gap moves take bank 1 to GAP 0. The wrap move copies slot 2 to
       slot 0, and an AR of line 1 is decided in its completion cycle.
       LA + START is 0 with the old START, the new GAP is 2, and the read
       senses slot 0, which holds line 2.
     - No read of the job's bank is decided in the completion cycle
     - Reads of both banks decided at the completion of wrap moves
   * - Bank, parked read keeping the sum of its acceptance
     - The same wrap move, with the AR of line 1 parked during it. After the
       completion the parked read is granted with the sum 0 of its
       acceptance and the new GAP, and it senses slot 0.
     - Bank rule 3
     - A read of bank 1 parked during a wrap move of bank 1
   * - Bank, source sense passed by a free-bank read (D4)
     - A partial write to line 1 starts its program, and an AR of line 0 in
       bank 0 is granted ahead of the fill read.
     - The source sense takes the next opening ahead of every read
     - Program throughput of partial lines beside a saturating free-bank
       stream

With these fixes and rules in place, every variant passes. The bank model
found no case that the plan's own dual-bank rules let through.
