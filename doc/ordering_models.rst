Ordering models
===============

Two Murphi models check the ordering rules of the host front end, the line
buffer and the operation arbiter before their RTL. The message model
(``dv/murphi/lzf_order_msg.m``) follows transactions as messages between the
master, the front end, the line buffer, the arbiter and the line jobs. The
pipeline model (``dv/murphi/lzf_order_pipe.m``) follows the arbiter cycle by
cycle, with the acceptance decision one cycle ahead of the grant and the AW
registered one cycle ahead of the line buffer. Both run under Rumur, outside
CI::

   dv/murphi/run.sh [build folder]      # default build/murphi

The script generates each model variant, compiles it with ``-O2 -mcx16``,
runs it with a limit of 300 s, and exits nonzero on any error, deadlock,
failed liveness property or time-out. It also runs every review fix turned
off, and fails if the model does not catch the fault.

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

One run with every feature does not finish in five minutes, so ``run.sh``
runs the model in the variants below. A variant sets the number of reads and
writes per round (``MAXR``, ``MAXW``) and turns on the features it covers.

.. list-table:: Message model runs
   :header-rows: 1

   * - Variant
     - Features
     - Reads, writes per round
     - States
     - Time
   * - msg_host_r2w1
     - W waiting on R
     - 2, 1
     - 107,990
     - 2 s
   * - msg_host_r1w2
     - W waiting on R
     - 1, 2
     - 739,748
     - 11 s
   * - msg_errors_r2w1
     - uncorrectable reads and fills
     - 2, 1
     - 461,490
     - 7 s
   * - msg_errors_r1w2
     - uncorrectable reads and fills
     - 1, 2
     - 1,606,172
     - 30 s
   * - msg_map_r2w1
     - W waiting on R, move, retirement, MAP_SYNC
     - 2, 1
     - 2,656,521
     - 67 s
   * - msg_map_r1w2
     - move, retirement, MAP_SYNC, without the liveness property
     - 1, 2
     - 24,160,718
     - 173 s
   * - msg_map_errors_r1w1
     - move, retirement, MAP_SYNC, uncorrectable reads and fills
     - 1, 1
     - 1,414,076
     - 19 s

The times were measured on an 8-thread machine shared with other jobs, with
the models run one after another. The whole script, seeded faults included,
takes about seven minutes.
The map variant with two writes is the largest. Run with W data waiting on
reads it needed 36.8 million states and 271 s, too close to the limit, so it
runs without them, and it relies on Rumur's deadlock check alone because the
liveness fixpoint takes longer than the search.

The model leaves out:

* more than two reads or two writes in flight within one round, two reads
  together with two writes in one round, and W data waiting on reads in a
  round with map changes and two writes;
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

The pipeline model has 773,455 states and runs in about 45 s. It
leaves out read slots and the R channel, B and the write slots' wait for it
(two write slots are modelled, each held from the AW handshake to WLAST),
W beats other than the last, retries, MAP_SYNC, decoder room, the read run
limit, the fill read (a job is a fixed number of cycles) and data values.

Rules the models fixed
----------------------

The plan left these points open. The models need each of them, and they are
rules of the specification.

#. A read accepted on a full-entry hit copies its data from the youngest full
   entry of its line in the cycle of acceptance (``lb_rd_acc_line``). Copying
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

Counterexamples
---------------

Every review fix and every rule above was turned off in turn. Each row gives
the shortest trace Rumur found, the fix and the directed test it becomes.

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

With these fixes and rules in place, every variant passes.
