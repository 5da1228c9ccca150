// Top-level tests of maintenance jobs meeting each other, retirement or host retries, in tb_top

localparam int CORNER_GAP_ROW = LINES;
localparam int CORNER_LAP_LIMIT = 2_500_000;

// Ladder for aged lines

// Step 1 raises r1 by one code, too little for a line aged 1,000 s, and step 2 by five
function automatic ref_set_t corner_step_refs(input int step);
  ref_set_t refs = READ_REFS;
  if (step == 1) refs.r1 = READ_REFS.r1 + 6'd1;
  if (step == 2) refs.r1 = READ_REFS.r1 + 6'd5;
  return refs;
endfunction

// Ladder step of a set of codes, -1 when they are not read codes of the ladder
function automatic int corner_step_of(input ref_set_t refs);
  for (int step = 0; step <= 2; step++) if (refs == corner_step_refs(step)) return step;
  return -1;
endfunction

task automatic corner_ladder(input int inst);
  write_reg(inst, REG_LADDER_STEPS, 2);
  write_reg(inst, REG_LADDER0, 1 << 8);
  write_reg(inst, REG_LADDER0 + 4, 5 << 8);
  if (inst == 0) g_inst[0].u_macro.set_drift(0.11, 0.0, 1.0);
  else g_inst[1].u_macro.set_drift(0.11, 0.0, 1.0);
endtask

// Corrected bits of a row sensed with the given codes, -1 when uncorrectable
function automatic int corner_decode(input int inst, input int row, input ref_set_t refs,
                                     input bit region_fmt, output line_t data);
  levels_t levels;
  int odd_status;
  int even_status;
  int even_bits;
  bit fmt;
  bit [7:0] flags;
  if (inst == 0) levels = g_inst[0].u_macro.peek_row(row, refs);
  else levels = g_inst[1].u_macro.peek_row(row, refs);
  lzf_ref_decode(levels, region_fmt, data, odd_status, even_status, even_bits, fmt, flags);
  if (odd_status == REF_UNCORR || even_status == REF_UNCORR) return -1;
  return (odd_status == REF_CORR ? 1 : 0) + (even_status == REF_CORR ? even_bits : 0);
endfunction

// A line aged 1,000 s that is uncorrectable at steps 0 and 1 and decodes to its data at step 2
// with at least min_corrected bits corrected there. Wrong odd bits can look like one that the
// odd code corrects, so data are drawn until that holds.
task automatic corner_aged_line(input int inst, input int la, input int min_corrected,
                                output line_t data, output bit found);
  int row = line_row(inst, la);
  bit fmt = 1'(line_fmt(inst, la));
  line_t decoded;
  line_t ignored;
  int corrected;
  found = 1'b0;
  for (int draw = 0; draw < 40 && !found; draw++) begin
    data = random_line();
    mac_poke(inst, row, damaged_levels(data, fmt, 0, min_corrected));
    lzf_txn_preload(inst, la, data, fmt, now_ps());
    if (inst == 0) g_inst[0].u_macro.set_age(row, 1000.0);
    else g_inst[1].u_macro.set_age(row, 1000.0);
    corrected = corner_decode(inst, row, corner_step_refs(2), fmt, decoded);
    found = corner_decode(inst, row, corner_step_refs(0), fmt, ignored) < 0 &&
        corner_decode(inst, row, corner_step_refs(1), fmt, ignored) < 0 &&
        corrected >= min_corrected && decoded == data;
  end
  if (!found) begin
    report_error($sformatf("instance %0d: set-up: no aged line at 0x%04x that needs exactly two steps",
                           inst, la));
  end
endtask

// Read senses of a row in the log between two indices, as ladder steps
function automatic void corner_row_steps(input int inst, input int row, input int from,
                                         input int stop, output int steps[$]);
  steps.delete();
  for (int c = from; c < stop && c < maint_log[inst].size(); c++) begin
    if (maint_log[inst][c].pulse || maint_log[inst][c].row != row) continue;
    if (corner_step_of(maint_log[inst][c].refs) >= 0) begin
      steps.push_back(corner_step_of(maint_log[inst][c].refs));
    end
  end
endfunction

// Ladder steps of one read must run 0, 1, 2 from where the attempts start
function automatic void corner_expect_steps(input int inst, input int steps[$], input string what);
  foreach (steps[k]) begin
    if (steps[k] != k) begin
      report_error($sformatf("instance %0d: %s: attempt %0d sensed at ladder step %0d, expected step %0d",
                             inst, what, k, steps[k], k));
      return;
    end
  end
endfunction

// First and last log index of a line job's commands on a row (a pulse or a verify sense), from
// index from; -1 when there are none
function automatic void corner_job_span(input int inst, input int row, input int from,
                                        output int first, output int last);
  first = -1;
  last = -1;
  for (int c = from; c < maint_log[inst].size(); c++) begin
    if (maint_log[inst][c].row != row) continue;
    if (!maint_log[inst][c].pulse && corner_step_of(maint_log[inst][c].refs) >= 0) continue;
    if (first < 0) first = c;
    last = c;
  end
endfunction

// Last patrol visit in the log before index stop: the highest slot row sensed with the read
// references, which with no host read in flight only the patrol senses
function automatic int corner_last_visit(input int inst, input int from, input int stop);
  int last = -1;
  for (int c = from; c < stop; c++) begin
    if (maint_log[inst][c].pulse || maint_log[inst][c].refs != READ_REFS) continue;
    if (maint_log[inst][c].row <= LINES && maint_log[inst][c].row > last) begin
      last = maint_log[inst][c].row;
    end
  end
  return last;
endfunction

// move_retires_gap: the gap row holds a stuck cell with a wrong odd bit for the line that the
// next move copies into it, so the move's program ends over RETIRE_ODD 0, claims the spare at
// SPARE_PTR and reruns there. The move and the retirement are one map change: MAP_SEQ 1, GAP one
// lower, RETIREn holding the old gap slot, MAP_CHANGE and RETIRE. Instance 1 already has an entry,
// so the lowest free one is RETIRE1. The moved line then reads from the spare, a second move goes
// on from the new gap, and the map stays a bijection.
task automatic move_retire_instance(input int inst);
  int gap = inst == 0 ? 300 : 9000;
  int spare = inst == 0 ? 0 : 5;
  int entry = inst == 0 ? 0 : 1;
  int spare_row = SPARE_BASE + spare;
  int la_moved;
  int la_trigger;
  int unsigned senses_before;
  int unsigned senses_after;
  line_t data = random_line();
  line_t trigger_data = random_line();
  bit moved;
  string what = $sformatf("move_retires_gap instance %0d", inst);

  move_setup(inst, inst == 0 ? 0 : 77, gap, 1);
  write_reg(inst, REG_SPARE_PTR, spare);
  if (inst == 1) write_reg(inst, REG_RETIRE0, retire_value(2, 1234));
  la_moved = lzf_txn_slot_la(inst, gap - 1);
  la_trigger = lzf_txn_slot_la(inst, gap + 40);
  preload_line(inst, la_moved, data);
  preload_line(inst, la_trigger, random_line());
  preload_line(inst, lzf_txn_slot_la(inst, gap - 2), random_line());
  stick_wrong_odd(inst, gap, data, line_fmt(inst, la_moved), 1);
  write_reg(inst, REG_IRQ_ENABLE, 'h1ff);
  bring_up(inst);
  maint_log_on[inst] = 1'b1;

  write_and_move(inst, la_trigger, trigger_data, 0, what, moved);
  if (!moved) return;
  lzf_txn_map_hw_changed(inst);
  expect_reg(inst, REG_MAP_SEQ, -1, 1, {what, ": one map change for the move and its retirement"});
  expect_reg(inst, REG_IRQ_STATUS,
             (1 << IRQ_MAP_CHANGE) | (1 << IRQ_RETIRE) | (1 << IRQ_WRITE_FAIL),
             (1 << IRQ_MAP_CHANGE) | (1 << IRQ_RETIRE), {what, ": causes"});
  expect_reg(inst, REG_SPARE_PTR, -1, spare + 1, {what, ": SPARE_PTR"});
  expect_reg(inst, REG_RETIRE0 + 4 * entry, -1, retire_value(spare, gap), {what, ": new entry"});
  if (inst == 1) expect_reg(inst, REG_RETIRE0, -1, retire_value(2, 1234), {what, ": old entry"});
  expect_reg(inst, REG_RETIRE0 + 4 * (entry + 1), -1, 0, {what, ": next entry"});
  lzf_txn_map_adopt(inst, REG_SPARE_PTR, spare + 1);
  lzf_txn_map_adopt(inst, REG_RETIRE0 + 4 * entry, retire_value(spare, gap));
  if (!row_pulses[inst].exists(gap)) report_error({what, ": no pulse on the gap row"});
  if (!row_pulses[inst].exists(spare_row)) report_error({what, ": no rerun on the spare"});
  if (row_pulses[inst].exists(gap - 1)) report_error({what, ": pulse on the source row"});
  write_reg(inst, REG_IRQ_STATUS, 'h1ff);

  senses_of_row(inst, spare_row, senses_before);
  read_expect(inst, 2, la_moved, data, {what, ": moved line"});
  senses_of_row(inst, spare_row, senses_after);
  if (senses_after == senses_before) begin
    report_error({what, ": the moved line was not read from the spare"});
  end
  read_expect(inst, 3, la_trigger, trigger_data, {what, ": line whose write made the move due"});
  scan_map(inst, {what, ": after the retiring move"});

  // The next move copies into the slot that is now the gap, with no retirement
  write_and_move(inst, la_trigger, random_line(), 1, {what, ": second move"}, moved);
  if (!moved) return;
  expect_reg(inst, REG_SPARE_PTR, -1, spare + 1, {what, ": SPARE_PTR after the second move"});
  expect_reg(inst, REG_IRQ_STATUS, 1 << IRQ_RETIRE, 0, {what, ": no RETIRE in the second move"});
  read_expect(inst, 4, la_moved, data, {what, ": moved line after the second move"});
  scan_map(inst, {what, ": after the second move"});
endtask

task automatic test_move_retires_gap();
  fork
    move_retire_instance(0);
    move_retire_instance(1);
  join
endtask

// patrol_retired_slot: slot S is retired to a spare holding a line with one odd and one even
// error, and another retired slot's spare holds a clean line. The patrol visits both at their
// spares in slot order, and refreshes S through the gap row: save, restore to the spare, two map
// changes, REWRITE.SLOT left at S. The retired slots' own rows, which hold stale lines, are never
// sensed or pulsed, and no retirement changes. The patrol then runs on past slot 32,768 with
// two-cycle senses and SCRUB_IDLE 0, starts again at slot 0, and its second pass visits the
// retired slots at their spares again, in slot order, and the lines read back right.
localparam int PATROL_LAP_LIMIT = 1_500_000;

// Index of the first patrol visit at or after from that senses a row in [low, high); -1 if none
// comes within limit cycles
task automatic patrol_wait_row(input int inst, input int from, input int low, input int high,
                               input int limit, output int index);
  longint unsigned since = cycle;
  int c = from;
  index = -1;
  while (cycle - since < limit) begin
    for (; c < maint_log[inst].size(); c++) begin
      if (!maint_log[inst][c].pulse && maint_log[inst][c].refs == READ_REFS &&
          maint_log[inst][c].row >= low && maint_log[inst][c].row < high) begin
        index = c;
        return;
      end
    end
    wait_cycles(64);
  end
endtask

task automatic patrol_retired_instance(input int inst);
  int slot = inst == 0 ? 6 : 9;
  int spare = inst == 0 ? 3 : 10;
  int clean_slot = slot + 3;
  int clean_spare = spare - 2;
  int spare_row = SPARE_BASE + spare;
  int clean_row = SPARE_BASE + clean_spare;
  int last_slot = slot + 6;
  int rows[$];
  longint unsigned cycles[$];
  int visit_slot = -1;
  int visits;
  int lap_from;
  int lap_end;
  int second;
  levels_t stale;
  bit reached;
  bit in_order;
  bit uncorr;
  bit fmt;
  lzf_axi_txn txn;
  string what = $sformatf("patrol_retired_slot instance %0d", inst);

  write_reg(inst, REG_SPARE_PTR, spare + 1);
  write_reg(inst, REG_RETIRE0 + 4 * 2, retire_value(spare, slot));
  write_reg(inst, REG_RETIRE0 + 4 * 7, retire_value(clean_spare, clean_slot));
  scrub_config(inst, 4, 2);
  for (int s = 1; s < last_slot; s++) preload_line(inst, s, random_line());
  damaged_line(inst, slot, 1, 1);
  lzf_ref_encode(random_line(), 8'h00, 1'b0, stale);
  mac_poke(inst, slot, stale);
  mac_poke(inst, clean_slot, stale);
  lzf_txn_map_hw_changed(inst);
  bring_up(inst);
  maint_log_on[inst] = 1'b1;
  maint_ctrl(inst, 1'b1, 1'b0);
  wait_patrol_past(inst, last_slot, reached, 40000);
  scrub_settle(inst);
  if (!reached) return;

  expect_reg(inst, REG_MAP_SEQ, -1, 2, {what, ": one refresh, two map changes"});
  expect_reg(inst, REG_REWRITE, -1, slot, {what, ": REWRITE after the restore"});
  expect_reg(inst, REG_SPARE_PTR, -1, spare + 1, {what, ": SPARE_PTR"});
  expect_reg(inst, REG_RETIRE0 + 4 * 2, -1, retire_value(spare, slot), {what, ": RETIRE2"});
  expect_reg(inst, REG_RETIRE0 + 4 * 7, -1, retire_value(clean_spare, clean_slot),
             {what, ": RETIRE7"});
  if (!refresh_seen(inst, 0, spare_row, CORNER_GAP_ROW, in_order) || !in_order) begin
    report_error({what, ": no save from the spare to the gap row and restore to it, in that order"});
  end
  if (corrected_bits(inst, spare_row, 1'b0, uncorr, fmt) != 0 || uncorr) begin
    report_error({what, ": the spare does not read clean after the refresh"});
  end
  if (refresh_seen(inst, 0, clean_row, CORNER_GAP_ROW, in_order)) begin
    report_error({what, ": the clean spare was rewritten"});
  end
  foreach (maint_log[inst][c]) begin
    if (maint_log[inst][c].row == slot || maint_log[inst][c].row == clean_slot) begin
      report_error($sformatf("%s: command on row %0d of a retired slot", what,
                             maint_log[inst][c].row));
      break;
    end
  end
  if (mac_peek(inst, slot) != stale || mac_peek(inst, clean_slot) != stale) begin
    report_error({what, ": a retired slot's own row changed"});
  end

  // Visits in slot order, the retired slots at their spares
  patrol_visits(inst, 0, last_slot, rows, cycles);
  foreach (rows[k]) begin
    visit_slot = lzf_txn_patrol_next(inst, visit_slot);
    if (visit_slot >= last_slot) break;
    if (rows[k] != lzf_txn_slot_row(inst, visit_slot)) begin
      report_error($sformatf("%s: visit %0d sensed row %0d, expected row %0d of slot %0d", what, k,
                             rows[k], lzf_txn_slot_row(inst, visit_slot), visit_slot));
      break;
    end
  end

  for (int s = 1; s < last_slot; s++) txn = read_line(inst, s % 4, s);
  axi[inst].wait_idle();
  save_map(inst);
  scan_map(inst, {what, ": after the refresh"});

  // Second pass, after the patrol has passed slot 32,768
  set_timing(inst, 2, 4, 24, 8);
  scrub_config(inst, 0, 2);
  lap_from = maint_log[inst].size();
  maint_ctrl(inst, 1'b1, 1'b0);
  patrol_wait_row(inst, lap_from, LINES - 16, LINES, PATROL_LAP_LIMIT, lap_end);
  if (lap_end < 0) begin
    report_error($sformatf("%s: the patrol did not reach the end of the array in %0d cycles", what,
                           PATROL_LAP_LIMIT));
    return;
  end
  patrol_wait_row(inst, lap_end + 1, last_slot, last_slot + 64, 40000, second);
  if (second < 0) begin
    report_error($sformatf("%s: the second pass did not reach slot %0d", what, last_slot));
    return;
  end
  scrub_settle(inst);
  patrol_visits(inst, lap_end + 1, last_slot, rows, cycles);
  visit_slot = -1;
  visits = 0;
  foreach (rows[k]) begin
    visit_slot = lzf_txn_patrol_next(inst, visit_slot);
    if (visit_slot >= last_slot) break;
    visits++;
    if (rows[k] != lzf_txn_slot_row(inst, visit_slot)) begin
      report_error($sformatf("%s: second pass visit %0d sensed row %0d, expected row %0d of slot %0d",
                             what, k, rows[k], lzf_txn_slot_row(inst, visit_slot), visit_slot));
      break;
    end
  end
  if (visits < last_slot - 1) begin
    report_error($sformatf("%s: %0d visits below slot %0d in the second pass", what, visits,
                           last_slot));
  end
  for (int c = lap_from; c < maint_log[inst].size(); c++) begin
    if (maint_log[inst][c].row == slot || maint_log[inst][c].row == clean_slot) begin
      report_error($sformatf("%s: command on row %0d of a retired slot after the first pass", what,
                             maint_log[inst][c].row));
      break;
    end
  end
  if (mac_peek(inst, slot) != stale || mac_peek(inst, clean_slot) != stale) begin
    report_error({what, ": a retired slot's own row changed in the second pass"});
  end
  expect_reg(inst, REG_SPARE_PTR, -1, spare + 1, {what, ": SPARE_PTR after the second pass"});
  expect_reg(inst, REG_RETIRE0 + 4 * 2, -1, retire_value(spare, slot),
             {what, ": RETIRE2 after the second pass"});
  expect_reg(inst, REG_RETIRE0 + 4 * 7, -1, retire_value(clean_spare, clean_slot),
             {what, ": RETIRE7 after the second pass"});
  $display("%s: first pass ended at cycle %0d, %0d commands since it was resumed", what,
           maint_log[inst][lap_end].cycle, maint_log[inst].size() - lap_from);
  for (int s = 1; s < last_slot; s++) txn = read_line(inst, s % 4, s);
  axi[inst].wait_idle();
  save_map(inst);
  scan_map(inst, {what, ": after the second pass"});
endtask

task automatic test_patrol_retired_slot();
  fork
    patrol_retired_instance(0);
    patrol_retired_instance(1);
  join
endtask

// migrate_during_patrol: a region starts migrating while the patrol is inside it, on instance 0
// by wear (MIGRATE_WEAR 1, the next program reaches WEAR_THRESH0) and on instance 1 by software
// (HOST_EN cleared, REGION1 written). The rest of that pass rewrites the t=2 lines ahead of the
// patrol, while the lines behind it stay at t=2, and host reads and writes meanwhile find both
// formats. The pass in which the migration started does not end it; the next complete pass does,
// after a whole lap: MIGRATE clears, MIGRATE_DONE, every line of the region at t=4. Senses take
// two cycles here, so that the lap is short.
task automatic migrate_patrol_instance(input int inst);
  int region = inst;
  int base = 1024 * region;
  int early[$];
  int late[$];
  int lines[$];
  int trigger_la = base + 50;
  int start_visit;
  int from;
  int lap_from;
  int value;
  int seq;
  int formats[2];
  bit reached;
  bit wrapped;
  longint unsigned since;
  lzf_axi_txn txn;
  string what = $sformatf("migrate_during_patrol instance %0d", inst);

  early = '{base + 10, base + 20, base + 30};
  late = '{base + 700, base + 800, base + 1000, base + 1020};
  set_timing(inst, 2, 4, 24, 8);
  scrub_config(inst, 1, 0, 3, inst == 0 ? 1 : 3);
  if (inst == 0) begin
    // The saves program the gap row in region 31, so the threshold stays above its count
    write_reg(inst, MAINT_REG_WEAR_THRESH0, 'h1000);
    write_reg(inst, MAINT_REG_WEAR_THRESH0 + 4, 'h10_0000);
    write_reg(inst, MAINT_REG_WEAR_THRESH0 + 8, 'h20_0000);
    write_reg(inst, MAINT_REG_PCOUNT0 + 4 * region, 'hfff);
  end
  foreach (early[k]) lines.push_back(early[k]);
  foreach (late[k]) lines.push_back(late[k]);
  lines.push_back(trigger_la);
  foreach (lines[k]) preload_fmt(inst, lines[k], random_line(), 1'b0);
  lzf_txn_map_hw_changed(inst);
  write_reg(inst, REG_IRQ_ENABLE, 1 << IRQ_MIGRATE_DONE);
  bring_up(inst);
  maint_log_on[inst] = 1'b1;
  maint_ctrl(inst, 1'b1, 1'b0);
  wait_patrol_past(inst, base + 400, reached, 400000);
  if (!reached) return;

  // Start of the migration
  if (inst == 0) begin
    txn = write_line(inst, 0, trigger_la, random_line());
    axi[inst].wait_txn(txn, MAINT_LIMIT);
    since = cycle;
    do read_reg(inst, REG_REGION0 + 4 * region, value);
    while ((value & 3) != 3 && cycle - since < 2000);
    if ((value & 3) != 3) begin
      report_error($sformatf("%s: REGION%0d reads %0d after the program that reached WEAR_THRESH0",
                             what, region, value));
      return;
    end
    expect_reg(inst, REG_MAP_SEQ, -1, 1, {what, ": one map change starts the migration"});
  end else begin
    maint_ctrl(inst, 1'b0, 1'b0);
    wait_quiet(inst);
    write_reg(inst, REG_REGION0 + 4 * region, 3);
    maint_ctrl(inst, 1'b1, 1'b0);
  end
  start_visit = corner_last_visit(inst, 0, maint_log[inst].size());
  $display("%s: migration started after the patrol's visit of slot %0d", what, start_visit);
  if (start_visit < base + 400 || start_visit >= late[0]) begin
    report_error($sformatf("%s: the migration started at slot %0d, not inside the region ahead of slot %0d",
                           what, start_visit, late[0]));
    return;
  end

  // Mid-migration: behind the patrol t=2, passed t=4, ahead t=2; the host reads both
  wait_patrol_past(inst, base + 850, reached, 400000);
  if (!reached) return;
  formats = '{0, 0};
  foreach (lines[k]) begin
    int expected = lines[k] > start_visit && lines[k] < base + 850 ? 1 : 0;
    int seen = row_format(inst, lines[k], 1'b1);
    if (lines[k] >= base + 900) continue;
    if (seen != expected) begin
      report_error($sformatf("%s: slot %0d at format %0d mid-migration, expected %0d", what, lines[k],
                             seen, expected));
    end
    if (seen >= 0) formats[seen]++;
  end
  if (formats[0] == 0 || formats[1] == 0) begin
    report_error($sformatf("%s: %0d lines at t=2 and %0d at t=4 mid-migration, expected both", what,
                           formats[0], formats[1]));
  end
  foreach (lines[k]) txn = read_line(inst, k % 4, lines[k]);
  txn = random_write(inst, 4, early[0], 1'b0);
  txn = write_line(inst, 5, late[2], random_line());
  foreach (lines[k]) txn = read_line(inst, k % 4, lines[k]);
  axi[inst].wait_idle();
  if (row_format(inst, early[0], 1'b1) != 1 || row_format(inst, late[2], 1'b1) != 1) begin
    report_error({what, ": a host write during the migration was not programmed at t=4"});
  end

  // The pass in which the migration started ends without ending it
  wait_patrol_past(inst, base + 1100, reached, 400000);
  if (!reached) return;
  expect_reg(inst, REG_REGION0 + 4 * region, 3, 3, {what, ": MIGRATE after the pass it started in"});
  expect_reg(inst, REG_IRQ_STATUS, 1 << IRQ_MIGRATE_DONE, 0, {what, ": MIGRATE_DONE too early"});
  lap_from = maint_log[inst].size();

  // The next pass over the region, a lap later, ends it
  since = cycle;
  do begin
    wait_cycles(4000);
    read_reg(inst, REG_REGION0 + 4 * region, value);
  end while ((value & 2) != 0 && cycle - since < CORNER_LAP_LIMIT);
  if ((value & 2) != 0) begin
    report_error($sformatf("%s: MIGRATE still set %0d cycles after the first pass", what,
                           CORNER_LAP_LIMIT));
    return;
  end
  wrapped = 1'b0;
  for (int c = lap_from; c < maint_log[inst].size() && !wrapped; c++) begin
    if (!maint_log[inst][c].pulse && maint_log[inst][c].refs == READ_REFS &&
        maint_log[inst][c].row < base + 8) begin
      wrapped = 1'b1;
    end
  end
  if (!wrapped) report_error({what, ": MIGRATE cleared before the patrol came round again"});
  scrub_settle(inst);
  expect_reg(inst, REG_REGION0 + 4 * region, 3, 1, {what, ": REGION after the migration"});
  expect_reg(inst, REG_IRQ_STATUS, 1 << IRQ_MIGRATE_DONE, 1 << IRQ_MIGRATE_DONE,
             {what, ": MIGRATE_DONE"});
  read_reg(inst, REG_MAP_SEQ, seq);
  if (seq < 2 * 1000) begin
    report_error($sformatf("%s: MAP_SEQ %0d, expected two changes for each of about 1,024 rewrites",
                           what, seq));
  end
  foreach (lines[k]) begin
    if (row_format(inst, lines[k], 1'b1) != 1) begin
      report_error($sformatf("%s: slot %0d not at t=4 after the migration", what, lines[k]));
    end
  end
  for (int slot = base + 3; slot < base + 1024; slot += 97) begin
    if (row_format(inst, slot, 1'b1) != 1) begin
      report_error($sformatf("%s: slot %0d not migrated", what, slot));
    end
  end
  if (row_format(inst, (region == 0 ? 1024 : 0) + 5, 1'b0) != 0) begin
    report_error({what, ": a slot of another region changed format"});
  end
  foreach (lines[k]) txn = read_line(inst, k % 4, lines[k]);
  axi[inst].wait_idle();
  save_map(inst);
  scan_map(inst, {what, ": after the migration"});
  $display("%s: MAP_SEQ %0d at the end", what, seq);
endtask

task automatic test_migrate_during_patrol();
  fork
    migrate_patrol_instance(0);
    migrate_patrol_instance(1);
  join
endtask

// move_passes_patrol: the patrol is paused with the gap a few slots ahead of it, gap moves carry
// the gap past the patrol's next slot (instance 0, to three below it) or onto it (instance 1),
// and the patrol resumes. It goes on in slot order from where it stopped, through the moved
// lines, and leaves out only the slot that is now the gap. The specification makes a move that
// passes the patrol carry a line that was visited into a slot ahead, so on instance 0 exactly that
// line is visited twice in the lap, and on instance 1 none; no line is skipped. Every visit and
// every line's count is checked against that prediction.
task automatic move_patrol_instance(input int inst);
  int gap = inst == 0 ? 160 : 2700;
  int below = inst == 0 ? 3 : 0;
  int window = gap - 40;
  int la_trigger;
  int last_visit;
  int next_slot;
  int final_gap;
  int from_moves;
  int from_resume;
  int last_after;
  int expected_slot;
  int before_la[int];
  int after_la[int];
  int expected_count[int];
  int seen_count[int];
  int twice = 0;
  int never = 0;
  int la;
  bit moved;
  bit reached;
  string what = $sformatf("move_passes_patrol instance %0d", inst);

  move_setup(inst, 0, gap, 1);
  scrub_config(inst, 2, 0);
  la_trigger = lzf_txn_slot_la(inst, gap + 6000);
  preload_line(inst, la_trigger, random_line());
  for (int s = window; s <= gap + 24; s++) begin
    if (s != gap) preload_line(inst, lzf_txn_slot_la(inst, s), random_line());
  end
  bring_up(inst);
  maint_log_on[inst] = 1'b1;
  maint_ctrl(inst, 1'b1, 1'b0);
  wait_patrol_past(inst, gap - 14, reached, 200000);
  maint_ctrl(inst, 1'b1, 1'b1);
  wait_quiet(inst);
  if (!reached) return;
  from_moves = maint_log[inst].size();
  last_visit = corner_last_visit(inst, 0, from_moves);
  next_slot = lzf_txn_patrol_next(inst, last_visit);
  if (next_slot >= gap - 1 - below) begin
    report_error($sformatf("%s: the patrol stopped at slot %0d, too close to the gap %0d", what,
                           last_visit, gap));
    return;
  end
  for (int s = window; s <= gap + 24; s++) before_la[s] = lzf_txn_slot_la(inst, s);

  // Moves carry the gap down past the patrol's next slot
  final_gap = next_slot - below;
  for (int k = 0; k < gap - final_gap; k++) begin
    write_and_move(inst, la_trigger, random_line(), k, $sformatf("%s: move %0d", what, k + 1),
                   moved);
    if (!moved) return;
  end
  if (model_reg(inst, REG_GAP) != final_gap) begin
    report_error($sformatf("%s: GAP %0d after the moves, expected %0d", what,
                           model_reg(inst, REG_GAP), final_gap));
  end
  for (int s = window; s <= gap + 24; s++) after_la[s] = lzf_txn_slot_la(inst, s);
  $display("%s: patrol stopped after slot %0d, gap moved from %0d to %0d", what, last_visit, gap,
           final_gap);
  cover_hit(below > 0 ? "corner.move_passed_patrol" : "corner.move_onto_patrol_slot");

  from_resume = maint_log[inst].size();
  maint_ctrl(inst, 1'b1, 1'b0);
  wait_patrol_past(inst, gap + 12, reached, 200000);
  maint_ctrl(inst, 1'b1, 1'b1);
  wait_quiet(inst);
  if (!reached) return;

  // Visits after the moves follow the slot order of the moved map
  expected_slot = last_visit;
  last_after = last_visit;
  for (int c = from_resume; c < maint_log[inst].size(); c++) begin
    if (maint_log[inst][c].pulse || maint_log[inst][c].refs != READ_REFS) continue;
    expected_slot = lzf_txn_patrol_next(inst, expected_slot);
    if (maint_log[inst][c].row != expected_slot) begin
      report_error($sformatf("%s: visit after the moves sensed slot %0d, expected slot %0d", what,
                             maint_log[inst][c].row, expected_slot));
      break;
    end
    last_after = expected_slot;
  end
  if (last_after > gap + 24) last_after = gap + 24;

  // Visits per line over the window, seen and predicted
  for (int c = 0; c < from_moves; c++) begin
    int row = maint_log[inst][c].row;
    if (maint_log[inst][c].pulse || maint_log[inst][c].refs != READ_REFS || row < window) continue;
    la = before_la[row];
    seen_count[la] = seen_count.exists(la) ? seen_count[la] + 1 : 1;
  end
  for (int c = from_resume; c < maint_log[inst].size(); c++) begin
    int row = maint_log[inst][c].row;
    if (maint_log[inst][c].pulse || maint_log[inst][c].refs != READ_REFS || row > last_after) continue;
    la = after_la[row];
    seen_count[la] = seen_count.exists(la) ? seen_count[la] + 1 : 1;
  end
  for (int s = window; s <= last_visit; s++) begin
    if (before_la[s] >= 0) expected_count[before_la[s]] = 1;
  end
  for (int s = next_slot; s <= last_after; s++) begin
    if (after_la[s] < 0) continue;
    la = after_la[s];
    expected_count[la] = expected_count.exists(la) ? expected_count[la] + 1 : 1;
  end
  for (int s = window + below + 1; s <= last_after; s++) begin
    la = after_la[s];
    if (la < 0) continue;
    if (!expected_count.exists(la)) never++;
    else if (expected_count[la] > 1) twice++;
    if (!expected_count.exists(la)) expected_count[la] = 0;
    if (!seen_count.exists(la)) seen_count[la] = 0;
    if (expected_count[la] != seen_count[la]) begin
      report_error($sformatf("%s: line 0x%04x (slot %0d after the moves) visited %0d times, expected %0d",
                             what, la, s, seen_count[la], expected_count[la]));
    end
  end
  $display("%s: %0d line visited twice and %0d skipped, as the slot order predicts", what, twice, never);
  if (never != 0 || twice != (below > 0 ? 1 : 0)) begin
    report_error($sformatf("%s: prediction of %0d twice and %0d skipped, expected %0d and 0", what,
                           twice, never, below > 0 ? 1 : 0));
  end
  scan_map(inst, {what, ": after the lap"});
endtask

task automatic test_move_passes_patrol();
  fork
    move_patrol_instance(0);
    move_patrol_instance(1);
  join
endtask

// rand_scrub_map_sync: rand_scrub with MAP_SYNC set and software saving the map on each
// MAP_CHANGE, over eight lines spread across the first 230 slots. Between bursts of traffic the
// patrol is paused and a few lines get one fresh error, so the patrol keeps refreshing the ones
// ahead of it through save and restore jobs. A monitor counts the save
// jobs (commands on the gap row) and the restores (their sense of the gap row), and every restore
// must start after MAP_ACK was written to cover its save's change. Only refreshes change the map
// here, so save k is change 2k-1 and MAP_SEQ ends at twice the restores.
int corner_acked[INSTANCES];
longint unsigned corner_ack_cycle[INSTANCES];
int corner_saves[INSTANCES];
int corner_restores[INSTANCES];
int corner_restores_waited[INSTANCES];
int corner_rewrite_saved[INSTANCES];
bit corner_sync_watch[INSTANCES];

for (genvar i = 0; i < INSTANCES; i++) begin : g_corner_sync
  bit in_save;
  longint unsigned save_end;
  int change;
  always @(posedge clk) begin
    if (rst_n[i] === 1'b1 && g_inst[i].apb_bus.psel === 1'b1 && g_inst[i].apb_bus.penable === 1'b1 &&
        g_inst[i].apb_bus.pwrite === 1'b1 && g_inst[i].apb_bus.pready === 1'b1 &&
        int'(g_inst[i].apb_bus.paddr) == REG_MAP_ACK) begin
      corner_acked[i] = int'(g_inst[i].apb_bus.pwdata) & 'hffff;
      corner_ack_cycle[i] = cycle;
    end
    if (corner_sync_watch[i] && rst_n[i] === 1'b1 && mac_cmd_valid[i] === 1'b1 &&
        mac_ready[i] === 1'b1 && int'(mac_cmd_row[i]) == CORNER_GAP_ROW) begin
      if (mac_cmd_op[i] == MOP_PULSE || mac_cmd_refs[i] != READ_REFS) begin
        if (!in_save) corner_saves[i]++;
        in_save = 1'b1;
        save_end = cycle;
      end else if (in_save) begin
        change = 2 * corner_restores[i] + 1;
        in_save = 1'b0;
        corner_restores[i]++;
        if (((corner_acked[i] - change) & 'hffff) >= 'h8000) begin
          report_error($sformatf("instance %0d: restore %0d started with MAP_ACK %0d, which does not cover change %0d",
                                 i, corner_restores[i], corner_acked[i], change));
        end
        if (corner_ack_cycle[i] > save_end) corner_restores_waited[i]++;
      end
    end
  end
end

task automatic sync_keeper_pause(input int inst, input bit on);
  keeper_pause[inst] = on;
  if (on) while (keeper_busy[inst]) @(posedge clk);
endtask

task automatic scrub_sync_instance(input int inst, input int ops);
  int saves_seen = 0;
  for (int chunk = 0; chunk < 4; chunk++) begin
    traffic(inst, ops / 4);
    axi[inst].wait_idle();

    // Fresh correctable errors for the patrol, with the keeper and the patrol held off the ports
    sync_keeper_pause(inst, 1'b1);
    maint_ctrl(inst, 1'b1, 1'b1);
    wait_quiet(inst);
    // Only lines that read clean, so that errors never add up past the code
    for (int k = 0, tries = 0; k < 4 && tries < 32; tries++) begin
      int la = traffic_lines[inst][$urandom%traffic_lines[inst].size()];
      bit uncorr;
      bit fmt;
      if (corrected_bits(inst, line_row(inst, la), 1'(line_fmt(inst, la)), uncorr, fmt) != 0 || uncorr) begin
        continue;
      end
      damage_line(inst, la, k % 2, 1 - k % 2);
      k++;
    end
    maint_ctrl(inst, 1'b1, 1'b0);
    sync_keeper_pause(inst, 1'b0);
    wait_cycles(600 + $urandom % 400);
  end
endtask

// The keeper's copies that caught a valid REWRITE record
task automatic sync_saved_rewrites(input int inst);
  int saves = 0;
  while (!keeper_stop) begin
    @(posedge clk);
    if (map_saves[inst] != saves) begin
      saves = map_saves[inst];
      if (saved_map[inst].exists(REG_REWRITE) && saved_map[inst][REG_REWRITE] < 0) begin
        corner_rewrite_saved[inst]++;
      end
    end
  end
endtask

task automatic test_rand_scrub_map_sync();
  int ops = 400;
  void'($value$plusargs("OPS=%d", ops));
  for (int i = 0; i < INSTANCES; i++) begin
    map_sync[i] = 1'b1;
    scrub_config(i, 4, 1);

    // Lines spread over the slots that the patrol reaches during the test
    traffic_lines[i].delete();
    for (int k = 0; k < 8; k++) begin
      traffic_lines[i].push_back(12 + 30 * k + i);
      preload_line(i, traffic_lines[i][k], random_line());
    end
    damaged_line(i, traffic_lines[i][0], 0, 1);
    damaged_line(i, traffic_lines[i][2], 1, 0);
    damaged_line(i, traffic_lines[i][3], 0, 1);
    lzf_txn_map_hw_changed(i);
    write_reg(i, REG_IRQ_ENABLE, 1 << IRQ_MAP_CHANGE);
    bring_up(i);
    corner_sync_watch[i] = 1'b1;
    maint_ctrl(i, 1'b1, 1'b0);
    axi[i].r_ready_percent = 60;
    axi[i].b_ready_percent = 60;
    axi[i].ar_gap = 2;
    axi[i].aw_gap = 2;
  end
  fork
    map_keeper(0);
    map_keeper(1);
    sync_saved_rewrites(0);
    sync_saved_rewrites(1);
    begin
      wait_cycles(1500);
      fork
        scrub_sync_instance(0, ops);
        scrub_sync_instance(1, ops);
      join
      wait_cycles(6000);

      // A restore still waiting needs the keeper's acknowledgement, so the keeper stops last
      for (int i = 0; i < INSTANCES; i++) begin
        longint unsigned since = cycle;
        int value;
        sync_keeper_pause(i, 1'b1);
        maint_ctrl(i, 1'b1, 1'b1);
        sync_keeper_pause(i, 1'b0);
        do begin
          wait_cycles(200);
          sync_keeper_pause(i, 1'b1);
          read_reg(i, REG_REWRITE, value);
          sync_keeper_pause(i, 1'b0);
        end while (value < 0 && cycle - since < MAINT_LIMIT);
        if (value < 0) report_error($sformatf("instance %0d: REWRITE.VALID stays set", i));
      end
      wait_cycles(1000);
      keeper_stop = 1'b1;
    end
  join
  for (int i = 0; i < INSTANCES; i++) begin
    int seq;
    wait_quiet(i);
    corner_sync_watch[i] = 1'b0;
    read_reg(i, REG_MAP_SEQ, seq);
    $display("rand_scrub_map_sync: instance %0d: %0d saves, %0d restores (%0d waited for MAP_ACK), %0d map copies with REWRITE valid, MAP_SEQ %0d",
             i, corner_saves[i], corner_restores[i], corner_restores_waited[i],
             corner_rewrite_saved[i], seq);
    if (corner_restores[i] < 2 || corner_restores[i] != corner_saves[i]) begin
      report_error($sformatf("instance %0d: %0d saves and %0d restores, expected equal and at least 2",
                             i, corner_saves[i], corner_restores[i]));
    end
    if (corner_restores_waited[i] == 0) report_error($sformatf("instance %0d: no restore waited for MAP_ACK", i));
    if (corner_rewrite_saved[i] == 0) begin
      report_error($sformatf("instance %0d: no saved map copy held a valid REWRITE record", i));
    end
    if (seq != 2 * corner_restores[i]) begin
      report_error($sformatf("instance %0d: MAP_SEQ %0d with %0d refreshes, expected only their changes",
                             i, seq, corner_restores[i]));
    end
    expect_reg(i, REG_STATUS, STATUS_MAP_HOLD, 0, "MAP_HOLD after the last acknowledgement");
    save_map(i);
    scan_map(i, "end of traffic");
  end
endtask

// retry_after_move: the line of slot GAP-1 has aged so that it decodes only at ladder step 2.
// READ_RUN_LIMIT is 1, so one read may pass a ready program and one a ready move. A whole-line
// write to another line is sent first and the read of the aged line up to 19 cycles later (every
// third round up to 39). When the program is ready as the first attempt is granted, that attempt
// passes it, the program goes, the second attempt passes the move that the program made due
// (GAP_INTERVAL 1), and the move copies the line to the gap slot ahead of the third. That attempt
// translates to the new row and must start again at step 0, which reads the fresh copy clean, so
// the read returns the line. Rounds without a move between two attempts are only counted, and
// each instance must see one.
int corner_races[INSTANCES];

task automatic retry_move_instance(input int inst, input int rounds);
  int la_trigger;
  int trigger_row;
  corner_ladder(inst);
  move_setup(inst, inst == 0 ? 0 : 300, inst == 0 ? 500 : 7000, 1);
  write_reg(inst, REG_ARB, 1);
  la_trigger = lzf_txn_slot_la(inst, inst == 0 ? 4000 : 11000);
  preload_line(inst, la_trigger, random_line());
  bring_up(inst);
  maint_log_on[inst] = 1'b1;
  trigger_row = line_row(inst, la_trigger);
  for (int round = 0; round < rounds; round++) begin
    int gap = model_reg(inst, REG_GAP);
    int la = lzf_txn_slot_la(inst, gap - 1);
    int from;
    int delay = round % 3 == 2 ? $urandom % 40 : $urandom % 20;
    int trigger_first = -1;
    int move_first;
    int move_last;
    int steps_before[$];
    int steps_after[$];
    int steps_old_late[$];
    bit found;
    bit moved;
    line_t data;
    lzf_axi_txn read;
    lzf_axi_txn write;
    string what = $sformatf("retry_after_move instance %0d round %0d", inst, round);

    corner_aged_line(inst, la, 0, data, found);
    if (!found) return;
    from = maint_log[inst].size();
    write = write_line(inst, 1, la_trigger, random_line());
    wait_cycles(delay);
    read = read_line(inst, 0, la);
    axi[inst].wait_txn(read, MAINT_LIMIT);
    axi[inst].wait_txn(write, MAINT_LIMIT);
    wait_map_seq(inst, round + 1, what, moved);
    if (!moved) return;
    wait_quiet(inst);
    lzf_txn_gap_move(inst);
    expect_start_gap(inst, what);

    // Attempts before the program, the move's commands on the new row, attempts after them
    for (int c = from; c < maint_log[inst].size() && trigger_first < 0; c++) begin
      if (maint_log[inst][c].row == trigger_row) trigger_first = c;
    end
    corner_job_span(inst, gap, from, move_first, move_last);
    if (trigger_first < 0 || move_first < 0) begin
      report_error({what, ": no program of the trigger line or no move in the log"});
      return;
    end
    corner_row_steps(inst, gap - 1, from, trigger_first, steps_before);
    corner_row_steps(inst, gap, move_last + 1, maint_log[inst].size(), steps_after);
    corner_row_steps(inst, gap - 1, move_last + 1, maint_log[inst].size(), steps_old_late);
    corner_expect_steps(inst, steps_before, {what, ": attempts before the move"});
    if (steps_old_late.size() != 0) report_error({what, ": the read sensed the old row after the move"});
    if (steps_before.size() != 0 && steps_after.size() != 0) begin
      corner_races[inst]++;
      corner_expect_steps(inst, steps_after, {what, ": attempts after the move"});
      if (steps_after.size() != 1) begin
        report_error($sformatf("%s: %0d attempts on the fresh copy, expected one at step 0", what,
                               steps_after.size()));
      end
    end
    expect_read(read, data, what);
    read_expect(inst, 2, la, data, {what, ": read after the move"});
    if (trace) begin
      $display("%s: write %0d cycles after the first attempt, %0d attempts before the move, %0d after",
               what, delay, steps_before.size(), steps_after.size());
    end
  end
  scan_map(inst, $sformatf("retry_after_move instance %0d: after the moves", inst));
endtask

task automatic test_retry_after_move();
  int rounds = 6;
  void'($value$plusargs("OPS=%d", rounds));
  fork
    retry_move_instance(0, rounds);
    retry_move_instance(1, rounds);
  join
  for (int i = 0; i < INSTANCES; i++) begin
    $display("retry_after_move: instance %0d: %0d of %0d rounds moved the line between two attempts",
             i, corner_races[i], rounds);
    if (corner_races[i] == 0) report_error($sformatf("instance %0d: no move between two attempts of a read", i));
  end
endtask

// retry_after_rewrite: MAP_SYNC set, REFRESH_BITS 1. The patrol's save job takes an aged line
// (one corrected bit at step 2) into the gap row, and its restore waits for MAP_ACK. A read of the
// line senses step 0 of the old row, MAP_ACK is written at once, and the restore, first in the
// grant order, rewrites the row between two attempts. The next attempt must start again at step
// 0, which reads the rewritten row clean, so the read returns the line. Each instance must see
// one such round.
task automatic retry_rewrite_instance(input int inst, input int rounds);
  corner_ladder(inst);
  map_sync[inst] = 1'b1;
  scrub_config(inst, 4, 1);
  lzf_txn_map_hw_changed(inst);
  bring_up(inst);
  maint_log_on[inst] = 1'b1;
  for (int round = 0; round < rounds; round++) begin
    int slot = (inst == 0 ? 30 : 45) + 30 * round;
    int from;
    int restore_first;
    int restore_job;
    int restore_last;
    int waited = 0;
    int steps_before[$];
    int steps_after[$];
    bit found;
    bit done;
    bit uncorr;
    bit fmt;
    line_t data;
    lzf_axi_txn read;
    string what = $sformatf("retry_after_rewrite instance %0d round %0d", inst, round);

    corner_aged_line(inst, slot, 1, data, found);
    if (!found) return;
    maint_ctrl(inst, 1'b1, 1'b0);
    wait_map_seq(inst, 2 * round + 1, {what, ": save job"}, done, 200000);
    maint_ctrl(inst, 1'b1, 1'b1);
    if (!done) return;
    expect_reg(inst, REG_REWRITE, -1, 32'h8000_0000 | slot, {what, ": REWRITE after the save"});

    from = maint_log[inst].size();
    read = read_line(inst, 0, slot);
    while (waited < 2000) begin
      corner_row_steps(inst, slot, from, maint_log[inst].size(), steps_before);
      if (steps_before.size() != 0) break;
      @(posedge clk);
      waited++;
    end
    wait_cycles($urandom % 12);
    write_reg(inst, REG_MAP_ACK, 2 * round + 1);
    axi[inst].wait_txn(read, MAINT_LIMIT);
    wait_map_seq(inst, 2 * round + 2, {what, ": restore job"}, done);
    write_reg(inst, REG_MAP_ACK, 2 * round + 2);
    wait_quiet(inst);
    if (!done) return;

    // Attempts before the restore's sense of the gap row and after its commands on the row
    restore_first = -1;
    for (int c = from; c < maint_log[inst].size() && restore_first < 0; c++) begin
      if (maint_log[inst][c].row == CORNER_GAP_ROW) restore_first = c;
    end
    corner_job_span(inst, slot, from, restore_job, restore_last);
    if (restore_first < 0 || restore_last < 0) begin
      report_error({what, ": no restore in the log"});
      return;
    end
    corner_row_steps(inst, slot, from, restore_first, steps_before);
    corner_row_steps(inst, slot, restore_last + 1, maint_log[inst].size(), steps_after);
    corner_expect_steps(inst, steps_before, {what, ": attempts before the restore"});
    if (steps_before.size() != 0 && steps_after.size() != 0) begin
      corner_races[inst]++;
      corner_expect_steps(inst, steps_after, {what, ": attempts after the restore"});
      if (steps_after.size() != 1) begin
        report_error($sformatf("%s: %0d attempts on the rewritten row, expected one at step 0", what,
                               steps_after.size()));
      end
    end
    expect_read(read, data, what);
    if (corrected_bits(inst, slot, 1'b0, uncorr, fmt) != 0 || uncorr) begin
      report_error({what, ": the row does not read clean after the restore"});
    end
    read_expect(inst, 2, slot, data, {what, ": read after the restore"});
    if (trace) begin
      $display("%s: %0d attempts before the restore, %0d after", what, steps_before.size(),
               steps_after.size());
    end
  end
  save_map(inst);
  scan_map(inst, $sformatf("retry_after_rewrite instance %0d: after the rewrites", inst));
endtask

task automatic test_retry_after_rewrite();
  int rounds = 4;
  void'($value$plusargs("OPS=%d", rounds));
  fork
    retry_rewrite_instance(0, rounds);
    retry_rewrite_instance(1, rounds);
  join
  for (int i = 0; i < INSTANCES; i++) begin
    $display("retry_after_rewrite: instance %0d: %0d of %0d rounds rewrote the line between two attempts",
             i, corner_races[i], rounds);
    if (corner_races[i] == 0) begin
      report_error($sformatf("instance %0d: no rewrite between two attempts of a read", i));
    end
  end
endtask

`LZF_TOP_TEST(move_retires_gap, test_move_retires_gap())
`LZF_TOP_TEST(patrol_retired_slot, test_patrol_retired_slot())
`LZF_TOP_TEST(migrate_during_patrol, test_migrate_during_patrol())
`LZF_TOP_TEST(move_passes_patrol, test_move_passes_patrol())
`LZF_TOP_TEST(rand_scrub_map_sync, test_rand_scrub_map_sync())
`LZF_TOP_TEST(retry_after_move, test_retry_after_move())
`LZF_TOP_TEST(retry_after_rewrite, test_retry_after_rewrite())
