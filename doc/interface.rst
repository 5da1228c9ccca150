Lizardfish-PCMC interface specification
=======================================

Lizardfish-PCMC is the controller of one 2 MiB embedded phase-change memory macro with two bits
per cell. The host sees 32,768 lines of 64 bytes behind an AXI4 slave. Each line is stored in 292
cells of one macro row, protected by a SEC-DED code on the odd bits and a BCH code (t=2 or t=4) on
the even bits. Writes are programmed with program-and-verify, using programming current that the
controller borrows from a chip-level budget shared with its sibling controllers. The controller
rotates lines through the array (start-gap wear leveling), retires rows that fail, picks its read
references from the age and wear of each region, and patrols the array in idle time.

Here we describe only what is seen at the ports and registers. The unit boundaries and the
cycle-level pipeline are in the microarchitecture document.

The macro is a single bank. Every sense and every pulse goes through one port, one operation at a
time, so the macro port is the resource that orders everything in the block: a host read is one
sense, and a *line job* (a host program, a gap move, a refresh or a migration step) is an atomic
sequence of senses and pulses on one row that keeps the macro until it completes, except that it
may lend the macro to waiting reads between its commands (see `Write pausing`_).

A parameter of the block selects a macro of two banks instead, in which host reads of one bank go
on while a line job programs the other. That configuration is described in `Dual-bank
configuration`_, and everywhere else this document describes the single bank.

Clock and reset
---------------

The block has one clock (``clk``, 80 MHz target) and one active-low reset (``rst_n``). Reset is
asserted asynchronously and released synchronously: the block leaves reset at the second rising
edge of ``clk`` after ``rst_n`` rises. Every port reacts to the assertion of ``rst_n`` at once,
without a clock edge.

A reset of this block alone, while its AXI master, APB master, current arbiter and sibling
controllers keep running, does the following:

* Every register takes its reset value (see `Registers`_). In particular ``CTRL.HOST_EN`` is
  clear, the map registers describe a fresh macro, and the interrupt causes, error counters, error
  log, region program counts and region ages are zero.
* Every AXI transaction in flight is dropped. No R beat or B response is sent for a transaction
  whose address handshake happened before the reset. A write that was not yet acknowledged may or
  may not have reached the array, and the line it was programming may read as uncorrectable.
* No port accepts a transfer while the logic behind it is in reset: ``s_axi_awready``,
  ``s_axi_wready`` and ``s_axi_arready`` are low, ``s_axi_rvalid`` and ``s_axi_bvalid`` are low,
  ``pready`` is low, ``irq`` is low, ``cur_req_units`` and ``cur_req_min`` are zero,
  ``mac_cmd_valid``, ``mac_pulse_en`` and ``mac_power_down`` are low, every bit of them with two
  banks. The request and the pulse enable fall in the same instant, so the units are returned only
  when no current flows.
* The ready signals rise no earlier than the first rising edge after the block has left reset.
  An APB access whose setup phase falls in reset is extended with wait states and completes once
  ``pready`` rises. The first AXI request after reset completes with SLVERR, because ``HOST_EN``
  is clear.
* The macro keeps its contents. If the reset cut a pulse or a sense short, the block waits for
  ``mac_ready`` before its first command.

Ports
-----

.. table:: Parameters of lzf_pcmc

   =========  ======  =======  ========================================================
   Parameter  Values  Default  Meaning
   =========  ======  =======  ========================================================
   BANKS      1, 2    1        banks of the macro (see `Dual-bank configuration`_)
   =========  ======  =======  ========================================================

Every macro port is a packed array over the banks, with bank b at index b and the bank as the
outermost dimension, so with one bank each macro port has the width of a single bank's signal.

.. table:: Top-level ports of lzf_pcmc

   =====================  =======  ==================  ================================================================================================================================
   Port                   Dir      Width               Meaning
   =====================  =======  ==================  ================================================================================================================================
   clk                    in       1                   clock, rising edge
   rst_n                  in       1                   asynchronous reset, active low
   s_axi_aw*              in/out                       AXI4 write address: awid (4), awaddr (21), awlen (8), awsize (3), awburst (2), awlock, awcache (4), awprot (3), awvalid, awready
   s_axi_w*               in/out                       AXI4 write data: wdata (64), wstrb (8), wlast, wvalid, wready
   s_axi_b*               in/out                       AXI4 write response: bid (4), bresp (2), bvalid, bready
   s_axi_ar*              in/out                       AXI4 read address: arid (4), araddr (21), arlen (8), arsize (3), arburst (2), arlock, arcache (4), arprot (3), arvalid, arready
   s_axi_r*               in/out                       AXI4 read data: rid (4), rdata (64), rresp (2), rlast, rvalid, rready
   psel, penable, pwrite  in       1 each              APB4 control
   paddr                  in       12                  APB4 byte address
   pwdata, prdata         in, out  32 each             APB4 data
   pstrb                  in       4                   APB4 write strobes
   pprot                  in       3                   APB4 protection, ignored
   pready, pslverr        out      1 each              APB4 response
   irq                    out      1                   interrupt, active-high level
   cur_req_units          out      8                   programming-current units requested
   cur_req_min            out      8                   smallest grant the controller can use
   cur_grant_units        in       8                   units granted by the chip-level arbiter
   mac_cmd_valid          out      [BANKS-1:0]         macro command strobe, one per bank
   mac_cmd_op             out      [BANKS-1:0]         0 sense, 1 pulse
   mac_cmd_row            out      [BANKS-1:0][15:0]   row, 0 to 32,832 with one bank, 0 to 16,416 of its bank with two
   mac_cmd_refs           out      [BANKS-1:0][17:0]   read reference codes: [5:0] r0, [11:6] r1, [17:12] r2
   mac_cmd_kind           out      [BANKS-1:0][1:0]    pulse kind: 0 RESET, 1 SET ramp, 2 partial-SET step
   mac_cmd_mask           out      [BANKS-1:0][291:0]  cells to pulse, bit i is cell i
   mac_pulse_en           out      [BANKS-1:0]         pulse enable, the macro draws current only while it is high
   mac_levels             in       [BANKS-1:0][583:0]  sensed levels, cell i at [2i+1:2i]
   mac_power_down         out      [BANKS-1:0]         macro power-down request, the same for every bank
   mac_ready              in       [BANKS-1:0]         macro powered and idle, one per bank
   =====================  =======  ==================  ================================================================================================================================

AXI4 slave
----------

The slave has 64-bit data, 4-bit IDs and a 21-bit byte address covering the 2 MiB of one macro.
Address bits [20:6] are the logical line (LA) and bits [5:0] the byte within it. With two banks
address bit 20 also selects the bank (see `Bank map`_). Byte k of a line is user bits 8k to 8k+7,
and beat j of a 64-byte INCR burst starting at the line base carries bytes 8j to 8j+7 little-endian
(byte 8j on ``rdata[7:0]``).

Bursts
~~~~~~

A burst must stay inside one line. The legal bursts are:

* INCR with ``size`` at most 3, where the bytes from the start address aligned down to the size,
  over ``len+1`` beats of ``2^size`` bytes, stay inside the line (so ``len+1 <= 64 >> size``).
  The first beat of an unaligned INCR uses only the lanes from the address upward.
* WRAP with ``size`` at most 3, ``len+1`` of 2, 4, 8 or 16, the address aligned to the size and
  ``(len+1) << size`` at most 64. The beats wrap at the boundary of ``(len+1) << size`` bytes.

Everything else is an *error burst*: FIXED, ``size`` above 3, longer than the line, or crossing a
line boundary. An error burst never touches the macro. A read error burst returns ``len+1`` beats,
each with RRESP SLVERR and zero data, with RLAST on the last. A write error burst takes all its W
beats (the master still ends them with WLAST) and returns B SLVERR, and its data are dropped.

Narrow transfers follow the AXI rules: the bytes of a beat are on the lanes given by the address
(lane = address[2:0]). A write beat changes only the bytes that are both inside the beat's address
window and strobed, so a strobe outside the window is ignored. A read beat returns the line's bytes
on every lane of the addressed 8-byte word, not only on the addressed lanes.

Exclusive accesses (``AxLOCK`` = 1) are not supported. They are served as normal accesses and
answered OKAY, never EXOKAY, which tells the master that the exclusive access failed.
``AxCACHE`` and ``AxPROT`` are ignored.

Responses
~~~~~~~~~

While ``CTRL.HOST_EN`` is clear every request completes as an error burst, with SLVERR and
without touching the macro. The value of ``HOST_EN`` at the address handshake decides.

A read that is uncorrectable after the retry ladder returns SLVERR and zero data on every beat.
A write gets its B response only after the line job that programmed it has completed, so an
acknowledged write is in the array. A write into a partial line whose fill read is uncorrectable
gets B SLVERR, as does every other write merged into the same line-buffer entry, and the line is
left unchanged. A program that ends with more stuck cells than the code can correct gets B SLVERR
(see `Errors`_).

Outstanding transactions and order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block holds up to 8 reads (read slots) and 4 writes (write slots). R bursts of one ID come back
in AR order and B responses of one ID in AW order. Different IDs may complete in any order. The
beats of one R burst are never interleaved with another burst, so RID changes only after RLAST.

W beats may arrive before, with or after their AW. The block accepts W beats only for a write whose
AW it has accepted, and in AW order, so ``s_axi_wready`` stays low for W beats that run ahead of
their AW. Reads and writes are independent channels, and their relative order is given in
`Ordering`_.

Acceptance and timing
~~~~~~~~~~~~~~~~~~~~~

``s_axi_arready`` may depend on ``s_axi_arvalid`` and the AR fields in the same cycle. An AR whose
line needs a sense is accepted only in a cycle in which the macro will be granted to it in the next
cycle and the reads booked or decoded by then leave the R channel free when its data arrive, so
reads wait in front of the AR handshake while the macro or the R channel is busy. With two banks an
AR of the bank of a running line job may instead be parked in a read slot (see `Parked reads`_). An
AR whose line is served from the line buffer at acceptance (its youngest entry is full, or it is
partial over the full entry of a running host program, see `Ordering`_) is accepted without waiting
for the macro, also while a line job runs. An error burst is accepted as soon as a read slot is
free. An AW is accepted when a write slot is free and the AW before it has found its line-buffer
entry, at the latest in the same cycle. The AW is registered and reaches the line buffer in the next
cycle, where it merges into an entry for the same line whose job has not started or opens a free
entry. While neither is possible it waits in the register.

For a clean line, with no R backpressure and with ``mac_ready`` high whenever the controller
raises ``mac_cmd_valid``, the first R beat of a read comes tSENSE+5 cycles after the AR handshake,
for any tSENSE. Back-to-back clean reads of whole lines run every tSENSE+1 cycles
while that is at least 8, and every 8 cycles below, which keeps R busy at least 80% of the time
(see `Targets`_). Reads that need the BCH solver take longer and can complete after later clean
reads of other IDs. A line-buffer hit or an error burst can delay the first beat of clean reads
accepted before it, but not of those accepted after it. A late line counts from the cycle in which
it leaves the decoder, so it can also delay clean reads of other IDs accepted while it is in the
solver or waiting for a retry.

These latency figures, and the targets that rest on them, hold only while the macro has
``mac_ready`` high when a command is raised. When the macro holds a read's sense back, the first
beat of that read comes later by the cycles the sense was held, and the R window of that read moves
with it. No read is accepted while its sense could not be taken, and reads accepted later are
paced behind the moved window, so every read still returns its data (or SLVERR) with no beat lost,
repeated or sent early.

APB4 register port
------------------

The register port is an APB4 slave with a 12-bit byte address and 32-bit data. Every read, and every
write to a register that is not a map register, completes in its first access cycle. A write to a
map register (``START``, ``GAP``, ``SPARE_PTR``, ``REWRITE``, ``REGIONn``, ``RETIREn``, ``PCOUNTn``,
``AGEn``, and with two banks ``START1``, ``GAP1`` and ``SPARE_PTR1``) takes one wait state, whether
it is accepted or refused: ``pready`` is low in its first access cycle and high in the second, in
which it completes. Out of reset ``pready`` is high in every other cycle. ``paddr[1:0]`` are
ignored. ``pprot`` is ignored. Writes honour ``pstrb`` per byte, and a write with no strobe set
changes nothing. ``prdata`` is zero except during a read access.

``pslverr`` is raised, in the access phase, for:

* an access to an address that holds no register (a read then returns zero),
* a write to a read-only register,
* a write to a map register while ``CTRL.HOST_EN`` is set or ``STATUS.BUSY`` is set,
* a write to ``RETIREn`` that would leave the entry valid with the SLOT or the SPARE of another
  valid entry, or with a SPARE at or above ``SPARE_PTR`` (see `Retirement`_, and per bank with two
  banks, see `Bank map`_),
* a write to ``SPARE_PTR`` at or below the SPARE of a valid ``RETIREn`` entry (with two banks, a
  write to ``SPARE_PTR`` or ``SPARE_PTR1`` at or below the SPARE of a valid entry of its bank).

A write that gets ``pslverr`` has no effect. Writing a value outside a field's legal range stores
the nearest legal value, as listed with the field. Reading ``LOG_POP`` removes the oldest entry
from the error log.

Interrupt
---------

``irq`` is a level, high while ``IRQ_STATUS & IRQ_ENABLE`` is nonzero. It comes from a flop, and
it changes in the same cycle as the register bits that it follows (for example, one cycle after
the APB access that clears the last enabled cause, ``irq`` is low). Each cause bit of
``IRQ_STATUS`` is set by its event and stays set until software writes a one to it. When an event
and a clear of the same bit meet in one cycle, the bit stays set.

.. table:: Interrupt causes

   ===  ============  ================================================================================================
   Bit  Cause         Set when
   ===  ============  ================================================================================================
   0    MAP_CHANGE    the hardware changed the map (MAP_SEQ advanced)
   1    UNCORR_READ   the last decode of a host read (after the retry ladder) was uncorrectable
   2    FILL_FAIL     the fill read of a partial-line write was uncorrectable
   3    RETIRE        a slot was retired to a spare row
   4    WRITE_FAIL    a program ended over the retirement limit and could not retire (no spare left or reruns used up)
   5    LOG_OVERFLOW  an uncorrectable read address was dropped because the error log was full
   6    SCRUB_UNCORR  a patrol read was uncorrectable after the retry ladder
   7    MIGRATE_DONE  a region finished its migration to t=4
   8    RESIDUAL      a program ended with residual stuck cells (see the residual log under `Telemetry`_)
   ===  ============  ================================================================================================

Programming-current port
------------------------

Programming pulses draw current from a budget that the chip shares between its controllers. The
port carries levels, not transfers:

* ``cur_req_units`` is the number of units the controller wants, zero for none. It never exceeds
  ``CUR_WEIGHT.MAX_REQUEST``.
* ``cur_req_min`` is the smallest grant the controller can use, the weight of one cell of the
  current phase's pulse kind (``RESET_WEIGHT``, ``SET_WEIGHT`` or ``PSET_WEIGHT``).
* ``cur_grant_units`` is zero, or between ``cur_req_min`` and the ``cur_req_units`` of the
  previous cycle. Once nonzero it stays constant until the controller drops its request to zero,
  and it falls to zero in the cycle after the request falls.

The controller changes its request only while its grant is zero, or by dropping it to zero. The
units in flight, in every cycle where ``mac_pulse_en`` is high, are the number of cells set in the
current pulse mask times the weight of its kind. They never exceed the grant, so the sum over all
controllers never exceeds the budget. The controller proceeds with a smaller grant than it asked
for, packing fewer cells into each pulse, and it never waits while holding units for more. It lowers
its request only after the last pulse of a phase has ended, so units are returned between phases
and never while current flows. A pause of the job inside a phase keeps the request and the grant
(see `Write pausing`_). A reset clears the request and the pulse enable at once.

Macro port
----------

The macro port drives one command at a time. The controller raises ``mac_cmd_valid`` with
``mac_cmd_op``, ``mac_cmd_row``, ``mac_cmd_refs``, ``mac_cmd_kind`` and ``mac_cmd_mask``, and the
macro takes the command in the first cycle in which ``mac_cmd_valid`` and ``mac_ready`` are both
high. Until then the controller keeps ``mac_cmd_valid`` high and every field unchanged, and in the
cycle after it ``mac_cmd_valid`` is low. ``mac_cmd_refs`` matters for senses and ``mac_cmd_kind``
and ``mac_cmd_mask`` for pulses. Every macro output of the controller comes from a flop, so no
output depends on ``mac_ready`` in the same cycle. The timing below counts from cycle c, the cycle
in which the command is taken. With two banks each bank has such a port, with its own command
timing (see `Macro banks`_).

The controller raises ``mac_cmd_valid`` only when the macro will be ready by the rules below, so
with ``mac_ready`` high at those times every command is taken in its first valid cycle. A macro
that holds ``mac_ready`` low longer (its own reset, power-up or any other ready-low window)
delays the command by the cycles it holds it, and everything timed from the command moves with
it.

Sense
  A sense command in cycle c gives valid ``mac_levels`` in cycle c+tSENSE, where tSENSE is
  ``TIMING0.T_SENSE`` (the macro is configured with the same value). ``mac_ready`` is low in
  cycles c+1 to c+tSENSE and high again in c+tSENSE+1, when the next command may come. Back-to-back
  senses therefore run every tSENSE+1 cycles.

Pulse
  A pulse command in cycle c sets up the mask and kind. The controller then raises
  ``mac_pulse_en`` in cycles c+1 to c+W, where W is ``TIMING1.T_RESET``, ``T_SET`` or ``T_PSET``
  for the kind. The macro draws current only while ``mac_pulse_en`` is high. ``mac_ready`` is low
  from c+1 until the cycle after the first cycle with ``mac_pulse_en`` low again, so the next
  command may come in c+W+2. ``mac_pulse_en`` is never high without a pulse command before it and
  never longer than W.

Power-down
  While ``mac_power_down`` is high the macro is powered down, keeps its contents and holds
  ``mac_ready`` low. ``mac_ready`` is also low during the macro's own reset or power-up.

Power-up wait
  Let f be the first cycle with ``mac_power_down`` low after a power-down, or the first cycle
  after the block leaves reset, and let u be the first cycle at or after f + T_PWRUP in which
  ``mac_ready`` is high (T_PWRUP is ``TIMING0.T_PWRUP``). ``mac_cmd_valid`` is low in every cycle
  from f to u + 1, so the first command comes no earlier than cycle u + 2, and never earlier than
  f + T_PWRUP + 2. This holds also when the macro raises ``mac_ready`` before f + T_PWRUP: a
  cycle with ``mac_ready`` high inside the wait does not end it. For example, with T_PWRUP 16
  and a macro that is ready again at f + 3, the first command comes no earlier than f + 18.

Levels and reference codes
~~~~~~~~~~~~~~~~~~~~~~~~~~

Cell i's level is ``mac_levels[2i+1:2i]``. Level 2'b00 is the RESET (amorphous, highest resistance)
state, 2'b11 the SET (crystalline, lowest resistance) state, and 2'b10 and 2'b01 are the
intermediate levels in order of rising resistance. A 6-bit reference code c selects the threshold
resistance R(c) = 10^(3 + 4c/63) ohm, log-spaced from 1 kOhm at code 0 to 10 MOhm at code 63.
With the three codes r0, r1, r2 of a sense, a cell of resistance R reads 11 when R < R(r0), 10 when
R(r0) <= R < R(r1), 01 when R(r1) <= R < R(r2), and 00 otherwise.

The reset read references put each threshold near the geometric midpoint between the level means
of the reference paper (Multi-tiered reliability of MLC PRAM, Table 1: 10, 15, 46 and 2300 kOhm):
r0 = 17 (12.0 kOhm), r1 = 22 (24.9 kOhm), r2 = 40 (346 kOhm).

Line format
-----------

A line is 64 bytes, that is 512 user bits. User bit b is bit (b mod 8) of byte (b / 8). The line is
stored in the 292 cells of one row, two bits per cell: the odd (most significant) bit and the even
(least significant) bit.

Cell map
~~~~~~~~

.. table:: Cell map of a line

   ==========  ==================================  ===========================================
   Cells       Odd bit                             Even bit
   ==========  ==================================  ===========================================
   0 to 255    user bit 2i+1                       user bit 2i, inverted when flag i/32 is set
   256 to 263  flag j, in cell 256+j               BCH check bit j, in cell 256+j
   264         format bit (0 t=2, 1 t=4)           BCH check bit 8
   265 to 273  SEC-DED check bit k, in cell 265+k  BCH check bits 9 to 17
   274         SEC-DED check bit 9                 BCH check bit 18 at t=4, pad at t=2
   275 to 291  pad                                 BCH check bits 19 to 35 at t=4, pad at t=2
   ==========  ==================================  ===========================================

Even subblock j is cells 32j to 32j+31, which is also AXI beat j of the line. Flag j set means the
even bits of subblock j are stored inverted. The BCH check bits are computed over the stored, that
is already inverted, even bits. Pad bits are written with the SET level's bit values (odd 1, even
0) and are ignored by the decoder, because they belong to no codeword.

Gray map
~~~~~~~~

A cell's level is ``{odd, odd ^ even}``, and back, ``odd = level[1]`` and
``even = level[1] ^ level[0]``. So (odd, even) 00 is level 00, 01 is 01, 11 is 10 and 10 is 11.
Neighbouring levels differ in one bit: drift from 10 to 01 flips only the odd bit, and drift from
01 to 00 or a RESET level that falls to 01 flips only the even bit.

As an example, a line of all-zero data at t=2 with no flags is stored with cells 0 to 273 at level
00 and cells 275 to 291 at level 11 (pad). Cell 274 holds SEC-DED check bit 9 (0) and an even pad
bit (0), so it is at level 00.

Odd half: SEC-DED (275,265)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The odd codeword is u[0..274], with u[i] the odd bit of cell i. So u[0..255] are the user odd bits,
u[256..263] the flags, u[264] the format bit and u[265..274] the check bits c0 to c9.

The parity-check matrix H has 10 rows and 275 columns. The column of data position i (i < 265) is
the i-th value, in increasing numerical order, of the 10-bit values of Hamming weight 3 (120 values:
0x007, 0x00B, 0x00D, 0x00E, 0x013, and so on up to 0x380), followed by the values of Hamming weight
5 in increasing numerical order (0x01F, 0x02F, 0x037, and so on; 145 of the 252 are used, the last
being 0x24E for the format bit). The column of check position 265+k is the unit vector 1 << k.
Flag 0 (position 256) has column 0x235.

Check bit k is the XOR of the data bits u[i] whose column has bit k set. For example, a line whose
only set user bit is user bit 1 (byte 0 = 0x02) has u[0] = 1, and so check bits c0, c1 and c2.

The syndrome s is the XOR of the columns of all positions holding a one (H times u). If s is zero
the half is clean. If s equals the column of exactly one position p (weight 1, or a used weight-3
or weight-5 value) the half is corrected by flipping u[p], with status CORR and a count of one bit.
Otherwise (even weight, or an odd weight that matches no column) the half is uncorrectable.

Even half: BCH over GF(2^9)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The field is GF(2^9) with primitive polynomial p(x) = x^9 + x^4 + 1 (0x211). alpha is a root of
p and is 0x002 in the polynomial basis (bit k is the coefficient of alpha^k). The generator
polynomials, with bit k the coefficient of x^k, are:

* t=2: g2(x) = m1(x) m3(x) = 0x495C9, degree 18, with m1 = 0x211 and m3 = 0x259;
* t=4: g4(x) = m1(x) m3(x) m5(x) m7(x) = 0x1CC2B989A1, degree 36, with m5 = 0x331 and
  m7 = 0x299.

The code length is n = 274 at t=2 and 292 at t=4, with r = 18 or 36 check bits and k = 256 data
bits. The even codeword is v[0..n-1], with v[i] the stored (flipped) even bit of cell i, and its
polynomial is c(x) = sum of v[i] x^i, so cell i holds the coefficient of x^i. Data are v[0..255]
and check bits v[256..n-1]. The check bits are the unique values that make the generator divide
c(x), which is the same as c(alpha^j) = 0 for j = 1 and 3 (t=2) or 1, 3, 5 and 7 (t=4). Check bit j
is v[256+j]. For example, a line whose only set user bit is user bit 0 (byte 0 = 0x01, no flags)
has v[0] = 1 and the check bits 0x17E1 at t=2 (bit j of the value is check bit j) and 0x147261047
at t=4.

The syndromes are S_j = sum over i of v[i] alpha^(j i), for j = 1 to 2t, with S_2j = S_j^2. At t=2
the even bits of cells 274 to 291 are not part of the codeword and are ignored. If every syndrome
is zero the half is clean. Otherwise the Berlekamp-Massey algorithm on S_1 to S_2t gives the
shortest LFSR, with connection polynomial Lambda(x), Lambda(0) nonzero, of length L. If L > t the
half is uncorrectable. Otherwise the error locations are the positions i in 0 to n-1 with
Lambda(alpha^-i) = 0. The decode is accepted when the number of such positions equals L: the bits
at those positions are flipped and the status is CORR with L bits. Otherwise (roots outside 0 to
n-1, repeated or missing roots) the half is uncorrectable. Because L <= t and 2t syndromes are
used, Lambda is unique, so every correct variant of the algorithm gives the same decision.

Decoding and status
~~~~~~~~~~~~~~~~~~~

Both halves are decoded from the same sense. The format used for the even half is the decoded
format bit when the odd half is clean or corrected, and otherwise the format of the line's region.
Each half gets a status: CLEAN, CORR (with the number of corrected bits, 1 for the odd half, 1 to 4
for the even half) or UNCORR. The line is uncorrectable when either half is UNCORR; an uncorrectable
odd half leaves the flags unknown.

After correction the even bits of subblock j are inverted back when the corrected flag j is set.
The returned data are user bit 2i+1 = corrected odd bit of cell i and user bit 2i = corrected and
uninverted even bit of cell i. When a half is UNCORR its bits are passed on as sensed and uninverted
with the flags as decoded. The host never sees such data, because the read ends with SLVERR and
zero data, but the error-rate measurement compares them (see `Targets`_).

Address translation
-------------------

The macro has 32,833 rows. Rows 0 to 32,768 are the 32,769 *slots* of the start-gap array, one of
which is the *gap* and holds no line, and rows 32,769 to 32,832 are the 64 spare rows (spare s is
row 32,769 + s). A row address is 16 bits.

A logical line LA (address bits [20:6]) is translated in three steps:

1. The base slot is (LA + START) mod 32,768.
2. The slot is the base slot, plus one if the base slot is greater than or equal to GAP.
3. If a valid RETIREn entry holds this slot, the row is the entry's spare row. Otherwise the row
   is the slot number.

A region is 1,024 consecutive slots (64 KiB of lines), 32 in all: the region of a slot is slot
[15:10], and slot 32,768 belongs to region 31. A region carries the format, migration state,
program count and age of every row reached through its slots, spares included. For example, with
START = 5 and GAP = 100, LA 94 has base slot 99 and is in slot 99, LA 95 has base slot 100 and is
in slot 101, and slot 100 is the gap.

The map registers (START, GAP, SPARE_PTR, REWRITE, REGIONn, RETIREn) hold the translation. They
are registers, not rows of the macro, because every row holds user data, the gap or a spare. They
reset to a fresh macro: START 0, GAP 32,768, no retirements and every region at t=2. Software saves
them and restores them after a reset, as described in `Map persistence`_. With two banks each
bank is a start-gap array of half this size, with map registers of its own (see `Bank map`_).

Gap moves
~~~~~~~~~

A gap move becomes due after every GAP_INTERVAL completed host programs. A GAP_INTERVAL of 0 turns
gap moves off: no move becomes due, and the count of completed programs stays where it is until
GAP_INTERVAL is nonzero again. It is a line job that goes before every host program and patrol
job once the host program that made it due has completed (see `Grant order`_). A move with
GAP greater than 0 copies slot GAP-1 to slot GAP and then decrements GAP. A move with GAP equal to
0 copies slot 32,768 to slot 0, sets GAP to 32,768 and increments START (mod 32,768). The copy
senses and decodes the source with the retry ladder and programs the destination, encoded in the
destination region's format. A source that stays uncorrectable is copied as the levels sensed at
its last ladder step, not re-encoded, so it stays detectably bad. GAP and START change when the move completes, in one
map change. No gap move starts while HOST_EN is clear or a REWRITE record is valid. No grant is
decided in the cycle in which a move completes, so every later translation uses the new START and
GAP.

The count advances with every host program job that completes and programmed its row, so a fill
read that failed does not count. When it reaches GAP_INTERVAL it restarts at 0 and one move becomes
due. A move that is due waits, and stays due, while GAP_INTERVAL is 0. With MAP_SYNC set a due move
waits, like a host program, until MAP_ACK equals MAP_SEQ, and reads go on meanwhile. While a move
is due no patrol job starts. When no read is waiting, the move's source sense is taken within eight
cycles of the completion that made it due. Reads that are waiting go first, READ_RUN_LIMIT of them
at most, and the move follows them.

Retirement
~~~~~~~~~~

A program whose residual stuck cells exceed the retirement limit (see `Line jobs`_) retires its
slot if a spare is left. It claims the spare at SPARE_PTR, increments SPARE_PTR (64 means none
left, so a spare is never used twice) and reruns the program on the spare row. A job reruns at
most twice. When the job completes, the slot's RETIREn entry is written, with VALID set, the slot
and the spare. A slot that already has an entry keeps that entry, whose spare is replaced, and a
slot without one takes the lowest-numbered entry that is not valid, so the table never holds a
slot twice. The retirement, with the SPARE_PTR change, is one map change and sets the RETIRE
cause.

Among the valid entries of the table no slot and no spare appears twice, because the CAM that
translates a slot must find at most one entry. The block keeps this rule on APB writes too. A write
to RETIREn whose value, merged under the strobes, has VALID set and the SLOT or the SPARE of another
valid entry, or a SPARE at or above SPARE_PTR, is refused with PSLVERR and leaves the table
unchanged. A write to SPARE_PTR at or below the SPARE of any valid entry is refused the same way.
The entry's own old value does not count, so rewriting an entry with its own values, or moving it to
a new slot while it keeps its spare, is accepted. An entry written with VALID clear is stored
without a compare, and entries with VALID clear are never compared. After a reset every entry is
invalid and SPARE_PTR is 0, so software restores SPARE_PTR first and then the saved entries, in any
order. For example, with SPARE_PTR = 3 and RETIRE0 = {VALID, SPARE 1, SLOT 100}, a write of
{VALID, SPARE 2, SLOT 100}, {VALID, SPARE 1, SLOT 200} or {VALID, SPARE 3, SLOT 200} to RETIRE1 is
refused, a write of {SPARE 1, SLOT 100} with VALID clear is accepted, and a write of 1 to SPARE_PTR
is refused.

The retirements of line jobs are not compared. They cannot create a duplicate, because a slot that
has an entry keeps it and a new spare comes from SPARE_PTR, which only increments, and the APB
rules above keep SPARE_PTR above every spare of a valid entry.

A job that claimed k spares (``spares`` of its result, 1 or 2) writes spare SPARE_PTR + k - 1 into
the entry of its destination slot and advances SPARE_PTR by k. For example, with SPARE_PTR = 4 and
no entry for slot 900, a host program of slot 900 that reran twice stores {VALID, SPARE 5, SLOT 900}
in the lowest-numbered invalid entry and leaves SPARE_PTR at 6. The destination slot is the slot
the job programmed: the line's slot for a host program, the gap slot for a move or a patrol save,
and the REWRITE slot for a restore.

Reads and references
--------------------

A host read senses the line's row with the read references of its region and decodes the result.
Each region keeps a program count (PCOUNTn, 24 bits, incremented by each completed program of one of
its rows, saturating) and an age (AGEn, 16 bits). Both are map registers, saved and restored by
software with the map. Every region's age advances by one every 2^EPOCH_SHIFT cycles and saturates
at 0xFFFF. The age bucket of a region is the number of AGE_THRESH registers whose value is at most
the age (0 to 3), and the wear bucket is the number of WEAR_THRESH registers whose value is at most
the program count. The read references are entry REF_TABLE[4 x age bucket + wear bucket].

Retry ladder
~~~~~~~~~~~~

When a host read decodes as uncorrectable and LADDER_STEPS is greater than the current step, the
read is sensed again with the next step's references: step k (1 to LADDER_STEPS) adds the signed
offsets of LADDERk-1 to the region's three codes, saturating at 0 and 63. Each retry is a new grant
of the macro, with a new translation. When the last step is also uncorrectable, the read completes
with SLVERR and zero data, sets the UNCORR_READ cause and logs its line address. With LADDER_STEPS
at 0 (reset) there are no retries. Retries take the macro before new reads.

Line jobs
---------

A line job owns the macro from its first command to its last, apart from the reads it lends the
macro to (see `Write pausing`_). Every line job translates its line
when it is granted, and a map change that it makes (gap move, retirement, format change) takes
effect only when it completes. The mapping therefore cannot change between a translation and the
access that uses it. With two banks a line job holds only its own bank (see `Banks and the sense
stream`_).

Host programs
~~~~~~~~~~~~~

Writes are combined in a line buffer of 4 entries, one line each, and each entry is programmed by
one host program job. The job runs these steps:

1. Source. A full entry (every byte written) goes straight to encoding. A partial entry first
   needs a *fill read*: the row is sensed and decoded with the retry ladder, the entry's bytes
   replace the decoded bytes, and the full line goes back into the entry. If the fill read is
   uncorrectable, the job ends at once: every write merged into the entry gets B SLVERR, the line
   is unchanged, and the FILL_FAIL cause is set.
2. Encode with the destination region's format (REGIONn.FORMAT) and all flags clear.
3. Pre-read the row with the verify references (two senses, see below).
4. SET phase. Cells not at their target get SET ramp pulses when their target is SET or either
   verify sense reads them at an intermediate level. This takes cells whose target is SET there
   directly, and it takes cells that must leave an intermediate level to SET first. A verify follows
   each round of pulses, for up to SET_MAX rounds.
5. RESET phase. Cells whose target is RESET or an intermediate level, and which are not at RESET,
   get RESET pulses, each round followed by a verify, for up to RESET_MAX rounds.
6. Partial-SET steps. Cells whose target is an intermediate level and which still read at a higher
   resistance get a partial-SET step and a verify, for up to PSET_MAX steps. A cell that overshoots
   to a lower resistance than its target goes back through one RESET pulse.
7. Subblock flip. Cells still off target on either verify sense are stuck, and a stuck cell is
   judged by the sense that differs from its target, by the VERIFY_LO sense when both differ.
   Subblock j (cells 32j to 32j+31) is flipped when, among its stuck cells, more have a wrong even
   bit than would have a wrong even bit after inverting the subblock (the new target of a cell
   holding data bits (odd, even) is the Gray level of (odd, not even)). A cell stuck at its old
   target is not stuck here, and after the flip it stays as a residual stuck cell. If any flag is
   set the line is encoded again with those flags and a second differential write (steps 4 to 6,
   without a new pre-read) runs from the levels of the last verify, so a cell already at its new
   target is never pulsed. There is no third write.
8. Residual check. The residual stuck cells of the last verify are counted per half: a stuck cell
   counts for the odd half when its odd bit is wrong (cells 0 to 274) and for the even half when
   its even bit is wrong (cells 0 to 273 at t=2, 0 to 291 at t=4), so pad bits do not count. The
   count is over the retirement limit when the odd count exceeds PV_LIMITS.RETIRE_ODD or the even
   count exceeds PV_LIMITS.RETIRE_EVEN. Then, if a spare is left and fewer than two reruns were
   used, the job reruns steps 2 to 8 on the spare (see `Retirement`_), with the same line and no
   new source read. Otherwise the job completes. It sets the WRITE_FAIL cause when it was over the
   limit, and its writes get B SLVERR when the residual exceeds what the code corrects (more than
   one odd bit, or more than t even bits), else OKAY. A job whose last program ended with residual
   stuck cells puts one entry into the residual log, with the counts and flags of that program.
9. Completion. The region's program count is incremented, the gap-move count advances, the line
   buffer entry is freed and the B responses of every write merged into the entry are released
   (subject to MAP_SYNC, see `Map persistence`_).

A cell is never pulsed when it already reads at its target, and every pulse command stays within
the current grant. Each pulse command carries one kind and a mask of cells, and pad cells are
programmed to SET like any other cell.

Verify references
~~~~~~~~~~~~~~~~~

Every verify, the pre-read included, is two senses of the row: one with VERIFY_LO and one with
VERIFY_HI, in that order. A cell is at level L only when both senses return L. VERIFY_LO has each
code one or two below the read reference and VERIFY_HI one or two above, so a cell accepted at level
L lies inside the read band of L with a guard band on each side, and reads as L with the reset read
references. With the reset values, a cell verified at level 10 has a resistance between R(18) and
R(21), inside the read band from R(17) to R(22).

.. table:: Reset reference codes

   =================  ==  ==  ==
   Register           r0  r1  r2
   =================  ==  ==  ==
   REF_TABLEn (read)  17  22  40
   VERIFY_LO          16  21  38
   VERIFY_HI          18  23  42
   =================  ==  ==  ==

Moves, refreshes and migrations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A gap move reads its source slot and programs the gap slot, which holds no line, so a reset in the
middle of it loses nothing: the map changes only when the move completes.

A refresh or a migration rewrites a line in its own slot, which would destroy acknowledged data if
a reset came in the middle of the pulses. Such an in-place rewrite of slot S is therefore done in
two line jobs:

1. The save job senses and decodes slot S (with the ladder). If it is uncorrectable the rewrite is
   abandoned and the line is left as it is. Otherwise the job programs the line into the gap row
   (the row that slot GAP translates to), in the format that S will get, and completes by writing
   REWRITE = {VALID, SLOT = S}, which is a map change.
2. The restore job senses and decodes the gap row, programs the line into slot S in place, and
   completes by clearing REWRITE.VALID, which is another map change.

The restore job becomes ready when the save job completes, and with MAP_SYNC set only once
MAP_ACK covers the save job's map change, so that software has saved the REWRITE record before any
pulse reaches slot S. It then goes before every host program, gap move and patrol job. Reads that
are waiting go first, READ_RUN_LIMIT of them at most (see `Grant order`_). A host write to the line
of slot S that arrives in between waits in the line buffer and is programmed after the restore job.

Slot S keeps the line as it was until the restore job starts, and the translation does not look at
REWRITE. A host read of the line between the two jobs therefore senses slot S (or its spare when S
is retired) and returns the line's data, corrected as it was before the refresh. For example, a
read of a line whose save found one odd error returns the line's data, decoded as corrected, and the
same read after the restore decodes as clean.

SCRUB_PAUSE stops new patrol visits but not a pending restore job, which runs whenever HOST_EN is
set. The restore clears REWRITE.VALID and leaves REWRITE.SLOT as it was.

Every program of a row counts for the region of the slot it programs, and a save programs the gap
row, so each save advances the program count (PCOUNTn) of the gap slot's region by one.

After a reset, software restores the map including REWRITE. When HOST_EN is set while
REWRITE.VALID is set, the block runs the restore job before any other use of the macro, reads
included, which copies the saved line from the gap row back to slot S. The reset may have cut an
earlier run of that restore short, so slot S cannot be read before it. The same holds for every
restore whose save did not complete while HOST_EN was set, or after which HOST_EN was cleared, for
example one whose save completed after software had cleared HOST_EN. A host program job never rewrites a line
through the gap row. A reset during a host program can leave that line uncorrectable, including
the bytes that a partial write did not cover, but that write was never acknowledged.

The same two jobs serve every rewrite of a line in its own slot outside a host program, including
one that changes only the line's flags.

Map persistence
---------------

The map registers live in flops and reset to a fresh macro, so a used macro must never be read
through the reset map. ``CTRL.HOST_EN`` therefore resets to clear, and while it is clear every AXI
request completes with SLVERR and no scrub, refresh, migration or gap-move job starts. Map registers
can be written only while HOST_EN is clear and STATUS.BUSY is clear. A line job that was running
when software cleared HOST_EN keeps BUSY set until it completes, so it finishes on the map it
started with, before software can change that map.

The region program counts and ages (PCOUNTn, AGEn) are map registers as well. They take no part in
the translation, but they choose the read references, and with ages restarted from zero the block
would read old, drifted data with the references of young data.

The completion of one line job is one map change, whatever it changes: a gap move whose program
also retired the gap slot advances MAP_SEQ by one and sets both the MAP_CHANGE and the RETIRE
causes.

MAP_SEQ counts the map changes made by the hardware: a gap move, a retirement, a region format or
migration change, and each set or clear of the REWRITE record advance it by one (mod 65,536). APB
writes to map registers do not advance it. Each change sets the MAP_CHANGE cause. A change numbered
N (the value of MAP_SEQ just after it) is *covered* when (MAP_ACK - N) mod 65,536 is below 32,768.

With ``CTRL.MAP_SYNC`` set, four rules keep the saved map at least as new as every acknowledged
write:

* No host program starts while MAP_ACK differs from MAP_SEQ. Such a held program counts as not
  ready in every grant rule, so reads go on while software has not yet acknowledged, including the
  reads that fetch the interrupt handler from this macro.
* A host program job that changed the map (by retiring its slot) holds the B responses of its
  writes until MAP_ACK covers its change. Its line buffer entry stays valid and readable until
  then.
* The restore job of an in-place rewrite waits until MAP_ACK covers its save job's change.
* No patrol visit starts while MAP_ACK differs from MAP_SEQ, because a visit can save its line
  into the gap row, to which a map saved before the last change may still translate a line. A due
  gap move waits in the same way (see `Gap moves`_).

STATUS.MAP_HOLD reads 1 while MAP_SYNC is set and MAP_ACK differs from MAP_SEQ.

A region command of the scrub unit that falls in the done cycle of a job is a change of its own,
so MAP_SEQ then advances by two. A REWRITE record written over APB counts as saved, and its change
number is the MAP_SEQ value at the write. After a reset that is 0, which the reset MAP_ACK already
covers, so the restore does not wait for MAP_ACK.

Software saves the map on each MAP_CHANGE interrupt: it reads MAP_SEQ (N), reads START, GAP,
SPARE_PTR, REWRITE, REGION0 to REGION31, the valid RETIREn entries, PCOUNT0 to PCOUNT31 and AGE0 to
AGE31, stores them in non-volatile memory, reads MAP_SEQ again and, if it is still N, writes N to
MAP_ACK and clears the cause. If MAP_SEQ moved, it reads the map again.

The counts and ages change without a map change, so MAP_SEQ does not follow them and a saved copy
falls behind. Software therefore also saves PCOUNTn and AGEn on its own schedule, for example once
every few epochs (2^EPOCH_SHIFT cycles each) and before a planned reset. An age restored from a
copy that is E epochs old understates the age by E, and a program count by the programs since the
copy.

After a reset, software writes the saved map (SPARE_PTR before the RETIREn entries), counts and
ages while HOST_EN is clear, then sets
HOST_EN and MAP_SYNC together. A restored age advances from the written value at the next epoch,
and a write in the cycle of an epoch step stores the written value. The read references of a
region follow its counts and ages within 34 cycles, so software restores PCOUNTn and AGEn before
the rest of the map, or waits 34 cycles before it sets HOST_EN.

Scrub, refresh and migration
----------------------------

The patrol visits every slot except the gap slot, in increasing slot order, and starts again at
slot 0 after slot 32,768. After a reset it starts at slot 0. Each visit reaches the slot's row through the translation, so a retired
slot is visited at its spare. When the slot that the patrol is about to visit is the gap, or
becomes the gap through a gap move before its visit has started, the patrol skips it and goes on
with the next slot. A gap move that passes the patrol can therefore make it skip a line or visit
one twice in a lap.

Pacing
~~~~~~

The patrol runs only while HOST_EN is set and SCRUB_PAUSE is clear, and only when the block has
been idle for SCRUB_IDLE cycles. The idle count is the number of consecutive cycles with STATUS.BUSY
clear and no AR or AW valid. It stays at zero while the patrol is off and restarts at zero when a
patrol job starts, so the patrol takes one line every SCRUB_IDLE idle cycles. The patrol asks for
the macro in the cycle after the idle count has reached SCRUB_IDLE, and its job starts when the
macro is granted to it, last in the grant order (see `Grant order`_). With MAP_SYNC set the request
waits while MAP_ACK differs from MAP_SEQ (see `Map persistence`_). A request that is still
waiting when SCRUB_PAUSE is set or HOST_EN is cleared is withdrawn and comes again after SCRUB_IDLE
further idle cycles. A patrol job that has started always completes, and so does one whose grant
was already decided when the request was withdrawn, which starts at most two cycles later. With
SCRUB_IDLE at 0 the patrol takes the macro whenever nothing else is waiting for it.

Visits
~~~~~~

A visit is one patrol job. It senses the row with the region's references and the ladder, then:

* If the read is uncorrectable, the line is left as it is, its line address goes into the error
  log and the SCRUB_UNCORR cause is set. The line counts as visited.
* Otherwise the line is refreshed (rewritten in place, as described in `Moves, refreshes and
  migrations`_) when the corrected bit count of the line (odd plus even) is at least
  REFRESH_BITS, with REFRESH_BITS of 0 turning this rule off, when the visit belongs to a
  rewrite-all pass of its region, or when the region is migrating and the line is at t=2.

The patrol goes on to the next slot when the visit's job completes. A refresh is the visit's job
(the save) followed by the restore job, which takes the macro before any other job.

Region passes and ages
~~~~~~~~~~~~~~~~~~~~~~

A pass over a region runs from the region's first visited slot (its first slot, or the next one
when the first is the gap) to its last slot. Slot 32,768 belongs to region 31, so the pass over
region 31 ends after slot 32,768. A pass counts only when it is complete: a pass during which
HOST_EN is cleared does not count, because software may have rewritten the map, and the region's
next pass counts again. SCRUB_PAUSE only delays a pass.

A region's age describes its oldest data, and host writes do not lower it. When the first visit of
a pass over a region is requested while the region's age bucket is at least REFRESH_AGE, the pass
is a rewrite-all pass, and every line of the region is rewritten. When a rewrite-all pass ends
complete, the region's age is set to the number of epoch steps since the pass began, saturating at
0xFFFF. The pass begins in the cycle in which its first visit's job starts, and the steps counted
are those after that cycle up to the cycle in which the age is written. The new age reads from
AGEn from the second cycle after the job of the region's last visit completes (or after the
patrol skips the region's last slot, when that is the gap), and advances from there with every
epoch step. Other passes leave the age unchanged. For example, with EPOCH_SHIFT 20 a rewrite-all
pass that takes 3.5 epochs sets the age to 3 or 4, and the region's age bucket falls back to 0
with the reset thresholds.

Migration
~~~~~~~~~

A region is migrated to t=4 when its wear bucket reaches MIGRATE_WEAR while its format is t=2 and
MIGRATE is clear, or when software names it by writing REGIONn.FORMAT = 1 and REGIONn.MIGRATE = 1
(with HOST_EN clear). The hardware sets both bits in one map change, only while HOST_EN is set,
whether or not the patrol is paused. Regions worn at the same time start one after the other,
lowest region first. New programs in the region use t=4 at once, and the patrol rewrites each line
that it finds at t=2. A visit is migrating when the region's MIGRATE bit is set as the visit is
requested. At the end of the first complete pass over the region that began with MIGRATE set, the
block clears MIGRATE (a map change) and sets the MIGRATE_DONE cause. A migration that starts in the
middle of a pass over its region therefore ends at the end of the next pass. An uncorrectable line
stays at t=2 and does not hold the migration back. Because the format is read back from every line,
a region may hold lines of both formats.

MIGRATE_WEAR values 4 to 7 turn hardware-started migration off, because no wear bucket reaches
them. A region then stays at t=2 however far it is worn, and its program count and wear bucket
keep counting. The setting changes nothing else. A migration that is already in progress
(MIGRATE set) runs to the end of its pass, and a region that software names as above is migrated
as usual. When MIGRATE_WEAR is lowered to 3 or less again, every t=2 region worn to it starts,
as if it had just reached it. The reset value of 3 migrates a region when its program count
reaches WEAR_THRESH2.

Host latency behind maintenance jobs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The patrol runs only in idle windows and a gap move follows a host program, but a host read can
arrive while such a job holds the macro. A read that needs a sense then waits with ARREADY low until
the job completes, and no longer: it goes before the patrol, and before the restore or gap move that
the job made ready. The arbiter decides one cycle ahead, so an AR whose ARVALID rises in the two
cycles before a job's first command waits for that job too. With write pausing on, a read can also
be lent the macro at a pause point of the job and is then accepted earlier (see `Write pausing`_).
The bounds below hold with LADDER_STEPS at 0, no read retry pending, no host program due, R free and
``mac_ready`` high whenever the controller raises a command. In every case the read's sense, if it
is not lent, is the first command on the macro port after the job's last one, and the first R beat
of a clean line follows tSENSE+5 cycles after the AR handshake.

A visit that does not rewrite its line is one sensing line job: one sense per ladder step and the
decode of each. An AR whose ARVALID rises while such a visit holds the macro is accepted at most
tSENSE+40 cycles after ARVALID rises when the visited line is at t=2, and tSENSE+56 cycles when it
is at t=4 (48 and 64 cycles at tSENSE 8). These are the corrected-read budgets of `Targets`_ plus
the two grant cycles of the visit and two cycles for its completion and the read's decision. Each
ladder step that the visit climbs can add as much again.

Every other maintenance job (a visit that saves its line, a restore, a gap move) and every host
program ends with a program, whose length depends on the verify limits (PV_LIMITS) and on the
current grant. Its last command is a verify sense, taken by the macro in cycle c. An AR whose
ARVALID rises while the job holds the macro, no later than cycle c+tSENSE, is accepted at most in
cycle c+tSENSE+13 (cycle 29 after c at tSENSE 8). The 13 cycles are the decode of the verify, the
walk through the program's remaining phases, the residual counts, the flip choice, the completion
and the read's decision. The first R beat then comes at most 2 tSENSE+18 cycles after c. For
example, an AR that rises during the SET rounds of a save waits for the rest of that save and at
most 13 cycles after its last verify returns its levels, and the restore that the save made ready
waits for the read. The bound does not cover a second write after a subblock flip that finds every
cell already at its new target, which sends no command and ends later by the encoding and the
phase walk of that write.

Reads pass a ready restore or gap move only READ_RUN_LIMIT times, and never the restore of a
REWRITE record that software wrote back. A further AR that arrives while READ_RUN_LIMIT reads have
already passed waits for the restore or move as well, with the same bound behind it. A restore
and the gap move that a host program made due can follow each other, and reads waiting after the
restore go before the move.

Write pausing
-------------

A program takes from a few hundred to several thousand cycles, and in 1.0 a read that arrives
meanwhile waits for all of it. With write pausing a line job lends the macro to waiting host reads
between its own commands and then goes on where it stopped. The job's outcome does not change: its
errors, flips, reruns on spares, map changes and B responses are the same with and without pauses.
A read granted to a job in this way is a *lent read*. ``ARB.PAUSE_READS`` sets how many reads a job
lends per command, and 0 turns lending off, so that every job runs as in 1.0. Only the rule for
reads of a line under program (see `Reads of the job's own line`_) applies whatever the setting.

Pause points
~~~~~~~~~~~~

A job pauses only in its *program part*, which runs from its pre-read to its last verify and
includes the second write after a subblock flip and the reruns on spares. A *pause point* is a cycle
of the program part between two commands of the job in which no pulse of the job is in flight, no
sense result is owed to the job, the job is not evaluating a verify (the decision after each verify
pair, the flip choice and the residual count), and the job's next command is not the second sense of
a verify pair. The pre-read is a verify pair too. A cycle in which the job waits for current, for
its grant or for the next pulse group to be built from it, is a pause point, and the count does not
limit lending in it. Such a cycle is a *current wait*.

The *source part* of a job never pauses: the fill read of a partial entry and the source sense of a
move, save or restore, each with its decode and retry ladder. Nor does the time between the last
verify and the completion, because the job has no command left. A job without a program part (a
patrol visit that does not save its line, or a host program whose fill read failed) never lends
the macro.

Lending the macro
~~~~~~~~~~~~~~~~~

At a pause point the macro is granted to a waiting read instead of the job's next command when all
of these hold:

* ``PAUSE_READS`` is not zero,
* the decoder has room for the read's result and the R channel will be free, as for every read,
* the read may go during this job (see `Reads of the job's own line`_),
* fewer than ``PAUSE_READS`` reads have been lent since the job's last command was taken, or the
  job is in a current wait.

Pending retries go first, then new reads, and their senses follow each other with no idle cycle.
The count of lent reads restarts at zero with each command of the job and includes the reads lent
during a current wait. It is compared with ``PAUSE_READS`` as the register reads in the cycle of the
decision, and lending stops when it is at or above the register. So a write of 0 stops lending at
the next decision, and lowering the register below the reads already lent in a pause ends that
pause. During a current wait the count does not limit lending, because the job could not use the
macro anyway, but once a pulse group is ready the job lends only while the count is below the
register.

During a pause only reads are granted. No other host program, restore, gap move or patrol job
starts and no map change is made, so the paused job's translation, line-buffer entry and verify
state stay valid, and every read still translates with the map of its own grant. Lent reads are
host reads in every other respect: they use the read references and the retry ladder, take part in
the telemetry counters and the error log, and return R data and responses as any read. They do not
count towards ``READ_RUN_LIMIT``, so they neither advance nor restart the count of reads that have
passed a ready program job, restore or gap move.

The arbiter still decides one cycle ahead, because the sequencer shows it a cycle in advance that
the job will be at a pause point, and the AR handshake still depends only on registered state.

Reads of the job's own line
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each kind of job treats a read of the line it works on differently:

.. table:: Reads of the line of a running line job

   ============  ====================================================================================================
   Job           Read of its line
   ============  ====================================================================================================
   Host program  From the line buffer at acceptance, with no sense, as a full-entry hit (see below). A retry is held.
   Gap move      Sensed from the source slot, which the move does not change, and may be lent
   Save          Sensed from slot S, which the save does not change, and may be lent
   Restore       Held until the restore completes, unless served from the line buffer
   ============  ====================================================================================================

A host program's entry is full once its program part begins, because a partial entry is filled by
the fill read in the source part. A write that arrives after the job has started opens a younger
entry for the line, which may be partial. An AR whose line has a full entry of a started job and a
younger partial entry is accepted at once, like a full-entry hit, and returns the bytes of the
younger entry laid over those of the job's entry, both as they are in the acceptance cycle. This
holds with or without a pause and also with lending off. For example, while the program of line X
runs, a 4-byte store to X opens partial entry E2, and a load of X returns the 4 new bytes with the
other 60 from the job's entry, without waiting for the program.

A read of the line of a host program whose fill read is still running needs a sense and waits for
the source part to end, as every read does. By then the entry is full, so the read is accepted as
a hit.

A retry is different, because its read was accepted earlier and must be sensed again. A read of
line X can be accepted and sensed before the program of X starts, decode as uncorrectable and wait
for its retry while the program is granted (READ_RUN_LIMIT reads have passed it). That retry is
not lent, since it would sense the row under program. It waits for the job to complete and then
starts again at ladder step 0, as every retry of a line that a job has programmed does. The
general rule is that no read is lent whose line translates to the slot that the job programs: the
slot of a host program's line (also while the job reruns on a spare) and slot S of a restore. A
move or save programs the gap, which no read translates to.

For the same reason, a read that needs a sense and whose line translates to the slot of a running
restore (REWRITE.SLOT) is held, retries included, because that slot is half programmed. A read of
that line served from the line buffer at acceptance needs no grant and is not held. The AR channel
accepts in order, so the ARs behind a held AR also wait until the restore completes, line-buffer
hits and error bursts included. Retries are offered one at a time, oldest first, so a retry behind
a held one waits with it, while new reads are still lent. After the restore the held read senses
slot S and, if it is a retry, starts again at ladder step 0 (see `Ordering`_).

Current during a pause
~~~~~~~~~~~~~~~~~~~~~~

A pause inside a phase keeps the current request and the grant. There is no new arbitration and no
repacking. Lending keeps the units idle for at most the pause's reads, ``PAUSE_READS`` x (tSENSE+1)
cycles (36 at the reset values), and after a current wait inside a phase for at most the one lent
sense that is still running when the next pulse group is ready. At a pause between phases the
request may already have fallen, as it does between phases in 1.0, and the request of the next phase
may rise during the pause. The rules of the current port hold unchanged: the request changes only
while the grant is zero or by falling to zero, units are returned between phases and never while
current flows, and the controller never waits while holding units for more.

Power, reset and HOST_EN
~~~~~~~~~~~~~~~~~~~~~~~~

A paused job is a job in progress. STATUS.BUSY stays set, its clock group stays enabled, and a
sleep or power-down that becomes due waits for it to complete (see `Sleep and power-down`_). A
reset in a pause has the outcome of a reset in the middle of the job: a move or save loses
nothing, a restore is run again from the REWRITE record, and a host program sends no B. Clearing
HOST_EN in a pause changes nothing for the job, which completes on its map. New ARs then complete
as error bursts, and pending retries may still be lent.

Read latency and program progress
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let W be the longest pulse width, the largest of T_RESET, T_SET and T_PSET. With PAUSE_READS at
least 1, LADDER_STEPS 0, R free, no other read waiting and ``mac_ready`` high whenever a command is
raised, a clean read of another line (not the line of a running restore) whose ARVALID rises while
a job is in its program part is accepted within max(tSENSE + W + 2, 3 tSENSE + 16) cycles of
ARVALID rising (40 cycles at the reset timing), and its first R beat follows tSENSE+5 cycles after
the handshake. The two worst cases are a read that arrives just after a pulse command is taken, and
one that arrives just after a pause has lent its last read, so that the job first issues one
command, which may be a whole verify pair followed by its evaluation. The bound holds whatever the
current grant does, because a current wait lends the macro. As for the 1.0 bound of `Host latency
behind maintenance jobs`_, it does not cover a second write after a flip that sends no command. A
read that arrives during the source part waits for that part to end and then for the first pause
point.

Lending never stops a job. Between two of its commands a job lends at most PAUSE_READS reads, each
of which holds the macro for tSENSE+1 cycles, except while it waits for current, which it would also
do without lending. Take a job that issues C commands in its program part and has G current waits
(the wait for each phase's grant, and each pulse group built while no pulse is ready), with a budget
that grants each request after the same delay. Under a stream of reads that never stops, its
duration from its grant to its completion is at most its duration with PAUSE_READS at 0 plus (C + G)
x PAUSE_READS x (tSENSE+1) cycles. The G term covers a read lent in a current wait that is still
sensing when the wait ends. For example, a program of 40 commands with 3 phases that pulse, each in
2 pulse groups, has 9 current waits at most, and at the reset values it is delayed by at most 49 x 4
x 9 = 1,764 cycles.

With PAUSE_READS at 0 every 1.0 bound holds unchanged. With lending on, the bounds of `Host latency
behind maintenance jobs`_ still hold: a read that waits for a job's completion waits no longer than
in 1.0, because no pause point follows the last verify, and a read that is lent is accepted
earlier.

PAUSE_COUNT counts lent reads: every grant of a read or retry at a pause point, once per grant.
Reads served from the line buffer at acceptance are not counted. It saturates at 0xFFFFFFFF and
clears only at reset. STATUS.PAUSED reads 1 from the grant cycle of a lent read until the macro port
takes the job's next command.

Dual-bank configuration
-----------------------

The parameter BANKS of ``lzf_pcmc`` is 1 (the default) or 2. With one bank the block is the
controller that the rest of this document describes, and every rule and figure in it stands as
written. With two banks it drives a macro of two banks, each with its own command port, so that host
reads of one bank go on at full speed while a line job programs the other. Software finds the
configuration in ``VERSION.DUAL_BANK``, which reads 1 with two banks and 0 with one, so the number
of banks is 1 + DUAL_BANK.

The feature is read-while-program, not program-while-program. Two line jobs never run at once, so
the encoder, the flip engine and the current request stay single, and only host reads run beside a
job. With two banks the rest of this document holds as amended by this section, which gives every
rule and figure that changes.

Macro banks
~~~~~~~~~~~

Each bank is the macro of `Macro port`_ at half the rows. It has 16,417 rows, which hold 16,384
lines, one gap and 32 spares, so the two banks together still store 2 MiB. Every macro port is a
packed array over the banks (see `Ports`_), and bank b is driven and sensed on index b of each
(``mac_cmd_row[b]``, ``mac_levels[b]`` and so on). The rules of `Macro port`_ for a command held
until ready, a sense and a pulse hold for each bank on its own signals. Each bank keeps its own
command timing: a command to one bank never waits for the other, and both banks can have a command
in progress in the same cycle. tSENSE, T_RESET, T_SET, T_PSET and T_PWRUP are common to both banks.

Only the running line job sends pulses, so ``mac_pulse_en`` is high in at most one bank, and the
units in flight are counted as in `Programming-current port`_. The two bits of ``mac_power_down``
are always equal, so both banks are powered down and up together. The power-up wait of `Macro port`_
waits for both banks: u is the first cycle at or after f + T_PWRUP in which both bits of
``mac_ready`` are high, and neither bank gets a command before cycle u + 2. A wake-up from
power-down (see `Wake-up`_) likewise ends only with both bits high in the same cycle. After the wait
each bank's commands wait only for its own ``mac_ready``. A macro that holds one bank's ready low
delays the commands of that bank, and the sense stream while a stream sense waits for it (see `Banks
and the sense stream`_), but never a command of a line job in the other bank.

Bank map
~~~~~~~~

With two banks LA bit 14, which is AXI address bit 20, selects the bank. The lower MiB is bank 0 and
the upper MiB is bank 1, so software can keep its code in one bank and the data it programs in the
other. Each bank is a start-gap array of its own, with its own START, GAP, count of completed host
programs and spare pointer, and its own 16 regions. A line stays in its bank: its gap moves, its
spares and the gap row that holds it during an in-place rewrite are all in its bank.

.. table:: Map sizes per configuration

   ====================  =====================================  ======================================================
   Quantity              One bank                               Two banks, for bank b
   ====================  =====================================  ======================================================
   Lines                 32,768, line LA                        16,384, the LAs with LA[14] = b, line l = LA[13:0]
   Slots                 0 to 32,768                            0 to 16,384 of bank b
   Spare rows            64, spare s is row 32,769 + s          32, spare s is row 16,385 + s of bank b
   Rows                  32,833, rows 0 to 32,832               16,417, rows 0 to 16,416 on mac_cmd_row[b]
   START                 0 to 32,767, in START                  0 to 16,383, in START (bank 0) or START1 (bank 1)
   GAP                   0 to 32,768, reset 32,768, in GAP      0 to 16,384, reset 16,384, in GAP or GAP1
   Spare pointer         0 to 64 (64 none left), in SPARE_PTR   0 to 32 (32 none left), in SPARE_PTR or SPARE_PTR1
   Region of a slot      slot[15:10], slot 32,768 in 31         16 b + slot[13:10], slot 16,384 in 16 b + 15
   Regions               32                                     16, regions 16 b to 16 b + 15
   Retirement entries    64, keyed by slot                      64 shared by both banks, keyed by bank and slot
   Gap-move count        one, against GAP_INTERVAL              one per bank, both against GAP_INTERVAL
   ====================  =====================================  ======================================================

A logical line LA of bank b, with l = LA[13:0], is translated in the three steps of `Address
translation`_ at the bank's size:

1. The base slot is (l + START_b) mod 16,384, where START_b is START in bank 0 and START1 in
   bank 1.
2. The slot is the base slot, plus one if the base slot is greater than or equal to GAP_b, which is
   GAP in bank 0 and GAP1 in bank 1.
3. If a valid RETIREn entry holds BANK b and this slot, the row is 16,385 + SPARE in bank b.
   Otherwise the row is the slot number in bank b.

For example, with START1 = 5 and GAP1 = 100, LA 16,478 (AXI address 0x101780) is line 94 of bank 1.
Its base slot is 99 and it is in slot 99, LA 16,479 is in slot 101, and slot 100 of bank 1 is the
gap. Both lines are in region 16. LA 94 (address 0x001780) is line 94 of bank 0 and goes through
START and GAP, so with a fresh bank-0 map it is in slot 94 of bank 0.

A gap move of bank b becomes due after every GAP_INTERVAL completed host programs of bank b, and it
moves only bank b's gap. With GAP_b greater than 0 it copies slot GAP_b - 1 to slot GAP_b and
decrements GAP_b. With GAP_b equal to 0 it copies slot 16,384 to slot 0, sets GAP_b to 16,384 and
increments START_b (mod 16,384). The other rules of `Gap moves`_ hold for the moves of each bank,
and moves that are due in both banks are ordered as described in `Maintenance, power and reset with
two banks`_.

Each bank retires into its own spares. A job of bank b claims the spare at bank b's pointer and
advances that pointer, and a job that claimed k spares writes spare SPARE_PTR_b + k - 1 into its
entry, as in `Retirement`_. A bank whose pointer has reached 32 cannot retire, whatever the other
bank has left, and its programs then end as programs with no spare left (see `Errors`_). The 64
RETIREn entries are shared. The BANK field of an entry gives the bank of its SLOT and of its SPARE,
which is the spare within that bank (0 to 31, row 16,385 + SPARE). A retirement replaces the spare
of the valid entry with the same bank and slot, or else takes the lowest-numbered entry that is not
valid. A bank never has more than 32 valid entries, so a free entry is always found.

The APB rules of `Retirement`_ hold per bank. Among the valid entries no bank and slot and no bank
and spare appear twice. A write of RETIREn with VALID set and a SPARE at or above the pointer of its
bank is refused, and so is a write of SPARE_PTR or SPARE_PTR1 at or below the SPARE of a valid entry
of its bank. For example, take SPARE_PTR = 2, SPARE_PTR1 = 3 and RETIRE0 = {VALID, BANK 1, SPARE 1,
SLOT 100} as the only valid entry. A write of {VALID, BANK 0, SPARE 1, SLOT 100} to RETIRE1 is
accepted, because that slot and that spare are bank 0's, while a write of {VALID, BANK 1, SPARE 2,
SLOT 100} to RETIRE1 is refused. A write of 1 to SPARE_PTR1 is refused, and a write of 1 to
SPARE_PTR is accepted.

An in-place rewrite stays in its bank. The save of the line in slot S of bank b programs bank b's
gap row and completes by writing REWRITE = {VALID, BANK b, SLOT S}. The restore senses that gap row
and programs slot S of bank b. There is one REWRITE record for the block, so one in-place rewrite at
a time: while it is valid no gap move of either bank and no patrol job starts, and a host program of
the line in slot REWRITE.SLOT of bank REWRITE.BANK is not ready.

Region n is in bank n / 16, so regions 0 to 15 are bank 0's and 16 to 31 bank 1's. REGIONn, PCOUNTn
and AGEn keep their addresses, and a region carries the format, migration state, program count and
age of every row reached through its slots, spares included, as with one bank. A save advances the
program count of the region of its own bank's gap slot.

Map registers of two banks
~~~~~~~~~~~~~~~~~~~~~~~~~~

START, GAP and SPARE_PTR hold bank 0's map, and START1, GAP1 and SPARE_PTR1 hold bank 1's. With two
banks START stores the written value mod 16,384 (bit 14 reads 0), GAP stores values above 16,384 as
16,384 and resets to 16,384, and SPARE_PTR stores values above 32 as 32. The three bank-1 registers
follow every rule of the map registers: they reset to a fresh bank, a write takes one wait state,
and a write while HOST_EN or STATUS.BUSY is set is refused with PSLVERR. BUSY is one bit for the
whole block, so a write to a map register of either bank is refused while a line job or a read runs
in either bank. With one bank the three addresses are unmapped: an access gets PSLVERR, a read
returns 0, and the access completes in its first cycle. REWRITE.BANK and RETIREn.BANK read 0 and
ignore writes with one bank.

A line job changes only its own bank's START, GAP, spare pointer, RETIREn entries and regions, and
only when it completes. MAP_SEQ counts the changes of both banks, one per job completion as before,
and MAP_ACK, MAP_SYNC and the MAP_CHANGE cause work as with one bank. Software saves START1, GAP1
and SPARE_PTR1 with the rest of the map (see `Map persistence`_), and after a reset it writes
SPARE_PTR and SPARE_PTR1 before the RETIREn entries.

The error log and the residual log give a line's LA with its bank bit. An address of bank 1 has bit
20 of LOG_POP.ADDR, and bit 14 of RESID_POP.LA, set.

Banks and the sense stream
~~~~~~~~~~~~~~~~~~~~~~~~~~

A line job holds the bank of its rows from its grant to its completion. We call that bank the *job's
bank* and the other one the *free bank*. At most one line job runs, so while none runs both banks
are free.

Host reads (new, parked and retries), the fill read of a partial entry and the source sense of a gap
move, save, restore or patrol visit, each with its retry-ladder steps, all feed the one decoder.
Together they form the *sense stream*, and the macro takes at most one stream sense every tSENSE + 1
cycles, whichever bank it goes to. That is the spacing of back-to-back reads with one bank, so the
decoder's room, the R pacing and the read timing of `Acceptance and timing`_ do not change. The
commands of a job's program part (its pre-read, pulses and verify senses) go to its bank's port
outside the stream and do not use the decoder. The macro therefore has at most two operations at
once: a command of the job in its bank, and a stream sense in the free bank or, at a pause point, in
the job's bank. A stream sense and a verify sense that return their levels in the same cycle are
both taken, each from its own bank's ``mac_levels``, and neither is delayed.

An *opening* is a cycle in which a stream sense may be commanded. It is at least tSENSE + 1 cycles
after the cycle in which the previous stream sense was taken, the decoder has room, and for a host
read the R window is free as described in `Acceptance and timing`_. The arbiter decides one cycle
ahead which stream sense takes an opening, in this order:

1. The source sense of the running job, or its next ladder step.
2. At a pause point of the job at which it may lend its bank (see `Lending the macro`_), a read of
   the job's bank: a pending retry, then a parked read, then the AR at the handshake.
3. A read of the free bank, or of either bank while no job runs: a pending retry, then a parked
   read, then the AR at the handshake.

Among the retries, and among the parked reads, the oldest one that may go is chosen. A read that
must wait for the job (a read of the job's bank outside item 2, or one that may not be lent, see
`Reads of a line under a job with two banks`_) therefore never holds the reads behind it. A read of
the job's bank is sensed only under item 2, so no host read is ever sensed in the job's bank in the
job's source part, nor between its last verify and its completion.

Reads of the free bank are granted as if no job ran, in the job's source part as well as in its
program part, apart from the openings that items 1 and 2 take. While no read of the job's bank waits
they never delay a command of the job's program part, and they delay each source sense of the job,
and each of its ladder steps, by at most tSENSE cycles, the rest of the stream sense in flight.

Reads of the job's bank follow `Write pausing`_, with the count of lent reads, the PAUSE_READS limit
and the current waits unchanged. At a pause point at which such a read may be lent, the job holds
its next command until the read is granted, and no other stream sense is granted meanwhile. The read
takes the next opening, which for a host read also needs a free R window. With R free and clean
lines in the decoder that comes within max(tSENSE, 7) cycles, once the stream sense in flight and
the R bursts already booked (8 beats at most) have ended. The job holds for at most max(tSENSE, 7)
cycles. If the read has not been granted by then, because the host holds R off or the decoder has no
room, the job issues its next command and the read waits for a later pause point, so a job never
waits longer than that on the R channel or the decoder. A hold is not a lent read and does not count
towards PAUSE_READS. PAUSE_COUNT and STATUS.PAUSED count and show lent reads only, which are reads
of the job's bank. A read of the free bank granted while the job is at a pause point is not lent.

Starting a line job with two banks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While no line job runs, the next job is the first ready one in the order of `Grant order`_: the
restore, then the gap moves in the order in which they became due, then the oldest ready host
program, then the patrol. Only reads of that job's bank can pass it. READ_RUN_LIMIT and the rule for
a full line buffer count only those reads, and reads of the other bank neither advance nor restart
the count. While the count allows, a pending retry or a parked read of a host program's bank passes
the program, and so does an AR of its bank at the handshake that has its R window, also while it
waits for an opening. An AR that waits at the handshake for an R window does not hold the program
back, and it is parked once the program has started. A restore or gap move is passed, while its
count allows, only by a read of its bank decided in the same cycle. Apart from these reads, the job
is decided in the first cycle in which no read is decided, and no earlier than the cycle after the
previous job completed. Reads share one translation per cycle with the job, and they are decided at
most once every tSENSE + 1 cycles, so a read of the other bank delays the job's decision by one
cycle at most. The job's first command goes to its bank's port as soon as that port is ready (a read
of its bank granted just before may still be sensing), or, when it is a source sense, takes the next
opening under item 1 of `Banks and the sense stream`_. A ready job therefore starts at once however
many reads of the other bank wait, and a job that begins with a source sense waits at most tSENSE
cycles for it while the decoder has room.

For example, with reads of bank 0 arriving every 9 cycles at the reset values, a partial write to
bank 1 is granted as soon as its entry is ready, and its fill read is sensed at most 8 cycles later
than with no reads. With one bank the same program waits for READ_RUN_LIMIT reads, 8 reads or 72
cycles, and with READ_RUN_LIMIT at 0 until the reads stop.

In the cycle in which a line job completes, no read of its bank (new, parked or retry) is decided,
because LA + START is formed in the decision cycle and would mix the job's old START with its new
GAP at a wrap move. Reads of the other bank are decided as usual in that cycle, because nothing of
their map changes. For example, with START1 = 5 and GAP1 = 0, line 100 of bank 1 is in slot 106. The
wrap move copies slot 16,384 to slot 0 and sets GAP1 to 16,384 and START1 to 6, and line 100 stays
in slot 106. A read of line 100 decided in the completion cycle would add the old START, compare
with the new GAP and sense slot 105, which holds line 99 and decodes clean. The read is decided in a
later cycle instead and senses slot 106.

When no read of its bank waits, a gap move's source sense is taken within eight cycles of the
completion that made it due, and up to tSENSE cycles later while a read of the other bank is being
sensed.

Parked reads
~~~~~~~~~~~~

The AR channel accepts in order. With one bank a read that waits at the handshake holds only reads
that need the same busy macro, but with two banks it would hold the reads of the free bank behind a
read of the job's bank. So with two banks an AR is *parked*, that is, accepted into a read slot
without a grant, when all of these hold:

* a line job runs and the AR's line is in the job's bank,
* the AR needs a sense (HOST_EN is set, the burst is legal and the line is not served from the line
  buffer at acceptance),
* it will not be granted in the next cycle,
* a read slot is free and fewer than 4 of the 8 read slots hold parked reads.

An AR of the job's bank that cannot be parked, because 4 reads are parked or no slot is free, waits
at the handshake as with one bank. It holds every AR behind it, those of the free bank included,
until it is parked, lent or granted after the job. An AR of the free bank is never parked.

A parked read is granted from its slot as a retry is: at a pause point of its bank under item 2 of
`Banks and the sense stream`_, or, once its bank is free, under item 3, after the retries and ahead
of the AR at the handshake. The oldest parked read that may go is chosen. A parked read translates
and looks up the line buffer at its grant, as every grant does. Its R beats are booked at its grant,
as an AR's are at its handshake, so it goes only into an opening whose R window is free. For the R
pacing and the timing of `Acceptance and timing`_ the cycle in which a parked read is decided counts
as its handshake. A parked read stops counting against the limit of 4 when it is granted, and from
then on it is an ordinary read, whose retries are retries. As for every AR, the value of HOST_EN
at the AR handshake decides, so a read parked with HOST_EN set is still granted and served after
software has cleared HOST_EN.

R keeps the order of one ID across the banks. A read accepted after a parked read with the same ID,
in either bank, returns its burst after the parked read's, so its first beat can come later than
tSENSE+5 cycles after its handshake. Reads with different IDs complete in any order, and a read of
the free bank can pass a parked read.

With one bank nothing is parked, because every read behind a waiting one needs the same bank.

Reads of a line under a job with two banks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rules of `Reads of the job's own line`_ hold with two banks, with two changes that keep the AR
channel moving.

A read of the line of a running host program whose entry is full is served from the line buffer at
acceptance and is never parked, as with one bank. An AR of that line that arrives while the job's
entry is still partial, because its fill read has not merged, is parked. It needs no sense and no
pause point. In the first cycle in which the job's entry is full, the read takes the job's entry
with the bytes of the younger entry for the line, if there is one, laid over it, both as they are in
that cycle, and it then completes like a line-buffer hit accepted in that cycle. The same holds for
a read that was parked under an earlier job and whose line is that of the host program that starts.
If the fill read is uncorrectable the job ends without a merge, and the parked read is granted after
the job like any other. It senses the unchanged line and copies the line buffer at its grant. A read
completed from the entry counts in neither the CNT_* counters nor PAUSE_COUNT.

For example, a 4-byte store to line X in bank 1 opens the partial entry E1 and starts program J with
a fill read. A load of X arrives while the fill read is in flight and is parked, and the loads of
bank 0 behind it go on. When the fill merges, the load returns the 4 stored bytes and the 60 filled
bytes of E1. If a later store to X opened the entry E2 before the merge, its bytes are laid over
them.

A read of the line of a running restore (slot REWRITE.SLOT of bank REWRITE.BANK) is parked until the
restore completes, instead of holding the AR channel. The parked reads behind it that may be lent
are granted at the restore's pause points, oldest first, and the ARs behind it are accepted, parked
or granted as usual. After the restore has completed, and not in its completion cycle, the held read
is granted, senses slot S and, if it is a retry, starts again at ladder step 0. Only when 4 reads
are parked does the next AR of the restore's bank hold the AR channel, as described in `Parked
reads`_.

A pending retry of a line whose slot the job programs is still not lent and waits for the job, as
with one bank, but the other retries that may go are not held behind it.

Maintenance, power and reset with two banks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Gap moves that are due in both banks are served in the order in which they became due. A move
becomes due only when a host program of its bank completes, and one job completes at a time, so two
moves never become due in the same cycle. Both can be due when the first has to wait, for example
while HOST_EN is clear, which stops gap moves but not the programs of entries already in the line
buffer. A pending restore still goes before both. Reads of the first move's bank pass it at most
READ_RUN_LIMIT times, and the reads that pass the second are counted from the cycle after the first
completes. With MAP_SYNC set each move waits until MAP_ACK equals MAP_SEQ, so the second also waits
until software has acknowledged the first one's change.

The patrol visits bank 0 and then bank 1. It visits slots 0 to 16,384 of bank 0 except bank 0's gap,
then slots 0 to 16,384 of bank 1 except bank 1's gap, and then starts again at slot 0 of bank 0,
where it also starts after a reset. Every visit reaches its slot's row through the translation, so
the spares in use are visited in place of their retired slots. The rules of `Scrub, refresh and
migration`_ hold per bank: the patrol skips the slot that is its bank's gap, the pass over
region 16 b + 15 ends after slot 16,384 of bank b, and region ages and migrations stay per region.
A visit is a line job of its slot's bank, and reads of the other bank go on during it. Regions worn
at the same time start their migrations in increasing region number, so those of bank 0 first.

With two banks a cycle is quiet (see `Sleep and power-down`_) only when neither bank has a command
in progress and no read is parked. A parked read is an outstanding AXI transaction, so sleep and
power-down entry wait for the job in one bank, the reads in the other and every parked read. The
macro port's clock group is enabled while either bank has work.

A reset clears every bit of ``mac_cmd_valid``, ``mac_pulse_en`` and ``mac_power_down`` at once,
together with the current request, so it ends the commands of both banks. The outcomes of a reset in
`Clock and reset`_ and `Moves, refreshes and migrations`_ hold bank by bank. The reads in flight in
either bank, parked reads included, are dropped with no R beat, and a job in progress has the
outcome it has with one bank. When software has written back a valid REWRITE record and sets
HOST_EN, the restore is granted before any other line job and before any read of its bank, and the
reads of the other bank are served meanwhile as reads of the free bank.

Read latency and job progress with two banks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A clean read of the free bank has the timing of `Acceptance and timing`_ whatever the job does. Its
first R beat comes tSENSE+5 cycles after its handshake, and back-to-back reads keep R at least 80%
busy. Only the openings taken by the job's source senses and by lent reads are lost to them.

A read of the job's bank waits for a pause point as with one bank, then for an opening while the job
holds, and is then sensed. Take the conditions of `Read latency and program progress`_: PAUSE_READS
at least 1, LADDER_STEPS 0, R free, no other read of the job's bank waiting and ``mac_ready`` high
whenever a command is raised. Beside a stream of clean reads of the free bank, the first R beat of a
clean read of another line than a running restore's, whose ARVALID rises while the job is in its
program part, comes within

  max(tSENSE + W + 2, 3 tSENSE + 16) + max(tSENSE, 7) + tSENSE + 5

cycles of ARVALID rising. The first term is the one-bank bound up to the pause point, the second the
hold for an opening and an R window, and the third the read itself. W is the longest pulse width, as
before.

.. table:: Bound for a read of the job's bank

   ======  =================  ======
   tSENSE  W                  Cycles
   ======  =================  ======
   2       1                  36
   2       24 (reset widths)  42
   8       1                  61
   8       24 (reset widths)  61
   15      1                  96
   15      24 (reset widths)  96
   ======  =================  ======

The bounds of `Host latency behind maintenance jobs`_ hold for reads of the job's bank while no read
of the free bank waits, with the decision cycle of a parked read in place of its handshake.

Each lent read can now cost the job a hold of up to max(tSENSE, 7) cycles besides its tSENSE + 1
cycles of sensing. With two banks the units of a grant held through a pause therefore sit idle for
at most PAUSE_READS x (tSENSE + 1 + max(tSENSE, 7)) cycles (68 at the reset values), and the
progress bound of `Read latency and program progress`_ becomes the duration with PAUSE_READS at 0
plus (C + G) x PAUSE_READS x (tSENSE + 1 + max(tSENSE, 7)) cycles. The program of 40 commands and 9
current waits of that section is then delayed by at most 49 x 4 x 17 = 3,332 cycles. Reads of the
free bank add nothing to either figure. They delay only the job's source part, by at most tSENSE
cycles per source sense. The targets of two banks are listed in `Targets`_.

Power states
------------

The block saves power in two ways. In every state the units that have no work have their clock
stopped by a clock gate, and with ``CTRL.SLEEP_EN`` set the whole block goes to sleep after a
quiet spell, optionally with the macro powered down.

.. table:: Power states

   ===========  ===========================================  ===================  ==========================================================  =====================================
   State        Clocks                                       Macro                Entered                                                     Left
   ===========  ===========================================  ===================  ==========================================================  =====================================
   Run          each group gated while it has no work        powered              reset, end of a wake-up                                     sleep entry
   Light sleep  every group gated, free-clock units running  powered              SLEEP_EN set, max(SLEEP_IDLE, 1) quiet cycles, PD_EN clear  a wake-up condition, or PD_EN set
   Power-down   as light sleep                               mac_power_down high  as light sleep with PD_EN set, or PD_EN set in light sleep  a wake-up condition, or PD_EN cleared
   Wake-up      as in Run                                    powering up          leaving power-down                                          T_PWRUP cycles and mac_ready high
   ===========  ===========================================  ===================  ==========================================================  =====================================

Clock gating
~~~~~~~~~~~~

The units are clocked in groups. A gated group gets a clock edge in every cycle in which it has
work, and in the cycle after. Every gate is also open in the first three cycles after reset.

.. table:: Clock groups

   ==========  ===================================================  ==========================================================================================================
   Group       Units                                                Clock enabled in a cycle with
   ==========  ===================================================  ==========================================================================================================
   Front end   ``lzf_axi_rd``, ``lzf_axi_wr``, ``lzf_line_buf``     AR, AW or W valid while the port is open, a read or write slot in use, a line-buffer entry
   Macro port  ``lzf_macro_port``                                   a command offered to the port, a command, sense or pulse in progress
   Decoder     ``lzf_line_dec``                                     a captured sense, a line in the decoder
   Line jobs   ``lzf_pv_seq``, ``lzf_line_enc``, ``lzf_cur_sched``  a job grant, a job in progress, a nonzero current request or grant
   Free clock  ``lzf_regs``, ``lzf_telemetry``, ``lzf_pwr_mgr``,    every cycle
               ``lzf_op_arb``, ``lzf_wear_lvl``, ``lzf_read_ref``,
               ``lzf_scrub``
   ==========  ===================================================  ==========================================================================================================

The register file, the telemetry, the request detection in the power manager, the map registers,
and the epoch and age counters of the read references stay on the free clock, so APB accesses,
interrupts and ageing never wait for a gate. The operation arbiter stays there too, because it
sees every request for the macro (reads, host programs, gap moves, patrol jobs) and decides one
cycle ahead.

Gating costs no cycle. The enable of a group is formed in the same cycle as the request that gives
the group work, and the gate's latch passes it on to the rising edge that ends that cycle, so the
edge that takes the request also clocks the group. For example, an AR that arrives while the front
end is gated raises the front end's enable in its own cycle, the handshake happens at the end of
that cycle as in an ungated block, and the first R beat of a clean read still comes tSENSE + 5
cycles after the handshake. Seen from the ports, the block in Run behaves exactly as if it had no
gates.

For the idle-activity target a flop whose clock is gated in a cycle counts as a flop whose enable
is low in that cycle, so the share is taken per cycle of ``clk`` over every ``lzf_reg`` bit.

Sleep and power-down
~~~~~~~~~~~~~~~~~~~~

A cycle is *quiet* when SLEEP_EN is set and, in that cycle, AR and AW are not valid, no AXI
transaction is outstanding, the line buffer is empty, no line job is granted or running, the macro
port and the decoder are idle, the current request and grant are zero, and the patrol is between
lines and not due. A paused line job is running. The block leaves Run at the end of the
max(SLEEP_IDLE, 1)-th consecutive quiet cycle. With SLEEP_IDLE = 256 and a block that falls quiet in
cycle q, cycle q + 255 is the 256th quiet cycle and the block sleeps from cycle q + 256. Any cycle
that is not quiet starts the count again, so a sleep that becomes due while a program-and-verify job
runs waits for the job to complete and then for SLEEP_IDLE quiet cycles.

With PD_EN clear the block enters light sleep. With PD_EN set it enters power-down, and
``mac_power_down`` is high from the first sleeping cycle. Setting PD_EN in light sleep moves the
block to power-down in the next cycle.

While the block sleeps, ``s_axi_arready`` and ``s_axi_awready`` are low, so no AXI handshake
happens and a request waits with its valid high. W has no address to follow and R and B have
nothing to return. The APB port works as in Run, map registers included, and the region ages
keep advancing. Interrupt causes are set and ``irq`` follows them as in Run.

Wake-up
~~~~~~~

Light sleep ends at the end of a cycle in which AR or AW is valid, the patrol is due (its idle
count has reached SCRUB_IDLE with the patrol enabled), or SLEEP_EN is clear. The block is in Run
from the next cycle, so an AR whose valid rises in sleeping cycle w can be taken in cycle w + 1,
and the first R beat of a clean read comes in cycle w + tSENSE + 6, one cycle later than in Run.

Power-down ends in the same way, and also when PD_EN is cleared. ``mac_power_down`` falls in the
next cycle, f = w + 1. The block stays closed to AXI and sends the macro no command until it is
in Run, which it enters at the end of the first cycle that is at least T_PWRUP cycles after f
with ``mac_ready`` high, so no earlier than cycle f + T_PWRUP + 1. An AR whose valid rises in
cycle w therefore gives its first R beat of a clean read no earlier than cycle
w + T_PWRUP + tSENSE + 7 (cycle w + 31 at the reset values).

A reset in any state returns the block to Run with ``mac_power_down`` low, and the first command
to the macro follows the power-up wait of `Macro port`_, as after every reset.

Telemetry
---------

Four saturating 32-bit counters count host line reads that needed the array, once per read with
the status of its last decode (after the ladder): CNT_CORR_ODD and CNT_CORR_EVEN count reads whose
odd or even half was corrected, CNT_UNCORR_ODD and CNT_UNCORR_EVEN reads whose odd or even half was
uncorrectable. A read can count in two counters. Reads lent the macro by a paused job count like
any other. Reads served from the line buffer at acceptance, fill reads and patrol reads are not
counted. The counters clear only at reset. A read whose bytes
all come from its line-buffer copy completes with OKAY even when its sense is uncorrectable, but it
still counts, logs its line address and sets UNCORR_READ, because the array line is bad.

The error log is a FIFO of 8 line addresses (bits 5:0 zero) of uncorrectable host and patrol reads,
oldest first. A patrol read logs its logical line shifted left by 6. When a host address and a
patrol address arrive in the same cycle, the host address is logged first and the patrol address
one cycle later. LOG_STATUS.COUNT gives the number of entries. Reading LOG_POP returns the oldest
address and removes it, and reads 0 with no effect when the log is empty. An address that arrives
while the log holds 8 is dropped, which sets LOG_STATUS.OVERFLOW and the LOG_OVERFLOW cause.
OVERFLOW clears when the read of LOG_POP that empties the log removes its last entry. An address
that arrives in the cycle of a LOG_POP read enters before the read, so a full log drops it and a log
of one entry is not emptied. The residual log behaves the same with RESID_POP.

The residual log is a FIFO of 8 entries, one for every line job whose last program ended with
residual stuck cells (a job that reran on a spare logs its last program only). An entry holds the
logical line, the flip flags the line was written with, and the residual stuck odd and even bits,
each saturating at 15 (see RESID_POP). RESID_STATUS, RESID_POP and the overflow behave as
LOG_STATUS and LOG_POP, without an interrupt cause for the overflow. Every such job sets the
RESIDUAL cause, also when its entry is dropped. RESID_TOTAL_ODD and RESID_TOTAL_EVEN add the full
residual counts of every such job, dropped entries included, and saturate at 2^32 - 1. For example,
a program of line 0x0123 with flags 0x81 that ends with 1 stuck odd bit and 17 stuck even bits
reads from RESID_POP as 0xF1810123 and adds 1 and 17 to the totals.

PAUSE_COUNT counts the reads lent by paused jobs, as described under `Write pausing`_.

The RETIRE cause is set by a job that claimed at least one spare, SCRUB_UNCORR by each
uncorrectable patrol read, and MIGRATE_DONE by each region that completes its migration.

Ordering
--------

This section gives the outcome wherever requests can meet on one line or one resource, or says
that the order is free.

.. table:: Ordering of requests on shared state

   ======================================================  ===============================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================
   Case                                                    Outcome
   ======================================================  ===============================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================
   Reads of one ID                                         R bursts in AR order.
   Reads of different IDs                                  Free. A line-buffer hit or a clean read can pass a corrected or retried read.
   Writes of one ID                                        B responses in AW order, whether OKAY or SLVERR.
   Writes of different IDs                                 B order is free. Data take effect in AW order: for two writes to one byte, the one whose AW was accepted later leaves its value.
   Write after write to one line                           An AW that finds an entry for its line whose job has not started merges into it, even when that entry is already ready. The entry is ready only when every write merged into it has delivered WLAST. Once the entry's job has started, a later AW to the line opens a new entry, which is programmed after the first.
   Ready entries                                           Programmed oldest first, interleaved with reads by the grant order below.
   Read and write to one line                              Each byte of the read data is the value of some write to that byte, or the earlier array content, that is not older than the last write to that byte acknowledged before the AR handshake, and whose AW came before the R beat carrying the byte. Bytes of one read may come from different writes.
   Read after B                                            A read whose AR handshake comes after the B of a write returns that write's bytes or newer ones, or reports uncorrectable.
   Read of a line in the line buffer, at acceptance        If the youngest entry for the line is full (every byte written), the read is accepted without the macro and returns that entry's data as it is at acceptance, also while the entry's job runs. If the youngest entry is partial and an older entry of the line is full (the entry of a started host program, or of a completed one whose B is held), the read is accepted the same way and returns the younger entry's bytes over the older entry's, both as they are at acceptance. An older full entry behind a younger partial one counts only in this case.
   Read of a line in the line buffer, at grant             If the line has any entry (youngest), its data and byte mask are copied at grant. The decoded line fills the bytes not in the copy.
   Write entering the line buffer                          An AW reaches the line buffer in the cycle after its handshake, and the rules above that speak of an AW finding an entry apply in that cycle. A read looked up before then does not see the write, as the rule for read and write to one line allows. AR acceptance never depends on an AW of the same cycle.
   Entry lifetime                                          An entry stays readable until its job completes and, with MAP_SYNC, until its held B responses are released. A partial entry becomes full when its fill read has merged.
   Read during a line job                                  Reads that need the macro wait with ARREADY low until the job lends the macro at a pause point (see Write pausing) or completes, and after completion go before the restore or gap move that the job made ready (READ_RUN_LIMIT reads at most). Reads served from the line buffer complete during the job.
   Read of the line of a running job                       A host program's line is served from the line buffer at acceptance (row above), with or without a pause, and a pending retry of that line waits for the job to complete. A moved or saved line is sensed from the source slot, which the job does not change. A read of the line of a running restore is not granted, retries included, until the restore completes, and the ARs behind it wait as well.
   Requests during a pause                                 Only reads are granted, retries first. No other line job, restore, gap move or patrol job starts and the map does not change. Lent reads do not count towards READ_RUN_LIMIT.
   Host write to a line being moved or rewritten in place  The write waits in the line buffer and is programmed after the job, at the line's new slot. For an in-place rewrite it waits for the restore job.
   Read of a line being rewritten in place                 Between the save and the restore job the read senses the line's own slot, which the save left unchanged, and returns its data.
   Retry across a program                                  A retry is a new grant and translates again. It may see a program that completed between two attempts, whose data it may then return. A read whose line was programmed, moved or rewritten in place by a line job that completed after the grant of its last attempt starts its next attempt again at ladder step 0, so a row written since is never sensed with a ladder step meant for its old content.
   Gap move against reads                                  A read is translated at its grant, and the map changes only when the move completes, so every read uses the map of its own grant.
   Job completion and B                                    B is sent after the job that programmed the write completes. With MAP_SYNC and a map change made by that job, B waits for MAP_ACK.
   APB writes to configuration                             Take effect at the end of the access. A job in progress may use the old or the new value of a configuration field for its remaining steps, except the map registers, which cannot be written while BUSY is set, and PAUSE_READS, which every lending decision compares as it reads in that cycle. A count already at or above a lowered GAP_INTERVAL, SCRUB_IDLE or SLEEP_IDLE has reached it.
   Two banks: reads of one ID in both banks                R bursts in AR order, parked reads included. A read accepted after a parked read of its ID sends its burst after the parked read's (see Parked reads).
   Two banks: stream senses at one opening                 The job's source sense and its ladder steps first, then reads of the job's bank at a pause point, then the other reads. Among reads, retries before parked reads before the AR at the handshake, and among retries and among parked reads the oldest that may go (see Banks and the sense stream).
   Two banks: ready entries of both banks                  Programmed oldest first, one line job at a time, whatever their banks.
   Two banks: read and verify sense ending together        A stream sense and a verify sense of the job that return levels in the same cycle are both taken, and neither is delayed.
   Two banks: read of the free bank during a job           Granted as if no job ran, also in the job's source part and in its completion cycle, after the openings taken by the job's source senses and lent reads.
   Two banks: read of the job's bank                       Sensed only when lent at a pause point, never in the job's source part or after its last verify. Otherwise it is parked (at most 4 parked reads) or waits at the handshake, and a parked read is granted after the job ahead of new ARs.
   Two banks: read of a program's line in its fill         Parked, and completed without a sense from the job's entry with the younger entry over it, in the first cycle in which the job's entry is full. If the fill read fails, sensed after the job. A store then a load of a bank-1 line during its fill read returns the stored bytes over the filled line.
   Two banks: read of a restore's line                     Parked until the restore completes, then sensed from slot S. The parked reads behind it that may go are lent at pause points, oldest first, and the ARs behind it are accepted as usual until 4 reads are parked.
   Two banks: job completion cycle                         No read of the job's bank (new, parked or retry) is decided and no line job is granted. Reads of the free bank are decided with their unchanged map.
   Two banks: ready job and reads of the other bank        The job is granted at once. Only reads of its bank pass it and count towards READ_RUN_LIMIT, and its source sense takes the next opening ahead of the reads of the other bank.
   Two banks: gap moves due in both banks                  Served in the order in which they became due, which is never the same cycle. With MAP_SYNC each waits until MAP_ACK equals MAP_SEQ, so the second waits for the acknowledgement of the first one's change.
   Two banks: retirement in both banks                     Each bank claims spares from its own pointer, and a bank with none left does not retire. New entries of either bank take the lowest-numbered entry that is not valid.
   Two banks: APB write to a map register                  PSLVERR while HOST_EN or BUSY is set, for the registers of both banks, whichever bank holds the work.
   ======================================================  ===============================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================

Grant order
~~~~~~~~~~~

When the macro is free it is granted in this order:

1. A pending read retry, then a new read. Reads yield to a ready program job after READ_RUN_LIMIT
   consecutive reads have passed it over (0 means never by count), and whenever a program job is
   ready and the line buffer is full. They yield to a ready restore or gap move after
   READ_RUN_LIMIT reads have passed it over, and at once when READ_RUN_LIMIT is 0.
2. The restore job of an in-place rewrite, then a pending gap move.
3. The oldest ready host program job.
4. A patrol job (scrub, refresh save or migration save).

The reads that pass a restore or move are counted from the cycle in which it becomes ready, which
is the cycle after the save or host program that made it ready completes. So a read that waits
for that job is granted next, and the restore or move follows it. Reads pass a restore only when
HOST_EN has stayed set since its save completed, so never the restore of a REWRITE record that
software wrote back (see `Moves, refreshes and migrations`_).

A held program (MAP_SYNC, MAP_ACK behind MAP_SEQ) is not ready in any of these rules, and neither
is a program of the line in slot REWRITE.SLOT while REWRITE.VALID is set. A read is
granted only when the decoder has room for its result, and so is every maintenance job, because
each senses its source first. A sensed line is therefore never lost.

A patrol job starts only with HOST_EN set, REWRITE.VALID clear, no move due and, with MAP_SYNC set,
MAP_ACK equal to MAP_SEQ. A patrol request for the slot that is currently the gap (which a move can
bring about while the request waits) is not granted until GAP has moved on. A read that arrives
while a line job runs is granted at the job's next pause point when the job may lend the macro, and
otherwise when the job completes, also when that job was a save or a host program and its restore or
gap move is ready (see `Host latency behind maintenance jobs`_).

While a line job runs, the macro is not free, and the order above does not apply. At a pause point
of the job (see `Write pausing`_) the arbiter chooses between the job's next command and a lent
read:

1. A pending read retry, then a new read, when the job may lend the macro.
2. Otherwise the job's next command.

With two banks, reads are granted in the order of `Banks and the sense stream`_, and line jobs in
the order above, as described in `Starting a line job with two banks`_.

Errors
------

.. table:: Errors

   ==============================================================  ========================================================  ============================================================
   Event                                                           Response                                                  Side effects
   ==============================================================  ========================================================  ============================================================
   AXI request while HOST_EN is clear                              SLVERR (every R beat, or B)                               no macro access
   FIXED burst, size above 3, longer than the line or crossing it  SLVERR, zero read data                                    no macro access, W data dropped
   Read uncorrectable after the ladder                             SLVERR and zero data on every beat                        UNCORR_READ cause, line address logged, counters
   Read uncorrectable, every byte from its line-buffer copy        OKAY, data of the copy                                    UNCORR_READ cause, line address logged, counters
   Fill read uncorrectable for a partial write                     B SLVERR for every write in the entry                     line unchanged, FILL_FAIL cause
   Residual stuck cells over the limit, spare left                 none visible, job reruns on the spare (at most twice)     retirement, RETIRE and MAP_CHANGE causes
   Over the limit, no spare left or reruns used up                 B OKAY if the residual is within the code, else B SLVERR  WRITE_FAIL and RESIDUAL causes, residual log entry
   Residual beyond the code but within the limits                  B SLVERR                                                  RESIDUAL cause, residual log entry
   Gap-move source uncorrectable                                   none                                                      copied as sensed levels, stays uncorrectable
   Patrol read uncorrectable                                       none                                                      line left unchanged, SCRUB_UNCORR cause, line address logged
   Error log full                                                  none                                                      address dropped, LOG_STATUS.OVERFLOW, LOG_OVERFLOW cause
   APB access to an unmapped address                               PSLVERR, read data 0                                      none
   APB write to a read-only register                               PSLVERR                                                   none
   APB write to a map register with HOST_EN or BUSY set            PSLVERR                                                   none
   APB write of a valid RETIREn repeating a valid slot or spare    PSLVERR                                                   none, the table is unchanged
   APB write of a valid RETIREn with a spare not below SPARE_PTR   PSLVERR                                                   none, the table is unchanged
   APB write of SPARE_PTR at or below a valid entry's spare        PSLVERR                                                   none
   ==============================================================  ========================================================  ============================================================

Registers
---------

Addresses are byte offsets on the APB port. Access is RW (read and write), RO (read-only, a write
gets PSLVERR) or W1C (write one to clear). Bits not listed read as zero and ignore writes. The map
registers are marked "map": they are RW only while HOST_EN and BUSY are clear.

.. table:: Register map

   ==============  =================  ======  ======================  ================================================================
   Offset          Name               Access  Reset                   Content
   ==============  =================  ======  ======================  ================================================================
   0x000           ID                 RO      0x4C5A4601              block identifier
   0x004           CTRL               RW      0x00000004              host enable, map sync, scrub pause, sleep and power-down enables
   0x008           STATUS             RO      0x00000000              busy, map hold, paused
   0x00C           IRQ_STATUS         W1C     0x00000000              interrupt causes
   0x010           IRQ_ENABLE         RW      0x00000000              interrupt enables
   0x014           MAP_SEQ            RO      0x00000000              map change count
   0x018           MAP_ACK            RW      0x00000000              map change acknowledge
   0x01C           VERSION            RO      0x00000102              release of the block, dual-bank flag
   0x020           TIMING0            RW      0x00001008              sense and power-up times
   0x024           TIMING1            RW      0x00081804              pulse widths
   0x028           PV_LIMITS          RW      0x00010844              verify rounds and retirement limits
   0x02C           CUR_WEIGHT         RW      0x80010204              current weights and request limit
   0x030           ARB                RW      0x00000408              read run limit, reads lent per job command
   0x034           WEAR               RW      0x00000064              gap interval
   0x038           SCRUB              RW      0x03320400              patrol and refresh settings
   0x03C           SLEEP              RW      0x00000100              sleep idle time
   0x040           EPOCH              RW      0x00000014              age epoch
   0x044 to 0x04C  AGE_THRESH0 to 2   RW      0x10, 0x100, 0x1000     age bucket thresholds
   0x050 to 0x058  WEAR_THRESH0 to 2  RW      0x400, 0x4000, 0x40000  wear bucket thresholds
   0x05C           VERIFY_LO          RW      0x00261510              lower verify references
   0x060           VERIFY_HI          RW      0x002A1712              upper verify references
   0x064           LADDER_STEPS       RW      0x00000000              number of retry steps
   0x080 to 0x0BC  REF_TABLE0 to 15   RW      0x00281611              read references per age and wear bucket
   0x0C0 to 0x0DC  LADDER0 to 7       RW      0x00000000              retry step offsets
   0x100           START              RW map  0x00000000              start-gap START
   0x104           GAP                RW map  0x00008000              start-gap GAP
   0x108           SPARE_PTR          RW map  0x00000000              next spare to claim
   0x10C           REWRITE            RW map  0x00000000              slot being rewritten in place
   0x110           START1             RW map  0x00000000              start-gap START of bank 1, two banks only
   0x114           GAP1               RW map  0x00004000              start-gap GAP of bank 1, two banks only
   0x118           SPARE_PTR1         RW map  0x00000000              next spare of bank 1 to claim, two banks only
   0x180 to 0x1FC  REGION0 to 31      RW map  0x00000000              region format and migration
   0x200 to 0x2FC  RETIRE0 to 63      RW map  0x00000000              retirement table
   0x300 to 0x37C  PCOUNT0 to 31      RW map  0x00000000              region program counts
   0x380 to 0x3FC  AGE0 to 31         RW map  0x00000000              region ages
   0x400           CNT_CORR_ODD       RO      0x00000000              reads with a corrected odd half
   0x404           CNT_CORR_EVEN      RO      0x00000000              reads with a corrected even half
   0x408           CNT_UNCORR_ODD     RO      0x00000000              reads with an uncorrectable odd half
   0x40C           CNT_UNCORR_EVEN    RO      0x00000000              reads with an uncorrectable even half
   0x410           LOG_STATUS         RO      0x00000000              error log fill and overflow
   0x414           LOG_POP            RO      0x00000000              oldest logged address, read to remove
   0x418           RESID_STATUS       RO      0x00000000              residual log fill and overflow
   0x41C           RESID_POP          RO      0x00000000              oldest residual log entry, read to remove
   0x420           RESID_TOTAL_ODD    RO      0x00000000              residual stuck odd bits of all programs
   0x424           RESID_TOTAL_EVEN   RO      0x00000000              residual stuck even bits of all programs
   0x428           PAUSE_COUNT        RO      0x00000000              reads lent by paused line jobs
   ==============  =================  ======  ======================  ================================================================

Every other address in 0x000 to 0xFFF is unmapped, and with one bank so are 0x110 to 0x118. The
reset values are those of one bank. With two banks VERSION has DUAL_BANK set and GAP resets to
0x00004000. The register fields follow.

.. table:: Register fields

   ================================  =====  ==============  ======  ======================  ============================================================================================================================================================================
   Register                          Bits   Field           Access  Reset                   Meaning
   ================================  =====  ==============  ======  ======================  ============================================================================================================================================================================
   ID                                31:0   ID              RO      0x4C5A4601              identifies the block
   VERSION                           7:0    MINOR           RO      2                       minor release number
   VERSION                           15:8   MAJOR           RO      1                       major release number
   VERSION                           16     DUAL_BANK       RO      BANKS - 1               1 with two banks, 0 with one, so software reads the number of banks as 1 + DUAL_BANK
   CTRL                              0      HOST_EN         RW      0                       AXI requests are served (clear: every request gets SLVERR and no maintenance job starts)
   CTRL                              1      MAP_SYNC        RW      0                       hold host programs, gap moves, patrol visits, restores and B responses for MAP_ACK
   CTRL                              2      SCRUB_PAUSE     RW      1                       patrol stopped
   CTRL                              3      SLEEP_EN        RW      0                       light sleep after SLEEP_IDLE idle cycles
   CTRL                              4      PD_EN           RW      0                       power the macro down in sleep
   STATUS                            0      BUSY            RO      0                       an AXI transaction, line-buffer entry, line job or macro command is in flight (a job that is due but not started does not count)
   STATUS                            1      MAP_HOLD        RO      0                       MAP_SYNC set and MAP_ACK differs from MAP_SEQ
   STATUS                            2      PAUSED          RO      0                       a line job has lent the macro to a read and the macro port has not yet taken the job's next command
   IRQ_STATUS                        8:0    causes          W1C     0                       see the interrupt cause table
   IRQ_ENABLE                        8:0    enables         RW      0                       one bit per cause
   MAP_SEQ                           15:0   SEQ             RO      0                       incremented by each hardware map change, wraps
   MAP_ACK                           15:0   ACK             RW      0                       last MAP_SEQ value saved by software
   TIMING0                           3:0    T_SENSE         RW      8                       sense latency in cycles, 2 to 15 (0 and 1 are stored as 2)
   TIMING0                           15:8   T_PWRUP         RW      16                      cycles from power-down release to the first command
   TIMING1                           7:0    T_RESET         RW      4                       RESET pulse width in cycles, 1 to 255 (0 is stored as 1)
   TIMING1                           15:8   T_SET           RW      24                      SET ramp width, 1 to 255 (0 is stored as 1)
   TIMING1                           23:16  T_PSET          RW      8                       partial-SET step width, 1 to 255 (0 is stored as 1)
   PV_LIMITS                         3:0    SET_MAX         RW      4                       SET rounds per phase
   PV_LIMITS                         7:4    RESET_MAX       RW      4                       RESET rounds per phase
   PV_LIMITS                         11:8   PSET_MAX        RW      8                       partial-SET steps per phase
   PV_LIMITS                         14:12  RETIRE_ODD      RW      0                       odd residual stuck bits allowed without retirement
   PV_LIMITS                         18:16  RETIRE_EVEN     RW      1                       even residual stuck bits allowed without retirement
   CUR_WEIGHT                        7:0    RESET_WEIGHT    RW      4                       units per cell in a RESET pulse, 1 to 255 (0 is stored as 1)
   CUR_WEIGHT                        15:8   SET_WEIGHT      RW      2                       units per cell in a SET ramp, 1 to 255 (0 is stored as 1)
   CUR_WEIGHT                        23:16  PSET_WEIGHT     RW      1                       units per cell in a partial-SET step, 1 to 255 (0 is stored as 1)
   CUR_WEIGHT                        31:24  MAX_REQUEST     RW      128                     largest request; must be at least the largest weight
   ARB                               7:0    READ_RUN_LIMIT  RW      8                       reads that may pass a ready program job (0 for no limit) or a ready restore or gap move (0 for none), with two banks counting reads of that job's bank only
   ARB                               15:8   PAUSE_READS     RW      4                       reads lent per job command, 0 turns lending off (compared at every lending decision)
   WEAR                              15:0   GAP_INTERVAL    RW      100                     host programs between gap moves, 0 for no moves
   SCRUB                             15:0   SCRUB_IDLE      RW      1024                    idle cycles before each patrol job
   SCRUB                             18:16  REFRESH_BITS    RW      2                       corrected bits that make a patrol refresh a line, 0 for never
   SCRUB                             21:20  REFRESH_AGE     RW      3                       age bucket that starts a rewrite-all pass
   SCRUB                             26:24  MIGRATE_WEAR    RW      3                       wear bucket that starts a migration to t=4, 4 to 7 for never
   SLEEP                             15:0   SLEEP_IDLE      RW      256                     idle cycles before light sleep
   EPOCH                             4:0    EPOCH_SHIFT     RW      20                      ages advance every 2^EPOCH_SHIFT cycles
   AGE_THRESHn                       15:0   THRESH          RW      0x10, 0x100, 0x1000     age bucket = number of thresholds at most the age
   WEAR_THRESHn                      23:0   THRESH          RW      0x400, 0x4000, 0x40000  wear bucket = number of thresholds at most the program count
   VERIFY_LO, VERIFY_HI, REF_TABLEn  5:0    R0              RW      see reset table         threshold between levels 11 and 10
   VERIFY_LO, VERIFY_HI, REF_TABLEn  13:8   R1              RW      see reset table         threshold between levels 10 and 01
   VERIFY_LO, VERIFY_HI, REF_TABLEn  21:16  R2              RW      see reset table         threshold between levels 01 and 00
   LADDER_STEPS                      3:0    STEPS           RW      0                       retry steps, 0 to 8 (larger values are stored as 8)
   LADDERn                           5:0    D0              RW      0                       signed offset added to R0 at step n+1
   LADDERn                           13:8   D1              RW      0                       signed offset added to R1 at step n+1
   LADDERn                           21:16  D2              RW      0                       signed offset added to R2 at step n+1
   START                             14:0   START           RW map  0                       start-gap rotation, with two banks bank 0's, stored mod 16,384 so that bit 14 reads 0
   GAP                               15:0   GAP             RW map  32768                   slot of the gap, 0 to 32,768 (larger values are stored as 32,768), with two banks bank 0's gap, 0 to 16,384 (larger values are stored as 16,384, reset 16,384)
   SPARE_PTR                         6:0    PTR             RW map  0                       next spare to claim, 0 to 64 (larger values are stored as 64), 64 when none is left, with two banks bank 0's, 0 to 32 (larger values are stored as 32), 32 when none is left
   REWRITE                           15:0   SLOT            RW map  0                       slot whose line is saved in the gap row
   REWRITE                           16     BANK            RW map  0                       bank of SLOT with two banks (reads 0 and ignores writes with one bank)
   REWRITE                           31     VALID           RW map  0                       an in-place rewrite of SLOT is in progress
   START1                            13:0   START           RW map  0                       start-gap rotation of bank 1, two banks only
   GAP1                              15:0   GAP             RW map  16384                   slot of bank 1's gap, 0 to 16,384 (larger values are stored as 16,384), two banks only
   SPARE_PTR1                        5:0    PTR             RW map  0                       next spare of bank 1 to claim, 0 to 32 (larger values are stored as 32), 32 when none is left, two banks only
   REGIONn                           0      FORMAT          RW map  0                       format of new programs, 0 t=2, 1 t=4
   REGIONn                           1      MIGRATE         RW map  0                       migration to t=4 in progress
   RETIREn                           15:0   SLOT            RW map  0                       retired slot
   RETIREn                           21:16  SPARE           RW map  0                       spare that replaces it (row 32,769 + SPARE, with two banks 0 to 31 and row 16,385 + SPARE of bank BANK)
   RETIREn                           24     BANK            RW map  0                       bank of SLOT and SPARE with two banks (reads 0 and ignores writes with one bank)
   RETIREn                           31     VALID           RW map  0                       entry in use
   PCOUNTn                           23:0   COUNT           RW map  0                       completed programs of the region's rows, saturating
   AGEn                              15:0   AGE             RW map  0                       region age in epochs, saturating
   CNT_*                             31:0   COUNT           RO      0                       saturating count, see Telemetry
   LOG_STATUS                        3:0    COUNT           RO      0                       entries in the error log, 0 to 8
   LOG_STATUS                        8      OVERFLOW        RO      0                       an address was dropped since the log was last emptied
   LOG_POP                           20:0   ADDR            RO      0                       oldest logged line address; the read removes it
   RESID_STATUS                      3:0    COUNT           RO      0                       entries in the residual log, 0 to 8
   RESID_STATUS                      8      OVERFLOW        RO      0                       an entry was dropped since the log was last emptied
   RESID_POP                         14:0   LA              RO      0                       logical line of the program
   RESID_POP                         23:16  FLIPS           RO      0                       flip flags the line was written with
   RESID_POP                         27:24  ODD             RO      0                       residual stuck odd bits, saturating at 15
   RESID_POP                         31:28  EVEN            RO      0                       residual stuck even bits, saturating at 15
   RESID_TOTAL_*                     31:0   COUNT           RO      0                       saturating sums of the residual stuck bits per half
   PAUSE_COUNT                       31:0   COUNT           RO      0                       reads granted at pause points, saturating at 0xFFFFFFFF, with two banks reads of the job's bank only
   ================================  =====  ==============  ======  ======================  ============================================================================================================================================================================

Targets
-------

The targets of the requirements are measured as follows. Cycle counts are rising edges of ``clk``,
and the AR handshake cycle counts as cycle 0.

.. table:: Targets

   ===========================  ===================================================================================  ======================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================
   Target                       Limit                                                                                Measurement
   ===========================  ===================================================================================  ======================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================
   Clean-read latency           first R beat within tSENSE+5 cycles                                                  cycles from the AR handshake to the first cycle with RVALID high for that read; every read of a saturating stream of 64-byte INCR reads of random clean lines, one ID, RREADY always high, tSENSE 8, at least 1,000 reads
   R utilization                at least 80%                                                                         in the same stream, cycles with RVALID and RREADY high divided by the cycles from the first R beat to the last
   Corrected-read latency, t=2  first R beat within tSENSE+36 cycles                                                 as the clean-read latency, on a stream where every line has one odd error and two even errors, back to back, at least 200 reads, maximum over the reads
   Corrected-read latency, t=4  first R beat within tSENSE+52 cycles                                                 the same with four even errors per line in t=4 regions
   Host read behind a job       AR handshake within tSENSE+13 cycles                                                 cycles from the cycle in which the macro takes the last command of a program-ending maintenance job or host program (its last verify sense) to the AR handshake of a clean read whose ARVALID rose while the job held the macro and before that sense returned its levels; reads of clean lines as for the clean-read latency, one at a time, at random times while the patrol refreshes lines (REFRESH_BITS 1, SCRUB_IDLE 4), READ_RUN_LIMIT 8, at least 10 such reads, maximum over the reads
   Host read during a program   AR handshake within max(tSENSE+W+2, 3 tSENSE+16) cycles                              cycles from ARVALID rising to the AR handshake of a clean read of another line whose ARVALID rose while a job was in its program part, under the conditions of `Read latency and program progress`_, and the first R beat tSENSE+5 cycles after the handshake. Reads are issued one at a time at random times while host programs with stuck cells, subblock flips and reruns on spares run, PAUSE_READS 1 and 4, at tSENSE 2, 8 and 15 with every pulse width 1 and with the reset widths, at least 10 such reads per setting, maximum over the reads
   Error rate                   within three sigma per half                                                          see below
   Idle activity                at most 2% of flop enables per cycle                                                 enabled lzf_reg bits divided by all lzf_reg bits, per cycle of clk, a flop whose clock is gated counting as not enabled, counted by the checker bound to lzf_reg over 10,000 cycles that start 100 cycles after the last activity, with HOST_EN set, SCRUB_PAUSE set, SLEEP_EN clear and no AXI traffic
   Free-bank read latency       first R beat within tSENSE+5 cycles                                                  two banks: as the clean-read latency, with every read in bank 0, while bank 1 runs back-to-back host programs of whole and partial lines with stuck cells, subblock flips and reruns on spares, and no read of bank 1
   Free-bank R utilization      at least 80%                                                                         two banks: as the R utilization, in the same stream
   Job progress, whole lines    within 1% of the run without reads                                                   two banks: cycles from the first AW handshake to the last B handshake of at least 100 host programs of whole lines in bank 1 with stuck cells, subblock flips and reruns on spares, BREADY always high, at the reset timing, run once with no reads and once beside a saturating stream of 64-byte INCR reads of clean bank-0 lines with RREADY always high, with the same programs and stuck cells in both runs
   Job progress, partial lines  each source sense waits at most tSENSE cycles                                        two banks: the same two runs with partial-line writes, LADDER_STEPS 2 and some lines whose fill read needs a ladder step. The run beside the stream takes at most 1% plus tSENSE cycles per source sense (each fill read, each of its ladder steps and each source sense of a gap move) longer than the run without reads
   Job-bank read latency        first R beat within max(tSENSE+W+2, 3 tSENSE+16) + max(tSENSE, 7) + tSENSE+5 cycles  two banks: cycles from ARVALID rising to the first cycle with RVALID high for a clean read of bank 1, of another line than a running restore's, whose ARVALID rose while a job of bank 1 was in its program part, under the conditions of `Read latency and job progress with two banks`_. The reads of bank 1 are issued one at a time at random times on their own ID, beside a saturating stream of 64-byte INCR reads of clean bank-0 lines on another ID, while host programs with stuck cells, subblock flips and reruns on spares run in bank 1, with PAUSE_READS 1 and 4, at tSENSE 2, 8 and 15 with every pulse width 1 and with the reset widths, at least 10 such reads per setting, maximum over the reads
   ===========================  ===================================================================================  ======================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================================

The rows whose measurement begins with "two banks" are measured with BANKS = 2, and the others
with one bank. With two banks the clean-read latency, R utilization, corrected-read latency, error
rate and idle activity are measured as well, with their lines spread over both banks and the same
limits. The two rows of a host read behind or during a job are targets of one bank, and with two
banks a read of the job's bank is measured by the job-bank row.

The error-rate run preloads 20,000 lines through the macro model with the reference encoder, in
t=2 regions with all flags clear, applies persistent and independent bit errors with a raw bit
error rate of 1.55e-3 to every stored bit, and reads each line once with LADDER_STEPS at 0. Each
half is judged at the decoder output. The odd half fails when its status is UNCORR or any returned
odd user bit, flag or format bit differs from what was written. The even half fails when its
status is UNCORR or any even bit, compared before the flag inversion (returned even bit XOR decoded
flag against written even bit XOR written flag), differs. So a miscorrected half counts as failed.
The expected count per half is 20,000 times the block failure rate of the reference paper
(Multi-tiered reliability of MLC PRAM, section 6.1),

  BFR = sum over i from t+1 to N of C(N, i) BER^i (1 - BER)^(N - i),

with N = 275 and t = 1 for the odd half and N = 274 and t = 2 for the even half. The run passes
when each measured count lies within three standard deviations, sqrt(20,000 BFR (1 - BFR)), of
its expected count.

.. table:: Expected failures at a raw bit error rate of 1.55e-3

   ===========  ===  =  ========  ==================  =================
   Half         N    t  BFR       Expected of 20,000  Three-sigma range
   ===========  ===  =  ========  ==================  =================
   odd          275  1  6.860e-2  1372.0              1265 to 1479
   even at t=2  274  2  9.245e-3  184.9               145 to 225
   even at t=4  292  4  1.057e-4  2.1                 0 to 6
   ===========  ===  =  ========  ==================  =================
