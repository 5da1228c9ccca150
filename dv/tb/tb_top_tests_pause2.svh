// Top-level write-pausing tests of maintenance jobs, budget, progress, sleep, reset and random
// traffic, included in tb_top

localparam int LENDING_REG_PAUSE_COUNT = 'h428;
localparam int LENDING_STATUS_BUSY = 'h1;
localparam int LENDING_STATUS_PAUSED = 'h4;
localparam int LENDING_READ_RUN_LIMIT = 8;
localparam int LENDING_LIMIT = 60000;
localparam ref_set_t LENDING_VERIFY_LO = '{r2: 6'd38, r1: 6'd21, r0: 6'd16};
localparam ref_set_t LENDING_VERIFY_HI = '{r2: 6'd42, r1: 6'd23, r0: 6'd18};

// Phase of a job at a lent read: the kind of its last pulse (RESET, SET, partial SET), or the
// pre-read before its first pulse
localparam int LENDING_PHASES = 4;
localparam int LENDING_PRE_READ = 3;

// Cycles a job may spend on its own decisions per command (verify evaluation, phase walk,
// packing). The specification bounds the lending, not this, so the allowance is generous.
localparam int LENDING_DECISION_CYCLES = 16;

// Macro commands taken, with the current port of that cycle

typedef struct {
  longint unsigned cycle;
  bit pulse;
  bit verify;
  bit verify_lo;
  int row;
  int kind;
  bit request_waits;
  bit grant_held;
  bit after_reset;
  longint unsigned wait_count;
} lending_cmd_t;

lending_cmd_t lending_log[INSTANCES][$];
longint unsigned lending_request_waits[INSTANCES];
longint unsigned lending_request_falls[INSTANCES][$];
bit lending_waiting_q[INSTANCES];
bit lending_reset_seen[INSTANCES];
units_t lending_request_q[INSTANCES];

always @(posedge clk) begin
  for (int i = 0; i < INSTANCES; i++) begin
    bit waiting;
    waiting = rst_n[i] === 1'b1 && cur_req_units[i] != 0 && cur_grant_units[i] == 0;
    if (waiting) lending_request_waits[i]++;
    if (rst_n[i] !== 1'b1) lending_reset_seen[i] = 1'b1;
    if (lending_request_q[i] != 0 && cur_req_units[i] == 0) lending_request_falls[i].push_back(cycle);
    if (rst_n[i] === 1'b1 && mac_cmd_valid[i] === 1'b1 && mac_ready[i] === 1'b1) begin
      lending_cmd_t entry;
      entry.cycle = cycle;
      entry.pulse = mac_cmd_op[i] == MOP_PULSE;
      entry.verify_lo = !entry.pulse && mac_cmd_refs[i] == LENDING_VERIFY_LO;
      entry.verify = entry.verify_lo || (!entry.pulse && mac_cmd_refs[i] == LENDING_VERIFY_HI);
      entry.row = int'(mac_cmd_row[i]);
      entry.kind = int'(mac_cmd_kind[i]);
      entry.request_waits = waiting || lending_waiting_q[i];
      entry.grant_held = cur_grant_units[i] != 0;
      entry.after_reset = lending_reset_seen[i];
      entry.wait_count = lending_request_waits[i];
      lending_reset_seen[i] = 1'b0;
      lending_log[i].push_back(entry);
    end
    lending_waiting_q[i] = waiting;
    lending_request_q[i] = cur_req_units[i];
  end
end

// AR handshakes with the cycle in which ARVALID rose

typedef struct {
  longint unsigned rise;
  longint unsigned handshake;
  int la;
} lending_ar_t;

lending_ar_t lending_ars[INSTANCES][$];

for (genvar i = 0; i < INSTANCES; i++) begin : g_lend_mon
  bit waiting;
  longint unsigned rise;
  always @(posedge clk) begin
    if (rst_n[i] !== 1'b1) begin
      waiting = 1'b0;
    end else if (g_inst[i].axi_bus.arvalid === 1'b1) begin
      if (!waiting) rise = cycle;
      waiting = 1'b1;
      if (g_inst[i].axi_bus.arready === 1'b1) begin
        lending_ars[i].push_back('{rise: rise, handshake: cycle,
                                la: int'(g_inst[i].axi_bus.araddr) / LINE_BYTES});
        waiting = 1'b0;
      end
    end
  end
end

// Cycle of a clock edge given in model time
function automatic longint unsigned lending_cycle_of(input longint time_ps);
  return longint'((real'(time_ps) / 1000.0 - CLK_PERIOD / 2.0) / CLK_PERIOD + 0.5);
endfunction

// Job spans at the port. A span is the program part of one job: its pre-read, pulses and verify
// senses on one row. A read sense between two of its commands was lent by the job. A verify
// pair that follows a verify pair with no pulse between them is the pre-read of the next job.
// A rerun on a spare shows as a span of its own. The count of lent reads is checked only before
// a verify sense, because a gap that ends in a pulse may hold a current wait (the grant, or the
// next pulse group being built), which lends whatever the count and which the port shows only
// for the grant.

typedef struct {
  int row;
  int first;
  int last;
  int commands;
  int lent;
  int lent_waiting;
  int lent_held;
  int most_between;
  int most_before_pulse;
  longint unsigned first_cycle;
  longint unsigned last_cycle;
  int lent_phase[LENDING_PHASES];
} lending_span_t;

function automatic void lending_spans(input int inst, input int from, output lending_span_t spans[$]);
  lending_span_t span;
  bit open = 1'b0;
  bit last_hi = 1'b0;
  int phase = LENDING_PRE_READ;
  int pending = 0;
  int pending_waiting = 0;
  int pending_held = 0;
  int phase_pending[LENDING_PHASES];
  spans.delete();
  foreach (phase_pending[p]) phase_pending[p] = 0;
  for (int k = from; k < lending_log[inst].size(); k++) begin
    lending_cmd_t entry = lending_log[inst][k];
    if (entry.after_reset && open) begin
      spans.push_back(span);
      open = 1'b0;
    end

    // Read senses
    if (!entry.pulse && !entry.verify) begin
      if (open) begin
        pending++;
        if (entry.request_waits) pending_waiting++;
        if (entry.grant_held) pending_held++;
        phase_pending[phase]++;
      end
      continue;
    end

    // Program commands
    if (open && entry.row == span.row && !(entry.verify_lo && last_hi)) begin
      span.lent += pending;
      span.lent_waiting += pending_waiting;
      span.lent_held += pending_held;
      if (pending_waiting == 0 && entry.verify && pending > span.most_between) begin
        span.most_between = pending;
      end
      if (entry.pulse && pending > span.most_before_pulse) span.most_before_pulse = pending;
      foreach (phase_pending[p]) span.lent_phase[p] += phase_pending[p];
      span.last = k;
      span.last_cycle = entry.cycle;
      span.commands++;
    end else begin
      if (open) spans.push_back(span);
      span.row = entry.row;
      span.first = k;
      span.last = k;
      span.commands = 1;
      span.lent = 0;
      span.lent_waiting = 0;
      span.lent_held = 0;
      span.most_between = 0;
      span.most_before_pulse = 0;
      span.first_cycle = entry.cycle;
      span.last_cycle = entry.cycle;
      foreach (span.lent_phase[p]) span.lent_phase[p] = 0;
      phase = LENDING_PRE_READ;
      open = 1'b1;
    end
    pending = 0;
    pending_waiting = 0;
    pending_held = 0;
    foreach (phase_pending[p]) phase_pending[p] = 0;
    if (entry.pulse) phase = entry.kind;
    last_hi = entry.verify && !entry.verify_lo;
  end
  if (open) spans.push_back(span);
endfunction

// First span on a row that starts at or after a cycle; -1 if none
function automatic int lending_find_span(input lending_span_t spans[$], input int row,
                                      input longint unsigned after = 0);
  foreach (spans[k]) if (spans[k].row == row && spans[k].first_cycle >= after) return k;
  return -1;
endfunction

// Read senses of a row between the first and last command of a span
function automatic int lending_row_reads(input int inst, input lending_span_t span, input int row);
  int count = 0;
  for (int k = span.first + 1; k < span.last; k++) begin
    if (!lending_log[inst][k].pulse && !lending_log[inst][k].verify && lending_log[inst][k].row == row) count++;
  end
  return count;
endfunction

function automatic int lending_total(input lending_span_t spans[$]);
  int total = 0;
  foreach (spans[k]) total += spans[k].lent;
  return total;
endfunction

function automatic string lending_phase_text(input lending_span_t span);
  return $sformatf("pre-read %0d, SET %0d, RESET %0d, partial SET %0d", span.lent_phase[LENDING_PRE_READ],
                   span.lent_phase[PK_SET], span.lent_phase[PK_RESET], span.lent_phase[PK_PSET]);
endfunction

// Settings and register checks

int lending_pause_reads[INSTANCES] = '{4, 4};
longint unsigned lending_setting_cycle[INSTANCES][$];
int lending_setting_value[INSTANCES][$];

task automatic lending_set_pause_reads(input int inst, input int reads);
  write_reg(inst, REG_ARB, (reads << 8) | LENDING_READ_RUN_LIMIT);
  lending_pause_reads[inst] = reads;
  lending_setting_cycle[inst].push_back(cycle);
  lending_setting_value[inst].push_back(reads);
endtask

// PAUSE_READS in force over a whole span; -1 when it was written during the span
function automatic int lending_setting_over(input int inst, input lending_span_t span);
  int value = 4;
  foreach (lending_setting_cycle[inst][k]) begin
    if (lending_setting_cycle[inst][k] + 2 >= span.first_cycle &&
        lending_setting_cycle[inst][k] <= span.last_cycle) begin
      return -1;
    end
    if (lending_setting_cycle[inst][k] < span.first_cycle) value = lending_setting_value[inst][k];
  end
  return value;
endfunction

// PAUSE_COUNT has grown by exactly the reads lent inside the spans: a job lends only between two
// of its commands, never after its last verify
task automatic lending_check_count(input int inst, input int count_before,
                                   input lending_span_t spans[$], input string what);
  int value;
  int lent = lending_total(spans);
  read_reg(inst, LENDING_REG_PAUSE_COUNT, value);
  $display("%s: instance %0d: %0d reads lent in %0d job spans, PAUSE_COUNT advanced by %0d", what,
           inst, lent, spans.size(), value - count_before);
  if (value - count_before != lent) begin
    report_error($sformatf("instance %0d: %s: PAUSE_COUNT advanced by %0d, with %0d reads lent at the port",
                           inst, what, value - count_before, lent));
  end
endtask

task automatic lending_expect_paused(input int inst, input string what);
  int value;
  read_reg(inst, REG_STATUS, value);
  if ((value & (LENDING_STATUS_BUSY | LENDING_STATUS_PAUSED)) != (LENDING_STATUS_BUSY | LENDING_STATUS_PAUSED)) begin
    report_error($sformatf("instance %0d: %s: STATUS reads 0x%0x during a lent read, expected BUSY and PAUSED",
                           inst, what, value));
  end else begin
    cover_hit("pause.status_paused");
  end
endtask

// Waits

// A pulse on a row, logged after index from
task automatic lending_wait_pulse(input int inst, input int row, input int from, output bit seen,
                               input int limit = LENDING_LIMIT);
  longint unsigned since = cycle;
  int next = from;
  seen = 1'b0;
  while (cycle - since < limit) begin
    for (int k = next; k < lending_log[inst].size(); k++) begin
      if (lending_log[inst][k].pulse && lending_log[inst][k].row == row) begin
        seen = 1'b1;
        return;
      end
    end
    next = lending_log[inst].size();
    @(posedge clk);
  end
endtask

// A read sense right after a pulse on a row, logged after index from: the job is then paused
// in the middle of its program part. With kind given, only after a pulse of that kind. Returns
// within two cycles of the read's command.
task automatic lending_wait_pause(input int inst, input int row, input int from, output bit seen,
                               input int limit = LENDING_LIMIT, input int kind = -1);
  longint unsigned since = cycle;
  int next = from + 1;
  seen = 1'b0;
  while (cycle - since < limit) begin
    for (int k = next; k < lending_log[inst].size(); k++) begin
      if (!lending_log[inst][k].pulse && !lending_log[inst][k].verify && lending_log[inst][k-1].pulse &&
          lending_log[inst][k-1].row == row && (kind < 0 || lending_log[inst][k-1].kind == kind)) begin
        seen = 1'b1;
        return;
      end
    end
    next = lending_log[inst].size();
    @(posedge clk);
  end
endtask

// A read sense of a row, logged at or after index from, such as a job's source sense. Returns
// within two cycles of the command.
task automatic lending_wait_read_sense(input int inst, input int row, input int from, output bit seen,
                                    input int limit = LENDING_LIMIT);
  longint unsigned since = cycle;
  int next = from;
  seen = 1'b0;
  while (cycle - since < limit) begin
    for (int k = next; k < lending_log[inst].size(); k++) begin
      if (!lending_log[inst][k].pulse && !lending_log[inst][k].verify && lending_log[inst][k].row == row) begin
        seen = 1'b1;
        return;
      end
    end
    next = lending_log[inst].size();
    @(posedge clk);
  end
endtask

// Background reads of clean lines: at most open of them outstanding, with a random gap of up to
// gap cycles before each

int lending_lines_of[INSTANCES][$];
bit lending_reader_stop[INSTANCES];
int lending_reader_open[INSTANCES] = '{1, 1};
int lending_reader_gap[INSTANCES] = '{8, 8};
lzf_axi_txn lending_reader_txns[INSTANCES][$];

task automatic lending_lines(input int inst, input int base, input int count);
  lending_lines_of[inst].delete();
  for (int k = 0; k < count; k++) begin
    lending_lines_of[inst].push_back(base + 3 * k + inst);
    preload_line(inst, base + 3 * k + inst, random_line());
  end
endtask

task automatic lending_reader(input int inst);
  int open;
  int id = 0;
  lzf_axi_txn txn;
  lending_reader_stop[inst] = 1'b0;
  while (!lending_reader_stop[inst]) begin
    do begin
      open = 0;
      foreach (lending_reader_txns[inst][k]) begin
        if (!lending_reader_txns[inst][k].done && !lending_reader_txns[inst][k].aborted) open++;
      end
      if (open >= lending_reader_open[inst]) @(posedge clk);
    end while (open >= lending_reader_open[inst] && !lending_reader_stop[inst]);
    if (lending_reader_stop[inst]) break;
    txn = read_line(inst, 8 + id % 8, lending_lines_of[inst][$urandom%lending_lines_of[inst].size()]);
    lending_reader_txns[inst].push_back(txn);
    id++;
    if (lending_reader_gap[inst] > 0) wait_cycles($urandom % (lending_reader_gap[inst] + 1));
  end
endtask

task automatic lending_reader_start(input int inst);
  lending_reader_stop[inst] = 1'b0;
  fork
    lending_reader(inst);
  join_none
endtask

// pause_maint: reads lent by a gap move (instance 0) and by two patrol saves and their restores
// (instance 1). The read of the moving line is sensed from the source row during the move and
// returns the source's data, and so is the read of the saved line during the save. The move's gap
// row holds an old line, so the move runs all three pulse phases. Reads of other lines wait from
// its first pulse on, and it lends them in every pulse phase. The first
// restore finds a cell of level 10 at level 01, so it runs SET, RESET and partial-SET phases.
// The gap row holds an old line, so the save runs all three phases too. Reads of other lines
// wait from the save's source sense on, and the save and the restore each lend them in the
// pre-read and in every phase. A read of its line offered
// after a lent read of the partial-SET phase is held until the restore completes, and so is the
// AR behind it. A read of the second restored line is offered during that restore's source
// sense, before its pre-read, and is held through the whole program part.

task automatic lending_maint_move(input int inst);
  int gap = 300;
  int la_trigger = 'h50;
  int la_move;
  int source_row;
  int dest_row;
  int from;
  int count_before;
  int index;
  bit seen;
  bit moved;
  lending_span_t spans[$];
  lzf_axi_txn trigger;
  lzf_axi_txn own;
  pulse_kind_e pulse_kinds[3] = '{PK_SET, PK_RESET, PK_PSET};

  move_setup(inst, 0, gap, 1);
  la_move = lzf_txn_slot_la(inst, gap - 1);
  source_row = lzf_txn_slot_row(inst, gap - 1);
  dest_row = lzf_txn_slot_row(inst, gap);
  preload_line(inst, la_move, random_line());
  preload_line(inst, la_trigger, random_line());
  mac_poke(inst, dest_row, lending_old_levels(inst, la_move));
  lending_lines(inst, 'h1000, 12);
  bring_up(inst);
  lending_set_pause_reads(inst, 4);
  read_reg(inst, LENDING_REG_PAUSE_COUNT, count_before);
  from = lending_log[inst].size();

  // The trigger's program makes the move due; the read of the moving line goes in at the move's
  // first pulse on the gap row, with reads of other lines behind it
  trigger = write_line(inst, 0, la_trigger, random_line());
  lending_wait_pulse(inst, dest_row, from, seen);
  if (!seen) begin
    report_error("pause_maint: no move pulse on the gap row");
    return;
  end
  own = read_line(inst, 1, la_move);
  lending_reader_open[inst] = 3;
  lending_reader_gap[inst] = 2;
  lending_reader_start(inst);
  wait_map_seq(inst, 1, "pause_maint move", moved);
  lending_reader_stop[inst] = 1'b1;
  axi[inst].wait_idle();
  lending_reader_open[inst] = 1;
  lending_reader_gap[inst] = 8;
  wait_quiet(inst);
  if (!moved) return;
  if (!trigger.done || trigger.bresp != RESP_OKAY) report_error("pause_maint: trigger write not OKAY");
  lzf_txn_gap_move(inst);
  expect_start_gap(inst, "pause_maint move");
  expect_read(own, model_line(inst, la_move), "pause_maint: read of the moving line");

  lending_spans(inst, from, spans);
  index = lending_find_span(spans, dest_row);
  if (index < 0) begin
    report_error("pause_maint: no program part on the gap row");
    return;
  end
  $display("pause_maint: move into row %0d: %0d commands, %0d reads lent (%s)", dest_row,
           spans[index].commands, spans[index].lent, lending_phase_text(spans[index]));
  if (spans[index].lent == 0) report_error("pause_maint: the move lent no read");
  else cover_hit("pause.move_lent");
  foreach (pulse_kinds[p]) begin
    if (spans[index].lent_phase[pulse_kinds[p]] == 0) begin
      report_error($sformatf("pause_maint: the move lent no read in its %s phase",
                             pulse_kinds[p].name()));
    end
  end
  if (lending_row_reads(inst, spans[index], source_row) == 0) begin
    report_error($sformatf("pause_maint: no read sense of the source row %0d inside the move",
                           source_row));
  end else begin
    cover_hit("pause.read_of_moving_line");
  end
  if (own.done && lending_cycle_of(own.start_ps) > spans[index].last_cycle) begin
    report_error("pause_maint: the read of the moving line waited for the end of the move");
  end
  lending_check_count(inst, count_before, spans, "pause_maint move");
  scan_map(inst, "pause_maint after the move");
endtask

// A line of slot whose odd error is a cell of level 10 sensed at 01 and whose even error is one
// other data cell, so that its in-place program needs SET, RESET and partial-SET pulses
task automatic lending_restore_line(input int inst, input int slot);
  line_t data = random_line();
  bit fmt = 1'(line_fmt(inst, slot));
  levels_t levels;
  int odd_cell = level10_cell(data, fmt);
  int even_cell;
  lzf_ref_encode(data, 8'h00, fmt, levels);
  do even_cell = $urandom % DATA_CELLS; while (even_cell == odd_cell);
  levels[2*odd_cell+:2] = 2'b01;
  levels[2*even_cell] = ~levels[2*even_cell];
  mac_poke(inst, line_row(inst, slot), levels);
  lzf_txn_preload(inst, slot, data, fmt, now_ps());
endtask

// Levels of an old line for the gap row, so that a save into it needs RESET pulses as well
function automatic levels_t lending_old_levels(input int inst, input int slot);
  levels_t levels;
  lzf_ref_encode(random_line(), 8'h00, 1'(line_fmt(inst, slot)), levels);
  return levels;
endfunction

task automatic lending_maint_rewrite(input int inst, output int restored);
  int slot = 3;
  int gap_row;
  int from;
  int count_before;
  int save;
  int restore;
  bit seen;
  bit reached;
  lending_span_t spans[$];
  lzf_axi_txn during_save;
  lzf_axi_txn held;
  lzf_axi_txn behind;
  string phase_names[LENDING_PHASES];

  restored = slot;

  phase_names[PK_RESET] = "RESET";
  phase_names[PK_SET] = "SET";
  phase_names[PK_PSET] = "partial-SET";
  phase_names[LENDING_PRE_READ] = "pre-read";
  scrub_config(inst, 4, 2);
  for (int s = 1; s < 10; s++) preload_line(inst, s, random_line());
  lending_restore_line(inst, slot);
  lending_lines(inst, 'h2000, 12);
  lzf_txn_map_hw_changed(inst);
  bring_up(inst);
  lending_set_pause_reads(inst, 4);
  read_reg(inst, LENDING_REG_PAUSE_COUNT, count_before);
  gap_row = lzf_txn_slot_row(inst, model_reg(inst, REG_GAP));
  mac_poke(inst, gap_row, lending_old_levels(inst, slot));
  from = lending_log[inst].size();
  maint_ctrl(inst, 1'b1, 1'b0);

  // Save of the slot: reads of other lines are kept waiting from the patrol's sense of the slot
  // on, so that every pause point lends, the save's pre-read included. The read of the line
  // goes in at the first pulse on the gap row.
  lending_wait_read_sense(inst, line_row(inst, slot), from, seen);
  if (!seen) begin
    report_error("pause_maint: the patrol did not sense the slot");
    return;
  end
  lending_reader_open[inst] = 3;
  lending_reader_gap[inst] = 2;
  lending_reader_start(inst);
  lending_wait_pulse(inst, gap_row, from, seen);
  if (!seen) begin
    lending_reader_stop[inst] = 1'b1;
    report_error("pause_maint: no save job");
    return;
  end
  during_save = read_line(inst, 1, slot);

  // Restore: once it has lent a read after a partial-SET pulse, a read of the line and one
  // behind it
  lending_wait_pause(inst, slot, from, seen, LENDING_LIMIT, PK_PSET);
  if (!seen) begin
    lending_reader_stop[inst] = 1'b1;
    report_error("pause_maint: the restore lent no read after a partial-SET pulse");
    return;
  end
  held = read_line(inst, 2, slot);
  behind = read_line(inst, 3, lending_lines_of[inst][0]);
  lending_expect_paused(inst, "pause_maint restore");
  wait_map_seq(inst, 2, "pause_maint restore", reached);
  lending_reader_stop[inst] = 1'b1;
  axi[inst].wait_idle();
  lending_reader_open[inst] = 1;
  lending_reader_gap[inst] = 8;
  scrub_settle(inst);
  if (!reached) return;
  expect_read(during_save, model_line(inst, slot), "pause_maint: read of the saved line");
  expect_read(held, model_line(inst, slot), "pause_maint: read of the restored line");

  lending_spans(inst, from, spans);
  save = lending_find_span(spans, gap_row);
  restore = save < 0 ? -1 : lending_find_span(spans, slot, spans[save].last_cycle);
  if (save < 0 || restore < 0) begin
    report_error("pause_maint: no program part of the save or of the restore");
    return;
  end
  $display("pause_maint: save into row %0d: %0d commands, %0d reads lent (%s)", gap_row,
           spans[save].commands, spans[save].lent, lending_phase_text(spans[save]));
  $display("pause_maint: restore of slot %0d: %0d commands, %0d reads lent (%s)", slot,
           spans[restore].commands, spans[restore].lent, lending_phase_text(spans[restore]));
  if (spans[save].lent == 0) report_error("pause_maint: the save lent no read");
  else cover_hit("pause.save_lent");
  if (spans[restore].lent == 0) report_error("pause_maint: the restore lent no read");
  else cover_hit("pause.restore_lent");
  foreach (phase_names[p]) begin
    if (spans[save].lent_phase[p] == 0) begin
      report_error($sformatf("pause_maint: the save lent no read in its %s phase", phase_names[p]));
    end
    if (spans[restore].lent_phase[p] == 0) begin
      report_error($sformatf("pause_maint: the restore lent no read in its %s phase", phase_names[p]));
    end
  end
  if (lending_row_reads(inst, spans[save], slot) == 0) begin
    report_error("pause_maint: the read of the saved line was not sensed from its slot during the save");
  end else begin
    cover_hit("pause.read_of_saved_line");
  end
  if (during_save.done && lending_cycle_of(during_save.start_ps) > spans[save].last_cycle) begin
    report_error("pause_maint: the read of the saved line waited for the end of the save");
  end
  if (lending_row_reads(inst, spans[restore], slot) != 0) begin
    report_error("pause_maint: a read sensed the slot under restore");
  end
  if (!held.done || lending_cycle_of(held.start_ps) <= spans[restore].last_cycle) begin
    report_error($sformatf("pause_maint: the read of the restored line was accepted at cycle %0d, the restore's last command was at %0d",
                           lending_cycle_of(held.start_ps), spans[restore].last_cycle));
  end else begin
    cover_hit("pause.read_of_restored_line_held");
  end
  if (!behind.done || lending_cycle_of(behind.start_ps) <= spans[restore].last_cycle) begin
    report_error("pause_maint: the AR behind the read of the restored line was accepted before the restore completed");
  end
  lending_check_count(inst, count_before, spans, "pause_maint rewrite");

  lending_held_restore(inst, gap_row, restored);
endtask

// Second rewrite on the same instance: a damaged slot ahead of the patrol, and a read of its line
// whose ARVALID rises during the restore's source sense of the gap row. The restore holds it
// through its pre-read and every pause point, and accepts it only after its last command.
task automatic lending_held_restore(input int inst, input int gap_row, output int restored);
  int slot = 0;
  int from;
  int pulse_at;
  int count_before;
  int save;
  int restore;
  bit seen;
  bit reached;
  longint unsigned rise = 0;
  lending_span_t spans[$];
  lzf_axi_txn held;

  // Past the last slot that the patrol has sensed
  foreach (lending_log[inst][k]) begin
    if (!lending_log[inst][k].pulse && !lending_log[inst][k].verify && lending_log[inst][k].row < 'h1000 &&
        lending_log[inst][k].row > slot) begin
      slot = lending_log[inst][k].row;
    end
  end
  slot += 3;
  restored = slot;
  damaged_line(inst, slot, 1, 1);
  read_reg(inst, LENDING_REG_PAUSE_COUNT, count_before);
  from = lending_log[inst].size();
  maint_ctrl(inst, 1'b1, 1'b0);

  lending_wait_pulse(inst, gap_row, from, seen);
  if (!seen) begin
    report_error($sformatf("pause_maint: no save job of slot %0d", slot));
    return;
  end
  pulse_at = lending_log[inst].size() - 1;
  lending_wait_read_sense(inst, gap_row, pulse_at, seen);
  if (!seen) begin
    report_error($sformatf("pause_maint: no restore of slot %0d read the gap row", slot));
    return;
  end
  held = read_line(inst, 4, slot);
  wait_map_seq(inst, 4, "pause_maint second restore", reached);
  axi[inst].wait_idle();
  scrub_settle(inst);
  if (!reached) return;
  expect_read(held, model_line(inst, slot), "pause_maint: read of the line held from the restore's start");

  lending_spans(inst, from, spans);
  save = lending_find_span(spans, gap_row);
  restore = save < 0 ? -1 : lending_find_span(spans, slot, spans[save].last_cycle);
  if (save < 0 || restore < 0) begin
    report_error($sformatf("pause_maint: no program part of the save or of the restore of slot %0d", slot));
    return;
  end
  $display("pause_maint: restore of slot %0d: %0d commands, %0d reads lent (%s)", slot,
           spans[restore].commands, spans[restore].lent, lending_phase_text(spans[restore]));
  foreach (lending_ars[inst][k]) begin
    if (lending_ars[inst][k].la == slot && lending_ars[inst][k].handshake >= spans[save].last_cycle) begin
      rise = lending_ars[inst][k].rise;
    end
  end
  if (rise == 0 || rise >= spans[restore].first_cycle) begin
    report_error($sformatf("pause_maint: the read of slot %0d rose at cycle %0d, not before the restore's pre-read at %0d",
                           slot, rise, spans[restore].first_cycle));
  end
  if (lending_row_reads(inst, spans[restore], slot) != 0) begin
    report_error($sformatf("pause_maint: a read sensed slot %0d under restore", slot));
  end
  if (!held.done || lending_cycle_of(held.start_ps) <= spans[restore].last_cycle) begin
    report_error($sformatf("pause_maint: the read of slot %0d was accepted at cycle %0d, the restore's last command was at %0d",
                           slot, lending_cycle_of(held.start_ps), spans[restore].last_cycle));
  end
  lending_check_count(inst, count_before, spans, "pause_maint second rewrite");
endtask

// Once the restore has completed, its line is read like any other: a read of it that fails
// decode climbs the ladder on its own row
task automatic lending_maint_restored_retry(input int inst, input int la);
  int row = line_row(inst, la);
  int steps;
  lzf_axi_txn txn;
  read_reg(inst, REG_LADDER_STEPS, steps);
  write_reg(inst, REG_LADDER_STEPS, 2);
  write_reg(inst, REG_LADDER0, (2 << 16) | (1 << 8) | 6'h3f);
  write_reg(inst, REG_LADDER0 + 4, (31 << 16) | (31 << 8) | 6'h2c);
  damage_line(inst, la, 2, 0);
  lzf_txn_mark_bad(inst, la, now_ps());
  watch_row[inst] = row;
  watch_row_refs[inst].delete();
  txn = read_line(inst, 4, la);
  axi[inst].wait_txn(txn);
  watch_row[inst] = -1;
  check_all_slverr(txn);
  if (watch_row_refs[inst].size() != 3) begin
    report_error($sformatf("pause_maint: uncorrectable read of the restored line sensed its row %0d times, expected 3",
                           watch_row_refs[inst].size()));
  end else if (watch_row_refs[inst][1] == watch_row_refs[inst][0]
               || watch_row_refs[inst][2] == watch_row_refs[inst][0]) begin
    report_error("pause_maint: a retry of the restored line sensed with the references of its first read");
  end
  write_reg(inst, REG_LADDER_STEPS, steps);
endtask

// The last line restored on instance 1 is the one that REWRITE still names
task automatic test_pause_maint();
  int restored;
  fork
    lending_maint_move(0);
    lending_maint_rewrite(1, restored);
  join
  lending_maint_restored_retry(1, restored);
endtask

// pause_tight_budget: both controllers program whole lines against a budget of 6 units (one
// RESET cell at a time, so each waits for the other's grant), while clean reads of other lines
// come one at a time at random times. A read whose ARVALID rises in a program part is accepted
// within max(tSENSE + W + 2, 3 tSENSE + 16) cycles and its first beat follows within tSENSE+5.
// Reads are lent while a request waits for its grant and while a grant is held, the request
// stays up between the pulse groups of one round across those reads, and every program
// completes.

int lending_waiting_total;
int lending_held_total;

task automatic lending_budget_instance(input int inst, input int programs, output int in_span,
                                    output longint worst);
  int lines[$];
  int waiting = 0;
  int held = 0;
  int from;
  int ar_from;
  int bound;
  int width;
  longint wait_cycles_ar;
  lending_span_t spans[$];
  lzf_axi_txn writes[$];

  for (int k = 0; k < 6; k++) begin
    lines.push_back('h300 + 7 * k + inst);
    preload_line(inst, lines[k], random_line());
  end
  lending_lines(inst, 'h3000, 10);
  bring_up(inst);
  lending_set_pause_reads(inst, 4);
  lending_reader_open[inst] = 1;
  lending_reader_gap[inst] = 40;
  from = lending_log[inst].size();
  ar_from = lending_ars[inst].size();
  lending_reader_start(inst);
  for (int k = 0; k < programs; k++) begin
    int open;
    do begin
      open = 0;
      foreach (writes[m]) if (!writes[m].done) open++;
      if (open >= 2) @(posedge clk);
    end while (open >= 2);
    writes.push_back(write_line(inst, k % 4, lines[k%lines.size()], random_line()));
  end
  foreach (writes[k]) begin
    axi[inst].wait_txn(writes[k], 4 * LENDING_LIMIT);
    if (!writes[k].done || writes[k].bresp != RESP_OKAY) begin
      report_error($sformatf("pause_tight_budget: instance %0d: program %0d not completed OKAY", inst, k));
    end
  end
  lending_reader_stop[inst] = 1'b1;
  axi[inst].wait_idle();

  // Acceptance of reads that arrived in a program part
  width = 24;
  bound = t_sense + width + 2 > 3 * t_sense + 16 ? t_sense + width + 2 : 3 * t_sense + 16;
  lending_spans(inst, from, spans);
  in_span = 0;
  worst = 0;
  for (int k = ar_from; k < lending_ars[inst].size(); k++) begin
    foreach (spans[s]) begin
      if (lending_ars[inst][k].rise < spans[s].first_cycle ||
          lending_ars[inst][k].rise > spans[s].last_cycle + t_sense) begin
        continue;
      end
      in_span++;
      wait_cycles_ar = longint'(lending_ars[inst][k].handshake - lending_ars[inst][k].rise);
      if (wait_cycles_ar > worst) worst = wait_cycles_ar;
      if (wait_cycles_ar > bound) begin
        report_error($sformatf("pause_tight_budget: instance %0d: AR of line 0x%04x waited %0d cycles from cycle %0d, bound %0d",
                               inst, lending_ars[inst][k].la, wait_cycles_ar, lending_ars[inst][k].rise,
                               bound));
      end
      break;
    end
  end
  foreach (lending_reader_txns[inst][k]) begin
    lzf_axi_txn txn = lending_reader_txns[inst][k];
    longint latency;
    if (!txn.done) continue;
    latency = longint'(lending_cycle_of(txn.first_beat_ps)) - longint'(lending_cycle_of(txn.start_ps));
    if (latency > t_sense + 5) begin
      report_error($sformatf("pause_tight_budget: instance %0d: first beat %0d cycles after the AR handshake",
                             inst, latency));
    end
  end

  // The request stays up between two pulse groups of one round, with no verify between them
  foreach (spans[s]) begin
    int previous = -1;
    int reads_between = 0;
    for (int k = spans[s].first; k <= spans[s].last; k++) begin
      lending_cmd_t entry = lending_log[inst][k];
      if (entry.verify) previous = -1;
      if (!entry.pulse) begin
        if (!entry.verify && previous >= 0) reads_between++;
        continue;
      end
      if (previous >= 0 && lending_log[inst][previous].kind == entry.kind) begin
        foreach (lending_request_falls[inst][f]) begin
          if (lending_request_falls[inst][f] > lending_log[inst][previous].cycle &&
              lending_request_falls[inst][f] < entry.cycle) begin
            report_error($sformatf("pause_tight_budget: instance %0d: request fell at cycle %0d between two pulses of kind %0d",
                                   inst, lending_request_falls[inst][f], entry.kind));
            break;
          end
        end
        if (reads_between > 0) cover_hit("pause.request_held_through_reads");
      end
      previous = k;
      reads_between = 0;
    end
  end
  foreach (spans[s]) begin
    waiting += spans[s].lent_waiting;
    held += spans[s].lent_held;
  end
  lending_waiting_total += waiting;
  lending_held_total += held;
  $display("pause_tight_budget: instance %0d: %0d programs, %0d reads lent (%0d in a grant wait, %0d with the grant held), %0d reads arrived in a program part, longest AR wait %0d cycles (bound %0d)",
           inst, programs, lending_total(spans), waiting, held, in_span, worst, bound);
endtask

task automatic test_pause_tight_budget();
  int programs = 16;
  int in_span[INSTANCES];
  longint worst[INSTANCES];
  void'($value$plusargs("OPS=%d", programs));
  set_budget(6);
  fork
    lending_budget_instance(0, programs, in_span[0], worst[0]);
    lending_budget_instance(1, programs, in_span[1], worst[1]);
  join
  $display("pause_tight_budget: peak %0d units in flight against a budget of %0d, longest AR waits %0d and %0d",
           current_peak, budget_units, worst[0], worst[1]);
  if (in_span[0] + in_span[1] < 40) begin
    report_error($sformatf("pause_tight_budget: only %0d reads arrived in a program part",
                           in_span[0] + in_span[1]));
  end
  if (lending_waiting_total == 0) report_error("pause_tight_budget: no read was lent during a grant wait");
  else cover_hit("pause.lent_in_grant_wait");
  if (lending_held_total == 0) report_error("pause_tight_budget: no read was lent with the grant held");
  else cover_hit("pause.lent_with_grant_held");
  if (u_budget.errors() != 0) report_error("pause_tight_budget: the budget model found violations");
endtask

// pause_progress: a saturating stream of clean reads (eight outstanding, no gap) on both
// controllers while each programs lines on rows with stuck cells, so that every program runs
// its full rounds, flips and writes again. Before each verify sense of a job at most PAUSE_READS
// reads are lent (4 on instance 0, 8 on instance 1), and every program completes within its own
// command time, the lent reads, its grant waits and LENDING_DECISION_CYCLES per command.

int lending_progress_lent;

task automatic lending_progress_instance(input int inst, input int programs, input int pause_reads);
  int lines[$];
  int la;
  int row;
  int fmt;
  int from;
  int index;
  int flags;
  int odd_bits;
  int even_bits;
  int ties;
  int widths[3];
  longint own;
  longint span_cycles;
  longint waits;
  longint extra;
  longint worst_extra = 0;
  int worst_between = 0;
  line_t data;
  lending_span_t spans[$];
  lzf_axi_txn txn;

  g_inst[0].u_macro.set_overshoot(0.0);
  g_inst[1].u_macro.set_overshoot(0.0);
  write_reg(inst, REG_PV_LIMITS, 'h0844 | (1 << 12) | (4 << 16));
  write_reg(inst, REG_REGION0 + 4 * 1, 1);
  for (int k = 0; k < 6; k++) begin
    la = (k % 2 == 0 ? 'h100 : 'h500) + 17 * k + inst;
    lines.push_back(la);
    row = line_row(inst, la);
    fmt = line_fmt(inst, la);
    if (!flip_random_map(inst, row, fmt, data)) data = random_line();
    flip_shadow[inst][la] = data;
    flip_preload(inst, la, data);
  end
  lending_lines(inst, 'h4000, 16);
  bring_up(inst);
  lending_set_pause_reads(inst, pause_reads);
  widths[PK_RESET] = 4;
  widths[PK_SET] = 24;
  widths[PK_PSET] = 8;
  lending_reader_open[inst] = 8;
  lending_reader_gap[inst] = 0;
  lending_reader_start(inst);
  wait_cycles(50);

  for (int k = 0; k < programs; k++) begin
    la = lines[k%lines.size()];
    row = line_row(inst, la);
    fmt = line_fmt(inst, la);
    for (int tries = 0; tries < 500; tries++) begin
      data = flip_constrained_line(inst, row);
      flip_expect(inst, row, data, fmt, flags, odd_bits, even_bits, ties);
      if (within_code(fmt, odd_bits, even_bits)) break;
    end
    from = lending_log[inst].size();
    txn = write_line(inst, k % 4, la, data);
    axi[inst].wait_txn(txn, LENDING_LIMIT);
    if (!txn.done) begin
      report_error($sformatf("pause_progress: instance %0d: program %0d of line 0x%04x did not complete in %0d cycles",
                             inst, k, la, LENDING_LIMIT));
      break;
    end
    if (txn.bresp != RESP_OKAY) begin
      report_error($sformatf("pause_progress: instance %0d: program of line 0x%04x got B %0d", inst,
                             la, txn.bresp));
    end
    flip_shadow[inst][la] = data;

    // The job's time against its own commands, the lent reads and the grant waits
    lending_spans(inst, from, spans);
    index = lending_find_span(spans, row);
    if (index < 0) begin
      report_error($sformatf("pause_progress: instance %0d: no program part on row %0d", inst, row));
      continue;
    end
    own = 0;
    for (int c = spans[index].first; c <= spans[index].last; c++) begin
      lending_cmd_t entry = lending_log[inst][c];
      if (entry.pulse) own += widths[entry.kind] + 2;
      else if (entry.verify) own += t_sense + 1;
    end
    span_cycles = longint'(spans[index].last_cycle - spans[index].first_cycle) + t_sense + 1;
    waits = longint'(lending_log[inst][spans[index].last].wait_count -
                     lending_log[inst][spans[index].first].wait_count);
    extra = span_cycles - own - spans[index].lent * (t_sense + 1) - waits;
    if (extra > worst_extra) worst_extra = extra;
    if (spans[index].most_between > worst_between) worst_between = spans[index].most_between;
    lending_progress_lent += spans[index].lent;
    if (spans[index].most_between > pause_reads) begin
      report_error($sformatf("pause_progress: instance %0d: %0d reads lent before a verify of the program of line 0x%04x, PAUSE_READS %0d",
                             inst, spans[index].most_between, la, pause_reads));
    end
    if (extra > LENDING_DECISION_CYCLES * spans[index].commands) begin
      report_error($sformatf("pause_progress: instance %0d: program of line 0x%04x took %0d cycles, %0d more than its %0d commands, %0d lent reads and %0d grant-wait cycles",
                             inst, la, span_cycles, extra, spans[index].commands,
                             spans[index].lent, waits));
    end
    if (k < 3 || k == programs - 1) begin
      $display("pause_progress: instance %0d program %0d: %0d commands, %0d cycles, %0d reads lent, at most %0d before a verify and %0d before a pulse",
               inst, k, spans[index].commands, span_cycles, spans[index].lent,
               spans[index].most_between, spans[index].most_before_pulse);
    end
  end
  lending_reader_stop[inst] = 1'b1;
  axi[inst].wait_idle();
  $display("pause_progress: instance %0d: PAUSE_READS %0d, most reads before a verify %0d, largest own decision time of a program %0d cycles",
           inst, pause_reads, worst_between, worst_extra);
endtask

task automatic test_pause_progress();
  int programs = 12;
  longint unsigned since;
  bit done[INSTANCES];
  void'($value$plusargs("OPS=%d", programs));
  fork
    begin
      lending_progress_instance(0, programs, 4);
      done[0] = 1'b1;
    end
    begin
      lending_progress_instance(1, programs, 8);
      done[1] = 1'b1;
    end
    begin
      // Cycle watchdog over the whole run
      since = cycle;
      while (!(done[0] && done[1])) begin
        @(posedge clk);
        if (cycle - since == 40 * LENDING_LIMIT) begin
          report_error("pause_progress: programs still open after the watchdog limit");
          finish_test();
        end
      end
    end
  join
  if (lending_progress_lent == 0) report_error("pause_progress: no read was lent");
  else cover_hit("pause.progress_under_stream");
endtask

// pause_sleep: SLEEP_EN and PD_EN are set while a job is paused for a read: a gap move and a
// host program on instance 0, a patrol save and a restore on instance 1. Power-down waits for
// the job (and for the restore that a save makes ready), its B and SLEEP_IDLE quiet cycles, the
// macro then gets no command, and the block wakes to read the lines back.

// A job that ends without a B response still runs after its last command, for the decode of its
// verify and its completion, which the job tail allows for
task automatic lending_sleep_check(input int inst, input int row, input int from, input string what,
                                   input bit expect_lent = 1'b1, input int job_tail = 0);
  bit seen;
  int index;
  lending_span_t spans[$];
  pwr_wait_down(inst, 20000, what, seen);
  if (!seen) return;
  lending_spans(inst, from, spans);
  index = lending_find_span(spans, row);
  if (index < 0) begin
    report_error($sformatf("instance %0d: %s: no program part on row %0d", inst, what, row));
    return;
  end
  $display("%s: instance %0d: job's last command at %0d, last activity %0d, power-down at %0d",
           what, inst, spans[index].last_cycle, pwr_last_busy[inst], pwr_down_rise[inst]);
  if (pwr_down_rise[inst] <= spans[index].last_cycle + t_sense) begin
    report_error($sformatf("instance %0d: %s: power-down at cycle %0d, before the job's last verify at %0d had returned",
                           inst, what, pwr_down_rise[inst], spans[index].last_cycle));
  end
  if (pwr_down_rise[inst] > pwr_last_busy[inst] + pwr_sleep_idle[inst] + PWR_ENTRY_SLACK + job_tail) begin
    report_error($sformatf("instance %0d: %s: power-down %0d cycles after the last activity, SLEEP_IDLE %0d",
                           inst, what, pwr_down_rise[inst] - pwr_last_busy[inst],
                           pwr_sleep_idle[inst]));
  end
  if (expect_lent && spans[index].lent == 0) begin
    report_error($sformatf("instance %0d: %s: the job lent no read", inst, what));
  end
endtask

// Sleep requested in the pause that follows a pulse on the row
task automatic lending_sleep_in_pause(input int inst, input int row, input int from,
                                   input string what, output bit seen);
  lending_wait_pulse(inst, row, from, seen);
  if (!seen) begin
    report_error($sformatf("instance %0d: %s: no pulse on row %0d", inst, what, row));
    return;
  end
  lending_reader_start(inst);
  lending_wait_pause(inst, row, from, seen);
  if (!seen) begin
    lending_reader_stop[inst] = 1'b1;
    report_error($sformatf("instance %0d: %s: no read lent after a pulse", inst, what));
    return;
  end
  lending_expect_paused(inst, what);
  pwr_set_ctrl(inst, 1'b1, 1'b1);
  lending_reader_stop[inst] = 1'b1;
  cover_hit("pause.sleep_request_in_pause");
endtask

task automatic lending_sleep_move_host(input int inst);
  int gap = 500;
  int la_trigger = 'h58;
  int la_move;
  int la_host = 'h70;
  int dest_row;
  int from;
  bit seen;
  bit moved;
  line_t data = random_line();
  lzf_axi_txn trigger;
  lzf_axi_txn write;

  move_setup(inst, 0, gap, 1);
  la_move = lzf_txn_slot_la(inst, gap - 1);
  dest_row = lzf_txn_slot_row(inst, gap);
  preload_line(inst, la_move, random_line());
  preload_line(inst, la_trigger, random_line());
  preload_line(inst, la_host, random_line());
  lending_lines(inst, 'h1000, 12);
  bring_up(inst);
  lending_set_pause_reads(inst, 4);
  pwr_set_sleep_idle(inst, 32);

  // Gap move
  from = lending_log[inst].size();
  trigger = write_line(inst, 0, la_trigger, random_line());
  lending_sleep_in_pause(inst, dest_row, from, "pause_sleep move", seen);
  if (!seen) return;
  wait_map_seq(inst, 1, "pause_sleep move", moved);
  lending_sleep_check(inst, dest_row, from, "pause_sleep move", 1'b1, t_sense + 13);
  pwr_set_ctrl(inst, 1'b0, 1'b0);
  wait_quiet(inst);
  if (!moved) return;
  lzf_txn_gap_move(inst);
  expect_start_gap(inst, "pause_sleep move");
  read_expect(inst, 1, la_move, model_line(inst, la_move), "pause_sleep: moved line");

  // Host program, with moves off from here on
  write_reg(inst, REG_WEAR, 0);
  from = lending_log[inst].size();
  write = write_line(inst, 2, la_host, data);
  lending_sleep_in_pause(inst, line_row(inst, la_host), from, "pause_sleep host program", seen);
  if (!seen) return;
  axi[inst].wait_txn(write, LENDING_LIMIT);
  if (!write.done || write.bresp != RESP_OKAY) report_error("pause_sleep: host program not OKAY");
  lending_sleep_check(inst, line_row(inst, la_host), from, "pause_sleep host program");
  pwr_set_ctrl(inst, 1'b0, 1'b0);
  wait_quiet(inst);
  read_expect(inst, 3, la_host, data, "pause_sleep: programmed line");
endtask

task automatic lending_sleep_rewrite(input int inst);
  int gap_row;
  int from;
  bit seen;
  bit reached;

  scrub_config(inst, 4, 2);
  for (int s = 1; s < 10; s++) preload_line(inst, s, random_line());
  damaged_line(inst, 3, 1, 1);
  damaged_line(inst, 6, 1, 1);
  lending_lines(inst, 'h2000, 12);
  lzf_txn_map_hw_changed(inst);
  bring_up(inst);
  lending_set_pause_reads(inst, 4);
  pwr_set_sleep_idle(inst, 32);
  gap_row = lzf_txn_slot_row(inst, model_reg(inst, REG_GAP));

  // Save of slot 3: the restore runs before the block sleeps
  from = lending_log[inst].size();
  maint_ctrl(inst, 1'b1, 1'b0);
  lending_sleep_in_pause(inst, gap_row, from, "pause_sleep save", seen);
  if (!seen) return;
  wait_map_seq(inst, 2, "pause_sleep save and restore", reached);
  lending_sleep_check(inst, gap_row, from, "pause_sleep save", 1'b1, t_sense + 13);
  lending_sleep_check(inst, 3, from, "pause_sleep restore after the save", 1'b0, t_sense + 13);
  expect_reg(inst, REG_REWRITE, 32'h8000_0000, 0, "pause_sleep: REWRITE.VALID asleep after the save");

  // Restore of slot 6, paused for reads that began in its save
  from = lending_log[inst].size();
  pwr_set_ctrl(inst, 1'b0, 1'b0, 1'b0);
  lending_wait_pulse(inst, gap_row, from, seen);
  if (!seen) begin
    report_error("pause_sleep: no save job of slot 6");
    return;
  end
  lending_reader_start(inst);
  lending_wait_pause(inst, 6, from, seen);
  if (!seen) begin
    lending_reader_stop[inst] = 1'b1;
    report_error("pause_sleep: the restore of slot 6 lent no read after a pulse");
    return;
  end
  lending_expect_paused(inst, "pause_sleep restore");
  pwr_set_ctrl(inst, 1'b1, 1'b1);
  lending_reader_stop[inst] = 1'b1;
  cover_hit("pause.sleep_request_in_pause");
  wait_map_seq(inst, 4, "pause_sleep restore", reached);
  lending_sleep_check(inst, 6, from, "pause_sleep restore", 1'b1, t_sense + 13);
  expect_reg(inst, REG_REWRITE, 32'h8000_0000, 0, "pause_sleep: REWRITE.VALID asleep after the restore");
  pwr_set_ctrl(inst, 1'b0, 1'b0);
  scrub_settle(inst);
  for (int s = 1; s < 10; s++) read_expect(inst, s % 4, s, model_line(inst, s), "pause_sleep: line read back");
endtask

task automatic test_pause_sleep();
  fork
    lending_sleep_move_host(0);
    lending_sleep_rewrite(1);
  join
endtask

// pause_reset: a reset while a job is paused for a read. A gap move and a host program on
// instance 0: the move loses nothing (GAP stays, the line reads from its old slot), the host
// program sends no B. A patrol save and a restore on instance 1 (MAP_SYNC set): the save loses
// nothing, and the restore is finished from the saved REWRITE record before any other use of
// the macro.

task automatic lending_reset_in_pause(input int inst, input int row, input int from,
                                   input string what, output bit seen);
  lending_wait_pause(inst, row, from, seen);
  lending_reader_stop[inst] = 1'b1;
  if (!seen) begin
    report_error($sformatf("instance %0d: %s: no read lent after a pulse", inst, what));
    return;
  end
  cover_hit("pause.reset_in_pause");
  maint_reset(inst);
endtask

task automatic lending_reset_move_host(input int inst);
  int gap = 700;
  int la_trigger = 'h58;
  int la_move;
  int la_host = 'h70;
  int dest_row;
  int from;
  bit seen;
  line_t data = random_line();
  lzf_axi_txn trigger;
  lzf_axi_txn write;
  lzf_axi_txn again;

  move_setup(inst, 0, gap, 1);
  la_move = lzf_txn_slot_la(inst, gap - 1);
  dest_row = lzf_txn_slot_row(inst, gap);
  preload_line(inst, la_move, random_line());
  preload_line(inst, la_trigger, random_line());
  preload_line(inst, la_host, random_line());
  lending_lines(inst, 'h1000, 12);
  save_map(inst);
  bring_up(inst);
  lending_set_pause_reads(inst, 4);

  // Reset in the move
  from = lending_log[inst].size();
  trigger = write_line(inst, 0, la_trigger, random_line());
  lending_wait_pulse(inst, dest_row, from, seen);
  if (!seen) begin
    report_error("pause_reset: no move pulse on the gap row");
    return;
  end
  lending_reader_start(inst);
  lending_reset_in_pause(inst, dest_row, from, "pause_reset move", seen);
  if (!seen) return;
  if (!trigger.done || trigger.bresp != RESP_OKAY) report_error("pause_reset: trigger write not OKAY");
  gap_interval[inst] = 0;
  restore_map(inst);
  bring_up(inst);
  lending_set_pause_reads(inst, 4);
  expect_reg(inst, REG_MAP_SEQ, -1, 0, "pause_reset: MAP_SEQ after the reset in the move");
  expect_start_gap(inst, "pause_reset: map after the reset in the move");
  read_expect(inst, 1, la_move, model_line(inst, la_move), "pause_reset: line of the cut move");
  read_expect(inst, 2, la_trigger, model_line(inst, la_trigger), "pause_reset: trigger line");
  scan_map(inst, "pause_reset after the reset in the move");

  // Reset in a host program: no B, and the line is written again whole
  from = lending_log[inst].size();
  write = write_line(inst, 3, la_host, data);
  lending_wait_pulse(inst, line_row(inst, la_host), from, seen);
  if (!seen) begin
    report_error("pause_reset: no pulse of the host program");
    return;
  end
  lending_reader_start(inst);
  lending_reset_in_pause(inst, line_row(inst, la_host), from, "pause_reset host program", seen);
  if (!seen) return;
  if (write.done) report_error("pause_reset: the host program cut by the reset sent B");
  if (!write.aborted) report_error("pause_reset: the host program was not ended by the reset");
  restore_map(inst);
  bring_up(inst);
  wait_cycles(200);
  if (write.done) report_error("pause_reset: B after the reset for the cut host program");
  data = random_line();
  again = write_line(inst, 3, la_host, data);
  axi[inst].wait_txn(again, LENDING_LIMIT);
  if (!again.done || again.bresp != RESP_OKAY) report_error("pause_reset: program after the reset not OKAY");
  read_expect(inst, 4, la_host, data, "pause_reset: line written again after the reset");
endtask

task automatic lending_reset_rewrite(input int inst);
  int slot = 3;
  int gap_row;
  int from;
  bit seen;
  bit reached;
  bit uncorr;
  bit fmt;

  map_sync[inst] = 1'b1;
  maint_log_on[inst] = 1'b1;
  scrub_config(inst, 4, 2);
  for (int s = 1; s < 10; s++) preload_line(inst, s, random_line());
  damaged_line(inst, slot, 1, 1);
  lending_lines(inst, 'h2000, 12);
  lzf_txn_map_hw_changed(inst);
  save_map(inst);
  write_reg(inst, REG_IRQ_ENABLE, 1 << IRQ_MAP_CHANGE);
  bring_up(inst);
  lending_set_pause_reads(inst, 4);
  gap_row = lzf_txn_slot_row(inst, model_reg(inst, REG_GAP));

  // Reset in the save: nothing changed, the patrol starts again at slot 0
  from = lending_log[inst].size();
  maint_ctrl(inst, 1'b1, 1'b0);
  lending_wait_pulse(inst, gap_row, from, seen);
  if (!seen) begin
    report_error("pause_reset: no save job");
    return;
  end
  lending_reader_start(inst);
  lending_reset_in_pause(inst, gap_row, from, "pause_reset save", seen);
  if (!seen) return;
  restore_map(inst);
  lzf_txn_map_hw_changed(inst);
  write_reg(inst, REG_IRQ_ENABLE, 1 << IRQ_MAP_CHANGE);
  scrub_config(inst, 4, 2);
  bring_up(inst);
  lending_set_pause_reads(inst, 4);
  expect_reg(inst, REG_REWRITE, -1, 0, "pause_reset: REWRITE after the reset in the save");
  read_expect(inst, 1, slot, model_line(inst, slot), "pause_reset: line of the cut save");

  // The patrol saves the slot again; software saves the map with its REWRITE record, and the
  // restore that MAP_ACK releases is reset in a pause
  maint_ctrl(inst, 1'b1, 1'b0);
  wait_map_seq(inst, 1, "pause_reset: save after the reset", reached);
  if (!reached) return;
  maint_ctrl(inst, 1'b1, 1'b1);
  expect_reg(inst, REG_REWRITE, -1, 32'h8000_0000 | slot, "pause_reset: REWRITE after the save");
  save_map(inst);
  from = lending_log[inst].size();
  lending_reader_start(inst);
  wait_cycles(20);
  write_reg(inst, REG_MAP_ACK, 1);
  lending_reset_in_pause(inst, slot, from, "pause_reset restore", seen);
  if (!seen) return;
  restore_and_rewrite(inst, slot, 5, "pause_reset restore");
  if (corrected_bits(inst, slot, 1'b0, uncorr, fmt) != 0 || uncorr) begin
    report_error("pause_reset: the restored slot does not read clean");
  end
  read_expect(inst, 1, slot, model_line(inst, slot), "pause_reset: restored line");
endtask

task automatic test_pause_reset();
  fork
    lending_reset_move_host(0);
    lending_reset_rewrite(1);
  join
endtask

// rand_pause: random traffic on both controllers with lending on, gap moves and MAP_SYNC on
// instance 0 and the patrol refreshing damaged lines on instance 1, and PAUSE_READS written to
// a random value from 0 to 8 at random times. The reference model checks every response. A job
// that ran wholly under PAUSE_READS 0 lent no read, and one under PAUSE_READS n lent at most n
// before each of its verify senses.

task automatic lending_setting_changer(input int inst);
  while (!traffic_stop[inst]) begin
    wait_cycles(300 + $urandom % 3000);
    if (traffic_stop[inst]) break;

    // The map keeper shares the register port
    keeper_pause[inst] = 1'b1;
    while (keeper_busy[inst]) @(posedge clk);
    @(posedge clk);
    lending_set_pause_reads(inst, $urandom % 9);
    keeper_pause[inst] = 1'b0;
  end
endtask

task automatic lending_rand_check(input int inst);
  lending_span_t spans[$];
  int setting;
  int off_spans = 0;
  int checked = 0;
  lending_spans(inst, 0, spans);
  foreach (spans[k]) begin
    setting = lending_setting_over(inst, spans[k]);
    if (setting < 0) continue;
    checked++;
    if (setting == 0) begin
      off_spans++;
      if (spans[k].lent != 0) begin
        report_error($sformatf("rand_pause: instance %0d: job on row %0d lent %0d reads with PAUSE_READS 0",
                               inst, spans[k].row, spans[k].lent));
      end
    end else if (spans[k].most_between > setting) begin
      report_error($sformatf("rand_pause: instance %0d: job on row %0d at cycle %0d lent %0d reads before a verify, PAUSE_READS %0d",
                             inst, spans[k].row, spans[k].first_cycle, spans[k].most_between,
                             setting));
    end
  end
  $display("rand_pause: instance %0d: %0d job spans, %0d checked against one setting (%0d with lending off), %0d reads lent, %0d PAUSE_READS writes",
           inst, spans.size(), checked, off_spans, lending_total(spans),
           lending_setting_cycle[inst].size());
  if (lending_total(spans) == 0) report_error($sformatf("rand_pause: instance %0d: no read lent", inst));
  if (off_spans == 0) begin
    report_error($sformatf("rand_pause: instance %0d: no job ran wholly with lending off", inst));
  end else begin
    cover_hit("pause.job_with_lending_off");
  end
endtask

task automatic test_rand_pause();
  int ops = 500;
  void'($value$plusargs("OPS=%d", ops));

  // Instance 0: moves every few programs, software keeps the map
  gap_interval[0] = 4 + $urandom % 4;
  map_sync[0] = 1'b1;
  make_line_set(0, 8);
  write_reg(0, REG_IRQ_ENABLE, 1 << IRQ_MAP_CHANGE);
  bring_up(0);

  // Instance 1: patrol with refresh over two damaged lines of its set
  scrub_config(1, 8, 1);
  make_line_set(1, 8);
  damaged_line(1, traffic_lines[1][0], 0, 1);
  damaged_line(1, traffic_lines[1][4], 1, 0);
  lzf_txn_map_hw_changed(1);
  bring_up(1);
  maint_ctrl(1, 1'b1, 1'b0);

  for (int i = 0; i < INSTANCES; i++) begin
    lending_set_pause_reads(i, 1 + $urandom % 8);
    axi[i].r_ready_percent = 80;
    axi[i].b_ready_percent = 80;
  end
  fork
    map_keeper(0);
    lending_setting_changer(0);
    lending_setting_changer(1);
    begin
      fork
        traffic(0, ops);
        begin
          wait_cycles(1500);
          for (int chunk = 0; chunk < 4; chunk++) begin
            traffic(1, ops / 4);
            axi[1].wait_idle();
            wait_cycles(300 + $urandom % 300);
          end
        end
      join
      axi[0].wait_idle();
      axi[1].wait_idle();
      traffic_stop[0] = 1'b1;
      traffic_stop[1] = 1'b1;
      keeper_stop = 1'b1;
    end
  join
  scrub_settle(1);
  wait_quiet(0);
  for (int i = 0; i < INSTANCES; i++) lending_rand_check(i);
  begin
    int seq;
    read_reg(1, REG_MAP_SEQ, seq);
    $display("rand_pause: instance 1: %0d map changes by the patrol", seq);
    if (seq < 2) report_error("rand_pause: instance 1: no refresh during the traffic");
  end
endtask

`LZF_TOP_TEST(pause_maint, test_pause_maint())
`LZF_TOP_TEST(pause_tight_budget, test_pause_tight_budget())
`LZF_TOP_TEST(pause_progress, test_pause_progress())
`LZF_TOP_TEST(pause_sleep, test_pause_sleep())
`LZF_TOP_TEST(pause_reset, test_pause_reset())
`LZF_TOP_TEST(rand_pause, test_rand_pause())
