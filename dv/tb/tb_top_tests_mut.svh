// Top-level tests written for lines that the other tests reach without checking

localparam int MUT_PAD_CELL_T2 = 274;
localparam int MUT_LAST_CELL_T4 = 291;
localparam int MUT_CHECK_CELL_T2 = 260;
localparam int MUT_LOG_DEPTH = 8;

// gap_move_wrap_t4: gap_move_walk with region 31 at t=4, so the move from GAP 0
// reads the line of slot 32,768 in the format of region 31 and writes it to
// slot 0 in that of region 0
task automatic test_gap_move_wrap_t4();
  write_reg(0, REG_REGION0 + 4 * 31, 1);
  expect_reg(0, REG_REGION0 + 4 * 31, -1, 1, "REGION31 written with HOST_EN clear");
  test_gap_move_walk();
endtask

// even_pad_t2: at t=2, cell 274 lies past the even code, so a wrong even bit
// there is no residual. The program ends clean, with no residual log entry,
// and the line reads back.
task automatic test_even_pad_t2();
  int la = 'h155;
  line_t data = random_line();
  levels_t target;
  lzf_axi_txn txn;
  int row;
  int fmt;
  string what = "even_pad_t2";

  bring_up(0);
  row = line_row(0, la);
  fmt = line_fmt(0, la);
  if (fmt != 0) report_error($sformatf("%s: line 0x%04x is not at t=2", what, la));
  preload_line(0, la, random_line());
  lzf_ref_encode(data, 8'h00, 1'(fmt), target);
  flip_stick(0, row, MUT_PAD_CELL_T2, int'(target[2*MUT_PAD_CELL_T2+:2] ^ 2'b01));
  write_reg(0, REG_IRQ_ENABLE, 'h1ff);

  txn = write_line(0, 0, la, data);
  wait_write(0, txn, RESP_OKAY, what);
  wait_quiet(0);

  expect_reg(0, REG_RESID_STATUS, 'h10f, 0, {what, ": RESID_STATUS"});
  expect_reg(0, REG_RESID_TOTAL_ODD, -1, 0, {what, ": RESID_TOTAL_ODD"});
  expect_reg(0, REG_RESID_TOTAL_EVEN, -1, 0, {what, ": RESID_TOTAL_EVEN"});
  expect_reg(0, REG_IRQ_STATUS, 1 << IRQ_RESIDUAL, 0, {what, ": RESIDUAL"});

  txn = read_line(0, 1, la);
  axi[0].wait_txn(txn, 2000);
  expect_read(txn, data, what);
endtask

// even_error_t4_tail: a clean t=4 line reads without a correction. Then one
// wrong even bit in its last check cell, past the length of the t=2 code,
// reads back corrected.
task automatic test_even_error_t4_tail();
  int la = 'h8a5;
  line_t data = random_line();
  levels_t levels;
  lzf_axi_txn txn;
  int row;
  string what = "even_error_t4_tail";

  write_reg(0, REG_REGION0 + 4 * 2, 1);
  bring_up(0);
  row = line_row(0, la);
  if (line_fmt(0, la) != 1) report_error($sformatf("%s: line 0x%04x is not at t=4", what, la));

  txn = write_line(0, 0, la, data);
  wait_write(0, txn, RESP_OKAY, what);
  wait_quiet(0);

  // A clean t=4 line reads without a correction
  txn = read_line(0, 2, la);
  axi[0].wait_txn(txn, 2000);
  expect_read(txn, data, what);
  expect_reg(0, REG_CNT_CORR_ODD + 4, -1, 0, {what, ": CNT_CORR_EVEN of a clean read"});

  // The stuck level differs from the stored one in the even bit only
  levels = mac_peek(0, row);
  flip_stick(0, row, MUT_LAST_CELL_T4, int'(levels[2*MUT_LAST_CELL_T4+:2] ^ 2'b01));
  for (int k = 0; k < 2; k++) begin
    txn = read_line(0, k, la);
    axi[0].wait_txn(txn, 2000);
    expect_read(txn, data, what);
  end
  expect_reg(0, REG_CNT_CORR_ODD + 4, -1, 2, {what, ": CNT_CORR_EVEN"});
endtask

// resid_overflow_pop: ten programs that each leave one residual even bit (a
// check cell stuck with a wrong even bit) overflow the residual log of eight
// entries. The overflow flag stays set while entries remain and clears with
// the pop that empties the log.
task automatic test_resid_overflow_pop();
  lzf_axi_txn txn;
  levels_t target;
  line_t data;
  int la;
  int row;
  int status;
  int value;
  string what = "resid_overflow_pop";

  bring_up(0);
  for (int k = 0; k < MUT_LOG_DEPTH + 2; k++) begin
    la = 'h200 + k;
    data = random_line();
    row = line_row(0, la);
    preload_line(0, la, random_line());
    lzf_ref_encode(data, 8'h00, 1'(line_fmt(0, la)), target);
    flip_stick(0, row, MUT_CHECK_CELL_T2, int'(target[2*MUT_CHECK_CELL_T2+:2] ^ 2'b01));
    txn = write_line(0, k % IDS, la, data);
    wait_write(0, txn, RESP_OKAY, what);
    wait_quiet(0);
  end

  read_reg(0, REG_RESID_STATUS, status);
  if (status != ('h100 | MUT_LOG_DEPTH)) begin
    report_error($sformatf("%s: RESID_STATUS 0x%03x, expected overflow and %0d entries", what,
                           status, MUT_LOG_DEPTH));
  end
  for (int k = 0; k < MUT_LOG_DEPTH; k++) begin
    read_reg(0, REG_RESID_POP, value);
    read_reg(0, REG_RESID_STATUS, status);
    if (k < MUT_LOG_DEPTH - 1 && status != ('h100 | (MUT_LOG_DEPTH - 1 - k))) begin
      report_error($sformatf("%s: RESID_STATUS 0x%03x after pop %0d, expected overflow and %0d entries",
                             what, status, k + 1, MUT_LOG_DEPTH - 1 - k));
    end
  end
  expect_reg(0, REG_RESID_STATUS, 'h10f, 0, {what, ": RESID_STATUS after the log emptied"});
endtask

// region_past_gap: the last line of a region at or past GAP is shifted into the first slot of
// the next region and takes that region's format. The two regions are at t=2 and t=4, so a
// line programmed in the format of the wrong region shows in its stored cells. The lines just
// below and above it are written as well.
task automatic test_region_past_gap();
  int next = 1 + $urandom % (REGIONS - 1);
  int gap = $urandom % (next * 1024 - 1);
  int start = $urandom % LINES;
  string what = "region_past_gap";

  write_reg(0, REG_START, start);
  write_reg(0, REG_GAP, gap);
  write_reg(0, REG_REGION0 + 4 * (next - 1), 0);
  write_reg(0, REG_REGION0 + 4 * next, 1);
  bring_up(0);

  for (int k = 0; k < 3; k++) begin
    int base = next * 1024 - 2 + k;
    int la = (base - start + LINES) % LINES;
    int slot = base + ((base >= gap) ? 1 : 0);
    int region = (slot >= LINES) ? REGIONS - 1 : slot / 1024;
    int fmt = (region == next) ? 1 : 0;
    int model_region;
    int model_fmt;
    int row;
    int odd_status;
    int even_status;
    int even_bits;
    bit decoded_fmt;
    bit [7:0] flags;
    bit [511:0] stored;
    line_t old_data = random_line();
    line_t data = random_line();
    lzf_axi_txn txn;

    row = line_place(0, la, model_region, model_fmt);
    if ((row != slot) || (model_region != region) || (model_fmt != fmt)) begin
      report_error($sformatf("%s: model puts line 0x%04x in row %0d region %0d format %0d, expected slot %0d region %0d format %0d",
                             what, la, row, model_region, model_fmt, slot, region, fmt));
    end

    // A read of the preloaded line, then a program and a read of the new data
    preload_line(0, la, old_data);
    txn = read_line(0, 0, la);
    axi[0].wait_txn(txn, 2000);
    expect_read(txn, old_data, what);
    txn = write_line(0, 1, la, data);
    wait_write(0, txn, RESP_OKAY, what);
    wait_quiet(0);
    lzf_ref_decode(mac_peek(0, slot), 1'(fmt), stored, odd_status, even_status, even_bits,
                   decoded_fmt, flags);
    if ((odd_status == REF_UNCORR) || (even_status == REF_UNCORR) || (stored != data)) begin
      report_error($sformatf("%s: line 0x%04x does not decode from slot %0d", what, la, slot));
    end else if (int'(decoded_fmt) != fmt) begin
      report_error($sformatf("%s: line 0x%04x in slot %0d (region %0d) programmed with format %0d, expected %0d",
                             what, la, slot, region, decoded_fmt, fmt));
    end
    txn = read_line(0, 2, la);
    axi[0].wait_txn(txn, 2000);
    expect_read(txn, data, what);
    $display("%s: line 0x%04x, START %0d GAP %0d, slot %0d region %0d format %0d", what, la,
             start, gap, slot, region, fmt);
  end
endtask

`LZF_TOP_TEST(gap_move_wrap_t4, test_gap_move_wrap_t4())
`LZF_TOP_TEST(even_pad_t2, test_even_pad_t2())
`LZF_TOP_TEST(even_error_t4_tail, test_even_error_t4_tail())
`LZF_TOP_TEST(resid_overflow_pop, test_resid_overflow_pop())
`LZF_TOP_TEST(region_past_gap, test_region_past_gap())
