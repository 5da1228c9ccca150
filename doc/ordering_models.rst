Ordering models
===============

Two Murphi models check the ordering rules of the host front end, the line
buffer and the operation arbiter before their RTL. The message model
(``dv/murphi/lzf_order_msg.m``) follows transactions as messages between the
master, the front end, the line buffer, the arbiter and the line jobs. The
pipeline model (``dv/murphi/lzf_order_pipe.m``) follows the arbiter cycle by
cycle, with the acceptance decision one cycle ahead of the grant. Both run
under Rumur, outside CI::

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
* AW merging into the line's entry whose job has not started, or opening a
  free entry, with a per-entry count of writes still missing WLAST. W beats
  follow AW order, one beat per byte group.
* The grant order of the plan: gap move, then a retry, then a new read unless
  a program job is ready and has been passed over ``READ_RUN_LIMIT`` times or
  the buffer is full, then the oldest ready program job.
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
     - 91,414
     - 2 s
   * - msg_host_r1w2
     - W waiting on R
     - 1, 2
     - 579,364
     - 17 s
   * - msg_errors_r2w1
     - uncorrectable reads and fills
     - 2, 1
     - 431,602
     - 11 s
   * - msg_errors_r1w2
     - uncorrectable reads and fills
     - 1, 2
     - 1,414,812
     - 36 s
   * - msg_map_r2w1
     - W waiting on R, move, retirement, MAP_SYNC
     - 2, 1
     - 2,254,553
     - 51 s
   * - msg_map_r1w2
     - the same, without the liveness property
     - 1, 2
     - 28,371,838
     - 162 s
   * - msg_map_errors_r1w1
     - move, retirement, MAP_SYNC, uncorrectable reads and fills
     - 1, 1
     - 1,232,188
     - 20 s

The times were measured on an 8-thread machine with the models run one after
another. The whole script, seeded faults included, takes about six minutes.
With the liveness property, msg_map_r1w2 finishes its search in about three
minutes but needs more than three more for the liveness fixpoint, so that
variant relies on Rumur's deadlock check alone.

The model leaves out:

* more than two reads or two writes in flight within one round, and two reads
  together with two writes in one round;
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
new AR, an AW with full or partial data or with W beats still to come, the
last W beat of the oldest waiting entry, and a program that leaves too many
stuck cells). The body computes every stage from the registers at the start
of the cycle and updates them at the edge:

* Cycle 0: the acc lookup, acceptance of full-entry hits, the decision of the
  next grant (move, read, oldest ready job) and LA + START registered.
* Cycle 1: translation from the registered sum with the current GAP and
  retirement table, the grant lookup, and the start of the sense or job.
* The sense holds the macro for two cycles and the job for two cycles (the
  lengths do not change the ordering). A job updates the array, the map and
  the line buffer at the edge of its done pulse.

It checks that every translation at grant equals the translation of the
current map, that a sense reads the row holding its line, that no grant finds
the macro busy, that a job never starts with a merged write missing WLAST,
that a full-hit read copies a full entry of its line, the map bijection and
that the line buffer can always drain.

The pipeline model has 119,831 states and runs in about 25 s. It leaves out
read slots and the R channel, retries, MAP_SYNC, decoder room, the read run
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
#. An entry takes no merge from the cycle in which the arbiter selects it for
   a job (cycle 0). An AW for its line in that cycle or later opens a new
   entry, or waits while none is free. Dropping the grant in cycle 1 when the
   entry is no longer ready would also close the hazard, but the model does
   not check that variant.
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
     - Entry E0 (line 1, full) is selected for a job while an AR for line 1
       waits. Next cycle the AR hits E0 and is accepted, the job starts on E0,
       and an AW for line 1 opens E1 with a partial mask. At cycle 1 the grant
       lookup returns E1, so the read gets a partial line.
     - Rule 1
     - An AR to line L in the cycle E0's job starts, with an AW to L opening a
       partial entry in the same cycle, and an AR to L in the cycle before
       E0's done pulse. Both reads return E0's data.
   * - Pipeline, decision in the done cycle
     - A gap move from GAP 0 completes (START becomes 1, GAP 2). In the same
       cycle the arbiter decides a job for line 1 and registers
       LA + START = 1 with the old START. The grant translates to slot 2
       instead of slot 0.
     - Rule 2
     - GAP_INTERVAL 1, GAP restored to 0, a host write that makes the move
       due, and a write and a read to the other line queued to be granted
       right after the move. Both reach the right slot (read back after a
       reset and map restore).
   * - Pipeline, merge into the selected entry
     - E0 (line 1) is ready. In the cycle the arbiter selects it, a second AW
       for line 1 merges into E0 with its W beats still to come. The job
       starts next cycle with a write missing WLAST.
     - Rule 3
     - Two AWs to one line, the second accepted in the cycle the first's
       entry is selected, with its W beats delayed. Both writes land and B
       follows.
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
