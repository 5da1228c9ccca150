// Top-level gap move, scrub, refresh and migration tests, included in tb_top

localparam int MAINT_REG_SCRUB = 'h038;
localparam int MAINT_REG_EPOCH = 'h040;
localparam int MAINT_REG_AGE_THRESH0 = 'h044;
localparam int MAINT_REG_WEAR_THRESH0 = 'h050;
localparam int MAINT_REG_PCOUNT0 = 'h300;
localparam int MAINT_REG_AGE0 = 'h380;
localparam int MAINT_REG_TIMING1 = 'h024;
localparam int MAINT_LIMIT = 40000;

// Macro commands taken (valid and ready), logged while enabled
typedef struct {
  longint unsigned cycle;
  bit pulse;
  int row;
  ref_set_t refs;
} maint_cmd_t;

maint_cmd_t maint_log[INSTANCES][$];
bit maint_log_on[INSTANCES];

always @(posedge clk) begin
  for (int i = 0; i < INSTANCES; i++) begin
    if (maint_log_on[i] && mac_cmd_valid[i] === 1'b1 && mac_ready[i] === 1'b1) begin
      maint_cmd_t entry;
      entry.cycle = cycle;
      entry.pulse = mac_cmd_op[i] == MOP_PULSE;
      entry.row = int'(mac_cmd_row[i]);
      entry.refs = mac_cmd_refs[i];
      maint_log[i].push_back(entry);
    end
  end
end

// Common steps

task automatic maint_ctrl(input int inst, input bit host_en, input bit pause);
  write_reg(inst, REG_CTRL, (host_en ? CTRL_HOST_EN : 0) | (map_sync[inst] ? CTRL_MAP_SYNC : 0) |
            (pause ? CTRL_SCRUB_PAUSE : 0));
endtask

// MAP_SEQ reaches target within limit cycles; 0 if not
task automatic wait_map_seq(input int inst, input int target, input string what,
                            output bit reached, input int limit = MAINT_LIMIT);
  int seq;
  longint unsigned since = cycle;
  reached = 1'b0;
  do begin
    read_reg(inst, REG_MAP_SEQ, seq);
    if (seq == target) begin
      reached = 1'b1;
      return;
    end
  end while (cycle - since < limit);
  report_error($sformatf("instance %0d: %s: MAP_SEQ reads %0d after %0d cycles, expected %0d", inst,
                         what, seq, limit, target));
endtask

// START and GAP read over APB against the model's map
task automatic expect_start_gap(input int inst, input string what);
  int value;
  int mask;
  void'(lzf_txn_apb_read(inst, REG_START, value, mask));
  expect_reg(inst, REG_START, -1, value, {what, ": START"});
  void'(lzf_txn_apb_read(inst, REG_GAP, value, mask));
  expect_reg(inst, REG_GAP, -1, value, {what, ": GAP"});
endtask

function automatic int model_reg(input int inst, input int addr);
  int value;
  int mask;
  void'(lzf_txn_apb_read(inst, addr, value, mask));
  return value;
endfunction

// A pulse taken on a row; 0 if none came within limit cycles
task automatic wait_pulse_on(input int inst, input int row, output bit seen,
                             input int limit = MAINT_LIMIT);
  int from = maint_log[inst].size();
  longint unsigned since = cycle;
  seen = 1'b0;
  while (cycle - since < limit) begin
    for (int k = from; k < maint_log[inst].size(); k++) begin
      if (maint_log[inst][k].pulse && maint_log[inst][k].row == row) begin
        seen = 1'b1;
        return;
      end
    end
    from = maint_log[inst].size();
    @(posedge clk);
  end
endtask

// Levels of a line encoded with the reference encoder, a few data cells
// flipped: odd cells in both bits, even cells in the even bit only
function automatic levels_t damaged_levels(input line_t data, input bit fmt, input int odd_cells,
                                           input int even_cells);
  levels_t levels;
  int used[int];
  int cell_index;
  lzf_ref_encode(data, 8'h00, fmt, levels);
  for (int k = 0; k < odd_cells + even_cells; k++) begin
    do cell_index = $urandom % DATA_CELLS; while (used.exists(cell_index));
    used[cell_index] = 1;
    if (k < odd_cells) levels[2*cell_index+:2] = ~levels[2*cell_index+:2];
    else levels[2*cell_index] = ~levels[2*cell_index];
  end
  return levels;
endfunction

// Decode of a row with the reference decoder
function automatic void row_decode(input int inst, input int row, input bit region_fmt,
                                   output line_t data, output int odd_status,
                                   output int even_status, output int even_bits,
                                   output bit fmt);
  bit [7:0] flags;
  lzf_ref_decode(mac_peek(inst, row), region_fmt, data, odd_status, even_status, even_bits, fmt,
                 flags);
endfunction

// Gap moves

// Set the map with host access off, then bring up with moves every
// interval programs
task automatic move_setup(input int inst, input int start, input int gap, input int interval);
  write_reg(inst, REG_START, start);
  write_reg(inst, REG_GAP, gap);
  gap_interval[inst] = interval;
endtask

// One whole-line write, its B and the move that it makes due, checked
// against the model's prediction
task automatic write_and_move(input int inst, input int la, input line_t data, input int seq,
                              input string what, output bit moved);
  lzf_axi_txn txn;
  txn = write_line(inst, seq % IDS, la, data);
  axi[inst].wait_txn(txn, MAINT_LIMIT);
  if (!txn.done || txn.bresp != RESP_OKAY) begin
    report_error($sformatf("instance %0d: %s: write of line 0x%04x not OKAY", inst, what, la));
  end
  wait_map_seq(inst, seq + 1, what, moved);
  if (!moved) return;
  wait_quiet(inst);
  lzf_txn_gap_move(inst);
  expect_start_gap(inst, what);
endtask

// gap_move_walk: a move after every program, from GAP 4 through the wrap at
// GAP 0 (START 32,767 to 0) and on down from 32,768. After each move START
// and GAP match the model, the move pulsed only the old gap row, and the
// map scan finds every tracked line at its row and no line on the gap row.
task automatic test_gap_move_walk();
  int moves = 12;
  int lines[$];
  int la;
  int gap_row;
  int line_old_row;
  int from;
  bit moved;
  string what;
  void'($value$plusargs("MOVES=%d", moves));
  move_setup(0, LINES - 1, 4, 1);
  for (int slot = 0; slot < LINES + 1; slot++) begin
    if (slot == 12) slot = LINES - 16;
    la = lzf_txn_slot_la(0, slot);
    if (la < 0) continue;
    lines.push_back(la);
    preload_line(0, la, random_line());
  end
  bring_up(0);
  write_reg(0, REG_IRQ_ENABLE, 1 << IRQ_MAP_CHANGE);
  scan_map(0, "before the first move");
  maint_log_on[0] = 1'b1;
  for (int k = 0; k < moves; k++) begin
    int gap = model_reg(0, REG_GAP);
    int source_slot = gap > 0 ? gap - 1 : LINES;
    what = $sformatf("move %0d from GAP %0d", k + 1, gap);
    gap_row = lzf_txn_slot_row(0, gap);
    la = k % 3 == 0 ? lzf_txn_slot_la(0, source_slot) : lines[$urandom%lines.size()];
    line_old_row = line_row(0, la);
    from = maint_log[0].size();
    write_and_move(0, la, random_line(), k, what, moved);
    if (!moved) return;
    expect_reg(0, REG_IRQ_STATUS, 1 << IRQ_MAP_CHANGE, 1 << IRQ_MAP_CHANGE, {what, ": MAP_CHANGE"});
    if (irq[0] !== 1'b1) report_error($sformatf("%s: irq low with MAP_CHANGE set", what));
    write_reg(0, REG_IRQ_STATUS, 1 << IRQ_MAP_CHANGE);

    // The host program pulses the line's old row, the move only the gap row
    for (int c = from; c < maint_log[0].size(); c++) begin
      if (maint_log[0][c].pulse && maint_log[0][c].row != gap_row &&
          maint_log[0][c].row != line_old_row) begin
        report_error($sformatf("%s: pulse on row %0d, outside the line and the gap row %0d", what,
                               maint_log[0][c].row, gap_row));
        break;
      end
    end
    scan_map(0, what);
  end
  $display("gap_move_walk: %0d moves, START %0d GAP %0d", moves, model_reg(0, REG_START),
           model_reg(0, REG_GAP));
endtask

// move_off: GAP_INTERVAL 0 makes no move and keeps the program count, which
// goes on when the interval is set again
task automatic test_move_off();
  int la_set[$] = '{'h40, 'h41, 'h42, 'h43};
  lzf_axi_txn txn;
  bit moved;
  move_setup(0, 77, 9000, 5);
  foreach (la_set[k]) preload_line(0, la_set[k], random_line());
  bring_up(0);
  for (int k = 0; k < 3; k++) begin
    txn = write_line(0, k, la_set[k % 4], random_line());
    axi[0].wait_txn(txn);
  end
  wait_quiet(0);
  expect_reg(0, REG_MAP_SEQ, -1, 0, "three programs at GAP_INTERVAL 5");
  write_reg(0, REG_WEAR, 0);
  for (int k = 0; k < 12; k++) begin
    txn = write_line(0, k, la_set[k % 4], random_line());
    axi[0].wait_txn(txn);
  end
  wait_quiet(0);
  wait_cycles(200);
  expect_reg(0, REG_MAP_SEQ, -1, 0, "twelve programs at GAP_INTERVAL 0");
  expect_start_gap(0, "GAP_INTERVAL 0");

  // Two more programs complete the count of five
  write_reg(0, REG_WEAR, 5);
  txn = write_line(0, 1, la_set[1], random_line());
  axi[0].wait_txn(txn);
  wait_quiet(0);
  wait_cycles(200);
  expect_reg(0, REG_MAP_SEQ, -1, 0, "fourth program after GAP_INTERVAL 0");
  txn = write_line(0, 2, la_set[2], random_line());
  axi[0].wait_txn(txn);
  wait_map_seq(0, 1, "fifth program", moved);
  if (!moved) return;
  wait_quiet(0);
  lzf_txn_gap_move(0);
  expect_start_gap(0, "after the fifth program");
  scan_map(0, "after the move");
endtask

// write_to_moving_line: a host write to the line of slot GAP-1 arrives
// while the move copies it, waits, and is programmed at the line's new
// slot (the old gap). Round 0 writes the whole line, round 1 half of it,
// so that its fill read must use the new slot too. The write's own program
// makes the next move due, which may pulse the line's old row only after
// the write's B.
task automatic test_write_to_moving_line();
  int gap = 200;
  int la;
  int la_other = 'h50;
  int new_row;
  int old_row;
  int seq = 0;
  int from;
  bit seen;
  bit moved;
  line_t data;
  line_t expected;
  lzf_axi_txn trigger;
  lzf_axi_txn write;
  longint unsigned beats[$];
  bit [7:0] strobes[$];

  move_setup(0, 0, gap, 1);
  for (int slot = gap - 6; slot <= gap + 2; slot++) begin
    if (lzf_txn_slot_la(0, slot) >= 0) preload_line(0, lzf_txn_slot_la(0, slot), random_line());
  end
  preload_line(0, la_other, random_line());
  bring_up(0);
  maint_log_on[0] = 1'b1;

  for (int round = 0; round < 2; round++) begin
    gap = model_reg(0, REG_GAP);
    la = lzf_txn_slot_la(0, gap - 1);
    old_row = lzf_txn_slot_row(0, gap - 1);
    new_row = lzf_txn_slot_row(0, gap);

    // The trigger's program makes the move due; the write goes in at the
    // move's first pulse on the gap row
    trigger = write_line(0, 0, la_other, random_line());
    wait_pulse_on(0, new_row, seen);
    if (!seen) begin
      report_error($sformatf("round %0d: no move pulse on gap row %0d", round, new_row));
      return;
    end
    from = maint_log[0].size();
    data = random_line();
    expected = data;
    beats.delete();
    strobes.delete();
    if (round == 0) begin
      write = write_line(0, 1, la, data);
    end else begin
      expected = model_line(0, la);
      for (int beat = 0; beat < BEATS / 2; beat++) begin
        beats.push_back(data[64*beat+:64]);
        strobes.push_back(8'hff);
        expected[64*beat+:64] = data[64*beat+:64];
      end
      write = axi[0].write(1, la * 64, BEATS / 2 - 1, 3, BURST_INCR, beats, strobes);
    end
    axi[0].wait_txn(write, MAINT_LIMIT);
    if (!write.done || write.bresp != RESP_OKAY) begin
      report_error($sformatf("round %0d: write to the moving line 0x%04x not OKAY", round, la));
    end

    // Up to the B: pulses on the new row only (the move, then the write)
    for (int c = from; c < maint_log[0].size(); c++) begin
      if (maint_log[0][c].cycle * CLK_PERIOD * 1000 > write.done_ps) break;
      if (maint_log[0][c].pulse && maint_log[0][c].row != new_row) begin
        report_error($sformatf("round %0d: pulse on row %0d before the B of the write to line 0x%04x, expected only row %0d",
                               round, maint_log[0][c].row, la, new_row));
        break;
      end
    end

    // Two moves: the trigger's and the write's
    seq += 2;
    wait_map_seq(0, seq, $sformatf("round %0d", round), moved);
    if (!moved) return;
    wait_quiet(0);
    lzf_txn_gap_move(0);
    lzf_txn_gap_move(0);
    expect_start_gap(0, $sformatf("round %0d", round));
    if (line_row(0, la) != new_row) begin
      report_error($sformatf("round %0d: line 0x%04x translates to row %0d, expected %0d", round, la,
                             line_row(0, la), new_row));
    end
    begin
      line_t decoded;
      int odd_status;
      int even_status;
      int even_bits;
      bit fmt;
      row_decode(0, new_row, 1'b0, decoded, odd_status, even_status, even_bits, fmt);
      if (odd_status == REF_UNCORR || even_status == REF_UNCORR || decoded != expected) begin
        report_error($sformatf("round %0d: row %0d does not hold the write to line 0x%04x", round,
                               new_row, la));
      end
    end
    scan_map(0, $sformatf("round %0d", round));
  end
endtask

// read_during_move: reads of the moving line run before and after the move.
// Each read returns the last acknowledged data (scoreboard), no read sense
// reaches the destination row before the move's last command on it, and
// none reaches the source row after it.
bit maint_reader_stop;

task automatic move_reader(input int inst, input int la);
  lzf_axi_txn txn;
  int id = 0;
  while (!maint_reader_stop) begin
    while (axi[inst].outstanding >= 3 && !maint_reader_stop) @(posedge clk);
    if (maint_reader_stop) break;
    if ($urandom % 4 == 0) txn = random_read(inst, id, la, 1'b0);
    else txn = read_line(inst, id, la);
    id = (id + 1) % 4;
    wait_cycles($urandom % 8);
  end
endtask

task automatic test_read_during_move();
  int gap = 300;
  int la;
  int la_other = 'h60;
  int source_row;
  int dest_row;
  int senses_before = 0;
  int senses_after = 0;
  longint unsigned move_end = 0;
  lzf_axi_txn txn;
  bit moved;

  move_setup(0, 0, gap, 1);
  la = lzf_txn_slot_la(0, gap - 1);
  source_row = lzf_txn_slot_row(0, gap - 1);
  dest_row = lzf_txn_slot_row(0, gap);
  preload_line(0, la, random_line());
  preload_line(0, la_other, random_line());
  bring_up(0);
  maint_log_on[0] = 1'b1;

  fork
    move_reader(0, la);
    begin
      wait_cycles(200);
      txn = write_line(0, 4, la_other, random_line());
      axi[0].wait_txn(txn, MAINT_LIMIT);
      wait_map_seq(0, 1, "read_during_move", moved);
      wait_cycles(400);
      maint_reader_stop = 1'b1;
    end
  join
  axi[0].wait_idle();
  wait_quiet(0);
  if (!moved) return;
  lzf_txn_gap_move(0);
  expect_start_gap(0, "after the move");

  // The move's last command on the destination row ends it
  foreach (maint_log[0][c]) begin
    if (maint_log[0][c].row == dest_row && (maint_log[0][c].pulse || maint_log[0][c].refs != READ_REFS)) begin
      move_end = maint_log[0][c].cycle;
    end
  end
  foreach (maint_log[0][c]) begin
    if (maint_log[0][c].pulse || maint_log[0][c].refs != READ_REFS) continue;
    if (maint_log[0][c].row == dest_row) begin
      if (maint_log[0][c].cycle < move_end) begin
        report_error($sformatf("read sense of row %0d at cycle %0d, before the move into it ended at %0d",
                               dest_row, maint_log[0][c].cycle, move_end));
      end else senses_after++;
    end
    if (maint_log[0][c].row == source_row) begin
      if (maint_log[0][c].cycle > move_end) begin
        report_error($sformatf("read sense of the old row %0d at cycle %0d, after the move ended at %0d",
                               source_row, maint_log[0][c].cycle, move_end));
      end else senses_before++;
    end
  end
  $display("read_during_move: %0d read senses of the old row, %0d of the new row, move ended at %0d",
           senses_before, senses_after, move_end);
  if (move_end == 0 || senses_before < 2 || senses_after == 0) begin
    report_error("read_during_move: reads did not fall on both sides of the move");
  end
  scan_map(0, "after the move");
endtask

// move_uncorrectable_source: the line of slot GAP-1 has two odd-bit errors.
// The move senses it with the ladder (two steps), copies its sensed levels
// unchanged, and the line stays uncorrectable: no log entry and no cause
// but MAP_CHANGE from the move, SLVERR for a host read afterwards, OKAY
// and good data once it is written whole.
task automatic test_move_uncorrectable_source();
  int gap = 400;
  int la;
  int la_other = 'h70;
  int source_row;
  int dest_row;
  int differ = 0;
  int source_senses = 0;
  levels_t source_levels;
  levels_t copied;
  line_t data;
  lzf_axi_txn txn;
  bit moved;

  move_setup(0, 0, gap, 1);
  write_reg(0, REG_LADDER_STEPS, 2);
  write_reg(0, REG_LADDER0, (6'd1 << 16) | (6'd1 << 8));
  write_reg(0, REG_LADDER0 + 4, (6'h3f << 16) | (6'h3f << 8));
  la = lzf_txn_slot_la(0, gap - 1);
  source_row = lzf_txn_slot_row(0, gap - 1);
  dest_row = lzf_txn_slot_row(0, gap);
  data = random_line();
  mac_poke(0, source_row, damaged_levels(data, 1'b0, 2, 0));
  lzf_txn_mark_bad(0, la, now_ps());
  source_levels = mac_peek(0, source_row);
  preload_line(0, la_other, random_line());
  bring_up(0);
  maint_log_on[0] = 1'b1;

  txn = write_line(0, 0, la_other, random_line());
  axi[0].wait_txn(txn, MAINT_LIMIT);
  wait_map_seq(0, 1, "move of an uncorrectable line", moved);
  if (!moved) return;
  wait_quiet(0);
  lzf_txn_gap_move(0);
  expect_start_gap(0, "after the move");

  foreach (maint_log[0][c]) begin
    if (!maint_log[0][c].pulse && maint_log[0][c].row == source_row) source_senses++;
  end
  if (source_senses != 3) begin
    report_error($sformatf("source row sensed %0d times, expected 3 (ladder steps 0 to 2)",
                           source_senses));
  end
  copied = mac_peek(0, dest_row);
  for (int cell_index = 0; cell_index < CELLS; cell_index++) begin
    if (copied[2*cell_index+:2] != source_levels[2*cell_index+:2]) differ++;
  end
  if (differ != 0) begin
    report_error($sformatf("row %0d differs from the sensed source in %0d cells", dest_row, differ));
  end
  expect_reg(0, REG_IRQ_STATUS, -1, 1 << IRQ_MAP_CHANGE, "causes after the move");
  expect_reg(0, REG_LOG_STATUS, 'hf, 0, "error log after the move");

  txn = read_line(0, 1, la);
  axi[0].wait_txn(txn);
  check_all_slverr(txn);
  expect_reg(0, REG_IRQ_STATUS, 1 << IRQ_UNCORR_READ, 1 << IRQ_UNCORR_READ, "host read");

  txn = write_line(0, 2, la, random_line());
  axi[0].wait_txn(txn, MAINT_LIMIT);
  if (txn.bresp != RESP_OKAY) report_error("whole-line write of the bad line not OKAY");
  wait_map_seq(0, 2, "second move", moved);
  if (!moved) return;
  wait_quiet(0);
  lzf_txn_gap_move(0);
  txn = read_line(0, 3, la);
  axi[0].wait_txn(txn);
  scan_map(0, "after the rewrite");
endtask

// move_map_sync: with MAP_SYNC set a due move waits while MAP_ACK differs
// from MAP_SEQ, and a move holds host programs until MAP_ACK; meanwhile the
// interrupt handler's APB reads of the map and AXI reads of the macro go on,
// and no second move happens
task automatic test_move_map_sync();
  int gap = 500;
  int la_a = 'h80;
  int la_b = 'h81;
  int la_c = 'h82;
  int code[$];
  int seq;
  int pulses;
  longint latency;
  lzf_axi_txn txn;
  lzf_axi_txn write_b;
  lzf_axi_txn write_c;
  lzf_axi_txn reads[$];
  bit moved;
  bit seen;

  map_sync[0] = 1'b1;
  move_setup(0, 0, gap, 1);
  preload_line(0, la_a, random_line());
  preload_line(0, la_b, random_line());
  preload_line(0, la_c, random_line());
  for (int k = 0; k < 12; k++) begin
    code.push_back('h1000 + 7 * k);
    preload_line(0, code[k], random_line());
  end
  write_reg(0, REG_IRQ_ENABLE, 1 << IRQ_MAP_CHANGE);
  bring_up(0);

  // The move that the first program makes due waits while MAP_ACK, written
  // one ahead during that program, differs from MAP_SEQ; reads go on
  maint_log_on[0] = 1'b1;
  txn = write_line(0, 0, la_a, random_line());
  wait_pulse_on(0, line_row(0, la_a), seen);
  write_reg(0, REG_MAP_ACK, 1);
  axi[0].wait_txn(txn, MAINT_LIMIT);
  if (txn.bresp != RESP_OKAY) report_error("first write not OKAY");
  pulses = pulse_commands[0];
  for (int k = 0; k < 12; k++) begin
    lzf_axi_txn read = read_line(0, 3 + k % 4, code[k]);
    axi[0].wait_txn(read, 2000);
    latency = (read.first_beat_ps - read.start_ps) / longint'(CLK_PERIOD * 1000.0);
    if (!read.done || latency > t_sense + 5) begin
      report_error($sformatf("read of line 0x%04x while the move waits: first beat %0d cycles after AR",
                             code[k], latency));
    end
  end
  wait_cycles(500);
  expect_reg(0, REG_MAP_SEQ, -1, 0, "due move waits for MAP_ACK");
  if (pulse_commands[0] != pulses) report_error("a pulse while the due move waits for MAP_ACK");
  write_reg(0, REG_MAP_ACK, 0);
  wait_map_seq(0, 1, "move after the first program", moved);
  if (!moved) return;
  lzf_txn_gap_move(0);
  wait_cycles(4);
  if (irq[0] !== 1'b1) report_error("irq low after the move");
  expect_reg(0, REG_STATUS, 'h2, 'h2, "MAP_HOLD after the move");

  // Held: a whole-line and a half-line write
  pulses = pulse_commands[0];
  write_b = write_line(0, 1, la_b, random_line());
  begin
    longint unsigned beats[$];
    bit [7:0] strobes[$];
    for (int beat = 0; beat < 4; beat++) begin
      beats.push_back({$urandom, $urandom});
      strobes.push_back(8'hff);
    end
    write_c = axi[0].write(2, la_c * 64, 3, 3, BURST_INCR, beats, strobes);
  end

  // The handler: map registers over APB, code fetched from the macro
  for (int round = 0; round < 3; round++) begin
    int value;
    read_reg(0, REG_MAP_SEQ, seq);
    if (seq != 1) report_error($sformatf("MAP_SEQ %0d while held, expected 1", seq));
    expect_start_gap(0, "handler read");
    read_reg(0, REG_SPARE_PTR, value);
    read_reg(0, REG_REWRITE, value);
    for (int k = 0; k < 4; k++) read_reg(0, REG_REGION0 + 4 * k, value);
    for (int k = 0; k < 12; k++) begin
      txn = read_line(0, 3 + k % 4, code[k]);
      axi[0].wait_txn(txn, 2000);
      latency = (txn.first_beat_ps - txn.start_ps) / longint'(CLK_PERIOD * 1000.0);
      if (txn.done && latency > t_sense + 5) begin
        report_error($sformatf("handler read of line 0x%04x: first beat %0d cycles after AR, limit %0d",
                               code[k], latency, t_sense + 5));
      end
      reads.push_back(txn);
    end
  end
  if (write_b.done || write_c.done) report_error("a held write got its B before MAP_ACK");
  if (pulse_commands[0] != pulses) begin
    report_error($sformatf("%0d pulses while host programs are held", pulse_commands[0] - pulses));
  end
  foreach (reads[k]) begin
    if (!reads[k].done) report_error($sformatf("handler read %0d did not complete while held", k));
  end

  // Acknowledge: B's program, its move, then C is held again
  write_reg(0, REG_IRQ_STATUS, 1 << IRQ_MAP_CHANGE);
  write_reg(0, REG_MAP_ACK, 1);
  axi[0].wait_txn(write_b, MAINT_LIMIT);
  if (write_b.bresp != RESP_OKAY) report_error("write B not OKAY after MAP_ACK");
  wait_map_seq(0, 2, "move after write B", moved);
  if (!moved) return;
  lzf_txn_gap_move(0);
  wait_cycles(1000);
  if (write_c.done) report_error("write C got its B before the second MAP_ACK");
  expect_reg(0, REG_STATUS, 'h2, 'h2, "MAP_HOLD after the second move");
  expect_start_gap(0, "second move");
  write_reg(0, REG_MAP_ACK, 2);
  axi[0].wait_txn(write_c, MAINT_LIMIT);
  if (write_c.bresp != RESP_OKAY) report_error("write C not OKAY after MAP_ACK");
  wait_map_seq(0, 3, "move after write C", moved);
  if (!moved) return;
  lzf_txn_gap_move(0);
  write_reg(0, REG_MAP_ACK, 3);
  wait_quiet(0);
  expect_start_gap(0, "third move");
  scan_map(0, "after the third move");
endtask

// rand_map_moves: rand_map's random map and traffic with a move every few
// programs; software keeps its copy of the map from the interrupt
task automatic test_rand_map_moves();
  int ops = 300;
  void'($value$plusargs("OPS=%d", ops));
  for (int i = 0; i < INSTANCES; i++) begin
    set_random_map(i);
    gap_interval[i] = 2 + $urandom % 3;
    write_reg(i, REG_IRQ_ENABLE, 1 << IRQ_MAP_CHANGE);
    bring_up(i);
    axi[i].r_ready_percent = 70;
    axi[i].b_ready_percent = 70;
  end
  for (int phase = 0; phase < 2; phase++) begin
    if (phase == 1) begin
      for (int i = 0; i < INSTANCES; i++) begin
        wait_quiet(i);
        host_enable(i, 1'b0);
        wait_quiet(i);
        save_map(i);
        for (int k = 0; k < 32; k++) write_reg(i, REG_REGION0 + 4 * k, $urandom % 2);
        host_enable(i, 1'b1);
      end
    end
    fork
      traffic(0, ops);
      traffic(1, ops);
    join
  end
  for (int i = 0; i < INSTANCES; i++) begin
    lzf_axi_txn txn;
    int seq;
    axi[i].wait_idle();
    foreach (traffic_lines[i][k]) txn = write_line(i, k, traffic_lines[i][k], random_line());
    foreach (traffic_lines[i][k]) txn = read_line(i, k, traffic_lines[i][k]);
    axi[i].wait_idle();
    wait_quiet(i);
    read_reg(i, REG_MAP_SEQ, seq);
    $display("rand_map_moves: instance %0d, %0d map changes", i, seq);
    if (seq == 0) report_error($sformatf("instance %0d: no move in random traffic", i));
    save_map(i);
    scan_map(i, "end of traffic");
  end
endtask

// Scrub, refresh and migration

localparam int MAINT_GAP_ROW = LINES;

task automatic scrub_config(input int inst, input int idle, input int refresh_bits,
                            input int refresh_age = 3, input int migrate_wear = 3);
  write_reg(inst, MAINT_REG_SCRUB, (migrate_wear << 24) | (refresh_age << 20) |
            (refresh_bits << 16) | idle);
endtask

// Patrol visits in the log from index from: senses with the read references
// of rows below limit_row, the gap row left out where a restore job reads it
function automatic void patrol_visits(input int inst, input int from, input int limit_row,
                                      output int rows[$], output longint unsigned cycles[$],
                                      input bit skip_gap = 1'b1);
  rows.delete();
  cycles.delete();
  for (int c = from; c < maint_log[inst].size(); c++) begin
    if (maint_log[inst][c].pulse || maint_log[inst][c].refs != READ_REFS) continue;
    if (skip_gap && maint_log[inst][c].row == lzf_txn_slot_row(inst, model_reg(inst, REG_GAP))) begin
      continue;
    end
    if (maint_log[inst][c].row >= limit_row && maint_log[inst][c].row < SPARE_BASE) continue;
    rows.push_back(maint_log[inst][c].row);
    cycles.push_back(maint_log[inst][c].cycle);
  end
endfunction

// Wait until the patrol has sensed the row of a slot at or past slot, or
// has made count visits; 0 if not within limit cycles
task automatic wait_patrol_past(input int inst, input int slot, output bit reached,
                                input int limit = 400000);
  longint unsigned since = cycle;
  int from = 0;
  reached = 1'b0;
  while (cycle - since < limit) begin
    for (int c = from; c < maint_log[inst].size(); c++) begin
      if (!maint_log[inst][c].pulse && maint_log[inst][c].refs == READ_REFS &&
          maint_log[inst][c].row >= slot && maint_log[inst][c].row < MAINT_GAP_ROW) begin
        reached = 1'b1;
        return;
      end
    end
    from = maint_log[inst].size();
    wait_cycles(16);

    // A patrol that never starts fails early
    if (cycle - since > 40000 && maint_log[inst].size() == 0) break;
  end
  report_error($sformatf("instance %0d: the patrol did not reach slot %0d in %0d cycles", inst,
                         slot, limit));
endtask

// Pause the patrol and let a pending restore finish: REWRITE.VALID and
// STATUS.BUSY clear
task automatic scrub_settle(input int inst);
  int value;
  longint unsigned since = cycle;
  maint_ctrl(inst, 1'b1, 1'b1);
  do begin
    read_reg(inst, REG_REWRITE, value);
    if (value >= 0) break;
    wait_cycles(20);
  end while (cycle - since < MAINT_LIMIT);
  if (value < 0) report_error($sformatf("instance %0d: REWRITE.VALID stays set", inst));
  wait_quiet(inst);
endtask

// A preloaded line with odd_cells odd and even_cells even bit errors in its
// row, which the model still knows as its data
task automatic damaged_line(input int inst, input int la, input int odd_cells, input int even_cells);
  line_t data = random_line();
  bit fmt = 1'(line_fmt(inst, la));
  mac_poke(inst, line_row(inst, la), damaged_levels(data, fmt, odd_cells, even_cells));
  lzf_txn_preload(inst, la, data, fmt, now_ps());
  if (odd_cells > 1) lzf_txn_mark_bad(inst, la, now_ps());
endtask

function automatic int corrected_bits(input int inst, input int row, input bit region_fmt,
                                      output bit uncorr, output bit fmt);
  line_t data;
  int odd_status;
  int even_status;
  int even_bits;
  row_decode(inst, row, region_fmt, data, odd_status, even_status, even_bits, fmt);
  uncorr = odd_status == REF_UNCORR || even_status == REF_UNCORR;
  return (odd_status == REF_CORR ? 1 : 0) + (even_status == REF_CORR ? even_bits : 0);
endfunction

// scrub_patrol: with START 100, GAP 5 and slots 3, 9 and 200 retired, the
// patrol senses slot after slot in increasing order from slot 0, the gap
// slot left out and retired slots at their spares, with SCRUB_IDLE idle
// cycles before each visit. Nothing is rewritten, counted or changed in the
// map, and SCRUB_PAUSE stops it. +FULL_PASS follows a whole pass back to
// slot 0 (about 33,000 visits).
task automatic test_scrub_patrol();
  int visits = 300;
  int idle = 3;
  int rows[$];
  longint unsigned cycles[$];
  int slot = -1;
  int expected_row;
  int paused_at;
  bit reached;
  bit full = $test$plusargs("FULL_PASS");
  int sense = full ? 2 : t_sense;
  if (full) visits = LINES + 2;

  write_reg(0, REG_START, 100);
  write_reg(0, REG_GAP, 5);
  write_reg(0, REG_SPARE_PTR, 12);
  write_reg(0, REG_RETIRE0, 32'h8000_0000 | (7 << 16) | 3);
  write_reg(0, REG_RETIRE0 + 4, 32'h8000_0000 | (2 << 16) | 9);
  write_reg(0, REG_RETIRE0 + 8, 32'h8000_0000 | (11 << 16) | 200);
  scrub_config(0, idle, 0);
  if (full) set_timing(0, sense, 4, 24, 8);
  for (int k = 0; k < 12; k++) begin
    if (lzf_txn_slot_la(0, k) >= 0) preload_line(0, lzf_txn_slot_la(0, k), random_line());
  end
  bring_up(0);
  maint_log_on[0] = 1'b1;
  maint_ctrl(0, 1'b1, 1'b0);

  begin
    longint unsigned since = cycle;
    do begin
      wait_cycles(200);
      patrol_visits(0, 0, SPARE_BASE, rows, cycles, 1'b0);
    end while (rows.size() < visits && cycle - since < (full ? 3_000_000 : 40000));
  end
  maint_ctrl(0, 1'b1, 1'b1);
  wait_cycles(100);
  patrol_visits(0, 0, SPARE_BASE, rows, cycles, 1'b0);
  paused_at = rows.size();
  if (rows.size() < visits) begin
    report_error($sformatf("the patrol made %0d visits, expected %0d", rows.size(), visits));
  end

  // Order, gap, spares, idle spacing
  foreach (rows[k]) begin
    slot = lzf_txn_patrol_next(0, slot);
    if (slot < 0) slot = lzf_txn_patrol_next(0, -1);
    expected_row = lzf_txn_slot_row(0, slot);
    if (rows[k] != expected_row) begin
      report_error($sformatf("patrol visit %0d sensed row %0d, expected row %0d (slot %0d)", k,
                             rows[k], expected_row, slot));
      break;
    end
    if (k > 0 && cycles[k] - cycles[k-1] < idle + sense + 1) begin
      report_error($sformatf("patrol visit %0d came %0d cycles after the one before, with SCRUB_IDLE %0d",
                             k, cycles[k] - cycles[k-1], idle));
      break;
    end
  end
  if (full && rows.size() > LINES && rows[LINES] != 0) begin
    report_error("the patrol did not start again at slot 0 after the last slot");
  end
  $display("scrub_patrol: %0d visits, last row %0d", rows.size(), rows.size() ? rows[$] : -1);

  wait_cycles(2000);
  patrol_visits(0, 0, SPARE_BASE, rows, cycles, 1'b0);
  if (rows.size() != paused_at) begin
    report_error($sformatf("%0d patrol visits with SCRUB_PAUSE set", rows.size() - paused_at));
  end
  if (pulse_commands[0] != 0) report_error($sformatf("%0d pulses by the patrol", pulse_commands[0]));
  expect_reg(0, REG_MAP_SEQ, -1, 0, "MAP_SEQ after the patrol");
  expect_counters(0, 0, 0, 0, "patrol reads are not counted");
endtask

// Refresh of slot S seen in the log from index from: after the patrol's
// sense of S, pulses or verify senses on the gap row (save), a read of the
// gap row (restore) and then commands on row S; 0 if S was left alone
function automatic bit refresh_seen(input int inst, input int from, input int row, input int gap_row,
                                   output bit in_order);
  int step = 0;
  bit touched = 1'b0;
  for (int c = from; c < maint_log[inst].size(); c++) begin
    maint_cmd_t entry = maint_log[inst][c];
    bit job_command = entry.pulse || entry.refs != READ_REFS;
    if (entry.row == row && job_command) touched = 1'b1;
    case (step)
      0: if (entry.row == row && !job_command) step = 1;
      1: if (entry.row == gap_row && job_command) step = 2;
      2: if (entry.row == gap_row && !job_command) step = 3;
      3: if (entry.row == row && job_command) step = 4;
      default: ;
    endcase
  end
  in_order = step == 4;
  return touched;
endfunction

// scrub_refresh_bits: REFRESH_BITS 2. Lines with 1 odd and 1 even error
// and with 2 even errors are rewritten in place through the gap row (save,
// REWRITE set, restore, REWRITE clear: two map changes each) and read
// clean afterwards. Lines with one corrected bit are left alone.
task automatic test_scrub_refresh_bits();
  int refresh_slots[$] = '{2, 6};
  int leave_slots[$] = '{4, 10};
  int errors_of[int];
  bit reached;
  bit uncorr;
  bit fmt;
  bit in_order;
  int value;
  lzf_axi_txn txn;

  scrub_config(0, 4, 2);
  for (int slot = 1; slot < 12; slot++) preload_line(0, slot, random_line());
  damaged_line(0, 2, 1, 1);
  damaged_line(0, 6, 0, 2);
  damaged_line(0, 4, 0, 1);
  damaged_line(0, 10, 1, 0);
  lzf_txn_map_hw_changed(0);
  bring_up(0);
  maint_log_on[0] = 1'b1;
  maint_ctrl(0, 1'b1, 1'b0);
  wait_patrol_past(0, 14, reached, 40000);
  scrub_settle(0);
  if (!reached) return;

  expect_reg(0, REG_MAP_SEQ, -1, 4, "two refreshes, two map changes each");
  expect_reg(0, REG_REWRITE, 32'h8000_0000, 0, "REWRITE.VALID after the refreshes");
  expect_reg(0, REG_IRQ_STATUS, -1, 1 << IRQ_MAP_CHANGE, "causes after the refreshes");
  expect_start_gap(0, "refreshes leave START and GAP");
  foreach (refresh_slots[k]) begin
    if (!refresh_seen(0, 0, refresh_slots[k], MAINT_GAP_ROW, in_order) || !in_order) begin
      report_error($sformatf("slot %0d: no save to the gap row and restore in that order",
                             refresh_slots[k]));
    end
    if (corrected_bits(0, refresh_slots[k], 1'b0, uncorr, fmt) != 0 || uncorr) begin
      report_error($sformatf("slot %0d does not read clean after its refresh", refresh_slots[k]));
    end
  end
  foreach (leave_slots[k]) begin
    if (refresh_seen(0, 0, leave_slots[k], MAINT_GAP_ROW, in_order)) begin
      report_error($sformatf("slot %0d with one corrected bit was rewritten", leave_slots[k]));
    end
    if (corrected_bits(0, leave_slots[k], 1'b0, uncorr, fmt) != 1) begin
      report_error($sformatf("slot %0d lost its corrected bit without a refresh", leave_slots[k]));
    end
  end
  foreach (maint_log[0][c]) begin
    if (maint_log[0][c].pulse && !(maint_log[0][c].row inside {2, 6, MAINT_GAP_ROW})) begin
      report_error($sformatf("pulse on row %0d", maint_log[0][c].row));
      break;
    end
  end
  for (int slot = 1; slot < 12; slot++) txn = read_line(0, slot % 4, slot);
  axi[0].wait_idle();
endtask

// scrub_uncorr: a line with two odd errors at slot 3 is sensed by the patrol
// with the ladder (two steps), logged, left as it is and counted as visited:
// the patrol goes on and refreshes slot 5. SCRUB_UNCORR and irq, no error
// counter, no UNCORR_READ; a host read of the line still gets SLVERR.
task automatic test_scrub_uncorr();
  levels_t bad_levels;
  int bad_senses = 0;
  int value;
  bit reached;
  bit in_order;
  lzf_axi_txn txn;

  scrub_config(0, 4, 1);
  write_reg(0, REG_LADDER_STEPS, 2);
  write_reg(0, REG_LADDER0, (6'd1 << 16) | (6'd1 << 8));
  write_reg(0, REG_LADDER0 + 4, (6'h3f << 16) | (6'h3f << 8));
  write_reg(0, REG_IRQ_ENABLE, 1 << IRQ_SCRUB_UNCORR);
  for (int slot = 1; slot < 8; slot++) preload_line(0, slot, random_line());
  damaged_line(0, 3, 2, 0);
  damaged_line(0, 5, 0, 1);
  bad_levels = mac_peek(0, 3);
  lzf_txn_map_hw_changed(0);
  bring_up(0);
  maint_log_on[0] = 1'b1;
  maint_ctrl(0, 1'b1, 1'b0);
  wait_patrol_past(0, 8, reached, 40000);
  scrub_settle(0);
  if (!reached) return;

  foreach (maint_log[0][c]) begin
    if (maint_log[0][c].row == 3) begin
      if (maint_log[0][c].pulse) begin
        report_error("pulse on the row of the uncorrectable line");
        break;
      end
      bad_senses++;
    end
  end
  if (bad_senses != 3) begin
    report_error($sformatf("uncorrectable row sensed %0d times by the patrol, expected 3 (ladder steps 0 to 2)",
                           bad_senses));
  end
  if (mac_peek(0, 3) != bad_levels) report_error("the uncorrectable line was changed");
  if (!refresh_seen(0, 0, 5, MAINT_GAP_ROW, in_order) || !in_order) begin
    report_error("the patrol did not go on to refresh slot 5 after the uncorrectable line");
  end
  expect_reg(0, REG_IRQ_STATUS, (1 << IRQ_SCRUB_UNCORR) | (1 << IRQ_UNCORR_READ),
             1 << IRQ_SCRUB_UNCORR, "SCRUB_UNCORR alone");
  if (irq[0] !== 1'b1) report_error("irq low with SCRUB_UNCORR set and enabled");
  expect_reg(0, REG_LOG_STATUS, 'h10f, 1, "one logged address");
  expect_reg(0, REG_LOG_POP, -1, 3 * 64, "logged address of slot 3");
  expect_counters(0, 0, 0, 0, "patrol reads are not counted");
  expect_reg(0, REG_MAP_SEQ, -1, 2, "one refresh");

  txn = read_line(0, 1, 3);
  axi[0].wait_txn(txn);
  check_all_slverr(txn);
  for (int slot = 1; slot < 8; slot++) if (slot != 3) txn = read_line(0, slot % 4, slot);
  axi[0].wait_idle();
endtask

// Rows that a line job wrote or verified (a pulse or a sense with other than
// the read references) in the log from index from
function automatic void job_rows(input int inst, input int from, output bit rows[int]);
  rows.delete();
  for (int c = from; c < maint_log[inst].size(); c++) begin
    if (maint_log[inst][c].pulse || maint_log[inst][c].refs != READ_REFS) begin
      rows[maint_log[inst][c].row] = 1'b1;
    end
  end
endfunction

// First cell at level 10 among the data cells of a line's encoding
function automatic int level10_cell(input line_t data, input bit fmt);
  levels_t levels;
  lzf_ref_encode(data, 8'h00, fmt, levels);
  for (int cell_index = 0; cell_index < DATA_CELLS; cell_index++) begin
    if (levels[2*cell_index+:2] == 2'b10) return cell_index;
  end
  return 0;
endfunction

// A line stored at a given format, whatever its region's format
function automatic void preload_fmt(input int inst, input int la, input line_t data, input bit fmt);
  levels_t levels;
  lzf_ref_encode(data, 8'h00, fmt, levels);
  mac_poke(inst, line_row(inst, la), levels);
  lzf_txn_preload(inst, la, data, fmt, now_ps());
endfunction

function automatic int row_format(input int inst, input int row, input bit region_fmt);
  bit uncorr;
  bit fmt;
  void'(corrected_bits(inst, row, region_fmt, uncorr, fmt));
  return uncorr ? -1 : int'(fmt);
endfunction

// scrub_age_refresh: region 0 starts in age bucket 3 (REFRESH_AGE 3), so
// the patrol's pass over it rewrites every line but one that is
// uncorrectable, and at the end of the pass its age is the epochs since the
// pass began. Region 1 in bucket 2 is visited without a rewrite and keeps
// its age, and region 2's age saturates at 0xFFFF. The data lines of both
// regions are 50 s old under a drift coefficient of exactly 0.11, and the
// macro's time runs on: their level-10 cells still read right but lie
// outside the verify band, so a rewrite pulses them back to a fresh
// resistance and a visit does not.
localparam int AGE_SHIFT = 12;

task automatic test_scrub_age_refresh();
  int data_slots[$] = '{10, 11, 12, 13, 1030, 1031, 1032, 1033};
  int level10[int];
  int bad_slot = 20;
  int value;
  int expected_age;
  longint unsigned set_cycle;
  longint unsigned pass_start = 0;
  bit reached;
  bit rewritten[int];
  lzf_axi_txn txn;

  // Model time runs at 20 us a cycle, so a refreshed cell stays inside the
  // verify band (below 20 s) and an old one inside the read band (below
  // 100 s) over a million cycles
  g_inst[0].u_macro.set_drift(0.11, 0.0, 1.0);
  g_inst[0].u_macro.set_time_scale(2.0e-5);
  write_reg(0, MAINT_REG_EPOCH, AGE_SHIFT);
  write_reg(0, MAINT_REG_AGE_THRESH0, 16);
  write_reg(0, MAINT_REG_AGE_THRESH0 + 4, 32);
  write_reg(0, MAINT_REG_AGE_THRESH0 + 8, 200);
  scrub_config(0, 2, 0, 3, 3);
  foreach (data_slots[k]) begin
    line_t data = random_line();
    preload_line(0, data_slots[k], data);
    level10[data_slots[k]] = level10_cell(data, 1'b0);
    g_inst[0].u_macro.set_age(data_slots[k], 50.0);
  end
  damaged_line(0, bad_slot, 2, 0);
  write_reg(0, MAINT_REG_AGE0, 250);
  write_reg(0, MAINT_REG_AGE0 + 4, 40);
  write_reg(0, MAINT_REG_AGE0 + 8, 'hfffe);
  set_cycle = cycle;
  lzf_txn_map_hw_changed(0);
  foreach (data_slots[k]) begin
    if (g_inst[0].u_macro.peek_resistance(data_slots[k], level10[data_slots[k]]) <
        g_inst[0].u_macro.threshold(21)) begin
      report_error($sformatf("slot %0d: aged level-10 cell inside the verify band before the pass",
                             data_slots[k]));
    end
  end
  bring_up(0);
  maint_log_on[0] = 1'b1;
  maint_ctrl(0, 1'b1, 1'b0);
  wait_patrol_past(0, 1100, reached, 800000);
  scrub_settle(0);
  if (!reached) return;

  foreach (maint_log[0][c]) begin
    if (!maint_log[0][c].pulse && maint_log[0][c].row == 0) begin
      pass_start = maint_log[0][c].cycle;
      break;
    end
  end
  job_rows(0, 0, rewritten);
  for (int slot = 0; slot < 1100; slot++) begin
    bit expected = slot < 1024 && slot != bad_slot;
    if (rewritten.exists(slot) != expected) begin
      report_error($sformatf("slot %0d %s rewritten", slot, expected ? "not" : "was"));
    end
  end
  expect_reg(0, REG_MAP_SEQ, -1, 2 * 1023, "1,023 rewrites of region 0, two map changes each");
  foreach (data_slots[k]) begin
    real resistance = g_inst[0].u_macro.peek_resistance(data_slots[k], level10[data_slots[k]]);
    if ((data_slots[k] < 1024) != (resistance < g_inst[0].u_macro.threshold(21))) begin
      report_error($sformatf("slot %0d: level-10 cell at %0.0f ohm after the pass", data_slots[k],
                             resistance));
    end
  end

  // Ages: region 0 restarted at the pass, region 1 on from 40, region 2 saturated
  read_reg(0, MAINT_REG_AGE0, value);
  expected_age = (cycle - pass_start) >> AGE_SHIFT;
  if (value < expected_age - 1 || value > expected_age + 1) begin
    report_error($sformatf("AGE0 %0d after the rewrite-all pass, expected %0d (epochs since the pass began)",
                           value, expected_age));
  end
  read_reg(0, MAINT_REG_AGE0 + 4, value);
  expected_age = 40 + ((cycle - set_cycle) >> AGE_SHIFT);
  if (value < expected_age - 1 || value > expected_age + 1) begin
    report_error($sformatf("AGE1 %0d after a pass without rewrite, expected %0d", value, expected_age));
  end
  expect_reg(0, MAINT_REG_AGE0 + 8, -1, 'hffff, "AGE2 saturates");
  expect_reg(0, REG_IRQ_STATUS, 1 << IRQ_SCRUB_UNCORR, 1 << IRQ_SCRUB_UNCORR, "bad line in the pass");

  foreach (data_slots[k]) txn = read_line(0, k % 4, data_slots[k]);
  txn = read_line(0, 0, bad_slot);
  axi[0].wait_idle();
  check_all_slverr(txn);
  g_inst[0].u_macro.set_time_scale(0.0);
endtask

// migrate_mixed: region 0 named for migration. Midway through the patrol's
// pass the host reads every line (both formats), writes one t=2 line whole
// and one in part (its fill read decodes t=2) and one migrated line in part:
// all three are programmed at t=4 at once, while a line the patrol has not
// reached is still t=2. The pass then completes: MIGRATE clears, one map
// change, MIGRATE_DONE, every line at t=4 except an uncorrectable one,
// left as it was.
task automatic test_migrate_mixed();
  int data_slots[$] = '{4, 5, 6, 7, 8, 10, 11, 12, 13, 14, 15, 40};
  int bad_slot = 9;
  int written[$] = '{12, 14, 5};
  int last_visit = 0;
  int seq;
  levels_t bad_levels;
  bit reached;
  lzf_axi_txn txn;
  lzf_axi_txn writes[$];

  scrub_config(0, 2, 0);
  write_reg(0, REG_REGION0, 3);
  foreach (data_slots[k]) preload_fmt(0, data_slots[k], random_line(), 1'b0);
  mac_poke(0, bad_slot, damaged_levels(random_line(), 1'b0, 2, 0));
  lzf_txn_mark_bad(0, bad_slot, now_ps());
  bad_levels = mac_peek(0, bad_slot);
  lzf_txn_map_hw_changed(0);
  bring_up(0);
  write_reg(0, REG_IRQ_ENABLE, 1 << IRQ_MIGRATE_DONE);
  maint_log_on[0] = 1'b1;
  maint_ctrl(0, 1'b1, 1'b0);
  wait_patrol_past(0, 8, reached, 40000);
  if (!reached) return;

  // Host traffic mid-migration
  foreach (data_slots[k]) txn = read_line(0, k % 4, data_slots[k]);
  txn = read_line(0, 0, bad_slot);
  writes.push_back(write_line(0, 4, 12, random_line()));
  foreach (written[k]) begin
    if (k == 0) continue;
    writes.push_back(random_write(0, 4 + k, written[k], 1'b0));
  end
  foreach (data_slots[k]) txn = read_line(0, k % 4, data_slots[k]);
  axi[0].wait_idle();
  foreach (maint_log[0][c]) begin
    if (!maint_log[0][c].pulse && maint_log[0][c].refs == READ_REFS && maint_log[0][c].row < 40 &&
        maint_log[0][c].row > last_visit) begin
      last_visit = maint_log[0][c].row;
    end
  end
  foreach (written[k]) begin
    if (row_format(0, written[k], 1'b1) != 1) begin
      report_error($sformatf("slot %0d written during the migration not stored at t=4", written[k]));
    end
  end
  if (row_format(0, 40, 1'b1) != 0) begin
    report_error("slot 40, not yet reached by the patrol, is no longer at t=2");
  end

  wait_patrol_past(0, 1030, reached, 800000);
  scrub_settle(0);
  if (!reached) return;
  expect_reg(0, REG_REGION0, 3, 1, "REGION0 after the migration");
  expect_reg(0, REG_REGION0 + 4, 3, 0, "REGION1 untouched");
  expect_reg(0, REG_IRQ_STATUS, 1 << IRQ_MIGRATE_DONE, 1 << IRQ_MIGRATE_DONE, "MIGRATE_DONE");
  if (irq[0] !== 1'b1) report_error("irq low with MIGRATE_DONE set and enabled");
  read_reg(0, REG_MAP_SEQ, seq);
  if (seq % 2 != 1 || seq < 2 * 1020 + 1 || seq > 2 * 1023 + 1) begin
    report_error($sformatf("MAP_SEQ %0d after migrating region 0, expected two per rewritten line and one for MIGRATE",
                           seq));
  end
  foreach (data_slots[k]) begin
    if (row_format(0, data_slots[k], 1'b1) != 1) begin
      report_error($sformatf("slot %0d not at t=4 after the migration", data_slots[k]));
    end
  end
  foreach (written[k]) begin
    if (row_format(0, written[k], 1'b1) != 1) begin
      report_error($sformatf("slot %0d not at t=4 after the migration", written[k]));
    end
  end
  for (int slot = 100; slot < 1024; slot += 307) begin
    if (row_format(0, slot, 1'b1) != 1) report_error($sformatf("slot %0d not migrated", slot));
  end
  if (row_format(0, 1030, 1'b0) != 0) report_error("slot 1030 in region 1 changed format");
  if (mac_peek(0, bad_slot) != bad_levels) report_error("the uncorrectable line was rewritten");
  foreach (data_slots[k]) txn = read_line(0, k % 4, data_slots[k]);
  txn = read_line(0, 0, bad_slot);
  axi[0].wait_idle();
  check_all_slverr(txn);
  $display("migrate_mixed: host traffic after the patrol's visit of slot %0d, MAP_SEQ %0d", last_visit,
           seq);
endtask

// migrate_by_wear: WEAR_THRESH0 0x1000 and MIGRATE_WEAR 1. Region 1 holds
// 0xFFF programs; the next puts it in wear bucket 1, and the block sets FORMAT
// and MIGRATE in one map change while the patrol is still in region 0. The
// next program in region 1 is at t=4, the patrol migrates the rest, and the
// region ends at t=4 with MIGRATE clear and MIGRATE_DONE.
task automatic test_migrate_by_wear();
  int value;
  int seq;
  longint unsigned since;
  bit reached;
  lzf_axi_txn txn;

  // The saves of the migration program the gap row, in region 31, so the
  // threshold stays above the 1,024 programs that region 31 will get
  scrub_config(0, 2, 0, 3, 1);
  write_reg(0, MAINT_REG_WEAR_THRESH0, 'h1000);
  write_reg(0, MAINT_REG_WEAR_THRESH0 + 4, 'h10_0000);
  write_reg(0, MAINT_REG_WEAR_THRESH0 + 8, 'h20_0000);
  write_reg(0, MAINT_REG_PCOUNT0 + 4, 'hfff);
  preload_line(0, 1030, random_line());
  preload_line(0, 1031, random_line());
  preload_line(0, 100, random_line());
  lzf_txn_map_hw_changed(0);
  bring_up(0);
  maint_log_on[0] = 1'b1;
  maint_ctrl(0, 1'b1, 1'b0);

  txn = write_line(0, 0, 1030, random_line());
  axi[0].wait_txn(txn, MAINT_LIMIT);
  since = cycle;
  do begin
    read_reg(0, REG_REGION0 + 4, value);
  end while ((value & 3) != 3 && cycle - since < 2000);
  if ((value & 3) != 3) begin
    report_error($sformatf("REGION1 reads %0d after the program that reached WEAR_THRESH0, expected FORMAT and MIGRATE",
                           value));
    return;
  end
  expect_reg(0, REG_MAP_SEQ, -1, 1, "one map change starts the migration");
  expect_reg(0, MAINT_REG_PCOUNT0 + 4, -1, 'h1000, "PCOUNT1");
  expect_reg(0, REG_REGION0, 3, 0, "REGION0 untouched");
  txn = write_line(0, 1, 1031, random_line());
  axi[0].wait_txn(txn, MAINT_LIMIT);
  if (row_format(0, 1031, 1'b1) != 1) report_error("program in the migrating region not at t=4");

  wait_patrol_past(0, 2050, reached, 1_000_000);
  scrub_settle(0);
  if (!reached) return;
  expect_reg(0, REG_REGION0 + 4, 3, 1, "REGION1 after the migration");
  expect_reg(0, REG_IRQ_STATUS, 1 << IRQ_MIGRATE_DONE, 1 << IRQ_MIGRATE_DONE, "MIGRATE_DONE");
  expect_reg(0, REG_MAP_SEQ, -1, 1 + 2 * 1023 + 1,
             "start, 1,023 rewrites (slot 1031 was already at t=4) and the end");
  for (int slot = 1024; slot < 2048; slot += 341) begin
    if (row_format(0, slot, 1'b1) != 1) report_error($sformatf("slot %0d not migrated", slot));
  end
  if (row_format(0, 1030, 1'b1) != 1) report_error("slot 1030 not migrated");
  if (row_format(0, 100, 1'b0) != 0) report_error("slot 100 in region 0 changed format");
  txn = read_line(0, 0, 1030);
  txn = read_line(0, 1, 1031);
  txn = read_line(0, 2, 100);
  axi[0].wait_idle();
endtask

// Reset of instance 0 with the macro's check of cut pulses relaxed
task automatic maint_reset(input int inst);
  set_abort_allowed(inst, 1'b1);
  reset_assert(inst);
  wait_cycles(6);
  reset_release(inst);
  wait_cycles(4);
  set_abort_allowed(inst, 1'b0);
endtask

// After a reset: the saved map written back with host access off, then
// HOST_EN with MAP_SYNC and the patrol paused. The restore job of the saved
// REWRITE record must come before any other use of the macro, so a host
// read is offered at once and the first command must read the gap row.
task automatic restore_and_rewrite(input int inst, input int slot, input int read_la,
                                   input string what);
  int from;
  bit done;
  lzf_axi_txn txn;
  restore_map(inst);
  lzf_txn_map_hw_changed(inst);
  write_reg(inst, REG_IRQ_ENABLE, 1 << IRQ_MAP_CHANGE);
  scrub_config(inst, 4, 2);
  from = maint_log[inst].size();
  bring_up(inst);
  txn = read_line(inst, 1, read_la);
  wait_map_seq(inst, 1, {what, ": restore job after the reset"}, done);
  axi[inst].wait_idle();
  wait_quiet(inst);
  if (maint_log[inst].size() <= from || maint_log[inst][from].pulse ||
      maint_log[inst][from].row != MAINT_GAP_ROW) begin
    report_error($sformatf("%s: the first command after HOST_EN is not a sense of the gap row", what));
  end
  expect_reg(inst, REG_REWRITE, 32'h8000_0000, 0, {what, ": REWRITE.VALID after the restore"});
  write_reg(inst, REG_MAP_ACK, 1);
endtask

// rewrite_reset: MAP_SYNC set, REFRESH_BITS 2. The save job of slot 3 sets
// REWRITE; software saves the map but has not acknowledged it, so the
// restore waits, and a reset comes. Restored with the record, the block
// copies the line back first. Then slot 6 is saved, acknowledged, and reset
// in the first pulse of its restore; the restored record brings it back
// again. No acknowledged line is lost and both rows read clean.
task automatic test_rewrite_reset();
  bit reached;
  bit seen;
  bit uncorr;
  bit fmt;
  int from;
  lzf_axi_txn txn;

  map_sync[0] = 1'b1;
  scrub_config(0, 4, 2);
  for (int slot = 1; slot < 10; slot++) preload_line(0, slot, random_line());
  damaged_line(0, 3, 1, 1);
  damaged_line(0, 6, 1, 1);
  lzf_txn_map_hw_changed(0);
  write_reg(0, REG_IRQ_ENABLE, 1 << IRQ_MAP_CHANGE);
  bring_up(0);
  maint_log_on[0] = 1'b1;
  maint_ctrl(0, 1'b1, 1'b0);

  // Reset between the save and the restore
  wait_map_seq(0, 1, "save job of slot 3", reached);
  if (!reached) return;
  maint_ctrl(0, 1'b1, 1'b1);
  expect_reg(0, REG_REWRITE, -1, 32'h8000_0003, "REWRITE after the save job of slot 3");
  expect_reg(0, REG_STATUS, 'h2, 'h2, "MAP_HOLD after the save job");
  from = maint_log[0].size();
  wait_cycles(600);
  for (int c = from; c < maint_log[0].size(); c++) begin
    if (maint_log[0][c].row == 3 && maint_log[0][c].pulse) begin
      report_error("slot 3 pulsed before MAP_ACK covered its save");
      break;
    end
  end
  save_map(0);
  maint_reset(0);
  restore_and_rewrite(0, 3, 5, "reset between save and restore");
  if (corrected_bits(0, 3, 1'b0, uncorr, fmt) != 0 || uncorr) begin
    report_error("slot 3 does not read clean after its restore");
  end
  txn = read_line(0, 2, 3);
  axi[0].wait_idle();

  // Reset in the first pulse of the restore of slot 6
  maint_ctrl(0, 1'b1, 1'b0);
  wait_map_seq(0, 2, "save job of slot 6", reached);
  if (!reached) return;
  maint_ctrl(0, 1'b1, 1'b1);
  expect_reg(0, REG_REWRITE, -1, 32'h8000_0006, "REWRITE after the save job of slot 6");
  save_map(0);
  write_reg(0, REG_MAP_ACK, 2);
  wait_pulse_on(0, 6, seen, 4000);
  if (!seen) begin
    report_error("no restore pulse on slot 6 after MAP_ACK");
    return;
  end
  maint_reset(0);
  restore_and_rewrite(0, 6, 2, "reset during the restore");
  if (corrected_bits(0, 6, 1'b0, uncorr, fmt) != 0 || uncorr) begin
    report_error("slot 6 does not read clean after its restore");
  end
  for (int slot = 1; slot < 10; slot++) txn = read_line(0, slot % 4, slot);
  axi[0].wait_idle();
endtask

// write_during_rewrite: a whole-line write to slot 3 arrives while its save
// job programs the gap row (MAP_SYNC clear), and a half-line write to slot
// 200 arrives between its save and its restore (MAP_SYNC set, so the
// restore waits for MAP_ACK). Each write waits, is programmed after the
// restore, gets B OKAY and its row holds the new data clean.
task automatic test_write_during_rewrite();
  line_t data;
  line_t expected;
  bit seen;
  bit reached;
  int from;
  int seq;
  lzf_axi_txn write;
  lzf_axi_txn txn;
  longint unsigned beats[$];
  bit [7:0] strobes[$];

  scrub_config(0, 4, 2);
  for (int slot = 1; slot < 6; slot++) preload_line(0, slot, random_line());
  preload_line(0, 200, random_line());
  damaged_line(0, 3, 1, 1);
  damaged_line(0, 200, 0, 2);
  lzf_txn_map_hw_changed(0);
  bring_up(0);
  maint_log_on[0] = 1'b1;
  maint_ctrl(0, 1'b1, 1'b0);

  wait_pulse_on(0, MAINT_GAP_ROW, seen);
  if (!seen) begin
    report_error("no save job of slot 3");
    return;
  end
  data = random_line();
  write = write_line(0, 0, 3, data);
  txn = read_line(0, 1, 3);
  axi[0].wait_txn(write, MAINT_LIMIT);
  if (!write.done || write.bresp != RESP_OKAY) report_error("write during the save not OKAY");
  read_reg(0, REG_MAP_SEQ, seq);
  if (seq != 2) begin
    report_error($sformatf("B of the write to slot 3 with MAP_SEQ %0d, expected 2 (after the restore)",
                           seq));
  end

  // The patrol needs about 200 visits to reach slot 200, time enough to set MAP_SYNC
  write_reg(0, REG_MAP_ACK, seq);
  map_sync[0] = 1'b1;
  maint_ctrl(0, 1'b1, 1'b0);

  // Between save and restore of slot 200
  wait_map_seq(0, 3, "save job of slot 200", reached, 200000);
  if (!reached) return;
  expect_reg(0, REG_REWRITE, -1, 32'h8000_00c8, "REWRITE after the save of slot 200");
  data = random_line();
  expected = model_line(0, 200);
  for (int beat = 0; beat < 4; beat++) begin
    beats.push_back(data[64*beat+:64]);
    strobes.push_back(8'hff);
    expected[64*beat+:64] = data[64*beat+:64];
  end
  from = maint_log[0].size();
  write = axi[0].write(2, 200 * 64, 3, 3, BURST_INCR, beats, strobes);
  txn = read_line(0, 3, 200);
  wait_cycles(600);
  if (write.done) report_error("write to slot 200 acknowledged before the restore");
  for (int c = from; c < maint_log[0].size(); c++) begin
    if (maint_log[0][c].row == 200 && maint_log[0][c].pulse) begin
      report_error("slot 200 pulsed before MAP_ACK");
      break;
    end
  end
  // The restore's clear of REWRITE is a map change too, which holds the
  // program until it is acknowledged
  write_reg(0, REG_MAP_ACK, 3);
  wait_map_seq(0, 4, "restore of slot 200", reached);
  if (write.done) report_error("write to slot 200 acknowledged before the restore's map change was");
  write_reg(0, REG_MAP_ACK, 4);
  axi[0].wait_txn(write, MAINT_LIMIT);
  if (!write.done || write.bresp != RESP_OKAY) report_error("write between save and restore not OKAY");
  scrub_settle(0);
  begin
    line_t decoded;
    int odd_status;
    int even_status;
    int even_bits;
    bit fmt;
    row_decode(0, 200, 1'b0, decoded, odd_status, even_status, even_bits, fmt);
    if (decoded != expected || odd_status != REF_CLEAN || even_status != REF_CLEAN) begin
      report_error("slot 200 does not hold the merged write clean");
    end
    row_decode(0, 3, 1'b0, decoded, odd_status, even_status, even_bits, fmt);
    if (decoded != model_line(0, 3) || odd_status != REF_CLEAN || even_status != REF_CLEAN) begin
      report_error("slot 3 does not hold the write clean");
    end
  end
  txn = read_line(0, 0, 3);
  txn = read_line(0, 1, 200);
  axi[0].wait_idle();
endtask

// scrub_host_en_clear: slot 100 is retired to spare 0, which holds a newer
// version than row 100. After a reset the fresh map has no retirement, and
// with HOST_EN clear, the patrol unpaused and REFRESH_BITS 2 nothing touches
// the macro. Restored, slot 100 reads the newer version. Then HOST_EN is
// cleared while a save job runs: map writes are refused while BUSY is set,
// the job completes, no restore starts until HOST_EN is set again, and the
// restore then runs first.
task automatic test_scrub_host_en_clear();
  int commands;
  int value;
  bit seen;
  bit done;
  levels_t levels;
  lzf_axi_txn txn;

  write_reg(0, REG_SPARE_PTR, 1);
  write_reg(0, REG_RETIRE0, 32'h8000_0000 | 100);
  lzf_ref_encode(random_line(), 8'h00, 1'b0, levels);
  mac_poke(0, 100, levels);
  preload_line(0, 100, random_line());
  for (int slot = 30; slot < 45; slot++) preload_line(0, slot, random_line());
  damaged_line(0, 40, 1, 1);
  save_map(0);
  bring_up(0);
  txn = read_line(0, 0, 100);
  axi[0].wait_idle();
  wait_quiet(0);

  maint_reset(0);
  scrub_config(0, 2, 2);
  maint_ctrl(0, 1'b0, 1'b0);
  commands = all_commands[0];
  wait_cycles(4000);
  if (all_commands[0] != commands) begin
    report_error($sformatf("%0d macro commands with HOST_EN clear and the patrol unpaused",
                           all_commands[0] - commands));
  end
  restore_map(0);
  maint_log_on[0] = 1'b1;
  bring_up(0);
  txn = read_line(0, 0, 100);
  axi[0].wait_idle();
  maint_ctrl(0, 1'b1, 1'b0);

  // HOST_EN cleared in the save job of slot 40
  wait_pulse_on(0, MAINT_GAP_ROW, seen);
  if (!seen) begin
    report_error("no save job of slot 40");
    return;
  end
  maint_ctrl(0, 1'b0, 1'b0);
  read_reg(0, REG_STATUS, value);
  if ((value & 1) != 0) begin
    lzf_txn_set_busy(0, 1);
    write_reg(0, REG_START, 0);
    cover_hit("maint.map_write_while_busy");
  end
  wait_quiet(0);
  lzf_txn_set_busy(0, 0);
  lzf_txn_map_hw_changed(0);
  expect_reg(0, REG_REWRITE, -1, 32'h8000_0028, "REWRITE after the save job of slot 40");
  commands = all_commands[0];
  wait_cycles(2000);
  if (all_commands[0] != commands) begin
    report_error($sformatf("%0d macro commands after HOST_EN cleared", all_commands[0] - commands));
  end
  write_reg(0, REG_START, 0);
  write_reg(0, REG_REWRITE, 32'h8000_0028);
  maint_ctrl(0, 1'b1, 1'b1);
  wait_map_seq(0, 2, "restore of slot 40", done);
  scrub_settle(0);
  for (int slot = 30; slot < 45; slot++) txn = read_line(0, slot % 4, slot);
  txn = read_line(0, 0, 100);
  axi[0].wait_idle();
endtask

// scrub_host_latency: reads of clean lines at random times while the patrol
// runs with SCRUB_IDLE 4 over clean lines, no ladder and no refresh. A read
// offered while a visit holds the macro waits for that visit only: its AR
// is accepted within tSENSE+40 cycles of ARVALID (the specification's bound
// for a visit of a t=2 line that does not rewrite), and its first beat
// comes within tSENSE+5 of the handshake like any clean read. Then, with
// REFRESH_BITS 1 and lines ahead of the patrol given one corrected bit, reads
// are offered during the saves: each waits for the save alone and goes
// before its restore, with its AR accepted within tSENSE+13 cycles of the
// save's last verify sense. With lending on the patrol part is the same,
// because a visit that does not save its line never lends the macro.
task automatic test_scrub_host_latency(input bit lending = 1'b0);
  int lines[$];
  int during = 0;
  longint worst_wait = 0;
  longint wait_cycles_ar;
  longint latency;
  longint unsigned offered;
  longint offered_ps;
  int bound = t_sense + 40;
  lzf_axi_txn txn;

  scrub_config(0, 4, 0);
  for (int k = 0; k < 16; k++) begin
    lines.push_back('h2000 + 5 * k);
    preload_line(0, lines[k], random_line());
  end
  bring_up(0);

  // Lending off, so that every read waits for the visit as the bound assumes
  if (!lending) write_reg(0, REG_ARB, 'h08);
  maint_log_on[0] = 1'b1;
  maint_ctrl(0, 1'b1, 1'b0);
  wait_cycles(300);
  for (int n = 0; n < 200; n++) begin
    bit in_visit = 1'b0;
    wait_cycles($urandom % 24);
    offered = cycle;
    offered_ps = now_ps();
    for (int c = maint_log[0].size() - 1; c >= 0 && c >= maint_log[0].size() - 4; c--) begin
      if (!maint_log[0][c].pulse && maint_log[0][c].row < 'h2000 &&
          maint_log[0][c].cycle + t_sense >= offered) begin
        in_visit = 1'b1;
      end
    end
    txn = read_line(0, n % 4, lines[n%16]);
    axi[0].wait_txn(txn, 4000);
    if (!txn.done) return;
    // ARVALID rises at the edge after the request is queued
    wait_cycles_ar = (txn.start_ps - offered_ps) / longint'(CLK_PERIOD * 1000.0) - 1;
    latency = (txn.first_beat_ps - txn.start_ps) / longint'(CLK_PERIOD * 1000.0);
    if (latency > t_sense + 5) begin
      report_error($sformatf("read %0d: first beat %0d cycles after AR, limit %0d", n, latency,
                             t_sense + 5));
    end
    if (wait_cycles_ar > bound) begin
      report_error($sformatf("read %0d: AR waited %0d cycles%s, bound %0d", n, wait_cycles_ar,
                             in_visit ? " behind a patrol sense" : "", bound));
    end
    if (in_visit) begin
      during++;
      if (wait_cycles_ar > worst_wait) worst_wait = wait_cycles_ar;
    end
  end
  $display("scrub_host_latency: %0d reads offered during a patrol sense, longest AR wait %0d cycles",
           during, worst_wait);
  if (during < 10) report_error($sformatf("only %0d reads met a patrol sense", during));
  scrub_host_latency_saves(lines, lending);
  scrub_settle(0);
endtask

// rand_scrub: rand_traffic on both controllers with the patrol running
// (SCRUB_IDLE 8, REFRESH_BITS 1), two lines of each set made correctable
// before the traffic, and idle windows between bursts of requests
task automatic test_rand_scrub();
  int ops = 400;
  void'($value$plusargs("OPS=%d", ops));
  for (int i = 0; i < INSTANCES; i++) begin
    scrub_config(i, 8, 1);
    make_line_set(i, 6);
    damaged_line(i, traffic_lines[i][0], 0, 1);
    damaged_line(i, traffic_lines[i][4], 1, 0);
    lzf_txn_map_hw_changed(i);
    bring_up(i);
    maint_ctrl(i, 1'b1, 1'b0);
    axi[i].r_ready_percent = 60;
    axi[i].b_ready_percent = 60;
    axi[i].ar_gap = 2;
    axi[i].aw_gap = 2;
  end
  wait_cycles(1500);
  fork
    for (int chunk = 0; chunk < 4; chunk++) begin
      traffic(0, ops / 4);
      axi[0].wait_idle();
      wait_cycles(300 + $urandom % 300);
    end
    for (int chunk = 0; chunk < 4; chunk++) begin
      traffic(1, ops / 4);
      axi[1].wait_idle();
      wait_cycles(300 + $urandom % 300);
    end
  join
  for (int i = 0; i < INSTANCES; i++) begin
    int seq;
    scrub_settle(i);
    read_reg(i, REG_MAP_SEQ, seq);
    $display("rand_scrub: instance %0d, %0d map changes", i, seq);
    if (seq < 2) report_error($sformatf("instance %0d: no refresh during the traffic", i));
  end
endtask

`LZF_TOP_TEST(gap_move_walk, test_gap_move_walk())
`LZF_TOP_TEST(move_off, test_move_off())
`LZF_TOP_TEST(write_to_moving_line, test_write_to_moving_line())
`LZF_TOP_TEST(read_during_move, test_read_during_move())
`LZF_TOP_TEST(move_uncorrectable_source, test_move_uncorrectable_source())
`LZF_TOP_TEST(move_map_sync, test_move_map_sync())
`LZF_TOP_TEST(rand_map_moves, test_rand_map_moves())
`LZF_TOP_TEST(scrub_patrol, test_scrub_patrol())
`LZF_TOP_TEST(scrub_refresh_bits, test_scrub_refresh_bits())
`LZF_TOP_TEST(scrub_uncorr, test_scrub_uncorr())
`LZF_TOP_TEST(scrub_age_refresh, test_scrub_age_refresh())
`LZF_TOP_TEST(migrate_mixed, test_migrate_mixed())
`LZF_TOP_TEST(migrate_by_wear, test_migrate_by_wear())
`LZF_TOP_TEST(rewrite_reset, test_rewrite_reset())
`LZF_TOP_TEST(write_during_rewrite, test_write_during_rewrite())
`LZF_TOP_TEST(scrub_host_en_clear, test_scrub_host_en_clear())
`LZF_TOP_TEST(scrub_host_latency, test_scrub_host_latency())
`LZF_TOP_TEST(rand_scrub, test_rand_scrub())
