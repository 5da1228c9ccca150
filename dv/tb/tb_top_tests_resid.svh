// Top-level tests of programs that end with residual stuck cells, included in tb_top

longint resid_case_odd[INSTANCES];
longint resid_case_even[INSTANCES];

// Random odd user bits and every even user bit zero. The even codeword is then zero, so every BCH
// check bit is zero, and with no flags the flag cells (256 to 263) target level 00. So does the
// format cell (264) at t=2.
function automatic line_t resid_odd_only_line();
  return random_line() & {(LINE_BITS / 2) {2'b10}};
endfunction

// Row as the program should leave it: the line encoded without flags, stuck cells at their level
function automatic levels_t resid_stored(input line_t data, input int fmt, input int cells[$],
                                         input int level);
  levels_t levels;
  lzf_ref_encode(data, 8'h00, 1'(fmt), levels);
  foreach (cells[k]) levels[2*cells[k]+:2] = 2'(level);
  return levels;
endfunction

// One full-line write of an odd-only line onto stuck cells, then a read of it. odd_bits and
// even_bits are the residual counts that the cell map gives for those cells, and the B response,
// causes and read follow from them and from the line's format. Nothing here goes over the
// retirement limits, so no spare is claimed.
task automatic resid_case(input int inst, input int la, input int cells[$], input int level,
                          input int odd_bits, input int even_bits, input int first_id,
                          input string what);
  int row = line_row(inst, la);
  int fmt = line_fmt(inst, la);
  bit beyond = !within_code(fmt, odd_bits, even_bits);
  line_t data = resid_odd_only_line();
  line_t decoded;
  int odd_status;
  int even_status;
  int decoded_even_bits;
  bit decoded_fmt;
  bit [7:0] decoded_flags;
  int uncorr_odd;
  int uncorr_even;
  resid_entry_t entries[$];
  resid_entry_t want;
  lzf_axi_txn txn;

  // Program
  foreach (cells[k]) banks_stick(inst, row, cells[k], level);
  if (beyond) lzf_txn_allow_program_fail(inst, la, 1);
  txn = write_line(inst, first_id, la, data);
  wait_write(inst, txn, beyond ? RESP_SLVERR : RESP_OKAY, {what, ": write"});
  wait_quiet(inst);

  // RESIDUAL alone, one log entry, no retirement
  expect_reg(inst, REG_IRQ_STATUS, 'h1ff, 1 << IRQ_RESIDUAL, {what, ": RESIDUAL alone"});
  want.la = la;
  want.flags = 0;
  want.odd_bits = odd_bits;
  want.even_bits = even_bits;
  resid_drain(inst, entries);
  if (entries.size() != 1 || !resid_equal(entries[0], want)) begin
    report_error($sformatf("%s: %0d residual log entries, first %s, expected %s", what,
                           entries.size(), entries.size() ? resid_text(entries[0]) : "none",
                           resid_text(want)));
  end
  resid_case_odd[inst] += odd_bits;
  resid_case_even[inst] += even_bits;
  expect_reg(inst, REG_RESID_TOTAL_ODD, -1, int'(resid_case_odd[inst]), {what, ": RESID_TOTAL_ODD"});
  expect_reg(inst, REG_RESID_TOTAL_EVEN, -1, int'(resid_case_even[inst]),
             {what, ": RESID_TOTAL_EVEN"});
  expect_reg(inst, REG_MAP_SEQ, -1, 0, {what, ": MAP_SEQ"});
  expect_reg(inst, REG_SPARE_PTR, -1, 0, {what, ": SPARE_PTR"});
  write_reg(inst, REG_IRQ_STATUS, 'h1ff);

  // The reference codec must agree with the counts, else the case is set up wrong
  lzf_ref_decode(resid_stored(data, fmt, cells, level), 1'(fmt), decoded, odd_status, even_status,
                 decoded_even_bits, decoded_fmt, decoded_flags);
  if (beyond != (odd_status == REF_UNCORR || even_status == REF_UNCORR)) begin
    report_error($sformatf("%s: stored row decodes with status %0d/%0d", what, odd_status,
                           even_status));
  end

  // Read: data within the code, else SLVERR with zero data, UNCORR_READ and the address logged
  read_reg(inst, REG_CNT_CORR_ODD + 8, uncorr_odd);
  read_reg(inst, REG_CNT_CORR_ODD + 12, uncorr_even);
  txn = read_line(inst, first_id + 1, la);
  axi[inst].wait_txn(txn);
  wait_quiet(inst);
  if (beyond) begin
    check_all_slverr(txn);
    expect_reg(inst, REG_IRQ_STATUS, 'h1ff, 1 << IRQ_UNCORR_READ, {what, ": UNCORR_READ alone"});
    expect_reg(inst, REG_LOG_STATUS, 'h10f, 1, {what, ": one logged address"});
    expect_reg(inst, REG_LOG_POP, -1, la * 64, {what, ": logged address"});
  end else begin
    expect_read(txn, data, {what, ": read"});
    expect_reg(inst, REG_IRQ_STATUS, 'h1ff, 0, {what, ": no cause after the read"});
  end
  expect_reg(inst, REG_CNT_CORR_ODD + 8, -1, uncorr_odd + int'(odd_bits > 1),
             {what, ": CNT_UNCORR_ODD"});
  expect_reg(inst, REG_CNT_CORR_ODD + 12, -1, uncorr_even + int'(even_bits > (fmt != 0 ? 4 : 2)),
             {what, ": CNT_UNCORR_EVEN"});
  write_reg(inst, REG_IRQ_STATUS, 'h1ff);
endtask

// residual_slverr: RETIRE_ODD 7 and RETIRE_EVEN 7, so residuals past the code stay within the
// retirement limits. Cells 256 (flag 0) and 264 (format bit) stuck at level 11 leave two odd bits
// at t=2 (columns 0x235 and 0x24E, an even-weight syndrome). Cells 256, 259 and 262 stuck at 01
// leave three even bits, more than t=2, and at t=2 these three do not miscorrect. The same three
// cells in a t=4 region are within the code. With two banks the even case is a line of bank 1.
task automatic test_residual_slverr();
  int la_odd = 'h123;
  int la_even = (BANKS == 2) ? bank_la(1, 'h124) : 'h124;
  int la_t4 = 'h525;
  int region;
  int fmt;
  int pv_limits = 'h0007_7844;

  void'(line_place(0, la_t4, region, fmt));
  write_reg(0, REG_REGION0 + 4 * region, 1);
  write_reg(0, REG_PV_LIMITS, pv_limits);
  expect_reg(0, REG_PV_LIMITS, -1, pv_limits, "PV_LIMITS");
  bring_up(0);
  if (line_fmt(0, la_odd) != 0 || line_fmt(0, la_even) != 0 || line_fmt(0, la_t4) != 1) begin
    report_error("residual_slverr: lines not in regions of the formats the cases need");
  end

  resid_case(0, la_odd, '{256, 264}, 2'b11, 2, 0, 0, "two odd bits at t=2");
  resid_case(0, la_even, '{256, 259, 262}, 2'b01, 0, 3, 2, "three even bits at t=2");
  resid_case(0, la_t4, '{256, 259, 262}, 2'b01, 0, 3, 4, "three even bits at t=4");
endtask

`LZF_TOP_TEST(residual_slverr, test_residual_slverr())
