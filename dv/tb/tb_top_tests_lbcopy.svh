// Tests of reads of an uncorrectable line served from a partial line-buffer copy, both builds

int lbcopy_counts[4];

// Counter steps of one sensed read of a line, from the reference decode of its row
function automatic void lbcopy_decode_steps(input int la, output int steps[4], output bit odd_only);
  line_t data;
  int odd_status;
  int even_status;
  int even_bits;
  bit fmt;
  bit [7:0] flags;
  lzf_ref_decode(mac_peek(0, line_row(0, la)), 1'(line_fmt(0, la)), data, odd_status, even_status,
                 even_bits, fmt, flags);
  steps[0] = odd_status == REF_CORR;
  steps[1] = even_status == REF_CORR;
  steps[2] = odd_status == REF_UNCORR;
  steps[3] = even_status == REF_UNCORR;
  odd_only = odd_status == REF_UNCORR && even_status == REF_CLEAN;
endfunction

// One read of the line while its entry waits: response and data against the copy, then one
// sense, the counters, the UNCORR_READ cause and one log entry
task automatic lbcopy_read(input int la, input int addr, input int len, input int size,
                           input int burst, input bit covered, input line_t copy,
                           input string what, output lzf_axi_txn txn);
  int steps[4];
  bit odd_only;
  lbcopy_decode_steps(la, steps, odd_only);
  watch_row[0] = line_row(0, la);
  watch_row_senses[0] = 0;
  txn = axi[0].read(8, addr, len, size, burst);
  axi[0].wait_txn(txn, 2000);
  if (!txn.done) return;
  if (covered) expect_read(txn, copy, what);
  else check_all_slverr(txn);
  if (watch_row_senses[0] != 1) begin
    report_error($sformatf("%s: %s sensed the row %0d times, expected once", what, txn.describe(),
                           watch_row_senses[0]));
  end
  watch_row[0] = -1;
  foreach (steps[k]) lbcopy_counts[k] += steps[k];
  expect_counters(lbcopy_counts[0], lbcopy_counts[1], lbcopy_counts[2], lbcopy_counts[3], what);
  expect_reg(0, REG_IRQ_STATUS, 1 << IRQ_UNCORR_READ, 1 << IRQ_UNCORR_READ,
             {what, ": UNCORR_READ"});
  write_reg(0, REG_IRQ_STATUS, 1 << IRQ_UNCORR_READ);
  expect_reg(0, REG_LOG_STATUS, 'h10f, 1, {what, ": one logged address"});
  expect_reg(0, REG_LOG_POP, -1, la * 64, {what, ": logged address"});
endtask

// One round: line la is made odd-uncorrectable, a program of line trigger makes a gap move due,
// and with MAP_SYNC the move's change is left unacknowledged, so host programs are held.
// Partial writes to la then wait in one entry: word 1 (the reported case), words 2 to 5, word 0
// in 2-byte beats and bytes 56 to 59. Word 6 stays unwritten.
task automatic lbcopy_round(input int la, input int trigger, input int seq, input string what);
  localparam longint unsigned MAIN_DATA = 64'h0123456789abcdef;
  lzf_axi_txn txn;
  lzf_axi_txn writes[$];
  longint unsigned beats[$];
  bit [7:0] strobes[$];
  line_t copy = '0;
  levels_t old_levels;
  int base = la * 64;
  int steps[4];
  bit odd_only;
  bit moved;
  longint wlast_ps;

  preload_line(0, la, random_line());
  damage_line(0, la, 2, 0);
  lzf_txn_mark_bad(0, la, now_ps());
  lbcopy_decode_steps(la, steps, odd_only);
  if (!odd_only) begin
    report_error($sformatf("%s: set-up: line 0x%04x is not odd-uncorrectable", what, la));
  end
  old_levels = mac_peek(0, line_row(0, la));

  // The move after the trigger's program is the change left unacknowledged
  txn = write_line(0, 0, trigger, random_line());
  axi[0].wait_txn(txn, 20000);
  if (txn.bresp != RESP_OKAY) begin
    report_error($sformatf("%s: write of the trigger line not OKAY", what));
  end
  wait_map_seq(0, seq + 1, {what, ": gap move"}, moved);
  if (!moved) return;
  save_map(0);
  expect_reg(0, REG_STATUS, 'h2, 'h2, {what, ": MAP_HOLD after the move"});

  // Reported case: one beat to word 1, read of the same word three cycles after WLAST
  beats.push_back(MAIN_DATA);
  strobes.push_back(8'hff);
  writes.push_back(axi[0].write(1, base + 8, 0, 3, BURST_INCR, beats, strobes));
  copy = apply_write(copy, writes[0]);
  while (writes[0].w_sent == 0) @(posedge clk);
  wlast_ps = now_ps();
  wait_cycles(2);
  lbcopy_read(la, base + 8, 0, 3, BURST_INCR, 1'b1, copy, {what, ": one beat"}, txn);
  if (copy[127:64] != MAIN_DATA) report_error($sformatf("%s: copy of word 1 is wrong", what));
  $display("%s: ARVALID %0d cycles after WLAST", what,
           (txn.valid_ps - wlast_ps) / longint'(CLK_PERIOD * 1000.0));

  // More writes merge into the waiting entry
  writes.push_back(axi[0].write(2, base + 16, 3, 3, BURST_INCR, no_beats, no_strobes));
  strobes.delete();
  for (int beat = 0; beat < 4; beat++) strobes.push_back(8'h03 << (2 * beat));
  writes.push_back(axi[0].write(3, base, 3, 1, BURST_INCR, no_beats, strobes));
  strobes.delete();
  strobes.push_back(8'h0f);
  writes.push_back(axi[0].write(4, base + 56, 0, 2, BURST_INCR, no_beats, strobes));
  wait_all_w(writes);
  wait_cycles(8);
  foreach (writes[k]) if (k > 0) copy = apply_write(copy, writes[k]);

  // Every addressed word written in full: OKAY with the copy
  lbcopy_read(la, base + 8, 4, 3, BURST_INCR, 1'b1, copy, {what, ": INCR over words 1 to 5"}, txn);
  lbcopy_read(la, base + 16, 3, 3, BURST_WRAP, 1'b1, copy, {what, ": WRAP over words 0 to 3"}, txn);
  lbcopy_read(la, base + 40, 1, 3, BURST_WRAP, 1'b1, copy,
              {what, ": WRAP over words 4 and 5"}, txn);
  lbcopy_read(la, base + 3, 0, 0, BURST_INCR, 1'b1, copy, {what, ": byte of word 0"}, txn);
  lbcopy_read(la, base + 12, 3, 2, BURST_INCR, 1'b1, copy,
              {what, ": 4-byte beats over words 1 to 3"}, txn);
  lbcopy_read(la, base + 34, 7, 1, BURST_WRAP, 1'b1, copy,
              {what, ": 2-byte WRAP over words 4 and 5"}, txn);

  // A word partly or not written: uncorrectable
  lbcopy_read(la, base + 56, 0, 3, BURST_INCR, 1'b0, copy, {what, ": partly written word 7"}, txn);
  lbcopy_read(la, base + 56, 0, 2, BURST_INCR, 1'b0, copy,
              {what, ": written bytes of word 7"}, txn);
  lbcopy_read(la, base + 48, 0, 0, BURST_INCR, 1'b0, copy,
              {what, ": byte of unwritten word 6"}, txn);
  lbcopy_read(la, base + 32, 3, 3, BURST_WRAP, 1'b0, copy, {what, ": WRAP over words 4 to 7"}, txn);
  lbcopy_read(la, base, 7, 3, BURST_INCR, 1'b0, copy, {what, ": whole line"}, txn);

  foreach (writes[k]) begin
    if (writes[k].done) report_error($sformatf("%s: %s answered while held", what,
                                               writes[k].describe()));
  end

  // Release: the fill read fails, every merged write gets SLVERR and the row is left alone
  write_reg(0, REG_IRQ_STATUS, 1 << IRQ_FILL_FAIL);
  write_reg(0, REG_MAP_ACK, seq + 1);
  foreach (writes[k]) begin
    axi[0].wait_txn(writes[k], 20000);
    if (writes[k].done && writes[k].bresp != RESP_SLVERR) begin
      report_error($sformatf("%s: %s got BRESP %0d after a failed fill, expected SLVERR", what,
                             writes[k].describe(), writes[k].bresp));
    end
  end
  wait_quiet(0);
  expect_reg(0, REG_IRQ_STATUS, 1 << IRQ_FILL_FAIL, 1 << IRQ_FILL_FAIL, {what, ": FILL_FAIL"});
  expect_counters(lbcopy_counts[0], lbcopy_counts[1], lbcopy_counts[2], lbcopy_counts[3],
                  {what, ": fill read not counted"});
  expect_reg(0, REG_LOG_STATUS, 'h10f, 0, {what, ": fill read not logged"});
  if (mac_peek(0, line_row(0, la)) != old_levels) begin
    report_error($sformatf("%s: row of line 0x%04x changed by a failed fill", what, la));
  end
  write_reg(0, REG_IRQ_STATUS, 'h1ff);
endtask

// lbcopy_uncorr: one round per bank, with the reset ladder (no retries)
task automatic test_lbcopy_uncorr();
  lbcopy_counts = '{0, 0, 0, 0};
  map_sync[0] = 1'b1;
  gap_interval[0] = 1;
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  expect_reg(0, REG_LADDER_STEPS, -1, 0, "reset ladder");
  for (int bank = 0; bank < BANKS; bank++) begin
    lbcopy_round(bank_la(bank, 'h2a0 + bank), bank_la(bank, 'h2b0 + bank), bank,
                 $sformatf("lbcopy_uncorr bank %0d", bank));
  end
endtask

`LZF_TOP_TEST(lbcopy_uncorr, test_lbcopy_uncorr())
