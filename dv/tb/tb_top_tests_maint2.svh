// Top-level tests of patrol saves while MAP_ACK lags MAP_SEQ, included in tb_top

// Reset points, in cycles after the map change that made MAP_ACK lag. They were measured with
// the patrol saving into the gap row in that window, which MAP_SYNC now forbids: the verify
// point falls between the save's last verify and its completion, the pulse point in its pulses.
localparam int LAG_RESET_VERIFY = 374;
localparam int LAG_RESET_PULSE = 188;
localparam int LAG_RESET_MOVE = 304;

// Cycles that a patrol held by MAP_ACK is watched for, and within which it comes back after
// the MAP_ACK write (SCRUB_IDLE 2 and one sense)
localparam int LAG_HOLD_CYCLES = 400;
localparam int LAG_RESUME_CYCLES = 60;

// Bank 0's lines and its gap row under the model's map
function automatic int lag_lines();
  return int'(bank_lines(BANKS));
endfunction

function automatic int lag_gap_row(input int inst);
  return slot_row(inst, 0, model_reg(inst, REG_GAP));
endfunction

// Wait for the MAP_CHANGE interrupt, whose cause the caller has cleared; 0 if none came
task automatic lag_wait_irq(input int inst, input string what, output bit seen,
                            output longint unsigned at, input int limit = MAINT_LIMIT);
  longint unsigned since = cycle;
  seen = 1'b0;
  while (cycle - since < limit) begin
    @(posedge clk);
    if (irq[inst] === 1'b1) begin
      seen = 1'b1;
      at = cycle;
      return;
    end
  end
  report_error($sformatf("instance %0d: %s: no MAP_CHANGE interrupt in %0d cycles", inst, what,
                         limit));
endtask

// A read that completed with every beat OKAY
function automatic bit lag_okay(input lzf_axi_txn txn);
  if (!txn.done || txn.resp.size() == 0) return 1'b0;
  foreach (txn.resp[k]) if (txn.resp[k] != RESP_OKAY) return 1'b0;
  return 1'b1;
endfunction

// Nothing but the patrol uses the macro in these windows, so every command taken from cycle
// from on, up to now, is a patrol command that MAP_SYNC should have held. A host read's sense
// of read_row is left out. The patrol starts at slot 0, so read_row must be another row.
function automatic void lag_expect_none(input int inst, input longint unsigned from,
                                        input string what, input int read_row = -1);
  int shown = 0;
  foreach (cmd_log[inst][k]) begin
    port_cmd_t entry = cmd_log[inst][k];
    if (entry.cycle < from) continue;
    if (entry.bank == 0 && !entry.pulse && entry.row == read_row && entry.refs == READ_REFS) continue;
    if (shown == 0) begin
      report_error($sformatf("instance %0d: %s: patrol commands while MAP_ACK differs from MAP_SEQ",
                             inst, what));
    end
    if (shown < 40) begin
      $display("  %0d cycles after the change: bank %0d %s row %0d refs %0d/%0d/%0d", entry.cycle - from,
               entry.bank, entry.pulse ? "pulse" : "sense", entry.row, entry.refs.r2,
               entry.refs.r1, entry.refs.r0);
    end
    shown++;
  end
endfunction

// Save the map, clear the cause and acknowledge, as the interrupt handler does. With held_from
// set, no command may have been taken from that cycle up to the MAP_ACK write.
task automatic lag_acknowledge(input int inst, input int seq, input longint held_from = -1);
  save_map(inst);
  write_reg(inst, REG_IRQ_STATUS, 1 << IRQ_MAP_CHANGE);
  if (held_from >= 0) lag_expect_none(inst, held_from, $sformatf("up to MAP_ACK %0d", seq));
  write_reg(inst, REG_MAP_ACK, seq);
endtask

// The patrol senses bank 0's row of a slot with the read references within limit cycles
task automatic lag_wait_patrol(input int inst, input int row, input string what,
                               input int limit = LAG_RESUME_CYCLES);
  int from = cmd_log[inst].size();
  longint unsigned since = cycle;
  while (cycle - since < limit) begin
    @(posedge clk);
    for (int k = from; k < cmd_log[inst].size(); k++) begin
      if (cmd_log[inst][k].bank == 0 && !cmd_log[inst][k].pulse &&
          cmd_log[inst][k].row == row && cmd_log[inst][k].refs == READ_REFS) begin
        return;
      end
    end
  end
  report_error($sformatf("instance %0d: %s: no patrol sense of row %0d in %0d cycles", inst, what,
                         row, limit));
endtask

// Write the saved map back after a reset and set HOST_EN and MAP_SYNC with the patrol running.
// The saved REWRITE record makes the restore job go first, ahead of a read offered at once.
task automatic lag_restore(input int inst, input int interval, input int read_la,
                           input string what, output longint unsigned restored_at);
  int from;
  bit seen;
  lzf_axi_txn txn;
  restore_map(inst);
  lzf_txn_map_hw_changed(inst);
  scrub_config(inst, 2, 1);
  write_reg(inst, REG_WEAR, interval);
  write_reg(inst, REG_IRQ_ENABLE, 1 << IRQ_MAP_CHANGE);
  from = cmd_log[inst].size();
  maint_ctrl(inst, 1'b1, 1'b0);
  txn = read_line(inst, 1, read_la);
  lag_wait_irq(inst, {what, ": restore job after the reset"}, seen, restored_at);
  axi[inst].wait_txn(txn, MAINT_LIMIT);
  if (!lag_okay(txn)) begin
    report_error($sformatf("instance %0d: %s: read of line 0x%04x after the restore not OKAY", inst,
                           what, read_la));
  end
  if (cmd_log[inst].size() <= from || cmd_log[inst][from].pulse ||
      cmd_log[inst][from].bank != 0 || cmd_log[inst][from].row != lag_gap_row(inst)) begin
    report_error($sformatf("instance %0d: %s: the first command after HOST_EN is not a sense of the gap row",
                           inst, what));
  end
  expect_reg(inst, REG_REWRITE, 32'h8000_0000, 0, {what, ": REWRITE.VALID after the restore"});
  expect_reg(inst, REG_MAP_SEQ, -1, 1, {what, ": MAP_SEQ after the restore"});
endtask

// The saved map without a REWRITE record, then HOST_EN and MAP_SYNC with the patrol paused
task automatic lag_restore_plain(input int inst);
  restore_map(inst);
  lzf_txn_map_hw_changed(inst);
  write_reg(inst, REG_WEAR, gap_interval[inst]);
  maint_ctrl(inst, 1'b1, 1'b1);
endtask

// patrol_lag_reset: MAP_SYNC set, GAP_INTERVAL 0, REFRESH_BITS 1, lines 0 and 1 with one odd
// error each. The patrol refreshes slot 0, software saves the map with REWRITE = {VALID, SLOT 0}
// and acknowledges, and the restore of slot 0 makes MAP_SEQ 2 with MAP_ACK still 1. No patrol
// command may follow until MAP_ACK is 2, because the visit of slot 1 would save it into the gap
// row that the saved record names. A reset then falls where that save would stand (after its
// last verify, or in its pulses), the saved map is written back and its restore copies line 0
// back to slot 0. The patrol is held again until the restore is acknowledged, then refreshes
// slot 1, and every line reads its own data.
task automatic test_patrol_lag_reset(input int reset_at);
  longint unsigned changed_at;
  longint unsigned restored_at;
  bit seen;
  bit reached;
  bit uncorr;
  bit fmt;
  lzf_axi_txn txn;
  void'($value$plusargs("LAG_RESET_AT=%d", reset_at));

  map_sync[0] = 1'b1;
  gap_interval[0] = 0;
  scrub_config(0, 2, 1);
  damaged_line(0, 0, 1, 0);
  damaged_line(0, 1, 1, 0);
  for (int la = 2; la < 8; la++) preload_line(0, la, random_line());
  lzf_txn_map_hw_changed(0);
  write_reg(0, REG_IRQ_ENABLE, 1 << IRQ_MAP_CHANGE);
  write_reg(0, REG_WEAR, 0);
  cmd_log_on[0] = 1'b1;
  maint_ctrl(0, 1'b1, 1'b0);

  // Save of slot 0, saved and acknowledged
  lag_wait_irq(0, "save of slot 0", seen, changed_at);
  if (!seen) return;
  expect_reg(0, REG_MAP_SEQ, -1, 1, "MAP_SEQ after the save of slot 0");
  expect_reg(0, REG_REWRITE, -1, 32'h8000_0000, "REWRITE after the save of slot 0");
  lag_acknowledge(0, 1, changed_at);

  // Restore of slot 0, not acknowledged
  lag_wait_irq(0, "restore of slot 0", seen, changed_at);
  if (!seen) return;
  wait_cycles(reset_at - 1);
  lag_expect_none(0, changed_at, "before the reset");
  maint_reset(0);
  if (rst_n[0] !== 1'b1) return;

  // The saved record copies the gap row back to slot 0, and line 0 reads its own data while
  // the patrol waits for MAP_ACK
  lag_restore(0, 0, 3, "after the reset", restored_at);
  wait_cycles(LAG_HOLD_CYCLES);
  lag_expect_none(0, restored_at, "after the restore", slot_row(0, 0, 3));
  expect_reg(0, REG_STATUS, 'h2, 'h2, "MAP_HOLD after the restore");
  txn = read_line(0, 2, 0);
  axi[0].wait_txn(txn, MAINT_LIMIT);
  if (!lag_okay(txn)) report_error("read of line 0 after the restore not OKAY");

  // Acknowledged, the patrol comes back at slot 0 and refreshes slot 1
  lag_acknowledge(0, 1, cycle);
  lag_wait_patrol(0, slot_row(0, 0, 0), "patrol after MAP_ACK");
  wait_map_seq(0, 2, "save of slot 1", reached);
  if (!reached) return;
  expect_reg(0, REG_REWRITE, -1, 32'h8000_0001, "REWRITE after the save of slot 1");
  lag_acknowledge(0, 2);
  wait_map_seq(0, 3, "restore of slot 1", reached);
  if (!reached) return;
  lag_acknowledge(0, 3);
  scrub_settle(0);

  for (int slot = 0; slot < 2; slot++) begin
    if (corrected_bits(0, slot_row(0, 0, slot), 1'b0, uncorr, fmt) != 0 || uncorr) begin
      report_error($sformatf("slot %0d does not read clean after its refresh", slot));
    end
  end
  for (int la = 0; la < 8; la++) begin
    txn = read_line(0, la % 4, la);
    axi[0].wait_txn(txn, MAINT_LIMIT);
    if (!lag_okay(txn)) report_error($sformatf("read of line %0d not OKAY", la));
  end
endtask

// patrol_lag_move: MAP_SYNC set, GAP_INTERVAL 1, software's map saved before the first program.
// That program's gap move copies bank 0's last line into the gap slot, so MAP_SEQ is 1 and
// MAP_ACK 0, and the gap row is now the move's source. The patrol, unpaused, must not touch
// the macro, because its visit of slot 5 (one odd error) would save that line over the source.
// A reset falls where that save would be pulsing, the map saved before the move is written
// back, and the last line, line 5 and the programmed line read their own data.
task automatic test_patrol_lag_move();
  int last_la = lag_lines() - 1;
  int reset_at = LAG_RESET_MOVE;
  longint unsigned changed_at;
  longint unsigned restored_at;
  longint unsigned resumed_at;
  bit seen;
  lzf_axi_txn txn;
  void'($value$plusargs("LAG_RESET_AT=%d", reset_at));

  map_sync[0] = 1'b1;
  gap_interval[0] = 1;
  scrub_config(0, 2, 1);
  for (int la = 0; la < 12; la++) preload_line(0, la, random_line());
  damaged_line(0, 5, 1, 0);
  preload_line(0, last_la, random_line());
  write_reg(0, REG_IRQ_ENABLE, 1 << IRQ_MAP_CHANGE);
  bring_up(0);
  save_map(0);
  cmd_log_on[0] = 1'b1;

  // The program of line 10 and the move that it makes due
  txn = write_line(0, 0, 10, random_line());
  axi[0].wait_txn(txn, MAINT_LIMIT);
  if (!txn.done || txn.bresp != RESP_OKAY) report_error("write of line 10 not OKAY");
  lag_wait_irq(0, "gap move", seen, changed_at);
  if (!seen) return;
  wait_quiet(0);
  lzf_txn_gap_move(0);
  expect_reg(0, REG_MAP_SEQ, -1, 1, "MAP_SEQ after the move");
  expect_start_gap(0, "after the move");

  // The patrol runs, MAP_ACK still 0
  maint_ctrl(0, 1'b1, 1'b0);
  resumed_at = cycle;
  wait_cycles(reset_at - 1);
  lag_expect_none(0, resumed_at, "before the reset");
  maint_reset(0);
  if (rst_n[0] !== 1'b1) return;

  // The map saved before the move: the last line is in its old slot again
  lag_restore_plain(0);
  txn = read_line(0, 1, last_la);
  axi[0].wait_txn(txn, MAINT_LIMIT);
  if (!lag_okay(txn)) report_error($sformatf("read of line 0x%04x after the reset not OKAY", last_la));
  for (int la = 0; la < 12; la++) txn = read_line(0, la % 4, la);
  axi[0].wait_idle();
  scrub_settle(0);
endtask

`LZF_TOP_TEST(patrol_lag_reset_verify, test_patrol_lag_reset(LAG_RESET_VERIFY))
`LZF_TOP_TEST(patrol_lag_reset_pulse, test_patrol_lag_reset(LAG_RESET_PULSE))
`LZF_TOP_TEST(patrol_lag_move, test_patrol_lag_move())
