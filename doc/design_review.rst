Design review
=============

The plan was reviewed twice by engineers who had not written it. They worked concrete cases
through it (requests meeting on one line, full queues, errors and resets in mid-operation) and
recomputed its budgets. Every fault they could show is listed here with the fix that went into the
plan and the specification, and with the test or run that covers it. R1 to R13 come from the first
review, S1 to S6 from the second, which looked at map persistence, maintenance and verify margins.
W1 to W4 come from the review of write pausing, in which one reviewer worked cases through the
plan of that feature together with the released specification. P1 and P2 are the cases that the
ordering model of write pausing found in the plan after that review. D1 to D5 come from the review
of the dual-bank configuration, done the same way by one reviewer on the plan of that feature and
the released specification. E1 to E7 come from a code review of the dual-bank RTL and its tests,
which read the units and took the failing tests apart at the pins.

A row whose test fails names it as a known issue. Such rows are also on the README's known-issues
list.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Two writes to one line with different IDs share a line-buffer entry. The first write's WLAST
       makes the entry ready and its job starts, so the second write's beats arrive after merging
       has stopped. Both get B OKAY and the array keeps the old bytes of the second write.
     - high
     - An entry is ready only when every write merged into it has delivered WLAST. A merge into a
       ready entry makes it wait again.
     - r1_combining (two pipelined AWs to one line with the second's W delayed, and runs of 8-byte
       and 1-byte stores to one line), wrap_combine
   * - R2
     - Four writes open all line-buffer entries, but their W data depend on R data of four reads.
       The arbiter holds reads back because the buffer is full, no job is ready, and the master
       deadlocks.
     - high
     - Reads yield to a full buffer only when a program job is ready.
     - r2_w_waits_r
   * - R3
     - A read of a line whose program is running waits for the program and then senses the array,
       so the line buffer never serves such a read.
     - medium
     - Look up the line buffer at acceptance and at grant, keep an entry readable until its job
       completes, and complete reads that hit a full entry without the macro.
     - r3_read_during_program
   * - R4
     - ARs accepted into any free slot queue behind the macro, so the second of two back-to-back
       reads gets its first beat about tSENSE+12 cycles after acceptance, and with 8 outstanding
       about tSENSE+56.
     - medium
     - Accept an AR that needs a sense only when it will be granted in the next cycle.
     - perf_clean
   * - R5
     - The cell map gave cell 274 an even check bit at t=2, where the code has 18 check bits, so
       the content of that bit was undefined.
     - low
     - Cell 274's even bit is a BCH check bit at t=4 and pad at t=2.
     - make test-py (the C codec against galois at t=2 and t=4), tb_codec (vectors at both
       strengths and the zero-syndrome path), smoke
   * - R6
     - After a gap move and a write through the new map, a reset restores the fresh map, and a read
       decodes the old copy of the line cleanly and returns stale data with OKAY.
     - high
     - HOST_EN resets to clear and requests get SLVERR until software restores the map. MAP_SEQ,
       the map-change interrupt, and MAP_SYNC with MAP_ACK let software keep its copy current.
     - reset_mid_traffic (SLVERR in the first cycle after reset, data back after the map is
       restored), reset_after_move (resets after moves with MAP_SYNC and a software copy of the
       map), gap_move_walk and move_map_sync, rand_scrub_map_sync (under traffic with patrol
       refreshes, software's saved copies take the REWRITE records and every restore waits until
       MAP_ACK covers its save)
   * - R7
     - One controller is reset in the middle of a RESET pulse. The arbiter gives its units to the
       sibling while the first macro still draws current, so the budget is exceeded.
     - high
     - The pulse enable is a level held by the controller and cleared by reset together with the
       request, the request falls only after the last pulse, and every command waits for the
       macro's ready.
     - reset_mid_pulse
   * - R8
     - With a budget of 6 and a RESET weight of 4, both controllers get 3 units, neither can pulse,
       and both hold the macro in a line job forever.
     - high
     - The request carries a minimum, and the arbiter grants zero or at least that minimum.
     - budget_stress
   * - R9
     - A rerun on a spare that also fails picks the same spare again, because the retirement entry
       is written only at completion. Retiring a slot that is already on a spare adds a second
       entry for the same slot.
     - medium
     - SPARE_PTR claims each spare once, a job reruns at most twice, and a slot's entry is replaced
       in place.
     - retire_rerun_twice (stuck cells in the first spare, so SPARE_PTR advances twice and a
       third spare is never pulsed; a retired slot whose spare fails keeps its entry, replaced in
       place), retire_spare, retire_spares_exhausted and spare_ptr_restore_refused (APB writes that
       would repeat a slot or spare, or put a spare at or above SPARE_PTR, are refused),
       move_retires_gap (a gap move whose program retires the gap slot claims one spare and
       takes the lowest free entry, in the move's one map change); make formal (the bijection
       proof covers re-retirement of a slot)
   * - R10
     - One uncorrectable line keeps its region from being marked refreshed, so the region is
       refreshed forever, and the age computed from an epoch stamp wraps to zero.
     - medium
     - Uncorrectable lines count as visited, region ages saturate, and a migration completes with
       the bad line left at t=2.
     - scrub_uncorr (logged, left, the patrol goes on), scrub_age_refresh (a rewrite-all pass
       completes past an uncorrectable line and AGE2 saturates at 0xFFFF), migrate_mixed (the
       migration completes with the bad line left at t=2)
   * - R11
     - At a raw bit error rate of 1.55e-3 about 35% of lines need the solver. A corrected read
       nine cycles behind another waits for its Chien search and misses tSENSE+36 at t=2, and
       three in a row miss tSENSE+52 at t=4.
     - high
     - Berlekamp-Massey folded to two cycles per iteration, and two 16-way Chien units that take
       lines in turn. Two 16-way units finish a t=4 line every 9.5 cycles, so at t=4 the decoder
       credit paces the arbiter slightly below one sense every 9 cycles.
     - perf_corrected (longest first beat 34 cycles at t=2, 42 at t=4); tb_codec (back-to-back
       multi-error streams at t=2, t=4 and mixed)
   * - R12
     - The error-rate run would fail about half the time with a correct design: SEC-DED silently
       miscorrects many three-error halves, lines with a failed odd half hide their even half, and
       a ladder with fresh random errors hides failures.
     - high
     - A half counts as failed when flagged or when its bits are wrong, status is reported per
       half, errors are persistent, and the run uses no ladder steps.
     - error_rate (20,000 lines, counts within three sigma per half, SciPy)
   * - R13
     - Slot pick, LA + START, the GAP compare, the retirement CAM and the region's reference
       lookup in one grant cycle take 12.2 to 17 ns at the slow corner, against 12.5 ns.
     - medium
     - LA + START is registered at acceptance, reference codes are kept per region from
       registered buckets, and a translation stage may be added if synthesis needs it.
     - make synth and make pnr (syn/README.rst). A program job's LA + START is now held per
       line-buffer entry, so the sum register no longer waits for the job pick. On the release
       RTL (``c973ddc``) the netlist as written meets with +0.439 ns, the grant path into the
       macro port and the sequencer among the paths that meet, and the layout meets with
       +0.269 ns of setup slack at the slow corner.
   * - S1
     - The patrol clears a region's age after one pass without rewriting its lines, so old data
       look fresh from then on and never reach the refresh threshold again.
     - high
     - A region's age describes its oldest data. When its age bucket reaches REFRESH_AGE the next
       pass rewrites every line of the region, and at the end of that pass the age is set to the
       time since the pass began. Other passes leave the age alone.
     - scrub_age_refresh (a region in bucket 3 is rewritten whole and its age restarts, a region in
       bucket 2 keeps its age)
   * - S2
     - A program held for MAP_ACK still counts as ready, so READ_RUN_LIMIT or the full-buffer rule
       stops reads, and the interrupt handler that would write MAP_ACK cannot be fetched from
       this macro.
     - high
     - A held program is not ready in any grant rule, so reads go on.
     - map_sync_hold (200 reads complete while four programs are held); tb_arb
   * - S3
     - After a reset the patrol runs on the fresh map before software has restored the saved one,
       and a refresh or move overwrites spares that hold live lines.
     - high
     - No scrub, refresh, migration or move job starts while HOST_EN is clear, and map registers
       can be written only when no job is running (BUSY clear).
     - tb_regs (map writes refused while BUSY or HOST_EN is set); scrub_host_en_clear (no macro
       command with HOST_EN clear and the patrol unpaused after a reset, a map write refused during
       a save job, no restore until HOST_EN is set)
   * - S4
     - A write whose program retires its row is acknowledged before software has saved the new
       retirement entry. A reset then brings back the old map and the acknowledged write is lost.
     - high
     - With MAP_SYNC set, the B responses of a host job that changed the map wait until MAP_ACK
       covers the change, and the line-buffer entry stays readable until then.
     - retire_b_hold (no B until MAP_ACK covers the change, reads of the line return the new data
       meanwhile) and retire_reset (after a reset the saved retirement holds its line, the
       unsaved one is made again)
   * - S5
     - Verify with a single set of references accepts a cell just inside its level, where a
       normal read with slightly different thresholds returns the neighbouring level.
     - medium
     - Verify senses twice, with VERIFY_LO and VERIFY_HI, and a cell is on target only when both
       senses return the target level. The verify band lies inside the read band with a guard on
       each side.
     - tb_pv (stuck cells at the edge of a band, read differently by the two verify senses)
   * - S6
     - A reset in the middle of an in-place refresh or migration pulses leaves the line
       uncorrectable, although it was acknowledged long before.
     - high
     - The line is first copied to the gap row and the slot is recorded in REWRITE (a map change
       that software saves). Only then is the slot rewritten in place, and after a reset the
       restored record makes the block copy the line back before anything else.
     - rewrite_reset (reset between save and restore, and in the restore), write_during_rewrite,
       scrub_refresh_bits (save and restore order), patrol_retired_slot (the restore of a retired
       slot goes to its spare), rand_scrub_map_sync (no restore starts before MAP_ACK covers its
       save, under traffic), retry_after_rewrite (a read retried across a restore starts again
       at ladder step 0)
   * - W1
     - Controller A holds 128 units in a SET round, pauses for a read and drops its request, so the
       budget goes to sibling B for its whole phase. A re-requests, a second read arrives, and since
       A has issued no command since it resumed, the read is accepted about 150 cycles after
       ARVALID against 40, and A loses a sibling phase on every pause.
     - high
     - The request and the grant are kept through a pause inside a phase, and a job that waits for
       current lends the macro whatever its count of lent reads.
     - pause_tight_budget (both controllers programming on a budget near the minimum with reads
       arriving: the latency bound, units in flight within the grant, both jobs complete)
   * - W2
     - At tSENSE 10 a pause before the final verify pair uses up its reads. A read arriving in
       the next cycle waits for the last lent sense, both verify senses and the completion, 46
       cycles against the stated 40.
     - medium
     - The bound is max(tSENSE + W + 2, 3 tSENSE + 16), and lending is counted per job command (at
       most PAUSE_READS reads between two of the job's commands) rather than per pause.
     - pause_latency (the wait measured at tSENSE 2, 8 and 15 with T_SET 4 and 64, on programs
       with stuck cells, flips and reruns)
   * - W3
     - A program of line X has merged its fill. Firmware stores 4 bytes to X, which opens a
       younger partial entry, and then loads X. Held as a read of the job's own line, the load
       and every fetch behind it wait for the whole program.
     - medium
     - A read of a line under program is served at acceptance from the younger partial entry laid
       over the job's full entry, with or without a pause. Only the line of a running restore is
       held, and reads of a moved or saved line sense the unchanged source.
     - pause_own_line (store then load in mid-program, with and without a pause and with lending
       off), pause_maint (reads of a moving and a saved line from the source, a read of a line
       under restore held until it completes)
   * - W4
     - PAUSE_READS written to 0 while a job lends lets reads keep entering until the job ends, and
       written from 4 to 1 after two reads leaves a count above the limit, which a test for
       equality never resumes from.
     - low
     - The count compares at or above the register as it is now, so a write of 0 stops lending at
       the next decision.
     - pause_cfg_change (PAUSE_READS written to 0 and lowered during jobs under a read stream)
   * - P1
     - A read of X, sensed before X's program starts, is uncorrectable at step 0, and its retry is
       still pending when the program is granted. Lent at the first pause point, the retry senses
       X's half-programmed row.
     - high
     - No read is lent whose line translates to the slot the running job programs. The retry
       waits for the job and starts again at ladder step 0.
     - pause_retry_own_line, and the pause runs of the ordering model (``make model-long``, and
       their seeded faults in ``make model``)
   * - P2
     - The same with a restore: the plan held a new read of the restored line but not a retry of
       it.
     - high
     - The hold of the restored line covers retries as well as new reads.
     - pause_restore_retry (the retry held through the restore while reads of other lines are
       lent, then sensed at step 0 on the rewritten slot), and the pause runs of the ordering
       model (``make model-long``, and their seeded faults in ``make model``)
   * - D1
     - A 4-byte store to line X in bank 1 starts program J with a fill read. A load of X needs a
       sense in J's bank and is parked, and once the fill has merged it waits for the whole program
       as a held read of the job's own line. The loads parked behind it are offered only after it,
       the limit of four parked reads is reached, and the next bank-1 AR stops every bank-0 fetch
       behind it.
     - high
     - A parked read of the program's line completes from the job's entry, with younger entries laid
       over it, as soon as the fill has merged, without a pause point. Among parked reads the oldest
       that may go is picked, so a read of a restore's line never holds the others.
     - rww_park (a store then load of a bank-1 line during its fill read with four more bank-1
       loads and bank-0 reads behind it, and a read of a restore's line with parked reads behind
       it, see E2). The bank runs of the ordering model (``make model-long``) pass
   * - D2
     - The plan kept reads from being granted in the cycle in which a move completes, but not from
       being decided in it. With START1 5 and GAP1 0 the wrap move of bank 1 completes in cycle c.
       A read of line 100 decided in c adds the old START, is compared with the new GAP of 16,384,
       and senses slot 105, which holds line 99 and decodes clean.
     - high
     - No read of the job's bank (new, parked or retry) is decided in the cycle in which the job
       completes. Reads of the free bank are, because nothing of their map changes.
     - rww_wrap (reads of the job's bank parked through wrap moves in each bank while the other
       bank's reads stream), the wrap case of the ordering model's bank runs, and the arbiter's
       checker that no read of the job's bank is decided in its completion cycle
   * - D3
     - A parked read granted at a pause point had no booked R window. With the free-bank stream
       R-limited at tSENSE 2, such a read finds its line decoded in cycle 16 but R busy with booked
       bursts until cycle 20, four cycles past the stated bound.
     - medium
     - A parked read's R beats are booked at its grant, as an AR's are at its handshake, and the job
       holds at a pause point only while a window is free. The bound is
       max(tSENSE + W + 2, 3 tSENSE + 16) + max(tSENSE, 7) + tSENSE + 5.
     - rww_job_bank (the bound at tSENSE 2, 8 and 15 with pulse widths of 1 and the reset widths,
       beside a saturating bank-0 stream, see E1)
   * - D4
     - At the reset values, with bank-0 reads every 9 cycles, every partial program in bank 1
       waited for READ_RUN_LIMIT reads (8 reads, 72 cycles) before its fill read, which is 15% to
       30% of the program. With READ_RUN_LIMIT 0 it never started.
     - medium
     - READ_RUN_LIMIT counts only reads of the job's bank, and a job's source sense takes the
       stream's next opening ahead of new reads of the free bank. The progress target is 1% for
       whole-line programs and a wait of at most tSENSE per source sense for partial ones.
     - rww_progress (whole and partial lines with and without a saturating bank-0 stream, the
       partial lines also at READ_RUN_LIMIT 0)
   * - D5
     - The planned proof that a bank takes no stream sense while the job holds it outside a pause
       point fails on the first gap move, whose source sense is a stream sense in its own bank.
     - low
     - The property covers host reads only (new, parked and retry): none is sensed in the job's
       bank in its source part or between its last verify and its completion.
     - the host-read proof of the operation arbiter with two banks (``lzf_op_arb_banks``, proven by
       k-induction at depth 20 in ``make formal``), its checker in simulation, and the source-part
       check of rww_phases
   * - E1
     - A read of the job's bank came up to 22 cycles past its bound beside a saturating free-bank
       stream (58 against 36 cycles at tSENSE 2). A parked read was offered only while R had a
       window for it, and the free-bank reads booked every window as it came, so a pause point
       passed without a hold and the next job of the bank was decided past the parked read. A
       hold that reached max(tSENSE, 7) cycles also refused the grant that a window booked just
       before the pause point allowed in the next cycle, and a pulse loaded beside a free-bank
       read did not count as a job command, so a pause point could be missed.
     - high
     - The job holds at a pause point for any parked read of its bank that waits, with R room or
       not, and no read of the free bank books a window during the hold. No job is decided while a
       parked read of its bank waits. The cycle at the hold limit is held when the read takes it.
       The macro port's sense ready depends on the stream only for a valid sense.
     - rww_job_bank (12 settings at tSENSE 2, 8 and 15, pulse widths 1 and 24, PAUSE_READS 1 and 4,
       21 programs and 96 to 140 reads of the job's bank in program parts each, every kind of
       program part, worst 22, 38, 48 and 67 cycles against 36, 42, 61 and 96), the arbiter's
       unit case test_banks_r_room (``make test-arb_banks``) and the checker's a_park_wait_held and
       a_hold_no_free_read. An AR of the job's bank that cannot be parked still gets no hold, which
       the bound allows because four reads of that bank wait ahead of it (known issue)
   * - E2
     - In rww_park a parked load of the running program's line completed 7 cycles after the
       program's first pulse, and the fifth load of the bank was accepted after that pulse. The
       review read this as slot writes queued behind the decode stream.
     - medium
     - The trace showed that the load reached the AR channel only after the pre-read, behind bank-0
       ARs that the bus model had queued, and was served from the line buffer at acceptance, as
       specified. The test now starts the bank-0 stream once the load is taken and fails a round
       whose load came too late. The read front end was also changed so that a parked read of the
       program's line is done in the first cycle in which the entry is full and R reads the captured
       line until the slot store can take it.
     - rww_park (c) with four loads behind (the load taken 3 cycles after the fill sense, the fifth
       load accepted one cycle after the load completes), the front end's two-bank unit case of a
       completion beside a decoded line (``make test-front_banks``) and the checker's completion
       and capture properties
   * - E3
     - Around a gap move that starts with a source sense, two free-bank senses came 19 cycles apart
       at tSENSE 8 against the specified 18. The arbiter kept the stream for the job from its grant
       cycle, so an opening went unused.
     - low
     - No opening is kept for the job in its grant cycle. The sequencer never offers the job's
       stream sense in the job's first cycle, and a checker asserts it.
     - rww_phases (free-bank senses at most (n + 1)(tSENSE + 1) cycles apart across n job-bank
       senses) and the arbiter's unit case test_banks_spacing
   * - E4
     - The arbiter's two-bank unit test failed under Verilator on a_arb_sense_taken for bank 1 and
       passed on the simulator, and the two-bank runs were not in the coverage. The cause is in
       Verilator 5.052, which shares the hidden register of ``$past`` and ``|=>`` on a net declared
       in a generate loop across its iterations, so bank 1's property read bank 0's history.
     - medium
     - The macro port checker keeps each bank's history in flops of its own. The two-bank unit tests
       and top-level list run under Verilator in ``make coverage`` and are merged with the one-bank
       runs, and the covergroups gain bank bins. rww_wrap never ended under Verilator, where a
       ``while`` loop in a process forked with ``join_none`` does not see later writes of the
       forking task to the task's own variables, and now shares that state through variables
       outside the task. rww_random aims some of its store-and-load pairs at clean lines of their
       own on a drained channel, so a load reaches AR during the fill read under both simulators.
     - ``make coverage`` (both configurations), ``make test-arb_banks`` under Verilator, rww_random
       under Verilator (seeds 1 to 3)
   * - E5
     - The two-bank synthesis missed 80 MHz by 1.829 ns in the R pacing of parked reads and by
       0.822 ns in the map's START sum of a parked read's line.
     - medium
     - Retry and parked offers, their ages and the span of the reads behind them are formed from
       flops a cycle ahead, with the one-bank path unchanged. The line buffer forms the opening
       write's LA + START beside the entries' own. In a third attempt the map forms LA + START
       beside every retry and parked offer and loads its sums on any offer, the read data store
       has a read port per R candidate, and the R room of a parked read is one carry-save sum
       per decode outcome.
     - ``make synth SYN_BANKS=2``: +0.210 ns, and ``make synth`` +0.222 ns, on the RTL of release
       1.2 (``5097559``); the second attempt had missed by 1.298 ns in the map's START sum
   * - E6
     - ``make model`` did not finish within its limit (msg_map_r1w2 passed 300 s, 33 minutes in
       all), and a run that did not finish could count as a pass.
     - medium
     - Exact reductions of the message and pipeline models, a CPU-time limit per run that fails
       the target, and the longer runs in ``make model-long``.
     - ``make model`` (21 runs, 223 s of CPU time) and ``make model-long`` (18 runs, 880 s)
   * - E7
     - The map unit kept bank 1's register addresses as its own constants, the stream decisions
       were written for exactly two banks without saying so, and ``lzf_wear_lvl`` held about 615
       lines of logic.
     - low
     - The addresses are in ``lzf_pkg`` and the C header test checks them. ``lzf_op_arb_stream``
       stops elaboration unless BANKS is 2. The wear leveler is split into the map registers, the
       translation and the map side of line jobs, each kept in synthesis and proven in
       ``make equiv``.
     - ``make test-sw``, ``make lint``, ``make equiv`` (one job per map unit)
