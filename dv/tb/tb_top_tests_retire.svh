// Top-level tests of gap moves, patrol saves and restores that retire their row or end in a write
// fail, included in tb_top

localparam int RETIRE_ALL_CAUSES = 'h1ff;

int job_no_addresses[$];

// Causes that a finished job leaves, against those it must leave
task automatic job_causes(input int inst, input int expected, input string what);
  expect_reg(inst, REG_IRQ_STATUS, RETIRE_ALL_CAUSES, expected, {what, ": causes"});
  if (irq[inst] !== 1'b1) report_error({what, ": irq low with causes enabled"});
endtask

// Index of the first command in the log on a row from index from: a pulse, or a sense with the
// read references; -1 when there is none
function automatic int job_command_at(input int inst, input int row, input int from,
                                      input bit pulse);
  for (int c = from; c < maint_log[inst].size(); c++) begin
    if (maint_log[inst][c].row != row || maint_log[inst][c].pulse != pulse) continue;
    if (!pulse && maint_log[inst][c].refs != READ_REFS) continue;
    return c;
  end
  return -1;
endfunction

// Senses of a row with the read references in the log
function automatic int job_read_senses(input int inst, input int row);
  int count = 0;
  foreach (maint_log[inst][c]) begin
    if (!maint_log[inst][c].pulse && maint_log[inst][c].row == row &&
        maint_log[inst][c].refs == READ_REFS) begin
      count++;
    end
  end
  return count;
endfunction

function automatic int job_spare_pulses(input int inst);
  int count = 0;
  foreach (row_pulses[inst][row]) if (row >= SPARE_BASE) count++;
  return count;
endfunction

// Error log holding exactly the given addresses, oldest first
task automatic job_error_log(input int inst, input int addresses[$], input string what);
  expect_reg(inst, REG_LOG_STATUS, 'h10f, addresses.size(), {what, ": LOG_STATUS"});
  foreach (addresses[k]) begin
    expect_reg(inst, REG_LOG_POP, -1, addresses[k], $sformatf("%s: error log entry %0d", what, k));
  end
endtask

// Read of a line whose last program ended past the code: SLVERR on every beat, UNCORR_READ and
// its address logged
task automatic job_read_lost(input int inst, input int id, input int la, input string what);
  lzf_axi_txn txn = read_line(inst, id, la);
  axi[inst].wait_txn(txn);
  if (!txn.done) begin
    report_error({what, ": read of the lost line did not complete"});
    return;
  end
  check_all_slverr(txn);
  expect_reg(inst, REG_IRQ_STATUS, 1 << IRQ_UNCORR_READ, 1 << IRQ_UNCORR_READ,
             {what, ": UNCORR_READ after the read of the lost line"});
  job_error_log(inst, '{la * 64}, what);
endtask

// Patrol saves

// A patrol visit of slot S (one odd and one even error, REFRESH_BITS 2) saves the line into the
// gap row, whose stuck cells leave it over the retirement limit. Instance 0 keeps the reset GAP
// and has one stuck cell with a wrong odd bit, instance 1 has GAP 40 and stuck cells that leave
// two wrong even bits (RETIRE_EVEN 1).
//
// patrol_retires: a spare is left, so the save claims it and reruns there. The save completes
// with the retirement of the gap slot and REWRITE set in one map change, and the restore reads
// the line back from the spare, not from the gap slot's own row. Instance 1 already has an
// entry, so the lowest free one is RETIRE1.
//
// patrol_write_fail: instance 0 has SPARE_PTR 64, so the save claims nothing. Instance 1 has
// SPARE_PTR 63 and the same stuck cells in spare 63, so the save claims the last spare and fails
// there too. Each ends with WRITE_FAIL, RESIDUAL and a residual log entry within the code, and
// the restore still copies the line back to slot S.
task automatic patrol_end_instance(input int inst, input bit write_fail);
  int slot = inst == 0 ? 5 : 7;
  int gap = inst == 0 ? LINES : 40;
  int last_slot = slot + 3;
  int spare = write_fail ? 63 : (inst == 0 ? 0 : 5);
  int entry = !write_fail && inst == 1 ? 1 : 0;
  int spare_row = SPARE_BASE + spare;
  int gap_row;
  int la;
  int fmt;
  int dest_row;
  int save_pulse;
  int rerun_pulse;
  int restore_read;
  bit claims = !write_fail || inst == 1;
  bit reached;
  bit uncorr;
  bit decoded_fmt;
  line_t data = random_line();
  line_t new_data = random_line();
  lzf_axi_txn txn;
  string what = $sformatf("%s instance %0d", write_fail ? "patrol_write_fail" : "patrol_retires",
                          inst);

  // Map, spares and lines
  if (inst == 1) write_reg(inst, REG_GAP, gap);
  write_reg(inst, REG_SPARE_PTR, write_fail && inst == 0 ? 64 : spare);
  if (!write_fail && inst == 1) write_reg(inst, REG_RETIRE0, retire_value(2, 1234));
  lzf_txn_map_hw_changed(inst);
  save_map(inst);
  gap_row = lzf_txn_slot_row(inst, gap);
  la = lzf_txn_slot_la(inst, slot);
  fmt = line_fmt(inst, la);
  for (int s = 1; s <= last_slot; s++) begin
    if (s != slot) preload_line(inst, lzf_txn_slot_la(inst, s), random_line());
  end
  mac_poke(inst, slot, damaged_levels(data, 1'(fmt), 1, 1));
  lzf_txn_preload(inst, la, data, fmt, now_ps());

  // Stuck cells of the save's destination, and of the last spare for instance 1 of the fail
  if (inst == 0) stick_wrong_odd(inst, gap_row, data, fmt, 1);
  else stick_even_residual(inst, gap_row, data, fmt, 2);
  if (write_fail && inst == 1) stick_even_residual(inst, spare_row, data, fmt, 2);

  scrub_config(inst, 4, 2);
  write_reg(inst, REG_IRQ_ENABLE, RETIRE_ALL_CAUSES);
  bring_up(inst);
  maint_log_on[inst] = 1'b1;
  maint_ctrl(inst, 1'b1, 1'b0);
  wait_patrol_past(inst, last_slot, reached, 60000);
  scrub_settle(inst);
  if (!reached) return;

  // Save, rerun and restore in that order
  save_pulse = job_command_at(inst, gap_row, 0, 1'b1);
  rerun_pulse = job_command_at(inst, spare_row, 0, 1'b1);
  dest_row = claims ? spare_row : gap_row;
  restore_read = job_command_at(inst, dest_row, save_pulse < 0 ? 0 : save_pulse, 1'b0);
  if (save_pulse < 0) begin
    report_error({what, ": corner not reached: no save into the gap row"});
    return;
  end
  if (claims && (rerun_pulse < save_pulse)) begin
    report_error({what, ": corner not reached: no rerun of the save on the spare"});
  end
  if (!claims && job_spare_pulses(inst) != 0) begin
    report_error($sformatf("%s: pulses on spares%s with SPARE_PTR 64", what, pulsed_spares(inst)));
  end
  if (restore_read < 0 || (claims && restore_read < rerun_pulse)) begin
    report_error($sformatf("%s: the restore did not read row %0d after the save", what, dest_row));
  end else if (job_command_at(inst, slot, restore_read, 1'b1) < 0) begin
    report_error({what, ": no restore program of the slot after the read of the saved copy"});
  end
  if (claims && job_read_senses(inst, gap_row) != 0) begin
    report_error({what, ": the gap slot's own row was read after its retirement"});
  end

  // Map: the save's change and the restore's change
  expect_reg(inst, REG_MAP_SEQ, -1, 2, {what, ": MAP_SEQ after the save and the restore"});
  expect_reg(inst, REG_REWRITE, -1, slot, {what, ": REWRITE after the restore"});
  expect_reg(inst, REG_GAP, -1, gap, {what, ": GAP"});
  if (claims) begin
    expect_reg(inst, REG_SPARE_PTR, -1, spare + 1, {what, ": SPARE_PTR"});
    expect_reg(inst, REG_RETIRE0 + 4 * entry, -1, retire_value(spare, gap),
               {what, ": entry of the gap slot"});
    expect_reg(inst, REG_RETIRE0 + 4 * (entry + 1), -1, 0, {what, ": next entry"});
    if (entry == 1) expect_reg(inst, REG_RETIRE0, -1, retire_value(2, 1234), {what, ": old entry"});
  end else begin
    expect_reg(inst, REG_SPARE_PTR, -1, 64, {what, ": SPARE_PTR"});
    expect_reg(inst, REG_RETIRE0, -1, 0, {what, ": RETIRE0"});
  end

  // Causes and logs
  job_causes(inst, (1 << IRQ_MAP_CHANGE) | (claims ? 1 << IRQ_RETIRE : 0) |
             (write_fail ? (1 << IRQ_WRITE_FAIL) | (1 << IRQ_RESIDUAL) : 0), what);
  expect_resid(inst, la, dest_row, data, fmt, what);
  job_error_log(inst, job_no_addresses, what);
  write_reg(inst, REG_IRQ_STATUS, RETIRE_ALL_CAUSES);

  // The slot holds a clean copy and every line reads its data
  if (corrected_bits(inst, slot, 1'(fmt), uncorr, decoded_fmt) != 0 || uncorr) begin
    report_error({what, ": the slot does not read clean after the restore"});
  end
  save_map(inst);
  read_expect(inst, 1, la, data, {what, ": refreshed line"});
  for (int s = 1; s <= last_slot; s++) txn = read_line(inst, s % 4, lzf_txn_slot_la(inst, s));
  axi[inst].wait_idle();
  scan_map(inst, {what, ": after the refresh"});

  // A host program of the line afterwards
  txn = write_line(inst, 2, la, new_data);
  wait_write(inst, txn, RESP_OKAY, {what, ": write after the refresh"});
  wait_quiet(inst);
  read_expect(inst, 3, la, new_data, {what, ": line after the write"});
  expect_reg(inst, REG_MAP_SEQ, -1, 2, {what, ": MAP_SEQ after the write"});
endtask

task automatic test_patrol_retires();
  fork
    patrol_end_instance(0, 1'b0);
    patrol_end_instance(1, 1'b0);
  join
endtask

task automatic test_patrol_write_fail();
  fork
    patrol_end_instance(0, 1'b1);
    patrol_end_instance(1, 1'b1);
  join
endtask

// Restores

// A patrol visit of slot S (one even error, REFRESH_BITS 1) saves the line into the clean gap
// row, and the restore that copies it back finds stuck cells with wrong odd bits in the slot's
// row. Either the cells are stuck from the start, or the run is held: MAP_SYNC holds the restore
// until MAP_ACK covers the save, and the cells get stuck in that window.
//
// restore_retires: one stuck cell from the start, and a spare is left, so the restore claims it,
// reruns there, and clears REWRITE with the retirement of S in one map change. Instance 1 already
// has an entry, so the lowest free one is RETIRE1.
//
// restore_retire_map_sync: the same, held. A host write to the line arrives in the window. It
// waits for the restore and then, with MAP_SEQ ahead of MAP_ACK again, for the second
// acknowledge, and is programmed on the spare with B OKAY.
//
// restore_write_fail: SPARE_PTR 64. Instance 0 has one stuck cell from the start, within the
// code, so the line still reads its data. Instance 1 is held and gets two, past the code, so the
// line is lost: a later read gets SLVERR, UNCORR_READ and its address in the error log. The
// patrol of instance 1 then waits for the acknowledge of the restore's change.
task automatic restore_end_instance(input int inst, input bit write_fail, input bit held);
  int slot = inst == 0 ? 6 : 9;
  int last_slot = slot + 3;
  int spare = inst == 0 ? 0 : 5;
  int entry = inst == 1 ? 1 : 0;
  int spare_row = SPARE_BASE + spare;
  int stuck = write_fail && inst == 1 ? 2 : 1;
  int la;
  int fmt;
  int gap_read;
  int restore_pulse;
  int rerun_pulse;
  bit reached;
  bit lost = write_fail && stuck > 1;
  line_t data = random_line();
  line_t new_data = random_line();
  line_t final_data;
  lzf_axi_txn write;
  lzf_axi_txn txn;
  string what = $sformatf("%s instance %0d", write_fail ? "restore_write_fail" :
                          (held ? "restore_retire_map_sync" : "restore_retires"), inst);

  map_sync[inst] = held;
  write_reg(inst, REG_SPARE_PTR, write_fail ? 64 : spare);
  if (!write_fail && inst == 1) write_reg(inst, REG_RETIRE0, retire_value(2, 1234));
  lzf_txn_map_hw_changed(inst);
  save_map(inst);
  la = lzf_txn_slot_la(inst, slot);
  fmt = line_fmt(inst, la);
  for (int s = 1; s <= last_slot; s++) begin
    if (s != slot) preload_line(inst, lzf_txn_slot_la(inst, s), random_line());
  end
  mac_poke(inst, slot, damaged_levels(data, 1'(fmt), 0, 1));
  lzf_txn_preload(inst, la, data, fmt, now_ps());
  if (!held) stick_wrong_odd(inst, slot, data, fmt, stuck);

  scrub_config(inst, 4, 1);
  write_reg(inst, REG_IRQ_ENABLE, RETIRE_ALL_CAUSES);
  bring_up(inst);
  maint_log_on[inst] = 1'b1;
  maint_ctrl(inst, 1'b1, 1'b0);

  // Cells stick between the save and the restore, which MAP_ACK holds
  final_data = data;
  if (held) begin
    wait_map_seq(inst, 1, {what, ": save"}, reached);
    if (!reached) return;
    expect_reg(inst, REG_REWRITE, -1, RETIRE_VALID | slot, {what, ": REWRITE after the save"});
    stick_wrong_odd(inst, slot, data, fmt, stuck);
    if (lost) lzf_txn_mark_bad(inst, la, now_ps());
    if (!write_fail) begin
      write = write_line(inst, 4, la, new_data);
      final_data = new_data;
    end
    wait_cycles(2000);
    if (job_command_at(inst, slot, 0, 1'b1) >= 0) begin
      report_error({what, ": the restore pulsed the slot before MAP_ACK covered the save"});
    end
    save_map(inst);
    write_reg(inst, REG_IRQ_STATUS, 1 << IRQ_MAP_CHANGE);
    write_reg(inst, REG_MAP_ACK, 1);
    wait_map_seq(inst, 2, {what, ": restore"}, reached);
    if (!reached) return;
    if (write_fail) begin
      // The restore's change holds the patrol, whose save would program the gap row, until
      // software has saved the map and acknowledged it
      wait_cycles(2000);
      for (int s = slot + 1; s <= last_slot; s++) begin
        if (job_command_at(inst, s, 0, 1'b0) >= 0) begin
          report_error($sformatf("%s: patrol sense of slot %0d before MAP_ACK covers the restore",
                                 what, s));
        end
      end
      save_map(inst);
      write_reg(inst, REG_MAP_ACK, 2);
    end
    if (!write_fail) begin
      // The waiting write is held while MAP_ACK is behind the retirement, and the block stays
      // busy with it, so the patrol waits too
      wait_cycles(2000);
      if (write.done) report_error({what, ": B of the waiting write before MAP_ACK covers the retirement"});
      expect_reg(inst, REG_STATUS, STATUS_MAP_HOLD, STATUS_MAP_HOLD, {what, ": MAP_HOLD"});
      job_causes(inst, (1 << IRQ_MAP_CHANGE) | (1 << IRQ_RETIRE), {what, ": restore"});
      rerun_pulse = job_command_at(inst, spare_row, 0, 1'b1);
      restore_pulse = job_command_at(inst, slot, 0, 1'b1);
      if (rerun_pulse < 0) begin
        report_error({what, ": corner not reached: no rerun of the restore on the spare"});
      end else if (restore_pulse < 0 || restore_pulse > rerun_pulse) begin
        report_error({what, ": the spare was pulsed before the restore's program of the slot"});
      end
      save_map(inst);
      write_reg(inst, REG_IRQ_STATUS, RETIRE_ALL_CAUSES);
      write_reg(inst, REG_MAP_ACK, 2);
      wait_write(inst, write, RESP_OKAY, {what, ": write that waited for the restore"});
      wait_quiet(inst);
      if (job_command_at(inst, spare_row, rerun_pulse + 1, 1'b1) < 0) begin
        report_error({what, ": the waiting write did not program the spare"});
      end
    end
  end

  wait_patrol_past(inst, last_slot, reached, 60000);
  scrub_settle(inst);
  if (!reached) return;

  // Save, restore program on the slot, rerun on the spare
  gap_read = job_command_at(inst, LINES, 0, 1'b0);
  restore_pulse = job_command_at(inst, slot, gap_read < 0 ? 0 : gap_read, 1'b1);
  rerun_pulse = job_command_at(inst, spare_row, restore_pulse < 0 ? 0 : restore_pulse, 1'b1);
  if (gap_read < 0 || job_command_at(inst, LINES, 0, 1'b1) > gap_read) begin
    report_error({what, ": no save into the gap row before the restore's read of it"});
  end
  if (restore_pulse < 0) begin
    report_error({what, ": corner not reached: no restore program of the slot"});
    return;
  end
  if (!write_fail && rerun_pulse < 0) begin
    report_error({what, ": corner not reached: no rerun of the restore on the spare"});
  end
  if (write_fail && job_spare_pulses(inst) != 0) begin
    report_error($sformatf("%s: pulses on spares%s with SPARE_PTR 64", what, pulsed_spares(inst)));
  end

  // Map: the save's change and the restore's change
  expect_reg(inst, REG_MAP_SEQ, -1, 2, {what, ": MAP_SEQ after the save and the restore"});
  expect_reg(inst, REG_REWRITE, -1, slot, {what, ": REWRITE after the restore"});
  if (!write_fail) begin
    expect_reg(inst, REG_SPARE_PTR, -1, spare + 1, {what, ": SPARE_PTR"});
    expect_reg(inst, REG_RETIRE0 + 4 * entry, -1, retire_value(spare, slot),
               {what, ": entry of the slot"});
    expect_reg(inst, REG_RETIRE0 + 4 * (entry + 1), -1, 0, {what, ": next entry"});
    if (entry == 1) expect_reg(inst, REG_RETIRE0, -1, retire_value(2, 1234), {what, ": old entry"});
  end else begin
    expect_reg(inst, REG_SPARE_PTR, -1, 64, {what, ": SPARE_PTR"});
    expect_reg(inst, REG_RETIRE0, -1, 0, {what, ": RETIRE0"});
  end

  // Causes and logs. The waiting write programs the spare with no residual.
  if (held && !write_fail) begin
    expect_reg(inst, REG_STATUS, STATUS_MAP_HOLD, 0, {what, ": MAP_HOLD after the acknowledge"});
    expect_reg(inst, REG_IRQ_STATUS, RETIRE_ALL_CAUSES, 0, {what, ": causes after the write"});
    expect_resid(inst, la, spare_row, new_data, fmt, what);
  end else begin
    job_causes(inst, (1 << IRQ_MAP_CHANGE) |
               (write_fail ? (1 << IRQ_WRITE_FAIL) | (1 << IRQ_RESIDUAL) : 1 << IRQ_RETIRE), what);
    expect_resid(inst, la, write_fail ? slot : spare_row, data, fmt, what);
    write_reg(inst, REG_IRQ_STATUS, RETIRE_ALL_CAUSES);
  end
  job_error_log(inst, job_no_addresses, what);
  if (held) write_reg(inst, REG_MAP_ACK, 2);

  // Reads afterwards: the lost line fails, the others read their data, from the spare when retired
  save_map(inst);
  if (lost) begin
    job_read_lost(inst, 1, la, what);
  end else begin
    int unsigned senses_before;
    int unsigned senses_after;
    senses_of_row(inst, write_fail ? slot : spare_row, senses_before);
    read_expect(inst, 1, la, final_data, {what, ": line of the slot"});
    senses_of_row(inst, write_fail ? slot : spare_row, senses_after);
    if (senses_after == senses_before) report_error({what, ": the read did not sense the line's row"});
  end
  for (int s = 1; s <= last_slot; s++) begin
    if (s != slot) txn = read_line(inst, s % 4, lzf_txn_slot_la(inst, s));
  end
  axi[inst].wait_idle();
  scan_map(inst, {what, ": after the restore"});
endtask

task automatic test_restore_retires();
  fork
    restore_end_instance(0, 1'b0, 1'b0);
    restore_end_instance(1, 1'b0, 1'b0);
  join
endtask

task automatic test_restore_retire_map_sync();
  fork
    restore_end_instance(0, 1'b0, 1'b1);
    restore_end_instance(1, 1'b0, 1'b1);
  join
endtask

task automatic test_restore_write_fail();
  fork
    restore_end_instance(0, 1'b1, 1'b0);
    restore_end_instance(1, 1'b1, 1'b1);
  join
endtask

// move_write_fail: SPARE_PTR 64 and stuck cells with wrong odd bits in the gap row that the next
// move copies into, one on instance 0 (within the code) and two on instance 1 (past it). The
// move claims no spare and completes: START and GAP step as usual in one map change, with
// WRITE_FAIL, RESIDUAL and a residual log entry for the moved line. On instance 0 the moved line
// reads its data from the old gap row, on instance 1 it is lost.
task automatic move_fail_instance(input int inst);
  int gap = inst == 0 ? 300 : 9000;
  int stuck = inst == 0 ? 1 : 2;
  int la_moved;
  int la_trigger;
  int fmt;
  bit moved;
  line_t data = random_line();
  line_t trigger_data = random_line();
  string what = $sformatf("move_write_fail instance %0d", inst);

  move_setup(inst, inst == 0 ? 0 : 77, gap, 1);
  write_reg(inst, REG_SPARE_PTR, 64);
  lzf_txn_map_hw_changed(inst);
  save_map(inst);
  la_moved = lzf_txn_slot_la(inst, gap - 1);
  la_trigger = lzf_txn_slot_la(inst, gap + 40);
  fmt = line_fmt(inst, la_moved);
  preload_line(inst, la_moved, data);
  preload_line(inst, la_trigger, random_line());
  preload_line(inst, lzf_txn_slot_la(inst, gap - 2), random_line());
  stick_wrong_odd(inst, gap, data, fmt, stuck);
  write_reg(inst, REG_IRQ_ENABLE, RETIRE_ALL_CAUSES);
  bring_up(inst);
  maint_log_on[inst] = 1'b1;

  write_and_move(inst, la_trigger, trigger_data, 0, what, moved);
  if (!moved) return;
  if (stuck > 1) lzf_txn_mark_bad(inst, la_moved, now_ps());
  lzf_txn_map_hw_changed(inst);
  if (job_command_at(inst, gap, 0, 1'b1) < 0) begin
    report_error({what, ": corner not reached: no program of the gap row"});
  end
  if (job_spare_pulses(inst) != 0) begin
    report_error($sformatf("%s: pulses on spares%s with SPARE_PTR 64", what, pulsed_spares(inst)));
  end
  if (row_pulses[inst].exists(gap - 1)) report_error({what, ": pulse on the source row"});

  expect_reg(inst, REG_MAP_SEQ, -1, 1, {what, ": one map change for the move"});
  expect_reg(inst, REG_SPARE_PTR, -1, 64, {what, ": SPARE_PTR"});
  expect_reg(inst, REG_RETIRE0, -1, 0, {what, ": RETIRE0"});
  job_causes(inst, (1 << IRQ_MAP_CHANGE) | (1 << IRQ_WRITE_FAIL) | (1 << IRQ_RESIDUAL), what);
  expect_resid(inst, la_moved, gap, data, fmt, what);
  job_error_log(inst, job_no_addresses, what);
  write_reg(inst, REG_IRQ_STATUS, RETIRE_ALL_CAUSES);

  if (stuck > 1) job_read_lost(inst, 2, la_moved, what);
  else read_expect(inst, 2, la_moved, data, {what, ": moved line"});
  read_expect(inst, 3, la_trigger, trigger_data, {what, ": line whose write made the move due"});
  scan_map(inst, {what, ": after the move"});
endtask

task automatic test_move_write_fail();
  fork
    move_fail_instance(0);
    move_fail_instance(1);
  join
endtask

`LZF_TOP_TEST(patrol_retires, test_patrol_retires())
`LZF_TOP_TEST(restore_retires, test_restore_retires())
`LZF_TOP_TEST(restore_retire_map_sync, test_restore_retire_map_sync())
`LZF_TOP_TEST(move_write_fail, test_move_write_fail())
`LZF_TOP_TEST(patrol_write_fail, test_patrol_write_fail())
`LZF_TOP_TEST(restore_write_fail, test_restore_write_fail())
