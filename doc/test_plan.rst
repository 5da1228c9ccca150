Top-level test plan
===================

The top-level testbench (``dv/tb/tb_top.sv``) runs two controllers side by side. Each has its own
reset and its own macro model, and both share one current-budget model, as two of the four
instances on the chip would. Each controller is driven by an AXI4 master and an APB4 master
(``dv/tb/lzf_axi_bfm.sv``, ``dv/tb/lzf_apb_bfm.sv``). Every response that comes back is checked
against the transaction-level reference model (``dv/model/lzf_txn_model.c``), which was written
from the interface specification and knows nothing of the RTL. Cell-level work (preloading lines,
injecting errors and decoding rows at the end of a test) goes through the reference codec.

Each test is one simulator run, chosen with ``+TEST=name`` and seeded with ``+SEED=n``. All
assertions of the bound checkers are on.

Checking
--------

The scoreboard checks every R beat, every B response and every APB access as it happens.

Reads and writes
~~~~~~~~~~~~~~~~

The model keeps the history of every write to every line. A byte returned by a read must be one
of these values:

* the value of the write with the latest AW among those acknowledged before the AR handshake, or
  the array content set by the test (preload) if there is none,
* the value of a newer write to that byte whose AW handshake came before the R beat.

So a read that overlaps writes to its line may return old or new bytes, and bytes of one read may
come from different writes, but a read never goes back behind an acknowledged write. Every lane of
the addressed 8-byte word is checked, as the specification returns the line on all of them.

A read or write that is an error burst (FIXED, reserved burst type, size above 3, past the end of
the line, a WRAP with the wrong length or alignment) or that arrives while ``HOST_EN`` is clear
must get SLVERR, with zero data and exactly ``len+1`` beats for reads. A read gets SLVERR with zero
data on every beat only when the test made its line bad (or a reset cut a program of that line
short). A write gets B SLVERR only when it is partial and its line is bad, or when the test has
put stuck cells in its row and told the model that its program may fail, after which the line may
hold anything. Exclusive accesses must be answered OKAY, never EXOKAY.

The bus models also check that R bursts of one ID come back in AR order and B responses in AW
order (each response is matched to the oldest open request of its ID, so a response out of order
shows up as a wrong data or beat count), that RID changes only after RLAST, that no W beat is
accepted before its AW, and that no more than 8 reads are open at once.

Registers
~~~~~~~~~

The model holds the register map of the specification. APB reads of configuration and map
registers are compared with the last value written (with out-of-range values clamped as the
field table says), PSLVERR is expected for unmapped addresses, read-only registers, map writes
while ``HOST_EN`` is set, valid RETIREn entries that repeat the slot or spare of another valid
entry or whose spare is not below ``SPARE_PTR``, and ``SPARE_PTR`` values at or below the spare of a
valid entry, and ``PRDATA`` must be zero outside read accesses. A map write while ``STATUS.BUSY`` is set is
expected to fail where the test says the block is busy. Status, counters and
other registers the hardware changes are read but not compared.

Resets
~~~~~~

While a controller's ``rst_n`` is low, its AXI readies, ``pready``, ``irq``, the current request
and minimum, the macro command, pulse enable and power-down must all be low, and ``mac_pulse_en``
and ``cur_req_units`` must fall within the instant of the reset's falling edge. The readies must
stay low for three rising edges after the release. A reset drops every open transaction, and any
R or B for one of them is an error. Lines with a write open at the reset may hold anything
afterwards. A reset that lands in a pulse cuts it short, and the macro model accepts a pulse below
its minimum width only from that reset to the end of the recovery.

Reads during a line job
~~~~~~~~~~~~~~~~~~~~~~~

A test can tell the model that a line job is running on a line (``lzf_txn_job_begin`` and
``lzf_txn_job_end``, with the job's kind). A read of that line accepted in between follows the rule
of the job's kind. Under a host program the read is served from the line buffer at acceptance, so
the model holds it to exact bytes: each byte is that of the write with the latest AW whose data
for the byte arrived before the AR handshake, over the committed value, and SLVERR is an error.
Under a move or save the general rule above applies, because the read senses the unchanged
source. A read accepted under a restore of its line is an error by itself. pause_own_line marks
the program part of its job from the pre-read to the B.

Current
~~~~~~~

From the pulse commands on the macro pins the testbench works out the units in flight of each
controller (cells in the pulse times the weight of its kind from ``CUR_WEIGHT``). In every cycle
with ``mac_pulse_en`` high they must not exceed that controller's grant, and their sum must not
exceed the budget. The budget model makes its own checks of the grant protocol.

End of test
~~~~~~~~~~~

After the traffic the testbench waits until ``STATUS.BUSY`` clears on both controllers, then reads
every line the test touched straight out of the macro model at its translated row, decodes it with
the reference decoder and compares it with the model's expected content. The line must not be
uncorrectable, its format bit must match its region, its flags must be clear in the tests that
inject no stuck cells, and no two lines may share a row. On a row where a test has injected stuck
cells the flags must be those that the flip rule gives for the line's data (see `Flip engine and
retirement tests`_). If the hardware changed the map
(``MAP_SEQ`` nonzero), the live map registers are used.

Tests
-----

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 18 42 30 10

   * - Test
     - Stimulus
     - Checks beyond the scoreboard
     - Review
   * - smoke
     - ID read, ``HOST_EN`` set, full writes of four lines per controller (including the last
       logical line and a line in region 1), full reads, random partial writes and narrow reads
     -
     -
   * - random_init
     - smoke, with every flop of both controllers starting from a random value
     - leaves reset with every check passing
     -
   * - rand_traffic
     - 400 random requests per controller over six preloaded lines, 55% reads, random IDs,
       INCR and WRAP of every size, unaligned starts, sparse strobes, exclusive accesses,
       W delays, W before AW, 60% RREADY and BREADY
     -
     -
   * - bad_burst
     - thirteen kinds of error burst as reads and writes, bursts at the edges of the legal rules,
       exclusive read and write
     - no macro command during the error bursts, beat counts, OKAY for the exclusive pair
     -
   * - host_en
     - reads and writes with ``HOST_EN`` clear after reset, then set, then cleared again
     - SLVERR for each, no macro command while clear
     -
   * - reset_mid_traffic
     - random traffic on both controllers with a non-default map (START, GAP, a t=4 region, a
       retirement entry); each controller is reset alone three times while the other runs
     - an AR and an AW valid in the first cycle after reset get SLVERR, then the saved map is
       restored and every line of the set reads back
     - R6
   * - reset_after_move
     - as reset_mid_traffic with a gap move due every 6 programs and ``MAP_SYNC`` set; a software
       thread saves the map on each map-change interrupt and writes ``MAP_ACK``
     - at least one map change per controller, so that resets follow moves and writes through a
       moved map
     - R6, S4
   * - reset_mid_pulse
     - both controllers program lines; each is reset in turn while a RESET pulse is on
     - pulse enable and request fall with the reset, the budget holds in every cycle, lines read
       back after restore
     - R7
   * - r1_combining
     - two pipelined half-line writes of different IDs to one line, the second's W held back
       40 to 140 cycles; runs of eight 8-byte and eight 1-byte stores to one line
     - both B OKAY, merged data read back
     - R1
   * - r2_w_waits_r
     - four writes whose W data are held until R data of four later reads have come back, with
       full and partial writes
     - no deadlock (each step within its cycle limit)
     - R2
   * - r3_read_during_program
     - a full-line write, and a read of that line issued when the first pulse of its program
       appears on the macro
     - the read returns the new data before the write's B, and no sense with the read references
       reaches that row until the program ends
     - R3
   * - per_id_order
     - reads with slow R to fill all 8 read slots; then 240 mixed requests on IDs 0 to 2 over 24
       lines, a third of them needing the BCH solver, with error bursts on the same IDs
     - order per ID (an early error response shows as a wrong response), reads of other IDs
       overtaking is counted
     -
   * - uncorrectable
     - a line with two odd-bit errors and a line with an even half the reference decoder cannot
       correct, read with INCR, WRAP and narrow bursts; a partial write and full writes to them
     - SLVERR and zero data on every beat, B SLVERR for the partial write, the line stays bad,
       OKAY and good data after a full write
     -
   * - perf_clean
     - 1,000 back-to-back 64-byte reads of 64 preloaded clean lines, one ID, RREADY always high
     - first-beat latency at most tSENSE+5 for every read, R utilization at least 80%
     - R4
   * - perf_corrected
     - 16 lines in a t=2 region with one odd and two even errors and 16 lines in a t=4 region
       with one odd and four even errors, each set read back to back 208 times, one ID
     - first-beat latency at most tSENSE+36 (t=2) and tSENSE+52 (t=4)
     - R11
   * - telemetry
     - clean, corrected (one odd and two even errors), odd-uncorrectable and even-uncorrectable
       reads one at a time, a failed fill, nine more uncorrectable reads
     - the four error counters after each read, UNCORR_READ, FILL_FAIL and LOG_OVERFLOW causes,
       ``irq`` with the causes enabled and after a W1C clear, log contents in order, overflow
       flag cleared by the pop that empties the log, fill reads neither counted nor logged
     -
   * - retry_ladder
     - two ladder steps (small offsets, then offsets that saturate at 0 and 63); a clean line and
       an odd-uncorrectable line read twice each
     - one sense for the clean read, three for the bad one with the codes of steps 0, 1 and 2,
       SLVERR and zero data once the ladder is exhausted
     -
   * - fill_ladder
     - two ladder steps (r1 raised by 1, then by 5), a partial write to a line aged 1,000 s under
       uniform drift in the macro model, so that steps 0 and 1 are uncorrectable and step 2
       decodes, and one to a line with two odd-bit errors
     - the aged line gets B OKAY after three fill reads with the codes of steps 0, 1 and 2, and
       its merged line reads back with one sense. The bad line gets B SLVERR after exactly three
       fill reads and no program. FILL_FAIL is set, the error counters and log stay untouched
     -
   * - map_busy
     - with ``HOST_EN`` clear, an error read held in R by RREADY low
     - ``STATUS.BUSY`` set, START and GAP writes refused with PSLVERR while busy and accepted
       once idle
     - S3
   * - age_restore
     - EPOCH_SHIFT 8, thresholds that put region 0 in age and wear bucket 1 after 8 epochs and 4
       programs, and only REF_TABLE5 usable (the other entries read every cell as RESET); six
       lines programmed and aged, the map, counts and ages saved, the controller reset, then
       everything restored with ``HOST_EN`` clear
     - ages before the reset within one epoch of the elapsed cycles, program count 6, zero counts
       and ages after the reset; after the restore every line is sensed once with the codes of
       REF_TABLE5 and reads back its data, and the ages count on from the restored values
     -
   * - read_flood
     - a stream of reads that never stops, with one write (READ_RUN_LIMIT 8 and 1) or four writes
       (READ_RUN_LIMIT 0, so that only the full-buffer rule lets a program in)
     - a write is acknowledged within 20,000 cycles
     -
   * - timing
     - tSENSE 2, 15 and 5 with other pulse widths on both controllers and both macros, full and
       partial writes, then 20 single reads and 100 back-to-back reads, one ID, RREADY high
     - first-beat latency at most tSENSE+5 for single reads and for the back-to-back stream
     -
   * - budget_stress
     - budget of 6 units (RESET weight 4), both controllers program 24 lines at once
     - progress watchdog (some transaction completes every 40,000 cycles), peak units in flight
     - R8
   * - map_sync_hold
     - ``MAP_SYNC`` set and ``MAP_ACK`` one ahead of ``MAP_SEQ``; three full-line writes and a
       half-line write fill the line buffer, then 200 reads of 16 other lines (``READ_RUN_LIMIT``
       8, then 1), reads of the four held lines, and ``MAP_ACK`` written equal to ``MAP_SEQ``
     - ``STATUS.MAP_HOLD``; every read completes within tSENSE+5 cycles of its AR; no pulse, no B
       and no sense of a held row while held, except the one read of the half-written line;
       held full lines read back from the line buffer without a macro command, the half-written
       line with the new bytes over the old; after the release every write gets B OKAY and its
       line reads back from the array
     - S2
   * - idle_activity
     - smoke traffic on both controllers, then idle with ``HOST_EN`` and ``SCRUB_PAUSE`` set and
       ``SLEEP_EN`` clear
     - share of enabled ``lzf_reg`` bits over 10,000 cycles starting 100 cycles after the last
       activity, one controller at a time, at most 2%
     -
   * - error_rate
     - 20,000 lines of random data stored through the reference encoder in t=2 regions, raw bit
       errors at 1.55e-3 in the macro model, ``LADDER_STEPS`` 0, every line read once
     - failed odd and even halves within three sigma of the binomial prediction
       (``dv/py/check_error_rate.py``); the block agrees with the reference decoder on every
       SLVERR, on the returned data and on the four error counters
     - R12
   * - ref_buckets
     - EPOCH_SHIFT 10, AGE_THRESH 3, 6 and 9 epochs, WEAR_THRESH 4, 8 and 12 programs, sixteen
       distinct REF_TABLE entries that all read good lines; one region ages with no program while
       another gets four programs per age bucket, and both are read before and after each batch;
       at the end the two entries in use are rewritten
     - each read senses once, with REF_TABLE[4 x age bucket + wear bucket] of the ``AGEn`` read
       before and after it (40 cycles before the sense, longer than the 34-cycle sweep), PCOUNTn
       equal to the programs, every sense outside the verify pairs is a host read, ages within one
       epoch of the elapsed cycles, at least 10 entries reached
     -
   * - ladder_saturate
     - REF_TABLE0 at 10/32/55, eight ladder steps with offsets from -32 to +31, an
       odd-uncorrectable line drawn so that the reference decoder finds it uncorrectable with
       every step's codes, read twice
     - nine senses per read with the base codes and then each step's codes, clamped at 0 and 63
       (exactly 0 and 63 without clamping among them), SLVERR and zero data, UNCORR_READ
     -
   * - slot_32768
     - START 1000, GAP 32,700, region 31 at t=4 with ``PCOUNT31`` past WEAR_THRESH0 and its own
       REF_TABLE1, written with ``HOST_EN`` clear; lines at base slots 32,698 to 32,701, 32,766,
       32,767 and 0, each written in part (fill read), read, written whole and read with WRAP,
       then all at once
     - every sense and pulse of a line on the row the specification gives (row 32,768 for base
       slot 32,767), read senses with REF_TABLE1 in region 31 and REF_TABLE0 in region 0, two
       programs counted in the line's region only, no command on the gap row, row 32,768 decodes
       at t=4 to the line's data, GAP and MAP_SEQ unchanged
     -
   * - weights_verify
     - budget of 24 units; controller 0 with weights 3, 5 and 2, MAX_REQUEST 16, VERIFY_LO
       16/20/39, VERIFY_HI 18/24/41, two SET and RESET rounds and three partial-SET steps;
       controller 1 with weights 11, 9 and 7, every round and residual limit at its largest;
       SCRUB and SLEEP written and read back (patrol paused, sleep off), an unmapped read; 200
       random requests each
     - request never above MAX_REQUEST, minimum always one of the weights, every sense with the
       read or the new verify codes, budget model watchdog at 40,000 cycles, no interrupt cause
     -
   * - write_fail
     - ``SPARE_PTR`` 64 (no spare left), a whole-line write to a row with two data cells stuck at
       a level of the wrong odd bit, then a clean write
     - B SLVERR, WRITE_FAIL alone and ``irq``, SPARE_PTR and MAP_SEQ unchanged, no pulse on a
       spare row, the line reads SLVERR; no cause after the clean write
     -
   * - write_fail_limit
     - as write_fail with one stuck cell, within the code but over ``RETIRE_ODD`` 0
     - B OKAY, WRITE_FAIL alone, the line reads back its data. It found the sequencer setting
       WRITE_FAIL only past what the code corrects, which was mended
     -
   * - mixed_decode
     - tSENSE 2, 600 reads on four IDs (three in four single-beat) of 24 lines: clean, one odd and
       two even errors at t=2, one odd and four even errors at t=4; RREADY always high
     - order per ID from the completion times, at least one read passing a slower one
     -

Held programs
~~~~~~~~~~~~~

The hold comes from writing ``MAP_ACK`` one ahead of ``MAP_SEQ`` with no map change pending, so
the hold ends only when software writes ``MAP_ACK`` back. The test counts the senses of every
held row from the macro pins. A fill read is the first step of a host program, so the held
half-line write must not sense its row, and the only sense allowed there is that of the test's
own read, which finds a partial entry and merges it at grant.

Idle activity
~~~~~~~~~~~~~

The checker bound to every ``lzf_reg`` adds the width of its flop to the enabled total at each
rising edge of the flop's clock at which its enable is high, and the power manager's checker adds
every bound bit of its controller to the total in every cycle of ``clk``. The share is therefore
taken per cycle of ``clk`` over every bound bit, and a flop whose clock is gated in a cycle counts
as not enabled. ``lzf_act_pkg::start`` takes a part of the hierarchical name
(``g_inst[0].u_dut.``), so that each controller is measured on its own. The last activity of a
controller is the last cycle with a valid on any AXI channel, ``psel``, a macro command,
``mac_ready`` low, a pulse or a current request. The test fails if the window starts too early or
any of these is seen inside it. It also prints the number of bound bits counted per cycle.

Error rate
~~~~~~~~~~

The macro model draws the raw errors of a row when it is loaded, so the testbench knows the
levels that every read will sense (``peek_row``) and decodes them with the reference decoder
before the read. Per the specification, a half fails on an uncorrectable status or on any wrong
bit, including the flags and the format bit for the odd half, and comparing even bits before the
flag inversion. The ports do not show the flags, the format bit or the data of a line read with
SLVERR, so those come from the reference decoder. Everything the ports do show is checked against
it: SLVERR exactly when either half is uncorrectable, the returned data of every other line, and
all four error counters at the end. The counts therefore equal what the specification's
definition gives at the decoder output.

The test also counts failures from the ports alone: ``CNT_UNCORR_ODD`` or ``CNT_UNCORR_EVEN``
plus the OKAY lines with a wrong odd or even user bit. These differ from the defined counts in
two ways. An odd half that is miscorrected only in a flag or in the format bit is invisible at the
ports, and its flag shows up as a whole wrong subblock of even user bits, which the port count
charges to the even half. An even half that fails under an odd half that is uncorrectable cannot
be seen at all. Both counts are printed, and only the defined ones are judged.

The test writes ``error_rate.txt`` into its run folder, and ``run_top.sh`` then runs
``dv/py/check_error_rate.py`` on it, with the Python of the build folder's venv (``make test-py``
builds it from ``dv/py/requirements.txt``; ``CHECK_PYTHON`` names another). The script computes
the block failure rate of each half with ``scipy.stats.binom`` (odd N = 275, t = 1; even N = 274,
t = 2), the expected count and three standard deviations for the number of lines, and fails if a
count lies outside. ``+LINES=n`` runs fewer lines, with the range computed the same way. The
full run takes about 230,000 cycles, well under a minute on the simulator, so CI runs all 20,000
lines.

Flip engine and retirement tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests put stuck cells into rows through the macro model (``set_stuck``) and check steps 7 to
9 of a host program, the residual log and retirement. The flags that a program must end with come
from our own flip model (``dv/model/lzf_flip_model.c``), which applies the rule of the
specification to the line's data and the injected stuck levels: the first write is encoded with
all flags clear, every cell that is not stuck reaches its target, subblock j is flipped when more
of its off-target stuck cells have a wrong even bit than would have one with the subblock
inverted, and the residual counts are taken against the line encoded with the flags, leaving out
pad bits. A stuck cell at its target is invisible to the first write and counts only if the flip
changes its target. A stuck cell whose level is the inverse of its target has a wrong odd bit and
a right even bit, which no flip helps, so the retirement tests use it for residuals over
``RETIRE_ODD``.

.. list-table:: Flip engine and retirement tests
   :header-rows: 1
   :widths: 18 42 30 10

   * - Test
     - Stimulus
     - Checks beyond the scoreboard
     - Review
   * - flip_visible_invisible
     - on each controller (t=2, and t=4 on the second), a preloaded line rewritten with new data
       that equal the old inside one subblock, which holds one stuck cell with a wrong even bit
       and one stuck at its target
     - the row decodes with that subblock's flag, the data and one corrected even bit; every good
       cell of the subblock was pulsed (only the second write does that); one residual log entry
       (line, flips, odd 0, even 1), ``RESID_TOTAL_*`` 0 and 1, RESIDUAL alone, ``irq`` until the
       W1C; later reads of every kind return the data
     -
   * - flip_random
     - twelve lines per controller, nine on rows with random stuck cells (one to four in some
       subblocks, every level, up to two data cells whose odd bit the data leave free, one among
       the flag, format, check and pad cells), in t=2 and t=4 regions, ``RETIRE_ODD`` 1 and
       ``RETIRE_EVEN`` 4; 300 random requests each, one write open per line, data drawn until
       the program stays within the code
     - every write OKAY; the residual log is popped every 150 cycles and each entry matches the
       oldest expected program of its line; totals and the RESIDUAL cause at the end; flags of
       every stuck row in the scan
     -
   * - retire_spare
     - one stuck cell with a wrong odd bit, over ``RETIRE_ODD`` 0, with every spare free
     - ``MAP_SEQ`` and RETIRE0 unchanged while the rerun pulses spare 0; B OKAY; then
       ``SPARE_PTR`` 1, ``MAP_SEQ`` 1, RETIRE0 {VALID, spare 0, slot}, MAP_CHANGE and RETIRE;
       reads sense the spare and not the slot; a second write programs the spare with no new
       retirement
     - R9
   * - retire_rerun_twice
     - stuck cells in the slot and in spare 0; then a second line with stuck cells in its slot and
       in spares 2 and 3; then the first line again with a stuck cell in its spare
     - spare 1 holds the first line (``SPARE_PTR`` 2, one map change); the second ends over the
       limit after two reruns, retired to spare 3 with WRITE_FAIL and B OKAY, spare 4 never
       pulsed; the first line's entry is replaced in place by spare 4, no new entry
     - R9
   * - retire_spares_exhausted
     - the map of a used macro restored (``SPARE_PTR`` 64, 64 entries); programs with one and two
       wrong odd bits, two and three even residual bits at t=2, and one on a retired slot whose
       spare fails; then entries 10 and 63 cleared and ``SPARE_PTR`` 63, and a program that fails
       in its slot and in spare 63
     - WRITE_FAIL and RESIDUAL, B SLVERR only past the code, no spare claimed and the table
       unchanged; ``SPARE_PTR`` 62 refused; the last program ends over the limit on spare 63,
       written to RETIRE10 (the lowest invalid entry), ``SPARE_PTR`` 64
     - R9
   * - retire_b_hold
     - ``MAP_SYNC`` set; a write that retires its slot, reads of it and of another line, a write
       to a third line, ``MAP_ACK`` 0x8001 (which does not cover change 1), then the map saved and
       ``MAP_ACK`` 1
     - ``MAP_HOLD``; no B and no pulse of the third line's program until ``MAP_ACK`` covers the
       change; reads return the new data during the hold; both B OKAY after it
     - S4
   * - retire_reset
     - ``MAP_SYNC`` set; one retirement saved and acknowledged, a second one not, then a reset and
       the saved map restored (``SPARE_PTR`` first)
     - the acknowledged line reads its data from its spare; the second line, never acknowledged,
       retires again to the same spare on its next write, into RETIRE1
     - S4, R9
   * - spare_ptr_restore_refused
     - APB writes of RETIREn and ``SPARE_PTR`` in both orders, with strobes, with ``HOST_EN`` set,
       and a save, reset and restore
     - the refusals of the Retirement section with PSLVERR and the table unchanged, the restore
       accepted, and the line of a restored entry read from its spare
     - R9
   * - residual_slverr
     - ``PV_LIMITS`` 0x00077844 (``RETIRE_ODD`` and ``RETIRE_EVEN`` 7); full writes of lines whose
       even user bits are all zero, so that every BCH check bit is zero, onto stuck cells: cells
       256 (flag 0) and 264 (format bit) at level 11 under line 0x123 at t=2, and cells 256, 259
       and 262 at level 01 under line 0x124 at t=2 (in bank 1 with two banks) and line 0x525 at
       t=4. Run in both builds
     - B SLVERR for the two odd bits and for the three even bits at t=2, B OKAY at t=4; each time
       RESIDUAL alone, one residual entry (line, flips 0, odd 2 or even 3), ``RESID_TOTAL_*``, and
       ``MAP_SEQ`` and ``SPARE_PTR`` 0; a later read of each t=2 line returns SLVERR with zero
       data, UNCORR_READ alone, the logged address and one more uncorrectable read of the failing
       half, and the t=4 line reads its data
     -

A job puts one entry into the residual log when its last program ended with residual stuck
cells, so a job that reruns on a clean spare logs nothing. Every retirement test checks the log,
the RESIDUAL cause and ``RESID_TOTAL_*`` after each job, with the counts our flip model gives for
the last program's row.

These tests leave out a residual log that overflows, counts that saturate at 15, programs past
what the code corrects under random traffic (flip_random draws its data so that every program
stays within the code), retirement under random traffic, and stuck cells in rows that a gap move,
refresh or migration programs, including a move that retires the gap slot.

On the simulator, outside the CI list, flip_random passed seeds 3 to 8, flip_visible_invisible
seeds 2 to 5 and each retirement test seeds 2 and 3 (22 runs). Before the design had the feature,
each of these tests failed.

Ordering and stress tests
~~~~~~~~~~~~~~~~~~~~~~~~~

These tests take rules of the ordering table that the tests above reach only by chance, and
random traffic in settings that rand_traffic leaves at their reset values. Where a rule fixes the
outcome, the test checks the data itself and does not rely on the scoreboard alone, which accepts
any write still open at the AR.

.. list-table:: Ordering and stress tests
   :header-rows: 1
   :widths: 18 42 40

   * - Test
     - Stimulus
     - Checks beyond the scoreboard
   * - zero_strobes
     - whole-line writes with every strobe low, read once their W is in or while it is held; a
       write with one byte unstrobed; a no-strobe byte write merged with a half-line write; a
       no-strobe write to an odd-uncorrectable line
     - the line reads unchanged (the entry is partial, never served as full), the unstrobed byte
       keeps its old value, B OKAY, and B SLVERR with the line still bad for the uncorrectable one
   * - wrap_combine
     - eight rounds of four narrow INCR and WRAP writes of random IDs and sparse strobes to one
       line, merged in one entry while the first W is held, with narrow WRAP reads before and
       during the W data
     - after the B responses, every narrow WRAP read returns the writes applied in AW order
   * - b_order_held_entry
     - with programs held, writes of ID 0 to lines A and B, of ID 1 to line C and of ID 2 to A,
       whose W is held; then the hold ends, with BREADY low for 300 cycles in half the rounds
     - B of ID 1 comes, no B of ID 0 or 2 and no pulse on A until the last W, then both ID 0
       responses in AW order; a read of B meanwhile returns the new data; all lines read back
   * - partial_program_read
     - partial writes (half line, narrow INCR and WRAP), a narrow WRAP read and a whole-line read
       of the line issued at the first pulse of its program
     - both reads complete before B without sensing the row, with the filled and merged line
   * - retry_across_write
     - a read of an odd-uncorrectable line on a four-step ladder, a whole-line write to the line
       at its first sense, and reads issued once the write's W is in
     - the later reads return the new line; the first read returns SLVERR or the new line
   * - merge_at_select
     - a whole-line write, then a two-beat write and a read of the line issued 0 to 11 cycles
       after its last W beat (the partial write's W 40 cycles later), across the cycle in which
       the arbiter selects the entry
     - both writes land in AW order; the read returns the first write's bytes outside the second
       write's window
   * - retry_merge_full
     - programs held, a partial write to an odd-uncorrectable line, a read on a two-step ladder
       and a whole-line write issued 0 to 23 cycles after the read's first sense
     - the read returns SLVERR or the whole new line, writes OKAY, the line reads back
   * - retry_program_between
     - as retry_merge_full without the hold and the partial write, so the write's program can
       complete between two ladder steps of the read (counted)
     - the same
   * - latency_after_hits
     - programs held with a full entry; 60 clean reads, each after a 16-beat line-buffer hit, a
       whole-line hit or a corrected read, some with a FIXED error burst
     - first beat of every clean read within tSENSE+5 of its AR; hits return the held line
   * - rand_map
     - random START, GAP, region formats and two retired slots, lines on both sides of the gap
       and in the last base slot; 300 random requests per controller, the region formats drawn
       again, 300 more
     - lines of the old format are read and filled before they are programmed in the new one
   * - reset_rand_map
     - reset_mid_traffic through the map of rand_map
     - as reset_mid_traffic
   * - rand_damage
     - four phases of 150 random requests; before each, every line is rewritten and made clean,
       correctable (one odd and two even errors) or odd-uncorrectable; two ladder steps
     - SLVERR and fill failures only on uncorrectable lines
   * - rand_errors
     - rand_traffic with 16% error bursts of every kind on the same IDs and lines, W early or
       with gaps
     -
   * - host_en_toggle
     - random traffic with 5% error bursts while ``HOST_EN`` is cleared and set every 200 to 1,400
       cycles (traffic waits while the register is written)
     - requests open at the change complete as accepted, requests while clear get SLVERR
   * - rand_hold
     - random traffic on three IDs while programs are held through ``MAP_SYNC`` for 200 to 1,700
       cycles at a time, RREADY and BREADY stalled at times
     - ``STATUS.MAP_HOLD`` while held, no deadlock
   * - rand_timing
     - 150 random requests per controller with 8% error bursts and two corrected lines, at tSENSE
       2, 3 and 15 with other pulse widths, RREADY always high at tSENSE 3
     -

The ladder steps of rand_damage and the retry tests keep their codes between the verify
references. A retry may sense a row that a program has just written, and a code past the verify
margin then reads many cells wrong, which the code can miscorrect into OKAY with wrong data (the
reference decoder does the same).

Line-buffer copy of an uncorrectable line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read that needs the macro takes a copy of its line's youngest entry at grant, and when the copy
holds every byte of each 8-byte word that the read's beats address, the read completes with OKAY
and the copy's data even though its sense is uncorrectable. It still counts, logs the line and sets
UNCORR_READ. The scoreboard accepts SLVERR for any read of a bad line, since it cannot tell which
bytes were in the entry at grant, so this test checks every response itself. It is listed for both
builds.

.. list-table:: Line-buffer copy test
   :header-rows: 1
   :widths: 18 42 40

   * - Test
     - Stimulus
     - Checks beyond the scoreboard
   * - lbcopy_uncorr
     - ``MAP_SYNC``, ``GAP_INTERVAL`` 1, ladder at reset; per bank, a line with two odd errors and a
       whole-line write to another line whose gap move is left unacknowledged. Held partial writes
       to the bad line: one beat of 0x0123456789ABCDEF to word 1, read with one beat about three
       cycles after WLAST; then words 2 to 5, word 0 in 2-byte beats and bytes 56 to 59 in one
       4-byte beat. Eleven more reads, six over whole words only (INCR, WRAP, 1-, 2- and 4-byte
       beats) and five over word 6 or 7 (unwritten or partly written) or the whole line
     - OKAY with the copy's data, or SLVERR and zero data, as the words decide; one sense per read;
       after each read the four counters as the reference decode of the row gives them,
       UNCORR_READ and one log entry of the line's address; after ``MAP_ACK`` B SLVERR for the four
       writes, FILL_FAIL, no count or log entry for the fill read and the row unchanged

Gap moves and maintenance
~~~~~~~~~~~~~~~~~~~~~~~~~

These tests drive the wear leveler's gap moves, the patrol, refreshes, in-place rewrites and
migrations. Where a test can tell when the hardware changed the map (a directed move after a
write, with ``MAP_SEQ`` polled), the reference model applies the move itself
(``lzf_txn_gap_move``), so the START and GAP that software reads are compared with the
specification's rule and not with the block. ``scan_map`` then checks the bijection of the model's
map over all 32,768 logical lines (``lzf_txn_map_check``: every line on its own row, none on the
gap row) and decodes every line the test touched at its row. The testbench logs every macro
command taken (valid and ready), and the checks on rows and order read that log. A patrol visit is
a sense with the read references (every ``REF_TABLE`` entry is at its reset value), a job command
is a pulse or a sense with other references, and a refresh of slot S shows as the patrol's sense of
S, a save (job commands on the gap row), the restore's read of the gap row and job commands on S.

.. list-table:: Gap move and maintenance tests
   :header-rows: 1
   :widths: 18 42 30 10

   * - Test
     - Stimulus
     - Checks beyond the scoreboard
     - Review
   * - gap_move_walk
     - START 32,767, GAP 4, ``GAP_INTERVAL`` 1, lines on slots 0 to 11 and 32,752 to 32,768;
       twelve whole-line writes (every third to the next line to move), each followed by its move,
       through the wrap at GAP 0 (START to 0) and on from GAP 32,768 (``+MOVES=n`` for more)
     - after each move ``MAP_SEQ`` one up, START and GAP as the model predicts, MAP_CHANGE and
       ``irq``, no pulse outside the written line's row and the old gap row, map scan
     - R6
   * - move_off
     - ``GAP_INTERVAL`` 5, three programs, then 0 and twelve programs, then 5 again and two
       programs
     - no move at interval 0, and the count kept: the move comes with the fifth counted program
     -
   * - write_to_moving_line
     - ``GAP_INTERVAL`` 1; a write to another line makes the move of slot GAP-1 due, and at the
       move's first pulse a whole-line (then a half-line) write to the moving line
     - before its B only the new row is pulsed, B OKAY, the line translates to the old gap row,
       which decodes to the new (merged) data
     -
   * - read_during_move
     - reads of the line of slot GAP-1 offered continuously, up to three open, while a write makes
       its move due
     - no read sense of the new row before the move's last command there and none of the old row
       after it, reads on both sides, data by the scoreboard
     -
   * - move_uncorrectable_source
     - the line of slot GAP-1 has two odd-bit errors, a two-step ladder, a write makes its move due
     - three senses of the source, the new row holds exactly the sensed levels, no log entry and no
       cause but MAP_CHANGE, SLVERR on a host read, OKAY and good data after a whole-line write
     -
   * - move_map_sync
     - ``MAP_SYNC``, ``GAP_INTERVAL`` 1; after the first move a whole-line and a half-line write,
       while a handler reads the map over APB and 36 lines over AXI; then ``MAP_ACK`` twice
     - ``MAP_HOLD``, no pulse and no B while held, handler reads within tSENSE+5, no second move
       before the acknowledge, then one move after each program
     - S2
   * - rand_map_moves
     - rand_map with ``GAP_INTERVAL`` 2 to 4 and software's copy of the map taken before the
       region formats change
     - at least one move, map scan through the live map
     -
   * - scrub_patrol
     - START 100, GAP 5, slots 3, 9 and 200 retired, ``SCRUB_IDLE`` 3, no refresh; 300 visits,
       then ``SCRUB_PAUSE``. ``+FULL_PASS`` follows a whole pass (tSENSE 2)
     - visits in slot order from slot 0, the gap left out, retired slots at their spares, at least
       SCRUB_IDLE + tSENSE + 1 cycles apart, none while paused, no pulse, no counter, no map change;
       with ``+FULL_PASS`` the pass starts again at slot 0
     -
   * - scrub_refresh_bits
     - ``REFRESH_BITS`` 2; lines with one odd and one even error, two even errors, one even error
       and one odd error
     - the first two saved to the gap row and restored in that order, two map changes each, read
       clean afterwards; the others untouched and still corrected; START and GAP unchanged
     - S6
   * - scrub_uncorr
     - a line with two odd errors at slot 3, one even error at slot 5, ``REFRESH_BITS`` 1, a
       two-step ladder
     - three senses and no pulse at slot 3, levels unchanged, SCRUB_UNCORR alone and ``irq``, the
       line address logged, no error counter, slot 5 refreshed after it, SLVERR for a host read
     - R10
   * - scrub_age_refresh
     - ``EPOCH_SHIFT`` 12, AGE_THRESH 16, 32 and 200; AGE0 250, AGE1 40, AGE2 0xFFFE; data lines
       in regions 0 and 1 aged 50 s under a drift coefficient of exactly 0.11 (level 10 outside the
       verify band, inside the read band), model time running at 20 us a cycle; an uncorrectable
       line in region 0
     - every slot of region 0 but the bad one rewritten and nothing in region 1, 2,046 map changes,
       aged cells fresh in region 0 and still drifted in region 1, AGE0 equal to the epochs since the
       pass began, AGE1 counting on from 40, AGE2 at 0xFFFF, SCRUB_UNCORR
     - S1, R10
   * - scrub_host_en_clear
     - slot 100 retired to spare 0, which holds a newer version than row 100; reset; 4,000 cycles
       with ``HOST_EN`` clear and the patrol unpaused; restore; ``HOST_EN`` cleared during the save
       job of a refresh
     - no macro command while clear, the newer version read back, a map write refused while BUSY,
       REWRITE set by the finished save, no restore until ``HOST_EN`` is set, then the restore
     - S3
   * - scrub_host_latency
     - ``PAUSE_READS`` 0; 200 reads of clean lines at random times while the patrol runs
       (``SCRUB_IDLE`` 4), then
       ``REFRESH_BITS`` 1 with one corrected bit in lines ahead of the patrol and a read 0 to 160
       cycles after each save's first pulse on the gap row
     - first beat within tSENSE+5 of the handshake; AR accepted within tSENSE+40 cycles of
       ARVALID, also behind a patrol visit of a t=2 line (at least 10 such reads); behind a save
       the read's sense is the first command after the save's last verify sense (cycle c), the
       handshake by c+tSENSE+13 and the first beat by c+2 tSENSE+18 (at least 12 such reads)
     -
   * - migrate_mixed
     - region 0 named for migration; lines at t=2 and an uncorrectable line; midway through the
       pass the host reads every line, writes one whole and two in part
     - the written lines at t=4 at once and a line not yet reached still at t=2; at the end
       MIGRATE clear, MIGRATE_DONE and ``irq``, every line at t=4 but the bad one, left as it was,
       map changes odd and two per rewritten line
     - R10
   * - migrate_by_wear
     - ``MIGRATE_WEAR`` 1, WEAR_THRESH0 0x1000, PCOUNT1 0xFFF; one program in region 1 while the
       patrol is in region 0
     - REGION1 set to FORMAT and MIGRATE in one map change, the next program at t=4, the region
       migrated by the patrol (2,048 map changes in all), region 0 untouched
     -
   * - migrate_off
     - ``MIGRATE_WEAR`` 4 (instance 0) and 7 (instance 1), wear thresholds 0x10, 0x20 and 0x40,
       PCOUNT1 0x3A; twelve programs in region 1 with the patrol running; then software names
       region 1 and the patrol passes it
     - REGION1 0, ``MAP_SEQ`` 0, no MIGRATE_DONE and the lines at t=2 while PCOUNT1 counts past
       WEAR_THRESH2; after the naming the next program at t=4, MIGRATE cleared with
       MIGRATE_DONE, every line at t=4 and read back, region 31 worn by the saves still at t=2,
       map scan
     -
   * - read_behind_move
     - ``PAUSE_READS`` 0, ``GAP_INTERVAL`` 1, GAP 40; 24 whole-line writes per controller, each
       with a read of a clean line 0 to 240 cycles after the write's first pulse
     - the read's sense is the first command after the program's last verify sense (cycle c) and
       comes before the move; handshake by c+tSENSE+13, first beat by c+2 tSENSE+18 and within
       tSENSE+5 of the handshake; at least a third of the reads behind the program; START and
       GAP after each move, map scan
     -
   * - rewrite_reset
     - ``MAP_SYNC``, ``REFRESH_BITS`` 2; reset after the save of slot 3 before ``MAP_ACK``; reset in
       the first pulse of the restore of slot 6 after ``MAP_ACK``; the saved map restored each time
     - no pulse on slot 3 before the acknowledge; after each restore the first command reads the gap
       row, REWRITE clears, both rows read clean and every line reads back
     - S6
   * - write_during_rewrite
     - a whole-line write to slot 3 during its save (no ``MAP_SYNC``), a half-line write to slot
       200 between its save and its restore (``MAP_SYNC``)
     - B after the restore (``MAP_SEQ`` 2), no pulse on slot 200 before ``MAP_ACK``, both rows hold
       the new data clean
     - S6
   * - rand_scrub
     - rand_traffic on both controllers with the patrol running (``SCRUB_IDLE`` 8,
       ``REFRESH_BITS`` 1), two correctable lines per set, idle gaps between bursts
     - at least one refresh per controller
     -

Retry races and macro stalls
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests take the rule of the ordering table for a retry across a program, a macro that
holds ``mac_ready`` low while it is idle, and retries of reads that wait behind up to seven open
reads. Both controllers run the same stimulus on their own lines.

.. list-table:: Retry race and macro stall tests
   :header-rows: 1
   :widths: 18 42 40

   * - Test
     - Stimulus
     - Checks beyond the scoreboard
   * - retry_race
     - 4 to 8 ladder steps whose codes lie past VERIFY_LO or VERIFY_HI (r1 19 or 20 with r2 27
       to 37, or r1 24 to 26 with r2 43 to 52) but between the level means, so a preloaded line
       reads the same at every step; per round an odd-uncorrectable line, a read of it, and a
       whole-line write issued 0 to 24 x (steps + 1) cycles after the read's first sense
     - the codes of every sense of the row by the read follow the ladder, and the first sense
       after a program of the row completed is at step 0; an OKAY read returns the new line;
       rounds with a program between two attempts are counted, and a run with none fails
   * - rand_mac_ready
     - three phases of 250 random requests per controller with 8% error bursts, lines made
       clean, correctable or odd-uncorrectable before each phase, two ladder steps inside the
       verify references; both macro models open ready-low windows of 0 to 20 cycles in 3% to
       17% of their idle cycles (``+MAC_READY_STALL`` overrides)
     - no transaction open for 20,000 cycles without a completion; a command that waits for
       ``mac_ready`` keeps ``mac_cmd_valid`` and its fields until it is taken, and valid is low in
       the cycle after (checked at the pins in every test, and by the macro model); a run in which
       no command waited fails
   * - slots_retry
     - eight ladder steps, step k raising r1 by k; lines aged under uniform drift in the macro
       model so that they decode first (clean, or with one odd error corrected) at step 1, 2, 3
       or 8; programs held with four full line-buffer entries; 32 rounds of 8 to 10 reads on
       random IDs, one per position 0 to 7 of a failing read and variant. At positions 1 to 7
       the failing read comes after a head read of one ID that climbs all eight steps and
       one-beat clean, corrected or hit reads on that ID, and it takes the head's ID or
       another. Clean, corrected, hit and more failing reads fill the round, with RREADY at 50%
       in a third of the rounds
     - the failing read of each round finds exactly its position's count of reads open at its
       AR, and every count 0 to 7 is reached on both controllers; a failing line is sensed with
       the codes of steps 0 to its step in order and returns its data OKAY, a clean or corrected
       line is sensed once at step 0, a line-buffer hit never; eight reads open at once; every
       read completes, none waiting 20,000 cycles; the aged lines are rewritten and read back
       with one sense

slots_retry cannot hold reads open with RREADY low, because a read that needs a sense is
accepted only when R will be free when its data arrive. The reads behind the head wait for it in
their slots instead, and they are one beat long so that the beats queued for R stay short and
the failing read is still accepted while the head climbs the ladder. Which slot a read takes is
not visible at the ports, so the test covers every count of open reads ahead of a failing read.
The bus model hands each R burst to the oldest open read of its ID, and the reads of a round
have distinct lines, so a burst out of AR order shows as wrong data or a wrong RLAST.

The ladder codes of retry_race are chosen so that only a fresh row misreads. A preloaded cell
sits at the mean of its level, and every code lies between two means, so the old line shows the
same two odd errors at every step. A programmed cell is spread inside its verify band, and codes
past the band cut through it: r1 at 24 to 26 reads a few percent to a third of the level-01
cells as 10 (odd bit), and r2 at 43 to 52 reads part of the RESET cells as 01 (even bit). An
odd half with three or more such errors is miscorrected about half the time. On the RTL before the
restart was built, which keeps the ladder step across the program, seeds 1 to 25 all showed the
stale step, 5 to 13 times per seed, and 17 of them also OKAY reads with wrong data. With the
restart, the same seeds pass.

Power states
~~~~~~~~~~~~

Light sleep is not visible at the pins, so the tests that need to know when the block sleeps set
PD_EN and take the rise of ``mac_power_down`` as the entry. A port monitor follows, in every test,
the open AXI transactions and the last busy cycle (AR or AW valid, a transaction open, a macro
command, a pulse or a current request) and checks:

* ``mac_power_down`` rises only with no transaction open, no request and no pulse, and at least
  SLEEP_IDLE cycles after the last busy cycle;
* while it is high there is no macro command, no pulse and no AR, AW or W handshake;
* the first command taken after it falls (also by a reset) comes at least T_PWRUP cycles later,
  with ``mac_ready`` high, and the macro model checks the same against its own T_PWRUP even when
  the test gives ready back early (``set_pwrup_ready``);
* it falls in the instant of a reset.

The tests of ``tb_top_tests_power2.svh`` add the power-up wait rule at the port. From f, the first
cycle with ``mac_power_down`` low after a power-down (or the cycle after the first with ``rst_n``
high after a reset), to u + 1, where u is the first cycle at or after f + T_PWRUP with
``mac_ready`` high, ``mac_cmd_valid`` must be low in every cycle.

.. list-table:: Power state tests
   :header-rows: 1
   :widths: 18 42 40

   * - Test
     - Stimulus
     - Checks beyond the scoreboard
   * - sleep_during_verify
     - a whole-line write; SLEEP_EN and PD_EN set at the first verify sense after its first
       pulses; SLEEP_IDLE 48, 16, 200 and 100; then a read of the line
     - power-down after the B response, within SLEEP_IDLE plus 8 cycles of the last busy cycle;
       the read wakes the block and returns the new line
   * - sleep_wake_ar, sleep_wake_aw
     - SLEEP_IDLE 32; light sleep and power-down in turn, T_PWRUP 16, 40, 5 and 24 with the
       macro ready after 16, 3, 30 and 24 cycles; a read (or a write, with W early at times)
       0 to 40 cycles after the entry
     - no AR (AW) handshake in the first cycle of ARVALID (AWVALID); power-down falls in the
       cycle after the valid rises; for reads the first beat within tSENSE+5 of the handshake,
       and within tSENSE+6 of the valid from light sleep or max(T_PWRUP, macro ready) + tSENSE + 7
       from power-down; wake and response times are printed
   * - power_down_pwrup
     - SLEEP_IDLE 20, PD_EN set from Run or in light sleep; T_PWRUP 16, 60, 2, 0 and 33 with the
       macro ready after 16, 4, 25, 6 and 33 cycles; 20 to 220 quiet cycles powered down, then a
       wake by AR, by AW, by clearing SLEEP_EN or by clearing PD_EN
     - power-down within 3 cycles of PD_EN set in light sleep, high while nothing happens, low
       within 3 cycles of SLEEP_EN or PD_EN cleared and not again; the first command waits for
       both T_PWRUP and ready
   * - sleep_patrol_wake
     - patrol on, SCRUB_IDLE 400, SLEEP_IDLE 40, PD_EN, no traffic for 3,200 cycles
     - at least three power-downs each ended by a patrol command within 200 cycles of the fall
   * - sleep_apb
     - EPOCH_SHIFT 6, powered down; 20 rounds of register reads and writes (a refused START
       write among them), then 20 epochs asleep
     - no wake, every read and every non-map write done in its first access cycle, AGE0 to
       AGE3 advance by the elapsed epochs within one
   * - reset_in_sleep
     - each controller reset in light sleep and while powered down, with a non-default map
     - as reset_mid_traffic: an AR and an AW valid in the first cycle after the reset get
       SLVERR, the map is restored and every line reads back
   * - power_down_mac_ready_early
     - SLEEP_IDLE 20; twelve power-downs with T_PWRUP 16, 40, 24, 8, 60 and 16 and the macro
       ready after 3, 1, 10, 2, 5 and 0 cycles; a wake by AR, by AW or by clearing PD_EN, then
       twelve random requests
     - the power-up wait rule below, the macro ready early in every wait, the first command at
       least T_PWRUP + 2 cycles after the fall; no AR or AW handshake from the fall f to the
       first cycle at or after f + T_PWRUP with the macro ready, and an AR or AW held in at least
       one wake
   * - mac_ready_power_down
     - SLEEP_IDLE 24; the macro drops ready for up to 20 cycles at random while idle (25% a
       cycle, 100% across half of the wakes); ten rounds of traffic, power-down and a wake by AR
       or AW
     - entry within SLEEP_IDLE plus 8 cycles of the last activity; the power-up wait rule; at
       least one entry with ready low in the idle window before it and one wait that ready
       stretched past T_PWRUP
   * - mac_ready_reset
     - non-default map, random traffic; three resets per controller, each asserted inside a
       ready-low window of the macro, with windows of up to 30 cycles across the power-up wait
     - the power-up wait rule from the first cycle after reset; every reset with ready low and at
       least one wait stretched past T_PWRUP; the map restored and every line read back
   * - sleep_during_fill
     - half-line writes with random strobes; SLEEP_EN and PD_EN set as the fill read is taken;
       SLEEP_IDLE 40, 16, 120 and 64
     - the request before the program's first pulse; B OKAY, power-down after it within
       SLEEP_IDLE plus 8 cycles; the merged line read back after the wake
   * - sleep_during_patrol
     - ``REFRESH_BITS`` 1, slot 6 with one corrected bit; SLEEP_EN and PD_EN set (and
       ``SCRUB_IDLE`` raised to 600) as the patrol senses slot 6
     - save pulses on the gap row after the request and the restore before power-down, which
       comes within SLEEP_IDLE plus tSENSE+21 cycles of the restore's last command;
       REWRITE.VALID clear and ``MAP_SEQ`` 2 while asleep; slot 6 clean, lines read back, map
       scan
   * - sleep_during_map_hold
     - ``MAP_SYNC`` with ``MAP_ACK`` one ahead; two whole-line writes and a half-line write,
       then SLEEP_EN and PD_EN and a read of another line
     - STATUS BUSY and MAP_HOLD at the request, the read served, no B and no power-down over
       4 SLEEP_IDLE + 100 cycles; after ``MAP_ACK`` every B OKAY, power-down, the lines read
       back after the wake
   * - idle_activity
     - (above) rerun as the clock gates land
     -

sleep_patrol_wake stays in ``dv/tb/known_failing.txt`` until the patrol lands. The Power states
section puts the first beat after a wake from light sleep in cycle w + tSENSE + 5, one cycle
before the handshake-to-beat time of Acceptance and timing allows (handshake in w + 1, beat
tSENSE + 5 later); the tests hold the block to the latter. ``make test-long`` runs more seeds of the tests
of this section and of the retry and stall tests (``dv/tb/long_tests.txt``), three at a time.

Corner cases and invariants
---------------------------

The requirements name three invariants and five corner cases. The table gives, for each, how the
testbench checks it and the top-level tests that drive it. The first two invariants are checked
in every test, and so is part of the third (no two touched lines on one row), so the tests named
for them are those that push hardest against them.

.. list-table:: Requirements' invariants and corner cases
   :header-rows: 1
   :widths: 22 46 32

   * - Requirement
     - Check
     - Tests
   * - A read returns the last acknowledged write or reports uncorrectable
     - The scoreboard checks every byte of every R beat against the model's write history (see
       `Reads and writes`_), and SLVERR only where the test made the line bad. The end-of-test scan
       decodes every line the test touched at its translated row.
     - every test; most directly rand_traffic, r3_read_during_program, retry_across_write,
       read_during_move, write_to_moving_line, write_during_rewrite, retry_race,
       retry_after_move, retry_after_rewrite, rand_scrub_map_sync, reset_mid_traffic
   * - Current in flight never exceeds the grant
     - Every cycle, the units of a pulse (cells of its mask times the weight of its kind) are
       compared with that controller's grant, and the sum over both controllers with the budget
       (see `Current`_). The current checker (``lzf_cur_chk``) asserts the same inside the
       scheduler, and ``make formal`` proves it for the scheduler alone.
     - every test that programs; most directly budget_stress, weights_verify, reset_mid_pulse,
       flip_random, rand_traffic
   * - The map stays a bijection through gap moves and retirements
     - ``scan_map`` runs the model's map check over all 32,768 logical lines (each on its own row,
       none on the gap row) after the model has taken the live map registers or predicted them,
       and decodes every touched line at its row. The end-of-test scan finds no two touched lines
       on one row. The wear leveler's checker compares translations with its own model, and
       ``make formal`` proves the bijection for the unit.
     - gap_move_walk, rand_map_moves, move_retires_gap, move_passes_patrol, retry_after_move,
       rand_scrub_map_sync, patrol_retired_slot, patrol_retires, restore_retires,
       patrol_write_fail, move_write_fail
   * - One visible and one invisible stuck cell in the same subblock
     - The subblock is flipped, the second write leaves exactly one residual even bit, and the
       stored flags, the residual log entry and RESID_TOTAL_EVEN match the flip model
       (``lzf_flip_expect``).
     - flip_visible_invisible; flip_random (random stuck sets)
   * - A host write to the line the gap is moving through
     - The write waits in the line buffer, only the move's new row is pulsed before its B, B is
       OKAY, and the line translates to the old gap row, which holds the new (merged) data.
     - write_to_moving_line (whole and half line); rand_map_moves (random)
   * - A sleep request during verify
     - SLEEP_EN and PD_EN set between two verifies of a program. Power-down waits for the job, its
       B and SLEEP_IDLE idle cycles, B is OKAY, and a read wakes the macro within T_PWRUP and
       returns the line.
     - sleep_during_verify
   * - Retry-ladder exhaustion
     - A read uncorrectable at every step senses the row once per step with that step's codes
       (saturated at 0 and 63) and gets SLVERR with zero data on every beat and UNCORR_READ. With
       no steps its address is logged. A fill read that exhausts the ladder fails its writes with
       FILL_FAIL, a patrol visit leaves the line and logs it with SCRUB_UNCORR, and a move copies
       the sensed levels.
     - retry_ladder, ladder_saturate, telemetry, fill_ladder, scrub_uncorr,
       move_uncorrectable_source
   * - A region holding lines of both formats mid-migration
     - Mid-pass, the rows behind the patrol are still at t=2 and those it passed at t=4, and host
       reads of both return the data. Writes are programmed at t=4 at once. The migration ends
       with MIGRATE clear and MIGRATE_DONE after the first complete pass that began with MIGRATE
       set, with every line at t=4 but an uncorrectable one.
     - migrate_mixed, migrate_during_patrol, migrate_by_wear

Maintenance corner tests
~~~~~~~~~~~~~~~~~~~~~~~~

These tests (``dv/tb/tb_top_tests_corner.svh``) take the cases where maintenance jobs meet each
other, a retirement or a host retry. Each runs on both controllers at once, with their own
values, and each checks in the test that its corner happened, so that a run which misses it
fails. They read the command log of `Gap moves and maintenance`_.

.. list-table:: Maintenance corner tests
   :header-rows: 1
   :widths: 18 40 42

   * - Test
     - Stimulus
     - Checks beyond the scoreboard
   * - move_retires_gap
     - ``GAP_INTERVAL`` 1, GAP 300 (instance 1: 9,000, RETIRE0 already valid); a stuck cell with a
       wrong odd bit in the gap row for the line that the next move copies into it; one write,
       then a second
     - one map change (MAP_SEQ 1) with MAP_CHANGE and RETIRE, no WRITE_FAIL; GAP one lower,
       SPARE_PTR one up, the lowest free entry holding the old gap slot and the spare; pulses on
       the gap row and the spare, none on the source; the line read from the spare; the second
       move retires nothing; map scan after each
   * - patrol_retired_slot
     - slot 6 (instance 1: 9) retired to a spare holding a line with one odd and one even error,
       another retired slot with a clean line, stale lines in both slots' own rows,
       ``REFRESH_BITS`` 2; then tSENSE 2 and ``SCRUB_IDLE`` 0 for a second pass after slot 32,768
     - visits in slot order with the retired slots at their spares; the spare saved to the gap
       row and restored to the spare, in that order, and clean after; two map changes, REWRITE
       reading the slot with VALID clear; the clean spare untouched; no command on either slot's
       own row; table and SPARE_PTR unchanged; map scan. In the second pass the same visit order
       and spares, still no command on the slots' own rows, table and SPARE_PTR unchanged, the
       lines read back and a map scan
   * - migrate_during_patrol
     - tSENSE 2, ``SCRUB_IDLE`` 1. Instance 0: ``MIGRATE_WEAR`` 1, PCOUNT0 0xFFF, a write in region
       0 once the patrol has passed slot 400. Instance 1: ``HOST_EN`` cleared and REGION1 set to 3
       once it has passed slot 1,424. Host reads and writes mid-pass
     - the start fell 400 to 699 slots into the region; mid-pass formats as above, both
       present; MIGRATE still set after that pass; it clears only after the patrol came round a
       lap, with MIGRATE_DONE, every sampled slot of the region at t=4, another region unchanged,
       at least 2,000 map changes; map scan
   * - move_passes_patrol
     - ``GAP_INTERVAL`` 1, the patrol paused 10 to 14 slots below the gap (160, instance 1: 2,700);
       moves carry the gap to three below the patrol's next slot (instance 1: onto it); the patrol
       resumes
     - the visits after the moves follow the slot order of the moved map from where the patrol
       stopped; each line's visits over the window equal the prediction: on instance 0 one line
       (carried from behind the patrol into its next slot) twice, on instance 1 none; no line
       skipped
   * - rand_scrub_map_sync
     - rand_scrub with ``MAP_SYNC`` and the map keeper, eight lines over the first 230 slots,
       ``SCRUB_IDLE`` 4, ``REFRESH_BITS`` 1, four fresh single errors between bursts
     - every restore starts after MAP_ACK was written covering its save (change 2k-1 for save
       k); saves equal restores, at least two, at least one restore waited for MAP_ACK and one
       saved copy held a valid REWRITE; MAP_SEQ equal to two per refresh; MAP_HOLD clear at the
       end; map scan through the live map
   * - retry_after_move
     - a two-step ladder, drift 0.11 and the line of slot GAP-1 aged 1,000 s so that it decodes
       only at step 2; a read of it, and a write to another line 0 to 9 cycles after its first
       sense (every third round up to 39); six rounds
     - attempts before the move at steps 0, 1, ...; none on the old row after the move; after the
       move exactly one attempt, at step 0, on the new row; the read OKAY with the line; a round
       with the move between two attempts counted, and each controller must have one; map scan
   * - retry_after_rewrite
     - ``MAP_SYNC``, ``REFRESH_BITS`` 1, the same ladder and an aged line with one corrected bit at
       step 2 at slots 30, 60, 90 and 120 (instance 1: 45 to 135); after its save, a read of it, and
       MAP_ACK written 0 to 11 cycles after the read's first sense
     - REWRITE after the save; attempts before the restore at steps 0, 1, ...; after the restore
       exactly one attempt, at step 0; the read OKAY with the line, the row clean; each controller
       must have one round with the restore between two attempts; map scan

The specification lets a gap move that passes the patrol carry a line that the patrol has already
visited into a slot ahead of it (and a move across the wrap carry one behind it), because the
patrol goes by slot. move_passes_patrol holds the block to that rule rather than to a lap in which
every line is visited exactly once. In retry_after_move a race needs the write's program to be
granted while an attempt decodes. In a traced run of 24 rounds every round with the write within 9
cycles of the first sense raced, and none with 11 or more did.

``make test-long`` runs seeds 2 to 6 of rand_scrub_map_sync, retry_after_move and
retry_after_rewrite and seeds 2 and 3 of move_passes_patrol. All of them passed, with two to five
refreshes per controller in rand_scrub_map_sync, four to six of six rounds racing in
retry_after_move and every round racing in retry_after_rewrite. At first rand_scrub_map_sync failed on seeds 2, 5 and 6 with SLVERR on lines the
model held good: the test added fresh errors to lines that still had one, so two odd errors made a
line uncorrectable. The test was at fault, and it now adds errors only to lines that read clean.

Maintenance jobs that retire or fail
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests (``dv/tb/tb_top_tests_retire.svh``) give a patrol save, a restore and a gap move a
destination row with stuck cells over the retirement limit, with a spare left or with none. Each
runs on both controllers with their own values and fails if its job did not reach the outcome it
was written for. Stuck cells with wrong odd bits leave one residual odd bit each (``RETIRE_ODD``
0), and stuck sets from ``stick_even_residual`` leave two even bits (``RETIRE_EVEN`` 1). The save
tests refresh slot 5 (instance 1: 7) with one odd and one even error at ``REFRESH_BITS`` 2, and the
restore tests slot 6 (instance 1: 9) with one even error at ``REFRESH_BITS`` 1.

.. list-table:: Retiring and failing maintenance jobs
   :header-rows: 1
   :widths: 18 40 42

   * - Test
     - Stimulus
     - Checks beyond the scoreboard
   * - patrol_retires
     - stuck cells in the gap row for the saved line: one wrong odd bit with the reset GAP,
       instance 1 two even bits with GAP 40 and RETIRE0 already valid; a write to the line after
       the refresh
     - save pulses on the gap row, rerun on the spare, restore read from the spare and never from
       the gap row, then the program of the slot; MAP_SEQ 2, REWRITE reading the slot, GAP
       unchanged, SPARE_PTR one up, the lowest free entry holding the gap slot and the spare;
       MAP_CHANGE and RETIRE only, no residual entry, empty error log; the slot clean; reads of
       every line, B OKAY for the write; map scan
   * - restore_retires
     - one stuck cell with a wrong odd bit in the slot's row from the start; instance 1 with
       RETIRE0 already valid
     - the save into the gap row, the restore's read of it, its program of the slot and the rerun
       on the spare in that order; MAP_SEQ 2, REWRITE reading the slot, SPARE_PTR one up, the
       lowest free entry holding the slot and the spare; MAP_CHANGE and RETIRE only, no residual
       entry; the line read from the spare; map scan
   * - restore_retire_map_sync
     - as restore_retires with ``MAP_SYNC``: the cell gets stuck after the save, a write to the
       line is issued, MAP_ACK 1, and MAP_ACK 2 after the retirement
     - no pulse on the slot before MAP_ACK 1; REWRITE valid after the save; after the restore
       MAP_HOLD, RETIRE and the write still open; then B OKAY with the write programmed on the
       spare and read back. Known failure, see below
   * - move_write_fail
     - ``SPARE_PTR`` 64, ``GAP_INTERVAL`` 1, GAP 300 (instance 1: 9,000); stuck cells with wrong odd
       bits in the gap row for the moved line, one (instance 1: two, past the code); one write
     - the write B OKAY; one map change with START and GAP as the model moves them, no spare
       pulsed and the table empty; MAP_CHANGE, WRITE_FAIL and RESIDUAL, a residual entry for the
       moved line; the moved line read back, on instance 1 SLVERR with UNCORR_READ and its
       address logged; map scan
   * - patrol_write_fail
     - as patrol_retires with ``SPARE_PTR`` 64 (instance 1: 63, with the same stuck cells in spare
       63)
     - the save ends over the limit, on instance 1 after a rerun on spare 63; MAP_SEQ 2,
       SPARE_PTR 64, no entry (instance 1: the gap slot retired to spare 63); MAP_CHANGE,
       WRITE_FAIL and RESIDUAL (instance 1: also RETIRE); a residual entry within the code; the
       restore reads the failed copy and the slot reads clean after
   * - restore_write_fail
     - ``SPARE_PTR`` 64; one stuck cell from the start; instance 1 as restore_retire_map_sync with
       two stuck cells, past the code
     - no spare pulsed; MAP_SEQ 2, no entry; MAP_CHANGE, WRITE_FAIL and RESIDUAL with a residual
       entry; instance 0 reads the line's data from the slot, instance 1 gets SLVERR on every
       beat, UNCORR_READ and the address in the error log; on instance 1 no patrol sense of the
       next slots until software acknowledges the restore's change

The specification leaves the outcome of a write fail in a maintenance job to the general rule: the
job completes and makes its map change, and the line is as good as its residual. A save that fails
within the code is restored from the gap row as usual. A save that fails past the code would leave
an uncorrectable copy for the restore, which these tests do not try.

restore_retire_map_sync found a fault: the sequencer raised ``map_hold`` on its line-buffer
completion for a restore that retired its slot with ``MAP_SYNC`` set, while that completion was
not valid, and the sequencer checker's ``a_result_spares`` fired at the restore's done on both
controllers. The hold now comes only with a valid completion of a host program, and the test
passes. Under Verilator that assertion had been printed as an error while the run still ended with
PASS and exit status 0, because the runs continue past assertion errors
(``+verilator+error+limit+100``) and the verdict counted only the testbench's own errors. A
Verilator run whose log holds an error line now fails, for the unit testbenches too.

Patrol saves behind MAP_ACK
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every patrol visit may turn into a save, and a save programs the gap row. With ``MAP_SYNC`` set,
software's saved map can name that row as the home of a line, either through a REWRITE record or
as the source of a gap move it has not yet saved. So no patrol job starts while ``MAP_ACK`` differs
from ``MAP_SEQ``, and these tests (``dv/tb/tb_top_tests_maint2.svh``) check that rule and what it
protects. They run in both builds, on bank 0, and read the command log of `Gap moves and
maintenance`_. Nothing but the patrol uses the macro in the windows they watch, so any command
there is a patrol command.

The resets are placed at a fixed number of cycles after the map change that made ``MAP_ACK`` lag.
These were measured on the RTL before the rule, where the patrol saved in that window: the verify
point falls between the save's last verify sense and its completion, and the pulse point inside
one of its pulses. ``+LAG_RESET_AT=n`` moves the reset for another measurement. On that RTL all
three tests fail with seeds 1 to 4 in both builds, each with the data error below.

.. list-table:: Patrol saves behind MAP_ACK
   :header-rows: 1
   :widths: 18 40 42

   * - Test
     - Stimulus
     - Checks beyond the scoreboard
   * - patrol_lag_reset_verify
     - ``MAP_SYNC``, ``GAP_INTERVAL`` 0, ``SCRUB_IDLE`` 2, ``REFRESH_BITS`` 1, lines 0 and 1 with
       one odd error each. Software saves the map after the save job of slot 0 (REWRITE =
       {VALID, SLOT 0}) and acknowledges it, but not the restore. A reset 374 cycles after the
       restore, the saved map written back, ``HOST_EN`` and ``MAP_SYNC`` with the patrol running,
       a read of line 3 at once
     - no command from the save to ``MAP_ACK`` 1 and from the restore to the reset; after it the
       first command senses the gap row, REWRITE.VALID clear, ``MAP_HOLD``, and no command but the
       host reads (at least 400 cycles) up to the ``MAP_ACK`` write, line 0 read with its own data
       while held. After ``MAP_ACK`` the patrol senses slot 0 within 60 cycles and
       refreshes slot 1 (MAP_SEQ 2 and 3), both rows clean, lines 0 to 7 read back OKAY. On the
       RTL before the rule line 0 read wrong data with OKAY
   * - patrol_lag_reset_pulse
     - as patrol_lag_reset_verify with the reset 188 cycles after the restore
     - as patrol_lag_reset_verify. On the RTL before the rule line 0 read SLVERR
   * - patrol_lag_move
     - ``MAP_SYNC``, ``GAP_INTERVAL`` 1, line 5 with one odd error, the map saved before a
       whole-line write to line 10, whose move copies the last line of the bank into the gap slot
       (MAP_SEQ 1, ``MAP_ACK`` 0). ``SCRUB_PAUSE`` cleared, a reset 304 cycles later, the saved map
       written back
     - START and GAP after the move as the model moves them; no command between the unpause and
       the reset; after it the last line read OKAY with its own data from its old slot, lines 0
       to 11 read back. On the RTL before the rule the last line read SLVERR

Write pausing cases from the ordering model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ordering model of write pausing found two cases in which a retry would be lent the macro while
the running job programs the retry's own row. The first is pause_retry_own_line in `Write-pausing
tests`_, and the second is pause_restore_retry below (``dv/tb/tb_top_tests_pause4.svh``). The
restore runs with ``PAUSE_READS`` 4 and a stream of clean reads of other lines, so that its pauses
are used, and the test reads a command log from the macro pins, in which the job's senses carry
the verify references and lent senses the read references.

.. list-table:: Write pausing tests from the ordering model
   :header-rows: 1
   :widths: 18 40 42

   * - Test
     - Stimulus
     - Checks beyond the scoreboard
   * - pause_restore_retry
     - both instances (slot S 3 at tSENSE 8, slot 6 at tSENSE 12): ``LADDER_STEPS`` 2,
       ``READ_RUN_LIMIT`` 1, ``REFRESH_BITS`` 1, line L of slot S aged under uniform drift so
       that steps 0 and 1 are uncorrectable and step 2 decodes with a corrected bit; the patrol
       saves S with ``PAUSE_READS`` 0; an AR of L at the save's first pulse on the gap row, and
       ``PAUSE_READS`` 4 from its handshake with two clean reads of other lines kept open;
       instance 0 issues a new AR of L once the restore has lent a read after a pulse, and
       instance 1 reads a second aged line as the restore starts
     - L's AR accepted after the save's last command; between the save and the restore's source
       sense only L's first attempt, at step 0 on slot S; no read sense of S between the
       restore's first and last command; reads of other lines lent in the restore after L's retry
       was due; after the restore one sense of S, at step 0, and L returned with OKAY; S reads
       clean, MAP_SEQ 2, REWRITE.SLOT kept; the save lent nothing and PAUSE_COUNT grew by the
       restore's lent reads. Instance 0: the new AR accepted after the restore's last command and
       after the retry's sense, no read lent once it has risen, one more step-0 sense of S, L's
       data. Instance 1: the second line's first attempt lent, its steps 1 and 2 only after the
       restore and after L's retry, reads lent while both retries waited, its data OKAY

The model's trace has the AR rise with the save's last verify, which the testbench cannot know in
advance, so the AR rises at the save's first pulse and waits through the save because lending is
off. A retry counts as due 36 cycles after its failed sense returned its levels, the corrected-read
budget at t=2. Its decode is not seen at the pins, so only reads lent after that count as lent
past the held retry. The second aged line's retry has to wait behind L's, because retries are
offered one at a time, oldest first. That it waits while new reads are lent also shows that L's
retry was pending in the restore.

Tests for coverage holes
~~~~~~~~~~~~~~~~~~~~~~~~

These tests were written for places in the RTL and bins of the covergroups that no other test
reached (``doc/coverage.rst``). They live in ``dv/tb/tb_top_tests_cov.svh``.

.. list-table:: Tests for coverage holes
   :header-rows: 1
   :widths: 18 42 40

   * - Test
     - Stimulus
     - Checks
   * - sleep_idle_zero
     - SLEEP_IDLE 0 with PD_EN, and SLEEP_IDLE lowered from 400 to 50 after 150 quiet cycles;
       each power-down left by a read or a write, on both controllers
     - power-down rises within a few cycles of the block falling quiet (SLEEP_IDLE 0 acts as 1)
       and of the lowering, not before; wake timing as in sleep_wake_ar; the data read back
   * - age_saturate
     - EPOCH_SHIFT 0 (an epoch step in every cycle), AGE0, AGE1 and AGE2 restored to 0xFFFF,
       0xFFFE and 0 with ``HOST_EN`` clear
     - AGE0 and AGE1 read 0xFFFF 100 cycles later, AGE2 has counted the cycles since its restore
   * - retry_recovers
     - eight ladder steps; aged lines (drift as in fill_ladder) that the region's codes find
       uncorrectable and r1 raised by 5 reads, one clean and one with an odd cell flipped; for
       each k from 1 to 8 the steps before k repeat the region's codes and step k on raises r1
     - both reads return their data OKAY after exactly k + 1 senses, the last two with the
       region's r1 and the raised one; the lines written afresh read back at step 0
   * - light_sleep_patrol
     - SLEEP_EN with PD_EN clear, SLEEP_IDLE 40, patrol on with SCRUB_IDLE 400, for 3,200 cycles,
       then SLEEP_EN cleared 100 cycles after the last visit
     - at least three patrol visits, ``mac_power_down`` never rises, a read afterwards returns
       its data

The tests below were added later for the remaining holes and for mutant row 28. They live in
``dv/tb/tb_top_tests_corner2.svh``, and each one checks that it reached its corner from what the
ports and the arrays show.

.. list-table:: Tests for the remaining holes
   :header-rows: 1
   :widths: 18 42 40

   * - Test
     - Stimulus
     - Checks
   * - restore_src_uncorr
     - ``MAP_SYNC`` set, REFRESH_BITS 2; the patrol saves slot 3 (one odd and one even error)
       and the restore waits for ``MAP_ACK``; two odd cells of the saved copy in the gap row are
       then inverted, and ``MAP_ACK`` is written
     - the restore senses the gap row and writes its sensed levels to slot 3 unchanged, so slot 3
       stays uncorrectable; REWRITE.VALID clear with SLOT 3 kept, ``MAP_SEQ`` 2, MAP_CHANGE the
       only cause, no log entry and no count; a host read then gets SLVERR and zero data, sets
       UNCORR_READ and logs the line; a whole-line write makes it good again
   * - flip_all_eight
     - one stuck cell per subblock with a wrong even bit, a whole-line write, on both controllers
       (t=2 and t=4)
     - the flip model gives flags 0xFF with no residual; B OKAY, the row decodes clean with
       flags 0xFF, no residual log entry and no cause; whole-line and random reads return the
       data
   * - flip_empty_write
     - every cell whose level differs between the line encoded with flags 0x00 and with 0x01
       stuck at its level for 0x01, on both controllers
     - flags 0x01 with no residual (flip model and the row); B OKAY; the data read back
   * - region_last_slot
     - START 0, GAP 100; line 1023 (slot 1024) with region 1 at t=4, and on the other controller
       line 32,767 (slot 32,768) with region 31 at t=4; whole and partial writes, reads
     - the line is stored in the next slot at t=4; only PCOUNT1 (PCOUNT31) counts the program;
       the data read back
   * - pcount_saturate
     - PCOUNT2 restored at 0xFFFFFF and PCOUNT3 one below, three programs in each region; then
       four times ``HOST_EN`` cleared during a program of region 2 and PCOUNT2 written as soon as
       BUSY falls
     - both counts read 0xFFFFFF; every restore reads back as written
   * - scrub_pass_host_en
     - region 0 named for migration and holding only t=4 lines; region 1 at age 250 (bucket 3,
       so its pass rewrites all) with every line uncorrectable; ``HOST_EN`` cleared and set again
       in the patrol's pass over each region; the patrol runs past slot 2,060
     - REGION0 keeps MIGRATE, no MIGRATE_DONE and ``MAP_SEQ`` 0; AGE1 is its restored value plus
       the epochs since, not the epochs of the pass; SCRUB_UNCORR and a full error log

Write-pausing tests
~~~~~~~~~~~~~~~~~~~

These tests live in ``dv/tb/tb_top_tests_pause.svh`` and drive instance 0. They watch its macro
port to follow the job: a sense with the VERIFY_LO or VERIFY_HI codes or a pulse is a job command,
the first verify pair of a row is its pre-read, a SET pulse after a RESET or partial-SET pulse
starts the second write, and a job command on a spare row is a rerun. Any other sense between two
job commands is a lent read, and it is counted under the phase of the command before it. Every
test checks that no read comes inside a verify pair or in the source part of a job, that at most
PAUSE_READS reads come before a job's verify sense since its last command unless the job waited
for a grant, and that the current request changes only while the grant is zero or by falling to
zero, never under a pulse. A gap that ends in a pulse may hold a current wait while the pulse group
is built, which the port does not show, so such gaps are not held to the count (pause_latency
prints how many reads they lent over it). Where a test reads PAUSE_COUNT, it must equal the lent reads counted at the port.

The latency bound is max(tSENSE + W + 2, 3 tSENSE + 16) from ARVALID rising to the AR handshake,
for reads whose ARVALID rises between the pre-read and the last command of a job. The wait is
measured from the first cycle with ARVALID high, so an AR taken in that cycle waited 0 cycles.

.. list-table:: Write-pausing tests
   :header-rows: 1
   :widths: 18 42 40

   * - Test
     - Stimulus
     - Checks
   * - pause_latency
     - at tSENSE 2, 8 and 15 with T_SET 4 and 64 (T_RESET 4, T_PSET 8): host programs one at a
       time of fresh lines, full and partial, a quarter with a random stuck-cell map that calls
       for flips and a quarter with a stuck odd bit that makes the job rerun on a spare (12 stuck
       maps per setting); PAUSE_READS alternating 1 and 4; single clean reads of a preloaded pool
       at random times, R always ready; programs go on until there are at least 40 and about 210
       reads have arrived in program parts
     - every such read accepted within the bound, every first R beat within tSENSE+5 of the
       handshake; at least 200 reads in program parts, one program with a second write and one
       with a rerun per setting; PAUSE_COUNT equal to the lent reads; the measured maximum is
       printed per setting
   * - pause_phases
     - a stream that keeps two ARs waiting, during a plain program, a program whose stuck cell
       flips subblock 2 and one whose stuck odd bit makes it rerun on a spare; the same three
       with PAUSE_READS 0
     - with lending on, reads lent in the pre-read, the SET, RESET and partial-SET rounds, the
       second write and the rerun, and at least one pause between two pulse groups of a phase
       with the request kept; STATUS.PAUSED seen during a lending job and clear after it; with
       lending off no read lent and PAUSE_COUNT unchanged; in both, B OKAY, the flip seen, the
       retirement entry and SPARE_PTR, the line read back and its flags at the end
   * - pause_own_line
     - a full program of line X, then in its program part a 4-byte store to X and, once its W is
       taken, a load of X: with no other reads, in a pause under a read stream, and with
       PAUSE_READS 0
     - the load completes before the program's B with no sense of the row, returns the 4 new
       bytes over the job's data (the model's rule for a line under program), and the line holds
       both writes afterwards
   * - pause_retry
     - LADDER_STEPS 2, a line made uncorrectable, read during the program part of a fresh line
     - the read senses three times and returns SLVERR with zero data, and at least one ladder
       step is a lent read (in the same or a later pause, both printed); PAUSE_COUNT counts the
       retries
   * - pause_off
     - PAUSE_READS 0, 24 programs one at a time (a third partial), single reads at random times
     - no read lent, every AR that rose between a job's first and last command taken after the
       last one, PAUSE_COUNT 0
   * - pause_cfg_change
     - three programs under a read stream at PAUSE_READS 4; after three to five lent reads
       PAUSE_READS is written to 1, after two more to 0
     - from three cycles after each write no pause exceeds the new limit and no read is lent at
       0; every job completes
   * - pause_throughput
     - 32 programs (a quarter partial, up to six open) beside single reads at random times, once
       with PAUSE_READS 4 and once with 0
     - prints the cycles per program and the reads served in each run (no target); reads lent
       with lending on

   * - pause_retry_own_line
     - tSENSE 15, ``LADDER_STEPS`` 1, line X preloaded with two odd-bit errors; an AR of X, and
       two cycles after its handshake a full write to X with early W, which is ready before X's
       decode fails, so X's program is granted with the retry pending; a read stream once the
       program has begun; then, with tSENSE 3 and ``GAP_INTERVAL`` 1, a gap move of a line Y
       with two odd-bit errors and one even-bit error (uncorrectable at every step, decoded through
       the solver) behind a program of another line,
       with two reads of Y open until after the move
     - X's row is sensed once with the read references before the program and not at all with
       them between the program's first and last command; the next sense of the row is the retry
       at step 0; reads are lent meanwhile (``PAUSE_COUNT`` rises); the read returns the written
       line with OKAY; a read of Y is lent after the move's last pulse, and after the move the new
       row is sensed as often at step 0 as at step 1, so every read of Y that reached it restarted
       its ladder, including one still in the decoder when the move completed

The ordering model planned pause_retry_own_line with three writes whose W beats are held to fill
the line buffer. AXI takes W data in AW order, so the write to X could not complete behind them,
and the test uses the long sense instead.

``+PAUSE_SENSE=n`` and ``+PAUSE_TSET=n`` restrict pause_latency to one setting, and
``+PAUSE_READS_TARGET=n`` changes its 200 reads.

Pausing of maintenance jobs, budget, power and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests live in ``dv/tb/tb_top_tests_pause2.svh`` and drive both instances. They log every
command the macro takes and split the log into job spans the same way: a span is the run of
verify senses and pulses on one row, a verify pair straight after another verify pair starts the
next job's pre-read, and a read sense between two commands of a span is a lent read, counted
under the phase of the pulse before it. A read sense right after a pulse of the job marks a pause
in the middle of the program part, which is where pause_maint, pause_sleep and pause_reset act.
The count of lent reads is checked only in the gaps that end in a verify sense, because a gap
that ends in a pulse may hold a current wait (for the grant, or for the next pulse group to be
built), in which the count does not limit lending and which the port shows only for the grant.
Where a test reads PAUSE_COUNT it must have grown by exactly the lent reads of its spans. A rerun
on a spare shows as a span of its own, so the reads between the two are not counted, and none of
these tests makes a job rerun.

.. list-table:: Pausing of maintenance jobs, budget, power and reset
   :header-rows: 1
   :widths: 18 42 40

   * - Test
     - Stimulus
     - Checks
   * - pause_maint
     - instance 0: GAP_INTERVAL 1 and a whole-line write, the gap row holding an old line; at the
       move's first pulse on the gap row a read of the moving line, then up to three reads of
       other lines waiting. Instance 1: the patrol
       (SCRUB_IDLE 4, REFRESH_BITS 2) saves slot 3, which has two corrected bits, one of them a
       cell of level 10 at 01, so that the restore runs SET, RESET and partial-SET rounds, into a
       gap row that holds an old line, so that the save runs all three as well; from
       the patrol's sense of slot 3 on, up to three reads of other lines waiting; at the save's
       first pulse a read of the line; once the restore has lent a read after a partial-SET
       pulse, a read of the line and one of another line behind it. Then a second damaged slot
       ahead of the patrol, and a read of its line during its restore's sense of the gap row
     - the move, the save and the restore each lend reads, the move in every pulse phase, the
       save and the first restore in their pre-read and in every phase; the read of the moving line is sensed from the source
       row inside the move and the read of the saved line from slot 3 inside the save, both
       accepted before the job's last command and returning the line's data; no read senses the
       slot inside either restore; the read of the line and the AR behind it are accepted only
       after the restore's last command, and the read of the second line rose before its
       restore's pre-read and is accepted only after its last command; START, GAP and the map
       scan after the move; STATUS.PAUSED during the restore; PAUSE_COUNT
   * - pause_tight_budget
     - budget 6 units, both instances program 16 whole lines (two writes open at most) while
       single clean reads of other lines come at random gaps of up to 40 cycles
     - every read whose ARVALID rose in a program part accepted within max(tSENSE + W + 2,
       3 tSENSE + 16) (40 at the reset timing) and its first beat within tSENSE+5; reads lent
       both in a grant wait and with the grant held; no request falls between two pulse groups of
       one round; the budget model's and the testbench's current checks; every B OKAY; at least 40
       reads in program parts; the longest wait is printed
   * - pause_progress
     - both instances program six lines, three in a t=4 region, on rows with random stuck-cell
       maps that call for flips and second writes (limits at what the code corrects, overshoot
       off), 12 programs one at a time, under a saturating stream of clean reads (eight open, no
       gap); PAUSE_READS 4 on instance 0 and 8 on instance 1
     - at most PAUSE_READS reads before each verify sense of a job, except where a read was lent
       in a grant wait; each program's span no longer than its own commands (tSENSE+1 per sense, the
       width plus 2 per pulse), its lent reads (tSENSE+1 each), its grant-wait cycles and 16
       cycles per command for its own decisions; every B OKAY within 60,000 cycles and the whole
       run within a watchdog; flags and data at the end
   * - pause_sleep
     - SLEEP_EN and PD_EN (SLEEP_IDLE 32, patrol paused) written while a job lends a read right
       after a pulse: a gap move and a host program on instance 0, a patrol save of slot 3 and
       the restore of slot 6 on instance 1; woken by clearing SLEEP_EN
     - STATUS.BUSY and PAUSED at the request; power-down rises only after the job's last verify
       has returned (and, for the save, after its restore), within SLEEP_IDLE and the entry slack
       of the last activity (plus tSENSE+13 for a job that ends without B); REWRITE.VALID clear
       asleep; B OKAY, START and GAP after the move, and every line read back after the wake
   * - pause_reset
     - a reset while a job lends a read right after a pulse: a gap move and a host program on
       instance 0, a patrol save of slot 3 and then its restore on instance 1 (MAP_SYNC set, the
       map with the REWRITE record saved before MAP_ACK releases the restore)
     - after the reset in the move MAP_SEQ 0, START and GAP as saved and the moving line read from
       its old slot; no B for the cut host program, before or after the recovery, and the line
       written again reads back; after the reset in the save REWRITE 0 and the line reads back;
       after the reset in the restore the first command once HOST_EN is set senses the gap row,
       REWRITE.VALID clears, and slot 3 decodes clean
   * - rand_pause
     - random traffic on both instances; instance 0 with a gap move every 4 to 7 programs,
       MAP_SYNC and a map keeper, instance 1 with the patrol (SCRUB_IDLE 8, REFRESH_BITS 1) over two
       damaged lines and idle windows between four bursts; PAUSE_READS written to a random value
       from 0 to 8 every 300 to 3,300 cycles
     - the reference model on every response and the end-of-test scan; a job span that ran wholly
       under PAUSE_READS 0 lent no read (at least one such job per instance), and one under
       PAUSE_READS n at most n before each verify sense; reads lent on both instances and at
       least two patrol map changes

The 1.0 wait bounds with lending on
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

scrub_host_latency and read_behind_move check the 1.0 bounds with ``PAUSE_READS`` 0. Their lending
runs live in ``dv/tb/tb_top_tests_pause3.svh`` and run the same tasks at the reset value of ARB
(``PAUSE_READS`` 4), which the test reads back first. Once the job of each read has completed, the
read is placed against the job spans of the command log (as in the maintenance pausing tests). A
read whose ARVALID rose between a span's first and last command is either lent by that job, and
then accepted within max(tSENSE + W + 2, 3 tSENSE + 16) cycles of ARVALID rising (40 at the reset
timing, W read from TIMING1), or its sense is the first command after the span's last verify sense
and it keeps the 1.0 bound. Any other outcome fails. A read that rose after the program part and
no later than tSENSE after the last verify sense keeps the 1.0 bound as well. Random offers nearly
always land in a pause, so every other read is offered late: the testbench peeks at the row with
both verify codes at each VERIFY_LO sense of the job, and the pair that finds every cell at the
line's target is the last one. The read is raised at a random cycle from that sense to tSENSE after
the pair's VERIFY_HI, in the pair or in the job's completion.

.. list-table:: The 1.0 wait bounds with lending on
   :header-rows: 1
   :widths: 18 42 40

   * - Test
     - Stimulus
     - Checks
   * - scrub_host_latency_lending
     - scrub_host_latency at the reset ``PAUSE_READS``: the same 200 reads during patrol visits,
       then 24 saves (32 lines with one corrected bit ahead of the patrol), a read 0 to 160 cycles
       after the first pulse of every other save and in the last verify pair or the completion of
       the others; after each read the test waits for the restore before the next save
     - the patrol part as in scrub_host_latency; each read of the saves lent in the program part it
       rose in within the write-pausing bound, or taken behind the job's last verify sense c with the
       handshake by c+tSENSE+13 and the first beat by c+2 tSENSE+18; every first beat within
       tSENSE+5 of the handshake; at least one read in each group; the counts and worst waits of
       both groups printed; PAUSE_COUNT equal to the reads lent at the port
   * - read_behind_move_lending
     - read_behind_move at the reset ``PAUSE_READS`` on both controllers: 24 whole-line writes
       each, a read 0 to 240 cycles after the first pulse of every other write and in the last
       verify pair or the completion of the others
     - per controller, the checks of scrub_host_latency_lending on the host programs and gap moves;
       START and GAP after each move, map scan

Cover points
------------

Each run prints ``COVER name count`` lines. The points and the tests expected to hit them:

.. list-table:: Cover points
   :header-rows: 1
   :widths: 34 46 20

   * - Name
     - Event
     - Test
   * - read/write.incr.size0 to size3, read/write.wrap.size0 to size3
     - legal burst of that type and size accepted
     - rand_traffic
   * - read/write.unaligned, read/write.full_line, read/write.exclusive
     - unaligned start, whole-line burst, AxLOCK set
     - rand_traffic
   * - read/write.error.fixed, .reserved, .size, .wrap, .incr_past_line
     - error burst of that kind accepted
     - bad_burst
   * - read/write.same_id_open
     - request accepted while another of its ID is open
     - rand_traffic
   * - read.eight_open
     - eight reads open at once
     - per_id_order
   * - read.r_backpressure, write.b_backpressure
     - RVALID or BVALID held against a low ready
     - rand_traffic
   * - write.w_before_aw
     - W offered before its AW handshake
     - rand_traffic
   * - read.during_write_to_line
     - read accepted while a write to its line is open
     - rand_traffic
   * - read.byte_from_open_write
     - byte returned from a write newer than the committed value
     - rand_traffic, r3_read_during_program
   * - read.served_during_program
     - read completed from the line buffer while its line's program runs
     - r3_read_during_program
   * - read.overtaken_by_other_id
     - read completed after a younger read of another ID
     - per_id_order
   * - read.slverr, write.slverr
     - SLVERR response
     - bad_burst, host_en, uncorrectable
   * - reset.with_open_transactions, reset.in_pulse, reset.access_in_first_cycle
     - reset with requests open, reset while a pulse is on, request valid in the first cycle
       after the release
     - reset_mid_traffic, reset_mid_pulse
   * - current.request_waits, current.grant_at_minimum, current.both_pulsing
     - a request with no grant, a grant at the minimum below the request, both controllers
       pulsing in one cycle
     - budget_stress, rand_traffic
   * - pause.move_lent, pause.save_lent, pause.restore_lent
     - a gap move, a patrol save or a restore lent at least one read
     - pause_maint
   * - pause.read_of_moving_line, pause.read_of_saved_line, pause.read_of_restored_line_held
     - a read of the line of a running move or save sensed from its source, and a read of the
       line of a running restore held until the restore completed
     - pause_maint
   * - pause.status_paused
     - STATUS read with BUSY and PAUSED set during a lent read
     - pause_maint, pause_sleep
   * - pause.lent_in_grant_wait, pause.lent_with_grant_held, pause.request_held_through_reads
     - reads lent while the job waited for current and while it held a grant, and two pulse groups
       of one round with lent reads between them
     - pause_tight_budget
   * - pause.progress_under_stream, pause.sleep_request_in_pause, pause.reset_in_pause
     - programs completed under a saturating read stream, a sleep request and a reset while a job
       lent a read
     - pause_progress, pause_sleep, pause_reset
   * - pause.job_with_lending_off
     - a job that ran wholly with PAUSE_READS 0 in random traffic
     - rand_pause

Covergroups
~~~~~~~~~~~

The cover points below are covergroups in modules bound to the design (``dv/chk/lzf_*_cov.sv``,
listed in ``dv/chk/cover.f``). They are compiled into the Verilator build only, because the
simulator counts no coverage, and sample the named unit's ports and state. The coverage run
(``make coverage``) merges their bins over every Verilator run and writes each bin, hit or
missed, to ``build/coverage/cover_points.txt``. Bins that no test can hit are listed with their
reason in ``dv/cov/cover_waivers.txt``, and any other missed bin fails the run.

.. list-table:: Covergroups
   :header-rows: 1
   :widths: 18 22 60

   * - Group
     - Sampled in
     - Bins
   * - ``job_cg``
     - lzf_wear_lvl, every job result
     - job kind (host, move, patrol, restore) crossed with the outcome: not programmed,
       programmed, source uncorrectable (a raw copy), retired (spares claimed) and write fail.
       A job with several outcomes counts as the first of write fail, retired, source
       uncorrectable and programmed.
   * - ``retire_cg``
     - lzf_wear_lvl, every job result that claims spares
     - one or two spares claimed, and the spare pointer the claim leads to: the first spare, a
       middle one, the last (64) and past the last, which the map refuses
   * - ``gap_cg``
     - lzf_wear_lvl, every gap move
     - move from slot 0 (the wrap, which steps START), the move from slot 32,768 after it, any
       other move, and a wrap that takes START from 32,767 to 0
   * - ``half_cg``
     - lzf_line_dec, every decoded line
     - format (t=2, t=4) with the status and corrected bit count of the odd half (clean, one bit,
       uncorrectable) and of the even half (clean, one to two bits at t=2 or four at t=4,
       uncorrectable)
   * - ``ladder_cg``
     - lzf_line_dec, every host or job read
     - ladder step 0 to 8 crossed with the line result (clean, corrected, uncorrectable)
   * - ``lend_cg``
     - lzf_pcmc, every lent read (the arbiter's lent-read event)
     - job kind (host program, move, save, restore) crossed with the phase at the read (pre-read,
       SET, RESET and partial-SET rounds), and whether the job was waiting for current. The kind
       and phase are taken from the macro port as in the tests above: a job with its own row as
       source, or with no source and a write open, is a host program, a copy to the next row is a
       move, a copy back of the rows of the save just before it is a restore, and any other copy
       with no write open is a save. A restore run again after a reset has no save before it and
       counts as a save.
   * - ``count_cg``
     - lzf_pcmc, every job command after a lent read
     - reads lent since the job's previous command: one, two or three, four, five to eight, and
       more than eight (a grant wait)
   * - ``own_cg``
     - lzf_pcmc, reads of the line of a running job
     - a lent read sensed from the source row of a move or of a save, and an AR whose ARVALID rose
       before a restore's first command and that was accepted after its last, not as a lent read
   * - ``wake_cg``
     - lzf_pwr_mgr, every wake from light sleep or power-down
     - state crossed with the cause: AR, AW, a due patrol, SLEEP_EN cleared and PD_EN cleared.
       Where causes meet, the first in that order counts.
   * - ``flip_cg``
     - lzf_flip_eng, every flag choice
     - number of subblocks flipped: none, one to four, five to seven, all eight

Dual-bank tests
---------------

Release 1.2 adds the dual-bank configuration (``BANKS`` = 2), in which host reads of one bank go on
while a line job programs the other. The tests of this section are written from the specification
(its section on the dual-bank configuration, the dual-bank rows of its Ordering and Registers
tables, and its Targets). They live in ``dv/tb/tb_top_tests_banks.svh`` and
``dv/tb/tb_top_tests_banks2.svh`` and run in the two-bank build of the testbench. The two-bank
versions of the released target tests are named banks_perf_clean, banks_perf_corrected,
banks_error_rate and banks_idle_activity, so that the released tests keep their one-bank form.
Known failing tests are listed in ``dv/tb/known_failing.txt`` and in the README.

Building both configurations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_top`` has a parameter ``BANKS``, 1 unless the define ``LZF_BANKS`` of ``dv/tb/banks2.f`` sets
it to 2, and passes it to both controllers. The
testbench keeps its shape: two controllers, each with its own reset, against the one shared budget
model. With ``BANKS`` = 2 each controller drives two macro models, one per bank on index b of every
macro port, each with ROWS = 16,417 and a seed of its own, so that each bank keeps its own port
timing and protocol checks. Only one bank of a controller pulses at a time, and the controller's
units in flight, which go to the budget model, are the sum of its two models'
``mac_units_in_flight``.

Before any traffic the testbench calls ``lzf_txn_set_banks`` with ``BANKS`` for both instances.
Every test of the list below reads VERSION first and fails unless DUAL_BANK equals ``BANKS`` - 1, so
a dual-bank test started in the one-bank build fails instead of passing with nothing done. The
helpers that reach the array (preload, stuck cells, ``peek_row``, the end-of-test scan and
``scan_map``) take the bank and row from ``lzf_txn_translate_bank`` and act on that bank's model,
and the map check covers both banks (``lzf_txn_map_check``). The command log records the bank of
every command.

``dv/tb/run_top.sh`` takes the configuration from ``BANKS`` in its environment (1 by default). The
dual-bank testbench is built into a folder of its own (``build/top_banks/``) for the simulator and
for Verilator, so the second Verilator build never shares objects with the first.
``dv/tb/top_tests_banks.txt`` lists the dual-bank tests and seeds, and ``make test-top-banks``
runs it with ``BANKS=2`` (``make ci`` runs it beside the released list, which keeps one bank).
``make coverage`` runs the two-bank list under Verilator as well and merges its runs with the
one-bank ones. ``dv/tb/long_tests.txt`` holds further seeds of rww_random, marked
with a third field of 2 on their lines, which ``dv/tb/run_list.sh`` takes as ``BANKS`` for that
test alone. The unit tests arb_banks and front_banks run the
arbiter's and the front end's testbenches with two banks; the sequencer, power manager, register
and patrol testbenches run both configurations in one run.

Checks of every dual-bank test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The checks of `Checking`_ hold in both configurations. With two banks the port monitors also check
that:

* ``mac_pulse_en`` is high in at most one bank, and a controller's units in flight, summed over its
  banks, never exceed its grant;
* the two bits of ``mac_power_down`` are equal in every cycle, and after a power-down or a reset
  neither bank gets a command before cycle u + 2, where u is the first cycle at or after f + T_PWRUP
  in which both bits of ``mac_ready`` are high;
* every bit of ``mac_cmd_valid``, ``mac_pulse_en`` and ``mac_power_down`` falls in the instant of a
  reset, with the current request;
* stream senses are taken at least tSENSE + 1 cycles apart over both banks.

A stream sense is any sense whose references are not those of VERIFY_LO or VERIFY_HI, so every
dual-bank test keeps its read references and ladder codes apart from both verify sets.

The tests follow the line jobs at the macro pins as the pausing tests do. A span is the run of
verify senses and pulses on one row of one bank, and that bank is the job's bank. A stream sense in
the job's bank between two commands of its span is a lent read, and a stream sense in the other bank
is a free-bank read. A lent read must come at a pause point, never inside a verify pair of the job,
while a free-bank read may come in any cycle. Where a test reads PAUSE_COUNT, it must equal the lent
reads counted at the port, with no free-bank read among them. Where a test knows a job's source row
(the written line's row for a fill read, slot GAP - 1 for a move, slot S for a save and the gap row
for a restore), it also checks that no host read is sensed in the job's bank from the job's first
source sense to its pre-read.

Parked reads of a line under program
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reference model judges a read of a line under program by the bytes of the line's entries at the
read's AR handshake (see `Reads during a line job`_ and ``doc/models.rst``). With two banks a read
of that line that arrives while the program's fill read is in flight is parked, and it takes its
bytes in the cycle in which the fill merges, with the younger entry as it is in that cycle. A write
to the line whose data reach the line buffer between the handshake and the merge is therefore in the
block's answer but not in the model's, and the model would fail a correct read. The merge cycle
cannot be seen at the pins either. It comes after the levels of the last fill sense have returned
and before the read's first R beat.

The tests deal with this in two steps. First, they tell the model about a host program
(``lzf_txn_job_begin``) only from its pre-read on, as pause_own_line does, so a read accepted during
the fill is judged by the general rule of `Reads and writes`_, which accepts the bytes of any write
whose AW came before the R beat. Second, the test checks such a read exactly itself. Let c be the
cycle of the program's first fill sense. From c until the parked read's last R beat the test issues
no AW to the line and holds its open W beats, and every byte of the read must then equal
``lzf_txn_entry_byte`` at cycle c (the model's byte of the line's entries as they were before that
cycle). Writes whose data arrive between the read's handshake and cycle c are allowed and are the
point of the check, because the model's own rule would leave them out. The test tells the outcomes
apart at the pins: a read completed from the entry adds no sense of the line's row to the fill
senses before the pre-read. A read of the line that was sensed instead (its fill failed, it was
granted before the program started, or it was parked under an earlier job and granted when that job
completed) is judged by the general rule alone.

Test list
~~~~~~~~~

Each test runs on both controllers with their own lines unless it says otherwise. Bank 1 is the
job's bank and bank 0 the free bank where a test does not swap them, and W is the longest pulse
width. The last column gives the review finding (``doc/design_review.rst``) or the dual-bank rows of
the specification's Ordering table that the test covers.

The patrol visits every slot of bank 0 before it reaches bank 1, so a test that needs a patrol job
in bank 1 first lets it walk bank 0 with no traffic and ``SCRUB_IDLE`` 1. Visits are then tSENSE + 2
cycles apart at least, and the walk takes about 164,000 cycles at tSENSE 8.

.. list-table:: Dual-bank tests
   :header-rows: 1
   :widths: 14 36 36 14

   * - Test
     - Stimulus
     - Checks beyond the scoreboard
     - Review or rule
   * - banks_perf_clean
     - as perf_clean, with its 64 lines split between the banks and read in random order over both
     - first beat at most tSENSE + 5 cycles (13) after the handshake for every read, R utilization
       at least 80% from the first beat to the last, at least 1,000 reads
     - R4
   * - banks_perf_corrected
     - as perf_corrected, with half the lines of each set in each bank (regions 0 and 16 at t=2,
       regions 1 and 17 at t=4)
     - first beat at most tSENSE + 36 cycles after the handshake at t=2 and tSENSE + 52 at t=4, at
       least 200 reads of each format
     - R11
   * - banks_error_rate
     - as error_rate, with 10,000 lines in the t=2 regions of each bank and the raw error rate set
       in every bank model before the preload
     - failed odd halves 1,265 to 1,479 and failed even halves 145 to 225 of 20,000
       (``check_error_rate.py``); the block and the reference decoder agree on every SLVERR, on the
       returned data and on the four error counters
     - R12
   * - banks_idle_activity
     - as idle_activity, with the smoke traffic spread over both banks of both controllers
     - at most 2% of ``lzf_reg`` enable bits over 10,000 cycles that start 100 cycles after the last
       activity, one controller at a time
     -
   * - rww_latency
     - tSENSE 8; a saturating stream of 64-byte INCR reads of random clean bank-0 lines on one ID,
       RREADY always high, at least 1,000 reads and until 20 programs have completed in it, while
       bank 1 runs back-to-back host programs (four writes open, W early) of whole and partial
       lines, a third of them on rows with stuck cells that call for flips and one in eight with a
       stuck odd bit that makes it rerun on a spare; no read of bank 1. Then the same at tSENSE 2
       and 15
     - at tSENSE 8 every first beat within tSENSE + 5 cycles (13) of the handshake and R utilization
       at least 80%; at tSENSE 2 and 15 the latency alone, because at tSENSE 15 one read every 16
       cycles keeps R only half busy; a second write, a rerun and a fill read among the programs
       inside the stream; the read count, the program count, the worst latency and the utilization
       printed
     - free-bank targets; read of the free bank during a job
   * - rww_progress
     - reset timing, budget 256 units so that neither controller waits for the other's current,
       overshoot 0 and half the default spreads in every bank model, so that each pulse lands in its
       verify band. Both controllers get the same 100 whole-line host programs in bank 1 (lines,
       data and stuck cells with flips and reruns, four writes open, W early, BREADY high), and
       controller 1 also runs a saturating stream of 64-byte INCR reads of clean bank-0 lines with
       RREADY high. Then the same with partial-line writes, ``GAP_INTERVAL`` 25, ``LADDER_STEPS`` 2
       and a quarter of the lines aged under uniform drift so that their fill read needs step 1 or
       2, once at ``READ_RUN_LIMIT`` 8 and once at 0
     - the same job commands in every program on both controllers, or the run fails as unmatched;
       whole lines: the cycles from the first AW handshake to the last B handshake of controller 1
       at most 1.01 times those of controller 0; partial lines: at most 1.01 times plus tSENSE per
       source sense of controller 1 (each fill sense, ladder step and gap-move source sense, counted
       at the port), at both ``READ_RUN_LIMIT`` values; both times and the ratio printed
     - D4; ready job and reads of the other bank
   * - rww_job_bank
     - host programs one at a time in bank 1, whole and partial, a quarter with stuck cells that
       call for flips and two in the first ten with a stuck odd bit that makes them rerun on a
       spare (a third and fourth when no read has yet come behind a rerun's pre-read); a saturating
       stream of 64-byte INCR reads of clean bank-0 lines on ID 0; single clean reads of bank-1
       lines on ID 1, one open at a time, in turn at random times and aimed at each kind of program
       part (during a pulse, after a verify pair, at a request with no grant, at the first command
       of a rerun, and at the first bank-0 sense after a job command, when R has just been booked
       by the stream); twice per setting five bank-1 reads on IDs 1 to 5 issued at a VERIFY_LO
       sense of the job, so that four are parked when the fifth arrives; controller 1 programs
       bank-0 lines of its own now and then against a budget of 128 units, its full request, so
       that controller 0 waits for current; ``LADDER_STEPS`` 0, RREADY always high,
       ``PAUSE_READS`` 1 and 4; at tSENSE 2, 8 and 15, each with every pulse width 1 (the minimum
       widths of both bank models set to 1) and with the reset widths (W 24), until at least 20
       programs and 30 counted reads with every kind reached, or 60 programs. A last phase at
       tSENSE 2 holds RREADY low for random stretches of up to 200 cycles
     - every single bank-1 read whose ARVALID rose in the program part of a bank-1 job (from its
       pre-read to its last verify, reruns included) has its first beat within
       max(tSENSE + W + 2, 3 tSENSE + 16) + max(tSENSE, 7) + tSENSE + 5 cycles of ARVALID rising
       (36 for W 1 and 42 for W 24 at tSENSE 2, 61 at tSENSE 8 and 96 at tSENSE 15 for both). Each
       such read is sorted by what the pins show when ARVALID rises: a request with no grant is a
       current wait, the cycles from a first write's last command to the first command after its
       rerun's pre-read pair are behind a rerun's pre-read, and otherwise the job's next command
       is a verify sense or a pulse (pulses being built). Per setting at least 20 programs, at
       least 30 counted reads and one of each kind, the count and worst latency of each kind, of
       the reads aimed just after R was booked and of all reads printed against the bound. Of the
       five reads, the first meets the bound (no other read of the job's bank waits when it
       arrives, and the bound covers no later one); when four are parked as the fifth arrives, the
       fifth is accepted no earlier than the cycle before the first of them is sensed, the five are
       sensed in AR order, and the fifth's first beat comes within the bound plus 4 (A + H +
       tSENSE + 1) cycles of the first read's ARVALID, with A the first term of the bound and H
       max(tSENSE, 7), which we derive from one command, one hold and one lent sense per read
       ahead (the specification gives no figure); the case reached at least once over the
       settings. Outside the last phase every bank-0 first beat within tSENSE + 5 of its
       handshake; PAUSE_COUNT equal to the lent reads; in the last phase each program's span no
       longer than its own commands (tSENSE + 1 per sense, the width plus 2 per pulse),
       tSENSE + 1 + max(tSENSE, 7) cycles per lent read, its grant waits and 16 cycles per command,
       so that no job waits on R
     - D3; stream senses at one opening
   * - rww_park
     - ``PAUSE_READS`` 0 unless stated, a long bank-1 program running in each case.

       (a) Five reads of bank-1 lines on IDs 1 to 5, then bank-0 reads on ID 0; then three bank-1
           reads parked and five bank-0 reads held in R by RREADY low, so that the eight slots are
           in use, and a fourth bank-1 read.

       (b) A parked bank-1 read on ID 3, then bank-0 reads on IDs 3 and 6.

       (c) A 4-byte store to bank-1 line X, whose program J starts with a fill read, and a load of X
           at a random cycle from the store's last W beat to the fill's levels, with and without a
           second store to X before the load; in other rounds the load of X at the fill sense with
           four loads of other bank-1 lines right behind it and a bank-0 stream, with
           ``PAUSE_READS`` 0 and 4; one fill that is uncorrectable. Four rounds take an aged X whose
           fill is uncorrectable at ladder step 0 and decodes at step 1 (``LADDER_STEPS`` 1,
           ``LADDER0`` r1 + 5), with the load of X 0 or 7 cycles after the first fill sense or 0 or
           3 cycles after the second. A bank-0 stream runs around them, held from before the store
           to the load's first beat except for one read let through at the first fill sense, so
           that no bank-0 AR waits ahead of the load and R is idle when it completes, and stopped
           at J's first pulse for a line-buffer hit of X.

       (d) A load of X parked under an earlier bank-1 program K, with X's store queued behind K and,
           in half the rounds, a second store to X whose data arrive while the load is parked.
           ``READ_RUN_LIMIT`` is 2, and zero to three loads of other bank-1 lines are parked ahead
           of the load of X.

       (e) Software writes REWRITE = {VALID, BANK 1, SLOT S} with ``HOST_EN`` clear, with S's line
           in bank 1's gap row and other levels in slot S, so that the restore pulses (the patrol
           would first walk all of bank 0, and rww_phases covers a patrol save and its restore).
           At the restore's pre-read come a read of S's line, three reads of other bank-1 lines
           and a bank-0 stream, ``PAUSE_READS`` 4.

       (f) A retry of bank-1 line X pending when X's program starts (as pause_retry_own_line:
           tSENSE 15, X with two odd-bit errors, a full write to X two cycles after the AR
           handshake), and an aged bank-1 line Y read right behind X, whose step-0 sense fails and
           whose step-1 sense (``LADDER0`` r1 + 5) decodes, ``LADDER_STEPS`` 1, ``PAUSE_READS`` 4.

       (g) Four parked reads, then ``HOST_EN`` cleared.
     - (a) The first four accepted before the job's last command, the fifth only after it and the
           bank-0 AR behind it only after the fifth, the bank-0 reads between them served within
           tSENSE + 5 of the handshake; after the job the parked reads sensed oldest first and ahead
           of the fifth; with the slots in use the fourth bank-1 read waits until R frees a slot and
           is then parked before the job's last command.

       (b) The ID 3 bank-0 burst after the parked read's, the ID 6 burst before it.

       (c) A load with no sense of X's row ahead of J's fill sense completes with no sense of that
           row but the fill senses, its first beat before J's first pulse and its bytes by the rule
           above, and a load sensed ahead of the fill is counted apart. Its timing is checked
           against the specification's rule that it completes in the first cycle m in which J's
           entry is full, like a line-buffer hit accepted in m. In the rounds without the stream a
           read of X accepted while J pulses is such a hit, and its latency L (handshake to first
           beat) gives m as the load's first beat less L. The entry is full only after the levels
           of the last fill sense have returned and it is full once the program part begins, so
           m must lie after the fill sense's cycle plus tSENSE and no later than J's pre-read.
           No pin marks m itself, so the check stays a window. In
           the rounds with four loads behind it the fifth bank-1 load, which waits at the
           handshake until X's load frees its place, is accepted in m or m + 1, so in the same
           window plus one cycle, with ``PAUSE_READS`` 0 and 4; with ``PAUSE_READS`` 0 it is
           accepted before J's first pulse and no bank-0 read is held; CNT_* and PAUSE_COUNT
           unchanged by X's load; the uncorrectable fill gives B SLVERR, and X's load is sensed
           after J and gets SLVERR with zero data.

           In the ladder rounds X's row is sensed exactly twice before the pre-read (step 0's
           references, then step 1's), the load is accepted after the first sense and no later
           than step 1's levels, and it completes in a cycle m after those levels and no later
           than the pre-read (m from the hit's latency as above) with its first beat before J's
           first pulse and its bytes by the rule above. A bank-0 read is sensed between the two fill
           senses, every bank-0 read accepted after the load and the pre-read has its first beat
           within tSENSE + 5 of its handshake, and CNT_* and PAUSE_COUNT are unchanged.

       (d) Two reads may pass J, the ready program of X, so with fewer than two loads ahead X's
           load is sensed after K (two senses of X's row before J's pre-read), and with two or
           more it completes from J's entry (the fill's sense alone, first beat after its levels
           and before J's first pulse). Either way it returns the line with the stores' bytes.
           Each outcome is counted, and the test fails unless both are seen.

       (e) No sense of slot S between the restore's first and last command, the held read sensed
           after the last one at step 0 with OKAY and the line's data, the other bank-1 reads lent
           at the restore's pause points in AR order, the held read accepted (parked) before the
           restore's last command, bank-0 reads accepted during the restore with every first beat
           within tSENSE + 5 of its handshake, REWRITE.VALID clear and ``MAP_SEQ`` one up (the
           record written over APB counts as saved).

       (f) X's row sensed once with the read references before its program (else the corner was
           not reached) and never inside it, Y's step-1 sense lent in X's program while X's retry
           waits for the job, X's retry sensed at step 0 after the job, X's read returns the
           written line and Y's read its line.

       (g) The parked reads return OKAY after the job, and new ARs get SLVERR.
     - D1; reads of one ID in both banks, read of a program's line in its fill, read of a restore's
       line, read of the job's bank
   * - rww_wrap
     - ``GAP_INTERVAL`` 1, ``READ_RUN_LIMIT`` 1, START1 5 and GAP1 0 restored with ``HOST_EN``
       clear; lines 99 and 100 of bank 1 (slots 105 and 106) and line 16,378 (slot 16,384) preloaded
       with distinct data; a whole-line write to another bank-1 line makes the wrap move due; reads
       of the three lines on three IDs kept open from the write's first pulse until after the move,
       and a saturating stream of clean bank-0 reads on a fourth ID; ``PAUSE_READS`` 0, then 4. Then
       the same in bank 0 (START 5, GAP 0) with a bank-1 stream
     - every read of the job's bank senses the row of its line under the map of its grant (slot 106
       for line 100 before and after the move, never slot 105) and returns its line; at least one
       read of the job's bank waits parked through the move's completion, and with ``PAUSE_READS`` 0
       every read of that bank accepted during the move is sensed after its last command; free-bank
       senses at most tSENSE + 1 cycles apart from the move's last verify sense to the first sense
       in the job's bank after it, so free-bank reads were decided in the completion cycle; START1 6
       and GAP1 16,384 (START and GAP in the mirror run), the other bank's map unchanged, map scan
     - D2; job completion cycle
   * - rww_phases
     - bank 1 runs in turn a whole-line program, a partial-line program whose fill needs a ladder
       step, a program whose stuck cell flips subblock 2, one whose stuck odd bit makes it rerun on
       a spare, a gap move (``GAP_INTERVAL`` 1), and a patrol save of slot 3 with its restore
       (``REFRESH_BITS`` 1, ``SCRUB_IDLE`` 4); a saturating stream of clean bank-0 reads runs
       through every job, and for the patrol it starts at the patrol's sense of slot 3, because the
       patrol waits for an idle host. Then the same with the banks swapped. A second pass adds reads
       of the job's bank at random times, among them reads of the moving and of the saved line
     - free-bank reads in the source part, in the pre-read, in the SET, RESET and partial-SET
       rounds, in the second write and in the rerun of each job kind, at least one in each; every
       free-bank first beat within tSENSE + 5 of its handshake; in the first pass, while the
       stream runs, two free-bank senses with n stream senses of the job's bank between them (its
       source senses and ladder steps) at most (n + 1) (tSENSE + 1) cycles apart, which with the
       port monitor's minimum of tSENSE + 1 holds every stream sense exactly tSENSE + 1 cycles
       after the one before (a source sense takes the next opening and waits only for the
       free-bank sense in flight, tSENSE cycles), PAUSE_COUNT unchanged and STATUS.PAUSED never
       read set; in the second pass
       the reads of the moving and saved lines sensed from the source row, lent reads only at pause
       points and PAUSE_COUNT equal to them; B OKAY, the flip, RETIREn with BANK 1 and SPARE_PTR1
       one up, START1 and GAP1 after the move, REWRITE.BANK 1 after the save, map scan
     - read of the free bank during a job, read and verify sense ending together
   * - rww_moves_both
     - first, four whole-line writes alternating between the banks, held by ``MAP_SYNC`` with
       ``MAP_ACK`` one ahead of ``MAP_SEQ`` and then released. Then ``GAP_INTERVAL`` 1,
       ``READ_RUN_LIMIT`` 2: a whole-line write to bank 0 and one to bank 1, ``HOST_EN`` cleared as
       soon as both W are in, so both programs complete with it clear and both moves become due
       (bank 0's first); ``HOST_EN`` set again with clean reads of both banks streaming. Then with
       the writes in the other order, and once more with ``MAP_SYNC`` and a software thread that
       saves the map on each map change and writes ``MAP_ACK`` 500 cycles later
     - the four programs in AW order, one job at a time; both B responses while ``HOST_EN`` is clear
       (else the round fails as missed) and no move meanwhile; the moves in the order in which they
       became due, the second's first command after the first's last; at most 2 reads of the first
       move's bank sensed between the ``HOST_EN`` write and its source sense, and at most 2 of the
       second's bank between the first's last command and the second's source sense; with
       ``MAP_SYNC`` no command of the second move before ``MAP_ACK`` covers the first one's change;
       ``MAP_SEQ`` one up per move, START, GAP, START1 and GAP1 as the model moves them; map scan
     - gap moves due in both banks, ready entries of both banks
   * - rww_retire
     - controller 0: SPARE_PTR 30, SPARE_PTR1 32 (bank 1 has no spare left) and RETIRE0
       {VALID, BANK 1, SPARE 5, SLOT s} with its line in that spare; in bank 0 a program of the line
       in slot s with one stuck cell of a wrong odd bit (over ``RETIRE_ODD`` 0), then one with such
       a cell in its slot and in spare 31; in bank 1 programs with one such cell and with two (past
       the code); an uncorrectable bank-1 line read. Controller 1 the same with the banks swapped
     - in the bank with spares the first program reruns on spare 30 (row 16,415) and is retired
       there, in RETIRE1 with its bank, the pointer 31, MAP_CHANGE and RETIRE, and the second ends
       over the limit on spare 31 (row 16,416) with the pointer 32 and WRITE_FAIL; in the bank with
       none no pulse on a spare row, its pointer and the table unchanged, WRITE_FAIL and RESIDUAL, B
       OKAY within the code and SLVERR past it; the two entries of slot s lead each line to its own
       bank's spare; bit 14 of RESID_POP.LA and bit 20 of LOG_POP.ADDR set for bank-1 lines; map
       scan
     - retirement in both banks
   * - rww_map_restore
     - ``MAP_SYNC`` and a map keeper that saves every map register of both banks on each change
       (START, GAP, SPARE_PTR, START1, GAP1, SPARE_PTR1, REWRITE, RETIREn, REGIONn, PCOUNTn, AGEn);
       ``GAP_INTERVAL`` 3, random traffic over both banks with stuck cells that retire a line in
       each bank, and a patrol refresh of a bank-1 slot; each controller reset alone three times
       while the sibling runs, once between the bank-1 save and its restore; after each reset the
       saved map restored (SPARE_PTR and SPARE_PTR1 before RETIREn) and ``HOST_EN`` set
     - moves and retirements in both banks before the first reset; every line of both banks read
       back after each restore; after the reset between save and restore the restore of the bank-1
       slot (REWRITE.BANK 1) is the first job and comes before any sense of a bank-1 read, bank-0
       reads are served during it, REWRITE.VALID clears; map scan
     - R6, S6
   * - rww_regs
     - ``HOST_EN`` clear: every map register read at reset; START, GAP and SPARE_PTR of both banks
       written past their ranges; the RETIREn and SPARE_PTR writes of the specification's example; a
       write of START1 while ``BUSY`` is set by an error read held in R and by a bank-0 program
       queued before ``HOST_EN`` was cleared. Run in both builds
     - two banks: VERSION at its reset value with DUAL_BANK set, GAP and GAP1 16,384, START1 and
       SPARE_PTR1 0; START and START1 stored mod 16,384, GAP and GAP1 above 16,384 stored as 16,384,
       SPARE_PTR and SPARE_PTR1 above 32 as 32; with SPARE_PTR 2, SPARE_PTR1 3 and RETIRE0
       {VALID, BANK 1, SPARE 1, SLOT 100}, RETIRE1 {VALID, BANK 0, SPARE 1, SLOT 100} accepted,
       {VALID, BANK 1, SPARE 2, SLOT 100} refused, SPARE_PTR1 1 refused and SPARE_PTR 1 accepted;
       the START1 write refused while ``BUSY``; one wait state on every map write. One bank: 0x110
       to 0x118 give PSLVERR, read 0 and complete in their first cycle, REWRITE.BANK and
       RETIREn.BANK read 0 and ignore writes, DUAL_BANK 0
     - APB write to a map register
   * - rww_migrate
     - tSENSE 2, ``SCRUB_IDLE`` 1. Instance 0: ``MIGRATE_WEAR`` 1 and PCOUNT17 one program below
       WEAR_THRESH0, with a write in region 17 (bank-1 slots 1,024 to 2,047) once the patrol has
       passed slot 1,424 of bank 1. Instance 1: ``HOST_EN`` cleared and REGION17 set to 3 at the
       same point. Host reads of both banks and writes to bank 1 mid-pass
     - visits of bank 0's slots and then bank 1's, each bank's gap left out and spares in use
       visited at their slots; mid-pass lines of region 17 at both formats; MIGRATE clears with
       MIGRATE_DONE only after the patrol has come round through bank 0, with every sampled row of
       region 17 at t=4 and region 1 (the same slots of bank 0) untouched; map scan
     - patrol and migration per bank
   * - rww_sleep
     - ``SLEEP_EN`` and ``PD_EN`` (``SLEEP_IDLE`` 32) written while a bank-1 program runs, in its
       fill read, in a pause and in a pulse, with bank-0 reads streaming and two bank-1 reads
       parked; T_PWRUP 16 with bank 0 ready 3 cycles and bank 1 ready 30 cycles after power-down
       falls; wakes by a bank-0 AR, a bank-1 AR and clearing ``PD_EN``; then with the banks swapped
     - power-down only after the job, the last free-bank read and the parked reads have completed,
       within ``SLEEP_IDLE`` plus 8 cycles of the last busy cycle; no command in either bank before
       u + 2 with both readies high, which is f + 32 here; the waking read's first beat within
       max(T_PWRUP, 30) + tSENSE + 7 cycles (45) of its valid; B OKAY, the lines read back
     - power and reset with two banks
   * - rww_reset
     - random traffic over both banks with a non-default map in each (START, GAP, START1, GAP1, a
       t=4 region and a retirement per bank); each controller reset alone while the sibling runs: in
       a pulse of a bank-1 program with bank-0 reads in flight and two bank-1 reads parked, in a
       fill read with a parked load of its line, in a bank-0 gap move with bank-1 reads, and in the
       restore of a bank-1 slot (``MAP_SYNC``, REWRITE saved)
     - the reset checks above; no R for a read open at the reset, parked reads included, and no B
       for the cut program; an AR and an AW valid in the first cycle after the reset ends get
       SLVERR; after the map is restored every line of both banks reads back (the cut program's line
       may hold anything); after the reset in the restore it is granted first and ahead of every
       bank-1 read, bank-0 reads are served during it, and REWRITE.VALID clears
     - R6, R7
   * - rww_random
     - random traffic over lines of both banks on both controllers (the mix of rand_traffic, error
       bursts, RREADY and BREADY stalls), stuck cells on some rows, aged lines with two ladder
       steps, ``GAP_INTERVAL`` 2 to 6, ``MAP_SYNC`` with a map keeper, the patrol in idle windows
       (``SCRUB_IDLE`` 8, ``REFRESH_BITS`` 1), ``PAUSE_READS`` and ``READ_RUN_LIMIT`` written to
       random values from 0 to 8 every 300 to 3,300 cycles, ready-low windows in every bank model;
       the first store-and-load pair and every fourth one go to a clean line of their own on a
       drained channel, and the load follows the fill read's command at once; more seeds in the
       long list
     - no transaction open for 20,000 cycles without a completion; parked, lent and free-bank reads,
       a read completed at a fill's merge, moves in both banks and a patrol map change, each at
       least once or the run fails; map scan through the live map
     - every dual-bank ordering row

Cases from the ordering model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ordering model of the read and job path has a bank model (``dv/murphi/lzf_order_bank.m``), whose
runs found no counterexample (``doc/ordering_models.rst``). The cases that the plan names and the
tests that follow them:

.. list-table:: Dual-bank cases of the ordering model
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Directed test
   * - Parked reads up to the slot limit: four parked, and a fifth AR of the job's bank at the
       handshake in front of an AR of the free bank
     - rww_park (a)
   * - A read of the restore's line, parked with reads behind it that may be lent
     - rww_park (e)
   * - A read of the program's line parked during its fill read, completed from the job's entry when
       the fill merges, with and without a younger entry
     - rww_park (c) and (d)
   * - A wrap move completing while reads of both banks are decided
     - rww_wrap
   * - Two operations in one bank, and deadlock
     - the port checks of every dual-bank test, and the watchdog of rww_random

rww_park (e) builds the restore case from a REWRITE record written by software, as after a
reset, rather than from a patrol save, which rww_phases, rww_reset and rww_map_restore cover.

Checkers and proofs
~~~~~~~~~~~~~~~~~~~

The dual-bank RTL will carry these concurrent assertions in its bound checkers, and ``make formal``
gets two proofs. Both proofs run at a small size, which ``doc/formal.rst`` gives with the result,
and a bounded one states its depth.

.. list-table:: Dual-bank checkers and proofs
   :header-rows: 1
   :widths: 22 56 22

   * - Check
     - Property
     - Where
   * - One operation per bank
     - a command goes to a bank only while that bank has no command, sense or pulse in progress, and
       a pulse runs in at most one bank
     - checker of the macro port; every bank model
   * - Host reads of the job's bank
     - a host read (new, parked or retry) of the job's bank is decided only at a pause point of the
       job at which it may lend, so never in its source part nor between its last verify and its
       completion; the job's own source senses are not host reads
     - checker of the arbiter (D5)
   * - Park limit
     - at most 4 of the 8 read slots hold parked reads; an AR is parked only while a job runs in its
       bank, with a free slot and fewer than 4 parked; an AR of the free bank is never parked
     - checker of the read front end
   * - Stream spacing
     - stream senses of both banks at least tSENSE + 1 cycles apart, each with decoder room, and no
       command of a job's program part in the stream
     - checker of the arbiter; the port monitors
   * - Completion cycle
     - no read of the job's bank (new, parked or retry) decided in the cycle in which the job
       completes
     - checker of the arbiter (D2)
   * - Map bijection, two banks
     - the wear leveler's map proof with ``BANKS`` = 2: two symbolic lines of any banks never share
       a bank and row, each line stays in the bank of its LA bit 14, no line on its bank's gap slot,
       rows at most 16,416 and slots at most 16,384, region 16 b + slot[13:10], a move or retirement
       changes only its own bank, and per bank no slot or spare held twice, every valid spare below
       its bank's pointer and the pointers at most 32
     - ``make formal``, wear leveler
   * - Host-read property
     - the D5 property above on the operation arbiter's harness with two banks, reads of both banks
       free and a sequencer with a source part, a program part with pause points and a tail after
       its last verify; covers for a gap move's source sense in its own bank while a host read of
       that bank waits, and for a read of the job's bank lent at a pause point
     - ``make formal``, operation arbiter (D5)

Dual-bank cover points
~~~~~~~~~~~~~~~~~~~~~~

The tests print these in the ``COVER name count`` form of `Cover points`_.

.. list-table:: Dual-bank cover points
   :header-rows: 1
   :widths: 34 46 20

   * - Name
     - Event
     - Test
   * - banks.free_read.fill, .source, .preread, .set, .reset, .pset, .second_write, .rerun
     - a free-bank read sensed during a fill read, during the source sense of a move, save or
       restore, or in that phase of the program part of a job in the other bank
     - rww_phases
   * - banks.free_read.program, .move, .save, .restore
     - a free-bank read sensed during a job of that kind
     - rww_phases
   * - banks.verify_and_stream_together
     - a verify sense of the job and a stream sense in the other bank returning levels in the same
       cycle
     - rww_phases, rww_latency
   * - banks.lent_beside_stream, banks.job_bank_bound
     - a read of the job's bank lent while free-bank reads stream, and one at each of the six
       settings of the job-bank bound
     - rww_job_bank
   * - banks.park_limit, banks.slots_full
     - four parked reads and a fifth AR of the job's bank at the handshake, and eight slots in use
       with parked reads among them
     - rww_park, rww_job_bank (park_limit)
   * - banks.same_id_after_parked, banks.passes_parked
     - a read with the ID of a parked read bursting after it, and one of another ID bursting first
     - rww_park
   * - banks.fill_merge_read, banks.fill_merge_younger, banks.fill_fail_parked
     - a load of a program's line completed from its entry at the merge, the same with a younger
       entry laid over it, and a parked load sensed after a failed fill
     - rww_park
   * - banks.restore_line_parked, banks.retry_passes_held_retry, banks.parked_host_en_clear
     - a read of a restore's line parked with reads lent behind it, a retry lent past a held retry,
       and a parked read served after ``HOST_EN`` was cleared
     - rww_park
   * - banks.wrap_parked.bank0, banks.wrap_parked.bank1
     - a read of the job's bank parked through the completion of a wrap move in that bank
     - rww_wrap
   * - banks.moves_due_both, banks.retire_other_bank_empty
     - gap moves due in both banks at once, and a retirement in one bank while the other has no
       spare
     - rww_moves_both, rww_retire
   * - banks.patrol_bank_change, banks.migrate_bank1
     - the patrol going from bank 0 to bank 1 and back, and a bank-1 region migrated
     - rww_migrate
   * - banks.sleep_with_parked, banks.ready_skew
     - a sleep request with a job in one bank and reads parked, and a wake in which one bank's ready
       came inside the power-up wait and the other's after it
     - rww_sleep
   * - banks.reset_with_parked, banks.reset_in_fill
     - a reset with parked reads, and one in a fill read with a parked load of its line
     - rww_reset
   * - banks.job_command_other_ready_low
     - a command of the job taken while the other bank holds ``mac_ready`` low
     - rww_random

Running
-------

``dv/tb/run_top.sh TEST SEED`` builds the testbench into ``build/top/`` with the simulator named
in ``tools/`` and runs one test. It prints the tail of the log and ``PASS`` or ``FAIL`` and exits
nonzero on failure. A third argument ``verilator`` builds with Verilator instead (one build
serves all tests, and ``VERILATOR_FLAGS`` adds options such as coverage). ``dv/tb/top_tests.txt``
lists the tests and seeds run in CI. ``+OPS=n`` changes the number of requests of rand_traffic,
perf_clean and the random tests above (per phase for rand_damage), ``+LINES=n`` the lines of
error_rate and of rand_traffic, ``+BUDGET=n`` the current budget of rand_traffic, and
``+TIMEOUT=n`` the cycle limit of a run (3,000,000 by default). ``+TRACE`` lists every address
handshake, R beat, B response and macro command. Run-time options go in ``PLUSARGS``, for example
``PLUSARGS=+TRACE dv/tb/run_top.sh smoke 1``.

The reference model has its own self-check, ``dv/model/lzf_txn_model_test.c``, which ``make
test-txn-model`` builds against Verilator's DPI header and runs in CI.

Each test is a task, and the ``LZF_TOP_TEST`` lines at the end of each test file wrap every test
in a class of its own, whose ``run`` method calls the task. The classes register themselves by
name, and the main process of ``tb_top.sv`` calls the method of the test named by ``+TEST`` at
the fourth clock edge after the reset release, as it used to call the task. Verilator inlines
every task into its caller but compiles each method on its own, so no generated function holds
more than one test. A new test needs its task and one ``LZF_TOP_TEST`` line.

Line and branch coverage of the design is measured under Verilator by ``make coverage``, over
the tests of ``dv/tb/top_tests.txt`` and the unit testbenches. ``bash dv/tb/run_top.sh TEST SEED
verilator`` runs one test in that build. ``doc/coverage.rst`` gives the figures and the regions no
test reaches.

No verdict of ``make ci`` depends on wall time: every test ends on its own cycle watchdog, the
codec check is bounded by its pattern counts, and only a proof or an equivalence job that runs out
of its time limit fails, because its result is undecided.

Soak
----

The random and stress tests, and the tests of the section above, were also run with the simulator
on seeds that are not in the CI list. ``rand_traffic`` also ran with ``+OPS=3000`` (6 seeds),
``+OPS=1500 +LINES=2`` (8), ``+OPS=1500 +LINES=3 +BUDGET=8`` (4) and ``+OPS=2000 +LINES=16`` (4).

.. list-table:: Soak runs
   :header-rows: 1
   :widths: 30 30 14 26

   * - Test
     - Seeds
     - Passed
     - Failures
   * - rand_traffic
     - 4 to 60, and the long runs above
     - 79 of 79
     -
   * - random_init
     - 4 to 12
     - 9 of 9
     -
   * - reset_mid_traffic
     - 3 to 90 (51 to 90 after the change of case 1)
     - 85 of 88
     - seeds 29, 31, 35 (case 1)
   * - reset_mid_pulse
     - 2 to 12 (after the change of case 1)
     - 11 of 11
     -
   * - per_id_order, r2_w_waits_r, read_flood, budget_stress, map_sync_hold, uncorrectable,
       bad_burst
     - 2 to 12 (per_id_order 2 to 30)
     - 95 of 95
     -
   * - zero_strobes, wrap_combine, b_order_held_entry, partial_program_read, retry_across_write
     - 2 to 16, and 6 to 15 on an earlier revision of each test
     - 125 of 125
     -
   * - merge_at_select, retry_merge_full, retry_program_between, rand_hold
     - 2 to 16
     - 60 of 60
     -
   * - rand_map
     - 2 to 25 (and 2 to 16 again after later changes), 101 to 104 with ``+OPS=1200``
     - 43 of 43
     -
   * - reset_rand_map
     - 2 to 40 (17 to 40 after the change of case 1)
     - 37 of 39
     - seeds 2, 6 (case 1)
   * - rand_damage
     - 2 to 40, 101 to 103 with ``+OPS=600``
     - 41 of 42
     - seed 11 (case 2)
   * - rand_errors, host_en_toggle
     - 2 to 21, 101 to 103 with ``+OPS=2000``
     - 46 of 46
     -
   * - latency_after_hits
     - 2 to 21
     - 20 of 20
     -
   * - rand_timing
     - 2 to 16, 101 and 102 with ``+OPS=600``
     - 17 of 17
     -
   * - gap_move_walk, move_off, write_to_moving_line, read_during_move,
       move_uncorrectable_source, move_map_sync
     - 1 to 5, and gap_move_walk 7 with ``+MOVES=40``
     - 31 of 31
     -
   * - reset_after_move
     - 1 and 2 (after the change of case 5)
     - 2 of 2
     -
   * - rand_map_moves
     - 1 to 4
     - 3 of 4
     - seed 1 (case 4)
   * - scrub_patrol, scrub_refresh_bits, scrub_uncorr, scrub_age_refresh, scrub_host_en_clear,
       scrub_host_latency, migrate_mixed, migrate_by_wear, rewrite_reset, write_during_rewrite,
       rand_scrub
     - 1 to 3 (write_during_rewrite after the change of case 6), and scrub_patrol 9 with
       ``+FULL_PASS``
     - 34 of 34
     -
   * - scrub_host_latency_lending, read_behind_move_lending
     - 1 to 3
     - 6 of 6
     -

Cases found:

#. reset_mid_traffic seeds 29, 31 and 35 and reset_rand_map seeds 2 and 6 fail on the macro model's
   check "pulse enable did not rise in the cycle after the pulse command". The controller's reset
   fell in the cycle after a pulse command, so the pulse never started. The specification allows
   a reset to cut a pulse short, and this is a pulse cut to zero cycles. The macro model accepts a
   cut pulse only when it had started (``abort_allowed`` was not looked at for a width of zero), so
   the model was wrong here. It now counts a pulse of width zero as aborted while aborts are
   allowed, and the five seeds pass with the model's checks left on.
#. rand_damage seed 11 read OKAY with wrong even bits from an odd-uncorrectable line. A program of
   a whole-line write completed between two ladder steps of the read, and the last step sensed
   the fresh row with codes two steps past the verify references. Many cells read wrong and both
   the block and the reference decoder miscorrected the even half. The test's ladder was at fault,
   and it now stays inside the verify references. retry_program_between keeps the sequence.
#. rand_hold seed 1, run in CI after the read channel's pacing was changed to charge a corrected
   line once, failed the front-end checker's latency assertion: a clean read's first beat came 14
   cycles after its AR instead of 13. A line-buffer hit of ID 0, accepted before that read, waited
   behind an older sensed read of ID 0 and sent its two beats into the new read's window. The
   specification lets a line-buffer hit delay only reads accepted before it, so this was a design
   fault. A read without a sense taken while a window is booked now extends the booking.

#. rand_map_moves seed 1 fires the arbiter checker's assertion ``a_maint_first_offer`` ("restore or
   move offered while not ready") at cycle 40,766 of instance 1. The host program of row 16,579 had
   just completed (B of ID 8), and its gap move had sensed its source, row 8,773, in the cycle
   before. The data and the map scan are right. The specification gives the move the first grant
   after the program that made it due, so the offer itself is expected. The checker was at fault:
   the move's readiness is combinational (MAP_SYNC hold, HOST_EN, GAP_INTERVAL), so it can end in
   one cycle while the registered offer falls in the next, and the arbiter does not take an offer
   that is not first. The assertion now allows that one cycle, and rand_map_moves passes.
#. reset_after_move failed at first with ten writes of instance 1 open at the end. The map keeper
   stopped as soon as the traffic tasks had issued their requests, and a move after that held the
   open writes under ``MAP_SYNC`` for good. The test was at fault, and the keeper now runs until the
   traffic has drained.
#. write_during_rewrite at first held its half-line write for good. It acknowledged the save job's
   map change and waited for the write's B before acknowledging the restore's, but the restore's
   clear of REWRITE is a map change too, and under ``MAP_SYNC`` it holds the program until
   ``MAP_ACK`` covers it. The test was at fault, and it now acknowledges the restore first.

During the soak itself no failure was traced to the design.

Cases found under Verilator
---------------------------

A Verilator run fails when its log holds an error line, so a failed checker assertion now fails
the test. The first full run of the top-level list with that rule found two failures that the
simulator did not show.

#. age_restore, ladder_saturate, ref_buckets, retry_after_rewrite and scrub_age_refresh (seed 1)
   reported a unique case with several matches in the read-back mux of ``lzf_regs_cfg`` at the
   first register accesses. The decode is exclusive. Verilator also evaluates a copy of the mux
   in the region where the bus model changes PADDR, and there the single-address compares already
   see the new address while the four range hits (age and wear thresholds, reference table,
   ladder) still hold the old one. It reports that mix at once, where the language defers the
   check until the block has settled. The mux is now an AND-OR of the one-hot hits, and
   ``lzf_regs_cfg_chk`` asserts at every clock edge that at most one hit is set.
#. random_init fired the codec checker's ``a_ready_in_reset`` at the first clock edge (seed 3 in
   one build, seeds 1, 7 and 11 of 12 in another). From a random two-state start the output of the
   reset synchronizer can begin low, so it never falls, and the decoder's ``active_q`` keeps its
   random value until the first clock edge resets it. The flop has an asynchronous reset, so the
   design holds ready low through the whole reset. The check was at fault and now starts after the
   first sampled edge, like the reset checks of the other units. Seeds 1 to 12 of random_init
   pass under Verilator.

Not covered
-----------

These parts of the specification have no top-level test yet: the error-rate run at t=4, and the
dual-bank configuration, whose RTL has not landed (see `Dual-bank tests`_). The model knows
``STATUS.BUSY`` only where a test tells it (map_busy, scrub_host_en_clear), so the other tests write
the map only when the block is idle. The maintenance tests do not cover a rewrite-all pass that
meets a line needing a migration in the same visit.