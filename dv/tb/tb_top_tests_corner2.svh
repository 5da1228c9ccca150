// Top-level tests of the last uncovered corners and of region passes cut by HOST_EN, in tb_top

localparam int CORNER2_PCOUNT0 = 'h300;
localparam int CORNER2_PCOUNT_MAX = 'hff_ffff;
localparam int CORNER2_LOG_OVERFLOW = 'h100;

// Cells whose levels differ between two encodings of a row
function automatic int corner2_diff_cells(input levels_t a, input levels_t b);
  int cells = 0;
  for (int cell_index = 0; cell_index < CELLS; cell_index++) begin
    if (a[2*cell_index+:2] != b[2*cell_index+:2]) cells++;
  end
  return cells;
endfunction

function automatic bit corner2_uncorr(input levels_t levels, input bit region_fmt);
  line_t data;
  int odd_status;
  int even_status;
  int even_bits;
  bit fmt;
  bit [7:0] flags;
  lzf_ref_decode(levels, region_fmt, data, odd_status, even_status, even_bits, fmt, flags);
  return odd_status == REF_UNCORR || even_status == REF_UNCORR;
endfunction

// restore_src_uncorr: MAP_SYNC set, REFRESH_BITS 2. The patrol saves slot 3 (one odd and one even
// error) into the gap row, and the restore waits for MAP_ACK. Meanwhile two odd cells of the saved
// copy are flipped, so the restore reads an uncorrectable gap row. It still completes: it copies
// the sensed levels to slot 3 unchanged and clears REWRITE.VALID (one map change), with no log
// entry and no cause but MAP_CHANGE. The line then reads SLVERR with zero data, which logs it, and
// a whole-line write makes it good again.
task automatic test_restore_src_uncorr();
  int slot = 3;
  int la;
  int from;
  int gap_senses = 0;
  bit reached;
  levels_t saved;
  levels_t broken;
  lzf_axi_txn txn;
  line_t data;
  string what = "restore_src_uncorr";

  map_sync[0] = 1'b1;
  scrub_config(0, 4, 2);
  for (int k = 1; k < 10; k++) preload_line(0, k, random_line());
  damaged_line(0, slot, 1, 1);
  la = lzf_txn_slot_la(0, slot);
  lzf_txn_map_hw_changed(0);
  write_reg(0, REG_IRQ_ENABLE, 'h1ff);
  bring_up(0);
  maint_log_on[0] = 1'b1;
  maint_ctrl(0, 1'b1, 1'b0);

  // Save done, restore held by MAP_SYNC
  wait_map_seq(0, 1, {what, ": save job of slot 3"}, reached);
  if (!reached) return;
  maint_ctrl(0, 1'b1, 1'b1);
  expect_reg(0, REG_REWRITE, -1, 32'h8000_0000 | slot, {what, ": REWRITE after the save"});
  saved = mac_peek(0, MAINT_GAP_ROW);
  if (corner2_uncorr(saved, 1'b0)) begin
    report_error({what, ": the saved copy in the gap row is already uncorrectable"});
  end

  // Saved copy broken before the restore
  broken = saved;
  begin
    int first = $urandom % DATA_CELLS;
    int second = (first + 1 + $urandom % (DATA_CELLS - 1)) % DATA_CELLS;
    broken[2*first+:2] = ~broken[2*first+:2];
    broken[2*second+:2] = ~broken[2*second+:2];
  end
  mac_poke(0, MAINT_GAP_ROW, broken);
  if (!corner2_uncorr(broken, 1'b0)) begin
    report_error({what, ": set-up: the broken gap row still decodes"});
    return;
  end
  lzf_txn_mark_bad(0, la, now_ps());
  expect_reg(0, REG_IRQ_STATUS, 'h1ff, 1 << IRQ_MAP_CHANGE, {what, ": causes after the save"});
  write_reg(0, REG_IRQ_STATUS, 1 << IRQ_MAP_CHANGE);

  from = maint_log[0].size();
  write_reg(0, REG_MAP_ACK, 1);
  wait_map_seq(0, 2, {what, ": restore of slot 3"}, reached);
  if (!reached) return;
  wait_quiet(0);

  // The restore read the broken copy and wrote it to slot 3 as sensed
  for (int c = from; c < maint_log[0].size(); c++) begin
    if (!maint_log[0][c].pulse && maint_log[0][c].row == MAINT_GAP_ROW) gap_senses++;
  end
  if (gap_senses == 0) report_error({what, ": the restore did not sense the gap row"});
  if (!corner2_uncorr(mac_peek(0, slot), 1'b0)) begin
    report_error({what, ": slot 3 decodes after the restore of an uncorrectable copy"});
  end
  if (corner2_diff_cells(mac_peek(0, slot), broken) != 0) begin
    report_error($sformatf("%s: slot 3 differs from the sensed gap row in %0d cells", what,
                           corner2_diff_cells(mac_peek(0, slot), broken)));
  end
  expect_reg(0, REG_REWRITE, -1, slot, {what, ": REWRITE.VALID cleared, SLOT kept"});
  expect_reg(0, REG_MAP_SEQ, -1, 2, {what, ": one map change for the restore"});
  expect_reg(0, REG_IRQ_STATUS, 'h1ff, 1 << IRQ_MAP_CHANGE, {what, ": MAP_CHANGE alone"});
  if (irq[0] !== 1'b1) report_error({what, ": irq low with MAP_CHANGE set and enabled"});
  expect_reg(0, REG_LOG_STATUS, 'h10f, 0, {what, ": error log after the restore"});
  expect_reg(0, REG_CNT_CORR_ODD + 8, -1, 0, {what, ": CNT_UNCORR_ODD after the restore"});
  write_reg(0, REG_MAP_ACK, 2);
  write_reg(0, REG_IRQ_STATUS, 1 << IRQ_MAP_CHANGE);

  // A host read gets SLVERR and logs the line
  txn = read_line(0, 1, la);
  axi[0].wait_txn(txn);
  check_all_slverr(txn);
  expect_reg(0, REG_IRQ_STATUS, 'h1ff, 1 << IRQ_UNCORR_READ, {what, ": UNCORR_READ after the read"});
  expect_reg(0, REG_LOG_STATUS, 'h10f, 1, {what, ": one logged address"});
  expect_reg(0, REG_LOG_POP, -1, la * 64, {what, ": logged address of slot 3"});
  write_reg(0, REG_IRQ_STATUS, 1 << IRQ_UNCORR_READ);

  // Whole-line write repairs it
  data = random_line();
  txn = write_line(0, 2, la, data);
  wait_write(0, txn, RESP_OKAY, {what, ": whole-line write of the bad line"});
  read_expect(0, 3, la, data, {what, ": read after the write"});
  for (int k = 1; k < 10; k++) if (k != slot) txn = read_line(0, k % 4, lzf_txn_slot_la(0, k));
  axi[0].wait_idle();
  cover_hit("corner2.restore_src_uncorr");
endtask

// flip_all_eight: one stuck cell with a wrong even bit in each of the eight subblocks, so every
// subblock is flipped. The stuck cells then hold their new targets: no residual, B OKAY, flags
// 0xFF in the row, and the data read back. Instance 1 writes into a t=4 region.
task automatic flip_all_eight(input int inst, input int la);
  line_t data = random_line();
  line_t decoded;
  levels_t target;
  lzf_axi_txn txn;
  int row = line_row(inst, la);
  int fmt = line_fmt(inst, la);
  int flags;
  int odd_bits;
  int even_bits;
  int ties;
  int odd_status;
  int even_status;
  int even_corrected;
  bit decoded_fmt;
  bit [7:0] decoded_flags;
  string what = $sformatf("instance %0d flip_all_eight", inst);

  preload_line(inst, la, random_line());
  lzf_ref_encode(data, 8'h00, 1'(fmt), target);
  for (int subblock = 0; subblock < 8; subblock++) begin
    int cell_index = 32 * subblock + $urandom % 32;
    flip_stick(inst, row, cell_index, int'(target[2*cell_index+:2] ^ 2'b01));
  end
  flip_expect(inst, row, data, fmt, flags, odd_bits, even_bits, ties);
  if (flags != 'hff || odd_bits != 0 || even_bits != 0) begin
    report_error($sformatf("%s: flip model gives flags 0x%02x odd %0d even %0d", what, flags,
                           odd_bits, even_bits));
  end

  txn = write_line(inst, 0, la, data);
  wait_write(inst, txn, RESP_OKAY, what);
  wait_quiet(inst);

  lzf_ref_decode(mac_peek(inst, row), 1'(fmt), decoded, odd_status, even_status, even_corrected,
                 decoded_fmt, decoded_flags);
  if (decoded_flags != 8'hff) begin
    report_error($sformatf("%s: row %0d stored with flags 0x%02x, expected 0xff", what, row,
                           decoded_flags));
  end
  if (odd_status != REF_CLEAN || even_status != REF_CLEAN || decoded != data ||
      int'(decoded_fmt) != fmt) begin
    report_error($sformatf("%s: row %0d decodes with status %0d/%0d, format %0d, data %s", what, row,
                           odd_status, even_status, decoded_fmt, decoded == data ? "right" : "wrong"));
  end
  expect_reg(inst, REG_RESID_STATUS, 'h10f, 0, {what, ": RESID_STATUS"});
  expect_reg(inst, REG_IRQ_STATUS, 'h1ff, 0, {what, ": no cause"});

  read_expect(inst, 1, la, data, {what, ": whole-line read"});
  for (int k = 0; k < 6; k++) begin
    txn = random_read(inst, 2 + k % 4, la, k % 2 == 0);
    axi[inst].wait_txn(txn);
    expect_read(txn, data, {what, ": random read"});
  end
  cover_hit("corner2.flip_all_eight");
endtask

task automatic test_flip_all_eight();
  write_reg(1, REG_REGION0 + 4 * 2, 1);
  bring_up(0);
  bring_up(1);
  fork
    flip_all_eight(0, 'h2d7);
    flip_all_eight(1, 'h8b1);
  join
endtask

// flip_empty_write: every cell that the flip of subblock 0 retargets is stuck at its new level, the
// subblock's 32 data cells and the flag and check cells alike. The first write leaves them all off
// target, the rule flips subblock 0, and the second write finds every cell at its target, so it
// has nothing to pulse. The line ends clean with flags 0x01 and B OKAY.
task automatic flip_empty_write(input int inst, input int la);
  line_t data = random_line();
  levels_t plain;
  levels_t flipped;
  lzf_axi_txn txn;
  int row = line_row(inst, la);
  int fmt = line_fmt(inst, la);
  int stuck = 0;
  int flags;
  int odd_bits;
  int even_bits;
  int ties;
  int pulses_before;
  bit [7:0] decoded_flags;
  line_t decoded;
  int odd_status;
  int even_status;
  int even_corrected;
  bit decoded_fmt;
  string what = $sformatf("instance %0d flip_empty_write", inst);

  preload_line(inst, la, random_line());
  lzf_ref_encode(data, 8'h00, 1'(fmt), plain);
  lzf_ref_encode(data, 8'h01, 1'(fmt), flipped);
  for (int cell_index = 0; cell_index < CELLS; cell_index++) begin
    if (plain[2*cell_index+:2] == flipped[2*cell_index+:2]) continue;
    flip_stick(inst, row, cell_index, int'(flipped[2*cell_index+:2]));
    stuck++;
  end
  flip_expect(inst, row, data, fmt, flags, odd_bits, even_bits, ties);
  if (flags != 'h01 || odd_bits != 0 || even_bits != 0) begin
    report_error($sformatf("%s: flip model gives flags 0x%02x odd %0d even %0d with %0d stuck cells",
                           what, flags, odd_bits, even_bits, stuck));
  end

  pulses_before = row_pulses[inst].exists(row) ? row_pulses[inst][row] : 0;
  txn = write_line(inst, 0, la, data);
  wait_write(inst, txn, RESP_OKAY, what);
  wait_quiet(inst);
  if ((row_pulses[inst].exists(row) ? row_pulses[inst][row] : 0) == pulses_before) begin
    report_error({what, ": the first write sent no pulse"});
  end

  lzf_ref_decode(mac_peek(inst, row), 1'(fmt), decoded, odd_status, even_status, even_corrected,
                 decoded_fmt, decoded_flags);
  if (decoded_flags != 8'h01 || odd_status != REF_CLEAN || even_status != REF_CLEAN ||
      decoded != data) begin
    report_error($sformatf("%s: row %0d decodes with flags 0x%02x, status %0d/%0d, data %s", what, row,
                           decoded_flags, odd_status, even_status, decoded == data ? "right" : "wrong"));
  end
  expect_reg(inst, REG_RESID_STATUS, 'h10f, 0, {what, ": RESID_STATUS"});
  read_expect(inst, 1, la, data, {what, ": read back"});
endtask

task automatic test_flip_empty_write();
  write_reg(1, REG_REGION0 + 4 * 3, 1);
  bring_up(0);
  bring_up(1);
  fork
    flip_empty_write(0, 'h417);
    flip_empty_write(1, 'hc0e);
  join
endtask

// region_last_slot: START 0 and GAP 100, so line 1023 has base slot 1023, lies past the gap and
// sits in slot 1024, the first slot of region 1. Region 1 is t=4 and region 0 t=2: the line is
// stored at t=4 and counts in PCOUNT1. On instance 1 line 32767 sits in slot 32768, which stays in
// region 31. Partial writes make fill reads in the same regions.
task automatic region_last_slot(input int inst, input int la, input int region, input int gap);
  line_t data = random_line();
  line_t decoded;
  lzf_axi_txn txn;
  int row;
  int odd_status;
  int even_status;
  int even_bits;
  bit decoded_fmt;
  bit [7:0] flags;
  string what = $sformatf("instance %0d region_last_slot", inst);

  write_reg(inst, REG_GAP, gap);
  write_reg(inst, REG_REGION0 + 4 * region, 1);
  bring_up(inst);
  row = line_row(inst, la);
  if (row != la + 1 || line_fmt(inst, la) != 1) begin
    report_error($sformatf("%s: model puts line 0x%04x in row %0d at format %0d", what, la, row,
                           line_fmt(inst, la)));
  end
  txn = write_line(inst, 0, la, data);
  wait_write(inst, txn, RESP_OKAY, what);
  wait_quiet(inst);
  lzf_ref_decode(mac_peek(inst, la + 1), 1'b1, decoded, odd_status, even_status, even_bits,
                 decoded_fmt, flags);
  if (decoded != data || decoded_fmt != 1'b1 || odd_status != REF_CLEAN || even_status != REF_CLEAN) begin
    report_error($sformatf("%s: slot %0d holds format %0d, status %0d/%0d, data %s", what, la + 1,
                           decoded_fmt, odd_status, even_status, decoded == data ? "right" : "wrong"));
  end
  for (int r = 0; r < 32; r++) begin
    expect_reg(inst, CORNER2_PCOUNT0 + 4 * r, -1, r == region ? 1 : 0,
               $sformatf("%s: PCOUNT%0d", what, r));
  end
  read_expect(inst, 1, la, data, {what, ": read back"});
  for (int k = 0; k < 4; k++) begin
    txn = random_write(inst, 2 + k, la, 1'b0);
    axi[inst].wait_txn(txn);
  end
  axi[inst].wait_idle();
  txn = read_line(inst, 1, la);
  axi[inst].wait_txn(txn);
endtask

task automatic test_region_last_slot();
  fork
    region_last_slot(0, 1023, 1, 100);
    region_last_slot(1, 32767, 31, 100);
  join
endtask

// pcount_saturate: PCOUNT2 restored at its maximum stays there through programs of region 2, and
// PCOUNT3 restored one below reaches it and stops. A restore written just after a program of
// its region completes stores the written value.
task automatic pcount_saturate(input int inst);
  lzf_axi_txn txn;
  int value;
  string what = $sformatf("instance %0d pcount_saturate", inst);

  write_reg(inst, CORNER2_PCOUNT0 + 4 * 2, CORNER2_PCOUNT_MAX);
  write_reg(inst, CORNER2_PCOUNT0 + 4 * 3, CORNER2_PCOUNT_MAX - 1);
  bring_up(inst);
  for (int k = 0; k < 3; k++) begin
    txn = write_line(inst, k, 2048 + 7 * k, random_line());
    wait_write(inst, txn, RESP_OKAY, what);
    txn = write_line(inst, k, 3072 + 5 * k, random_line());
    wait_write(inst, txn, RESP_OKAY, what);
  end
  wait_quiet(inst);
  expect_reg(inst, CORNER2_PCOUNT0 + 4 * 2, -1, CORNER2_PCOUNT_MAX, {what, ": PCOUNT2 saturated"});
  expect_reg(inst, CORNER2_PCOUNT0 + 4 * 3, -1, CORNER2_PCOUNT_MAX, {what, ": PCOUNT3 saturated"});

  // Restore right after a program of the region: HOST_EN cleared during the program, and the
  // count written once BUSY reads clear, or written again and again until the write is accepted.
  // The refused writes get PSLVERR, and the first accepted one lands as early as the block allows.
  for (int round = 0; round < 4; round++) begin
    longint unsigned since;
    int refused = 0;
    int rdata;
    bit slverr;
    int row = line_row(inst, 2048 + round);
    int pulses = row_pulses[inst].exists(row) ? row_pulses[inst][row] : 0;
    txn = write_line(inst, 0, 2048 + round, random_line());
    since = cycle;
    while ((row_pulses[inst].exists(row) ? row_pulses[inst][row] : 0) == pulses &&
           cycle - since < 20000) begin
      @(posedge clk);
    end
    host_enable(inst, 1'b0);
    since = cycle;
    if (round % 2 == 0) begin
      do read_reg(inst, REG_STATUS, value); while ((value & 1) != 0 && cycle - since < 20000);
      write_reg(inst, CORNER2_PCOUNT0 + 4 * 2, CORNER2_PCOUNT_MAX);
    end else begin
      do begin
        apb[inst].transfer(1'b1, CORNER2_PCOUNT0 + 4 * 2, CORNER2_PCOUNT_MAX, 'hf, rdata, slverr);
        if (slverr) refused++;
      end while (slverr && cycle - since < 20000);
      if (slverr) report_error($sformatf("%s: PCOUNT2 write refused for 20,000 cycles", what));
      if (refused == 0) report_error($sformatf("%s: PCOUNT2 write accepted while the program ran", what));
    end
    axi[inst].wait_txn(txn);
    expect_reg(inst, CORNER2_PCOUNT0 + 4 * 2, -1, CORNER2_PCOUNT_MAX,
               $sformatf("%s: PCOUNT2 restored after program %0d", what, round));
    host_enable(inst, 1'b1);
  end
endtask

task automatic test_pcount_saturate();
  fork
    pcount_saturate(0);
    pcount_saturate(1);
  join
endtask

// scrub_pass_host_en: HOST_EN is cleared and set again inside two region passes, which then do not
// count. Region 0 is named for migration and holds only t=4 lines, so its pass senses every line
// and rewrites none: at the end of the cut pass MIGRATE stays set, with no MIGRATE_DONE and no map
// change. Region 1 starts in age bucket 3 with every line uncorrectable, so its rewrite-all pass
// rewrites nothing: at the end of the cut pass AGE1 is not set to the pass's epochs but runs on
// from its restored value.
localparam int CORNER2_AGE_SHIFT = 12;
localparam int CORNER2_AGE1 = 250;

task automatic test_scrub_pass_host_en();
  int value;
  int expected_age;
  longint unsigned age_written;
  bit reached;
  lzf_axi_txn txn;
  string what = "scrub_pass_host_en";

  scrub_config(0, 2, 0);
  write_reg(0, MAINT_REG_EPOCH, CORNER2_AGE_SHIFT);
  write_reg(0, MAINT_REG_AGE_THRESH0, 16);
  write_reg(0, MAINT_REG_AGE_THRESH0 + 4, 32);
  write_reg(0, MAINT_REG_AGE_THRESH0 + 8, 200);
  write_reg(0, REG_REGION0, 3);
  for (int slot = 0; slot < 1024; slot++) preload_fmt(0, slot, random_line(), 1'b1);
  for (int slot = 1024; slot < 2048; slot++) begin
    mac_poke(0, slot, damaged_levels(random_line(), 1'b0, 2, 0));
  end
  write_reg(0, MAINT_REG_AGE0 + 4, CORNER2_AGE1);
  age_written = cycle;
  lzf_txn_map_hw_changed(0);
  bring_up(0);
  write_reg(0, REG_IRQ_ENABLE, (1 << IRQ_MIGRATE_DONE) | (1 << IRQ_MAP_CHANGE));
  maint_log_on[0] = 1'b1;
  maint_ctrl(0, 1'b1, 1'b0);

  // Region 0: cut at about slot 400
  wait_patrol_past(0, 400, reached, 100000);
  if (!reached) return;
  maint_ctrl(0, 1'b0, 1'b0);
  wait_quiet(0);
  wait_cycles(300);
  expect_reg(0, REG_REGION0, 3, 3, {what, ": REGION0 while HOST_EN is clear"});
  maint_ctrl(0, 1'b1, 1'b0);

  // Region 1: cut at about slot 1400
  wait_patrol_past(0, 1400, reached, 200000);
  if (!reached) return;
  maint_ctrl(0, 1'b0, 1'b0);
  wait_quiet(0);
  wait_cycles(300);
  maint_ctrl(0, 1'b1, 1'b0);
  wait_patrol_past(0, 2060, reached, 200000);
  scrub_settle(0);
  if (!reached) return;

  expect_reg(0, REG_REGION0, 3, 3, {what, ": REGION0 keeps MIGRATE after the cut pass"});
  expect_reg(0, REG_IRQ_STATUS, (1 << IRQ_MIGRATE_DONE) | (1 << IRQ_MAP_CHANGE), 0,
             {what, ": no MIGRATE_DONE and no map change"});
  expect_reg(0, REG_MAP_SEQ, -1, 0, {what, ": MAP_SEQ"});
  if (irq[0] !== 1'b0) report_error({what, ": irq high with MIGRATE_DONE and MAP_CHANGE clear"});
  read_reg(0, MAINT_REG_AGE0 + 4, value);
  expected_age = CORNER2_AGE1 + ((cycle - age_written) >> CORNER2_AGE_SHIFT);
  if (value < expected_age - 1 || value > expected_age + 1) begin
    report_error($sformatf("%s: AGE1 %0d after the cut rewrite-all pass, expected %0d (restored %0d and running on)",
                           what, value, expected_age, CORNER2_AGE1));
  end
  expect_reg(0, REG_IRQ_STATUS, 1 << IRQ_SCRUB_UNCORR, 1 << IRQ_SCRUB_UNCORR,
             {what, ": SCRUB_UNCORR from region 1"});
  expect_reg(0, REG_LOG_STATUS, 'h10f, CORNER2_LOG_OVERFLOW | 8, {what, ": error log full"});

  for (int k = 0; k < 8; k++) txn = read_line(0, k % 4, 97 * k + 3);
  axi[0].wait_idle();
endtask

`LZF_TOP_TEST(restore_src_uncorr, test_restore_src_uncorr())
`LZF_TOP_TEST(flip_all_eight, test_flip_all_eight())
`LZF_TOP_TEST(flip_empty_write, test_flip_empty_write())
`LZF_TOP_TEST(region_last_slot, test_region_last_slot())
`LZF_TOP_TEST(pcount_saturate, test_pcount_saturate())
`LZF_TOP_TEST(scrub_pass_host_en, test_scrub_pass_host_en())
