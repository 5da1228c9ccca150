// Top-level write-pausing tests, included in tb_top

localparam int REG_PAUSE_COUNT = 'h428;
localparam int STATUS_PAUSED = 'h4;
localparam int ARB_PAUSE_SHIFT = 8;
localparam int ARB_READ_RUN_LIMIT = 8;
localparam int PAUSE_READS_RESET = 4;

// Lines of these tests: reads go to a preloaded pool that is never written,
// and every program takes a fresh line from its own range
localparam int LEND_READ_BASE = 'h2000;
localparam int LEND_READ_LINES = 64;
localparam int LEND_WRITE_BASE = 'h1000;

// Lent-read tracker of instance 0

typedef enum int {
  LEND_PREREAD,
  LEND_SET,
  LEND_RESET,
  LEND_PSET,
  LEND_SECOND,
  LEND_SPARE,
  LEND_KINDS
} lend_kind_e;

typedef struct {
  longint unsigned cycle;
  int row;
  bit retry;
  bit grant_wait;
  int since_command;
  bit [LEND_KINDS-1:0] kinds;
} lend_read_t;

typedef struct {
  longint unsigned rise;
  longint unsigned wait_cycles;
} lend_ar_t;

// Watched host program: the row of its current write, whether its program
// part has begun, and the state of the write as the port shows it
bit lend_watch;
bit lend_ended;
int lend_row;
bit lend_source_seen;
bit lend_program;
bit lend_in_pair;
bit lend_pulsed;
bit lend_late_pulse;
bit lend_second;
bit lend_on_spare;
pulse_kind_e lend_last_kind;
longint unsigned lend_first_cycle;
longint unsigned lend_preread_cycle;
longint unsigned lend_last_cycle;
int lend_job_commands;
bit lend_grant_wait;
bit lend_last_was_pulse;
bit lend_request_fell;
int unsigned lend_kept_pauses;
int unsigned lend_over_count_in_build;

// Limit that lent reads must keep, from the given cycle on
int lend_limit = PAUSE_READS_RESET;
longint unsigned lend_limit_cycle;

// Read senses since the job's last command, confirmed as lent by its next one
lend_read_t lend_pending[$];
lend_read_t lend_confirmed[$];
int unsigned lend_counts[LEND_KINDS];
int unsigned lend_total;
int unsigned lend_retries;
int unsigned lend_job_lent;
bit lend_paused_seen;

// Program parts of finished jobs (first and last command cycles) and every
// AR wait from ARVALID rising to the handshake
longint unsigned lend_window_begin[$];
longint unsigned lend_window_end[$];
longint unsigned lend_job_begin[$];
lend_ar_t lend_ars[$];
int unsigned lend_ar_in_program;
bit lend_ar_waiting;
longint unsigned lend_ar_rise;

int lend_next_line;
int lend_spares_used;
int unsigned lend_jobs_second;
int unsigned lend_jobs_spare;
bit lend_job_second;
bit lend_job_spare;

function automatic string lend_kind_name(input int kind);
  case (kind)
    LEND_PREREAD: return "pre-read";
    LEND_SET: return "SET";
    LEND_RESET: return "RESET";
    LEND_PSET: return "partial-SET";
    LEND_SECOND: return "second write";
    default: return "spare rerun";
  endcase
endfunction

function automatic void lend_clear();
  lend_port_checks = 1'b1;
  lend_kept_pauses = 0;
  lend_pending.delete();
  lend_confirmed.delete();
  foreach (lend_counts[k]) lend_counts[k] = 0;
  lend_total = 0;
  lend_retries = 0;
  lend_window_begin.delete();
  lend_window_end.delete();
  lend_job_begin.delete();
  lend_ars.delete();
  lend_ar_in_program = 0;
  lend_jobs_second = 0;
  lend_jobs_spare = 0;
  lend_over_count_in_build = 0;
endfunction

function automatic void lend_watch_start(input int row);
  lend_watch = 1'b1;
  lend_ended = 1'b0;
  lend_row = row;
  lend_source_seen = 1'b0;
  lend_program = 1'b0;
  lend_in_pair = 1'b0;
  lend_pulsed = 1'b0;
  lend_late_pulse = 1'b0;
  lend_second = 1'b0;
  lend_on_spare = row >= SPARE_BASE;
  lend_job_commands = 0;
  lend_job_lent = 0;
  lend_last_was_pulse = 1'b0;
  lend_request_fell = 1'b0;
  lend_job_second = 1'b0;
  lend_job_spare = 1'b0;
  lend_grant_wait = 1'b0;
  lend_pending.delete();
endfunction

// Reads sensed after the job's last command were not lent by it
function automatic void lend_watch_stop();
  if (lend_in_pair) report_error("pause: the job ended inside a verify pair");
  if (lend_job_second) lend_jobs_second++;
  if (lend_job_spare) lend_jobs_spare++;
  if (lend_program) begin
    lend_job_begin.push_back(lend_first_cycle);
    lend_window_begin.push_back(lend_preread_cycle);
    lend_window_end.push_back(lend_last_cycle);
  end
  lend_pending.delete();
  lend_watch = 1'b0;
endfunction

// A read sense becomes lent when the job issues its next command. Lending is
// checked against the limit in force when the read was sensed. A gap that
// ends in a pulse may hold a current wait while the pulse group is built,
// which the port does not show, so only gaps that end in a verify sense are
// held to the count.
function automatic void lend_confirm(input bit closed_by_pulse);
  foreach (lend_pending[k]) begin
    lend_read_t entry = lend_pending[k];
    if (entry.cycle >= lend_limit_cycle) begin
      if (lend_limit == 0) begin
        report_error($sformatf("pause: read of row %0d lent at cycle %0d with PAUSE_READS 0",
                               entry.row, entry.cycle));
      end else if (entry.since_command > lend_limit && !entry.grant_wait && closed_by_pulse) begin
        lend_over_count_in_build++;
      end else if (entry.since_command > lend_limit && !entry.grant_wait) begin
        report_error($sformatf(
                     "pause: read %0d since the job's last command lent at cycle %0d, PAUSE_READS %0d",
                     entry.since_command, entry.cycle, lend_limit));
      end
    end
    for (int kind = 0; kind < LEND_KINDS; kind++) if (entry.kinds[kind]) lend_counts[kind]++;
    if (entry.retry) lend_retries++;
    lend_total++;
    lend_job_lent++;
    lend_confirmed.push_back(entry);
  end
  lend_pending.delete();
endfunction

function automatic void lend_command(input longint unsigned now, input bit pulse,
                                     input pulse_kind_e kind, input int row,
                                     input ref_set_t refs);
  bit verify_lo = !pulse && refs == VERIFY_LO_RESET;
  bit verify_hi = !pulse && refs == VERIFY_HI_RESET;
  lend_read_t entry;

  if (lend_ended) return;

  // Read senses: the fill read of the job's own row, or a read of another
  // line. A read of the line under program never needs a sense, so a sense
  // of its row after the pre-read belongs to the next job or a later read:
  // the watched job has completed.
  if (!pulse && !verify_lo && !verify_hi) begin
    if (lend_program && row == lend_row && !lend_on_spare) begin
      if (lend_in_pair) report_error($sformatf("pause: read of row %0d inside its verify pair", row));
      lend_pending.delete();
      lend_ended = 1'b1;
      return;
    end
    if (!lend_program && row == lend_row) begin
      if (lend_job_commands == 0) lend_first_cycle = now;
      lend_source_seen = 1'b1;
      lend_job_commands++;
      return;
    end
    if (lend_in_pair) begin
      report_error($sformatf("pause: read of row %0d sensed inside a verify pair of row %0d",
                             row, lend_row));
    end
    if (lend_source_seen && !lend_program) begin
      report_error($sformatf("pause: read of row %0d sensed in the source part of the job", row));
    end
    if (!lend_program) return;
    entry.cycle = now;
    entry.row = row;
    entry.retry = refs != READ_REFS;
    entry.since_command = lend_pending.size() + 1;
    entry.grant_wait = lend_grant_wait;
    entry.kinds = '0;
    if (!lend_pulsed) entry.kinds[LEND_PREREAD] = 1'b1;
    else if (lend_last_kind == PK_SET) entry.kinds[LEND_SET] = 1'b1;
    else if (lend_last_kind == PK_RESET) entry.kinds[LEND_RESET] = 1'b1;
    else entry.kinds[LEND_PSET] = 1'b1;
    entry.kinds[LEND_SECOND] = lend_second;
    entry.kinds[LEND_SPARE] = lend_on_spare;
    lend_pending.push_back(entry);
    return;
  end

  // Job commands: a new row starts a write (a rerun on a spare), whose
  // first verify is its pre-read
  if (lend_job_commands == 0) lend_first_cycle = now;
  lend_job_commands++;
  if (row != lend_row) begin
    if (lend_in_pair) report_error($sformatf("pause: verify pair split between rows %0d and %0d",
                                             lend_row, row));
    lend_row = row;
    lend_pulsed = 1'b0;
    lend_late_pulse = 1'b0;
    lend_second = 1'b0;
    lend_on_spare = row >= SPARE_BASE;
  end
  lend_confirm(pulse);
  if (verify_lo) begin
    if (lend_in_pair) report_error("pause: two VERIFY_LO senses without VERIFY_HI between them");
    lend_in_pair = 1'b1;
    if (!lend_program) lend_preread_cycle = now;
    lend_program = 1'b1;
  end else if (verify_hi) begin
    if (!lend_in_pair) report_error("pause: VERIFY_HI sense without VERIFY_LO before it");
    lend_in_pair = 1'b0;
  end else begin
    // A pause between two pulse groups of one phase keeps the request
    if (lend_last_was_pulse && kind == lend_last_kind && lend_confirmed.size() != 0 &&
        lend_confirmed[$].cycle > lend_last_cycle) begin
      lend_kept_pauses++;
      if (lend_request_fell) begin
        report_error($sformatf("pause: current request fell in a pause inside a phase of row %0d",
                               row));
      end
    end
    if (lend_in_pair) report_error("pause: pulse inside a verify pair");
    if (!lend_program) report_error($sformatf("pause: pulse on row %0d before the pre-read", row));
    if (kind == PK_SET && lend_late_pulse) lend_second = 1'b1;
    lend_job_second |= lend_second;
    lend_job_spare |= lend_on_spare;
    if (kind != PK_SET) lend_late_pulse = 1'b1;
    lend_pulsed = 1'b1;
    lend_last_kind = kind;
  end
  lend_last_was_pulse = pulse;
  lend_last_cycle = now;
  lend_grant_wait = 1'b0;
  lend_request_fell = 1'b0;
endfunction

// Current port of instance 0 in these tests: the request changes only while
// the grant is zero or by falling to zero, and never falls under a pulse
bit lend_port_checks;
units_t lend_request_before;
always @(posedge clk) begin
  if (lend_port_checks && rst_n[0] === 1'b1 && cur_req_units[0] != lend_request_before) begin
    if (cur_req_units[0] != 0 && cur_grant_units[0] != 0) begin
      report_error($sformatf("pause: current request changed from %0d to %0d with %0d units granted",
                             lend_request_before, cur_req_units[0], cur_grant_units[0]));
    end
    if (cur_req_units[0] == 0 && mac_pulse_en[0] === 1'b1) begin
      report_error("pause: current request fell while a pulse was on");
    end
  end
  lend_request_before <= cur_req_units[0];
end

always @(posedge clk) begin
  if (lend_watch && rst_n[0] === 1'b1) begin
    if (cur_req_units[0] != 0 && cur_grant_units[0] == 0) lend_grant_wait = 1'b1;
    if (cur_req_units[0] == 0 && lend_request_before != 0) lend_request_fell = 1'b1;
    if (mac_cmd_valid[0] === 1'b1 && mac_ready[0] === 1'b1) begin
      lend_command(cycle, mac_cmd_op[0] == MOP_PULSE, mac_cmd_kind[0], int'(mac_cmd_row[0]),
                   mac_cmd_refs[0]);
    end
  end
end

// AR waits of instance 0, from the first cycle with ARVALID to the handshake
always @(posedge clk) begin
  if (rst_n[0] !== 1'b1) begin
    lend_ar_waiting = 1'b0;
  end else if (g_inst[0].axi_bus.arvalid === 1'b1) begin
    if (!lend_ar_waiting) begin
      lend_ar_waiting = 1'b1;
      lend_ar_rise = cycle;
      if (lend_watch && lend_program) lend_ar_in_program++;
    end
    if (g_inst[0].axi_bus.arready === 1'b1) begin
      lend_ars.push_back('{rise: lend_ar_rise, wait_cycles: cycle - lend_ar_rise});
      lend_ar_waiting = 1'b0;
    end
  end
end

// Environment

task automatic pause_set_reads(input int inst, input int reads);
  write_reg(inst, REG_ARB, (reads << ARB_PAUSE_SHIFT) | ARB_READ_RUN_LIMIT);
  if (inst == 0) begin
    lend_limit = reads;
    lend_limit_cycle = cycle + 3;
  end
endtask

task automatic pause_timing(input int inst, input int sense, input int set_width);
  if (inst == 0) g_inst[0].u_macro.set_min_widths(1, 1, 1);
  else g_inst[1].u_macro.set_min_widths(1, 1, 1);
  set_timing(inst, sense, 4, set_width, 8);
  if (inst == 0) t_sense = sense;
endtask

function automatic int pause_bound(input int sense, input int set_width);
  int width = set_width > 8 ? set_width : 8;
  return sense + width + 2 > 3 * sense + 16 ? sense + width + 2 : 3 * sense + 16;
endfunction

function automatic int pause_fresh_line();
  return LEND_WRITE_BASE + lend_next_line++;
endfunction

task automatic pause_read_pool();
  for (int k = 0; k < LEND_READ_LINES; k++) preload_line(0, LEND_READ_BASE + k, random_line());
endtask

function automatic int pause_read_line();
  return LEND_READ_BASE + $urandom % LEND_READ_LINES;
endfunction

// Cycles of one read from its AR handshake to its first R beat
function automatic int pause_first_beat(input lzf_axi_txn txn);
  return int'((txn.first_beat_ps - txn.start_ps) / longint'(CLK_PERIOD * 1000.0));
endfunction

// The AR waits of reads whose ARVALID rose in a program part
task automatic pause_program_waits(output int count, output longint unsigned worst,
                                   output longint unsigned worst_rise);
  count = 0;
  worst = 0;
  worst_rise = 0;
  foreach (lend_ars[k]) begin
    foreach (lend_window_begin[w]) begin
      if (lend_ars[k].rise >= lend_window_begin[w] && lend_ars[k].rise <= lend_window_end[w]) begin
        count++;
        if (lend_ars[k].wait_cycles > worst) begin
          worst = lend_ars[k].wait_cycles;
          worst_rise = lend_ars[k].rise;
        end
        break;
      end
    end
  end
endtask

task automatic pause_expect_count(input int expected, input string what);
  int value;
  read_reg(0, REG_PAUSE_COUNT, value);
  if (value != expected) begin
    report_error($sformatf("%s: PAUSE_COUNT %0d, expected %0d lent reads", what, value, expected));
  end
endtask

// Program of one line, watched from its AW to its B
task automatic pause_program(input int id, input int la, input lzf_axi_txn txn,
                             input int expected_resp, input string what);
  lend_watch_start(line_row(0, la));
  axi[0].wait_txn(txn, 100000);
  lend_watch_stop();
  if (!txn.done) return;
  if (txn.bresp != expected_resp) begin
    report_error($sformatf("%s: B response %0d, expected %0d", what, txn.bresp, expected_resp));
  end
endtask

// A stuck cell in the subblock whose even bit is wrong for the data, so that
// the flip rule inverts the subblock and a second write follows
function automatic bit pause_stick_flip(input int la, input line_t data, input int subblock);
  levels_t target;
  int flags;
  int odd_bits;
  int even_bits;
  int ties;
  int row = line_row(0, la);
  int fmt = line_fmt(0, la);
  lzf_ref_encode(data, 8'h00, 1'(fmt), target);
  for (int attempt = 0; attempt < 32; attempt++) begin
    int cell_index = 32 * subblock + $urandom % 32;
    flip_stick(0, row, cell_index, int'(target[2*cell_index+:2] ^ 2'b01));
    flip_expect(0, row, data, fmt, flags, odd_bits, even_bits, ties);
    if (flags[subblock] && odd_bits == 0 && even_bits == 0) return 1'b1;
    flip_release(0, row);
  end
  return 1'b0;
endfunction

// Reads that keep ARVALID high: two waiting requests at all times
bit lend_stream_stop;

task automatic pause_read_stream();
  int id = 8;
  while (!lend_stream_stop) begin
    if (axi[0].ar_queue.size() < 2 && axi[0].outstanding < 12) begin
      void'(read_line(0, id, pause_read_line()));
      id = id == 15 ? 8 : id + 1;
    end
    @(posedge clk);
  end
endtask

// One read at a time, at random times
lzf_axi_txn lend_reader_reads[$];

task automatic pause_reader(input int max_gap);
  lzf_axi_txn txn;
  while (!lend_stream_stop) begin
    wait_cycles($urandom % (max_gap + 1));
    if (lend_stream_stop) break;
    txn = read_line(0, 8 + $urandom % 8, pause_read_line());
    axi[0].wait_txn(txn);
    lend_reader_reads.push_back(txn);
  end
endtask

// pause_latency: programs with stuck cells, flips and reruns, and single
// clean reads of other lines at random times. The AR wait of every read whose
// ARVALID rises in a program part is held to the bound, at three sense
// times and two SET widths.
task automatic pause_latency_programs(input int target, input int stuck_budget,
                                      output int programs);
  lzf_axi_txn txn;
  line_t data;
  int la;
  int row;
  int fmt;
  int id = 0;
  programs = 0;
  while ((lend_ar_in_program < target + 10 || programs < 40) && programs < 600) begin
    // PAUSE_READS 1 makes every lent read use up its pause, the worst case
    // for the read that comes next
    pause_set_reads(0, programs % 2 == 0 ? 1 : PAUSE_READS_RESET);
    la = pause_fresh_line();
    row = line_row(0, la);
    fmt = line_fmt(0, la);
    preload_line(0, la, random_line());
    data = random_line();
    case ($urandom % 4)
      0: txn = write_line(0, id, la, data);
      1: txn = random_write(0, id, la, 1'b0);
      2: begin
        if (stuck_budget > 0 && flip_random_map(0, row, fmt, data)) begin
          stuck_budget--;
          cover_hit("pause.latency_flip_map");
        end
        txn = write_line(0, id, la, data);
      end
      default: begin
        if (stuck_budget > 0 && lend_spares_used < 60) begin
          stick_wrong_odd(0, row, data, fmt, 1);
          stuck_budget--;
          lend_spares_used++;
          cover_hit("pause.latency_rerun");
        end
        txn = write_line(0, id, la, data);
      end
    endcase
    pause_program(id, la, txn, RESP_OKAY, "pause_latency");
    id = (id + 1) % 4;
    programs++;
    if ($urandom % 4 == 0) wait_cycles($urandom % 20);
  end
endtask

task automatic pause_latency_config(input int sense, input int set_width);
  int bound = pause_bound(sense, set_width);
  int programs;
  int count;
  int beat_worst = 0;
  int beat;
  longint unsigned worst;
  longint unsigned worst_rise;
  int target = 200;
  string label = $sformatf("pause_latency tSENSE %0d T_SET %0d", sense, set_width);

  void'($value$plusargs("PAUSE_READS_TARGET=%d", target));
  pause_timing(0, sense, set_width);
  lend_clear();
  lend_reader_reads.delete();
  lend_stream_stop = 1'b0;
  fork
    begin
      pause_latency_programs(target, 12, programs);
      lend_stream_stop = 1'b1;
    end
    pause_reader(3 * sense + 40);
  join
  axi[0].wait_idle();
  wait_quiet(0);

  pause_program_waits(count, worst, worst_rise);
  foreach (lend_reader_reads[k]) begin
    beat = pause_first_beat(lend_reader_reads[k]);
    if (beat > beat_worst) beat_worst = beat;
  end
  $display("%s: %0d programs (%0d with a second write, %0d with a rerun), %0d reads arrived in program parts, %0d lent",
           label, programs, lend_jobs_second, lend_jobs_spare, count, lend_total);
  $display("%s: AR wait max %0d cycles (bound %0d), first beat max %0d cycles (limit %0d), %0d reads lent over the count before a pulse",
           label, worst, bound, beat_worst, sense + 5, lend_over_count_in_build);
  if (lend_over_count_in_build != 0) cover_hit("pause.lent_over_count_before_pulse");
  if (lend_jobs_second == 0 || lend_jobs_spare == 0) begin
    report_error($sformatf("%s: no program with a second write or none with a rerun", label));
  end
  if (count < target) begin
    report_error($sformatf("%s: only %0d reads arrived in program parts, %0d wanted", label, count,
                           target));
  end
  if (lend_total == 0) report_error($sformatf("%s: no read was lent", label));
  if (worst > bound) begin
    report_error($sformatf("%s: a read that rose at cycle %0d waited %0d cycles for AR, bound %0d",
                           label, worst_rise, worst, bound));
  end
  if (beat_worst > sense + 5) begin
    report_error($sformatf("%s: first R beat %0d cycles after AR, limit %0d", label, beat_worst,
                           sense + 5));
  end
endtask

task automatic test_pause_latency();
  int senses[$] = '{2, 8, 15};
  int widths[$] = '{4, 64};
  int only_sense = 0;
  int only_width = 0;
  int count_before;
  int count_after;
  timeout_cycles = 40_000_000;
  void'($value$plusargs("PAUSE_SENSE=%d", only_sense));
  void'($value$plusargs("PAUSE_TSET=%d", only_width));
  bring_up(0);
  pause_read_pool();
  read_reg(0, REG_PAUSE_COUNT, count_before);
  foreach (senses[n]) begin
    foreach (widths[m]) begin
      if (only_sense != 0 && senses[n] != only_sense) continue;
      if (only_width != 0 && widths[m] != only_width) continue;
      pause_latency_config(senses[n], widths[m]);
      read_reg(0, REG_PAUSE_COUNT, count_after);
      if (count_after - count_before != int'(lend_total)) begin
        report_error($sformatf("pause_latency: PAUSE_COUNT rose by %0d, %0d reads were lent",
                               count_after - count_before, lend_total));
      end
      count_before = count_after;
    end
  end
  pause_timing(0, 8, 24);
endtask

// pause_phases: a read stream during a plain program, one with a flip and
// one with a rerun on a spare, first with lending and then without it
task automatic pause_phase_case(input int kind, input bit lending, input string what);
  lzf_axi_txn txn;
  line_t data = random_line();
  int la = pause_fresh_line();
  int row = line_row(0, la);
  int fmt = line_fmt(0, la);
  int spare_ptr;
  int flags;
  int odd_bits;
  int even_bits;
  int ties;
  preload_line(0, la, random_line());
  lzf_txn_map_hw_changed(0);
  read_reg(0, REG_SPARE_PTR, spare_ptr);
  if (kind == 1 && !pause_stick_flip(la, data, 2)) begin
    report_error({what, ": no stuck cell found that flips subblock 2"});
  end
  if (kind == 2) stick_wrong_odd(0, row, data, fmt, 1);
  txn = write_line(0, 0, la, data);
  pause_program(0, la, txn, RESP_OKAY, what);
  if (!lending && lend_job_lent != 0) begin
    report_error($sformatf("%s: %0d reads lent with PAUSE_READS 0", what, lend_job_lent));
  end
  if (lending && lend_job_lent == 0) report_error({what, ": no read lent during the program"});
  if (kind == 1) begin
    flip_expect(0, row, data, fmt, flags, odd_bits, even_bits, ties);
    if (flags == 0) report_error({what, ": the stuck cell does not call for a flip"});
    if (!lend_second) report_error({what, ": no second write seen at the port"});
  end
  if (kind == 2) begin
    expect_reg(0, REG_RETIRE0 + 4 * spare_ptr, -1, retire_value(spare_ptr, row),
               {what, ": retirement entry"});
    expect_reg(0, REG_SPARE_PTR, -1, spare_ptr + 1, {what, ": SPARE_PTR"});
    if (!lend_on_spare) report_error({what, ": the job did not rerun on a spare"});
  end
  read_expect(0, 1, la, data, {what, ": read back"});
endtask

task automatic pause_status_poll(input lzf_axi_txn txn);
  int value;
  while (!txn.done && !txn.aborted) begin
    read_reg(0, REG_STATUS, value);
    if ((value & STATUS_PAUSED) != 0) lend_paused_seen = 1'b1;
  end
endtask

task automatic test_pause_phases();
  string names[3] = '{"plain program", "program with a flip", "program with a rerun"};
  int count;
  bring_up(0);
  pause_read_pool();
  lend_clear();
  lend_stream_stop = 1'b0;
  fork
    pause_read_stream();
  join_none
  for (int kind = 0; kind < 3; kind++) begin
    pause_phase_case(kind, 1'b1, {"pause_phases: ", names[kind]});
  end
  foreach (lend_counts[k]) begin
    $display("pause_phases: %0d reads lent in the %s", lend_counts[k], lend_kind_name(k));
    if (lend_counts[k] == 0) report_error($sformatf("pause_phases: no read lent in the %s",
                                                     lend_kind_name(k)));
    else cover_hit($sformatf("pause.lent_in_%0d", k));
  end
  $display("pause_phases: %0d pauses between two pulse groups of one phase", lend_kept_pauses);
  if (lend_kept_pauses == 0) report_error("pause_phases: no pause inside a phase");
  lend_stream_stop = 1'b1;
  axi[0].wait_idle();
  pause_expect_count(int'(lend_total), "pause_phases");

  // PAUSED shows while a job lends the macro
  lend_stream_stop = 1'b0;
  fork
    pause_read_stream();
  join_none
  begin
    lzf_axi_txn txn;
    int la = pause_fresh_line();
    lend_paused_seen = 1'b0;
    txn = write_line(0, 2, la, random_line());
    fork
      pause_program(2, la, txn, RESP_OKAY, "pause_phases: STATUS");
      pause_status_poll(txn);
    join
    if (!lend_paused_seen) report_error("pause_phases: STATUS.PAUSED never set during a lending job");
  end
  lend_stream_stop = 1'b1;
  axi[0].wait_idle();
  wait_quiet(0);
  expect_reg(0, REG_STATUS, STATUS_PAUSED, 0, "pause_phases: PAUSED with no job");
  read_reg(0, REG_PAUSE_COUNT, count);

  // The same jobs with lending off end the same way and lend nothing
  pause_set_reads(0, 0);
  lend_stream_stop = 1'b0;
  fork
    pause_read_stream();
  join_none
  for (int kind = 0; kind < 3; kind++) begin
    pause_phase_case(kind, 1'b0, {"pause_phases, lending off: ", names[kind]});
  end
  lend_stream_stop = 1'b1;
  axi[0].wait_idle();
  pause_expect_count(count, "pause_phases, lending off");
endtask

// pause_own_line: a store and then a load of the line of a running program.
// The load is served from the line buffer at acceptance, the store's bytes
// over the job's, with no sense.
task automatic pause_own_line_case(input int variant, input string what);
  lzf_axi_txn job;
  lzf_axi_txn store;
  lzf_axi_txn load;
  longint unsigned store_words[$];
  bit [7:0] store_strobes[$];
  line_t data = random_line();
  line_t expected;
  int la = pause_fresh_line();
  int row = line_row(0, la);
  int offset = 8 * ($urandom % 8) + 4 * ($urandom % 2);
  int unsigned senses_before;
  int unsigned senses_after;
  int waited = 0;
  longint unsigned ar_cycle;

  preload_line(0, la, random_line());

  // Only the pause case has a read stream: with lending off its reads would
  // wait for the job, and the load with them, because AR accepts in order
  lend_stream_stop = variant != 1;
  if (variant == 1) begin
    fork
      pause_read_stream();
    join_none
  end
  job = write_line(0, 0, la, data);
  lend_watch_start(row);

  // Wait for the program part, and with a stream for a lent read
  while (!job.done && !(lend_program && (variant != 1 || lend_job_lent + lend_pending.size() > 0)) &&
         waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (job.done || !lend_program) begin
    report_error({what, ": the program ended before the store"});
    lend_watch_stop();
    return;
  end
  lzf_txn_job_begin(0, JOB_PROGRAM, la, now_ps());

  // Store of 4 bytes, fully taken before the load
  store_words.push_back({$urandom, $urandom});
  store_strobes.push_back(8'h0f << (offset % 8));
  store = axi[0].write(1, la * 64 + offset, 0, 2, BURST_INCR, store_words, store_strobes);
  expected = data;
  for (int k = 0; k < 4; k++) begin
    expected[8*(offset+k)+:8] = store_words[0][8*((offset%8)+k)+:8];
  end
  wait_all_w('{store});
  wait_cycles(3);
  senses_before = row_senses[0].exists(row) ? row_senses[0][row] : 0;
  watch_row[0] = row;
  watch_row_senses[0] = 0;
  ar_cycle = cycle;
  load = read_line(0, 2, la);
  axi[0].wait_txn(load);
  watch_row[0] = -1;

  if (job.done) report_error({what, ": the load completed after the program's B"});
  if (watch_row_senses[0] != 0) begin
    report_error($sformatf("%s: the load sensed the line %0d times", what, watch_row_senses[0]));
  end
  if (load.handle >= 0 && lzf_txn_read_rule(load.handle) != READ_FROM_ENTRIES) begin
    report_error({what, ": the load was not accepted during the program part"});
  end else begin
    cover_hit($sformatf("pause.own_line_%0d", variant));
  end
  expect_read(load, expected, {what, ": load"});
  $display("%s: load accepted %0d cycles after it was issued, %0d reads lent so far in the job", what,
           (load.start_ps / longint'(CLK_PERIOD * 1000.0)) - longint'(ar_cycle),
           lend_job_lent + lend_pending.size());
  if (variant == 1 && lend_job_lent + lend_pending.size() == 0) begin
    report_error({what, ": no read lent around the store and load"});
  end

  axi[0].wait_txn(job);
  lend_watch_stop();
  lzf_txn_job_end(0, now_ps());
  if (job.bresp != RESP_OKAY || store.bresp != RESP_OKAY && store.done) begin
    report_error($sformatf("%s: B responses %0d and %0d, expected OKAY", what, job.bresp,
                           store.bresp));
  end
  lend_stream_stop = 1'b1;
  axi[0].wait_idle();
  read_expect(0, 3, la, expected, {what, ": read after both programs"});
endtask

task automatic test_pause_own_line();
  lend_clear();
  bring_up(0);
  pause_read_pool();
  pause_own_line_case(0, "pause_own_line, no pause");
  pause_own_line_case(1, "pause_own_line, in a pause");
  pause_set_reads(0, 0);
  pause_own_line_case(2, "pause_own_line, PAUSE_READS 0");
  pause_set_reads(0, PAUSE_READS_RESET);
endtask

// pause_retry: a lent read of an uncorrectable line fails decode and its
// ladder steps are granted at later pause points of the same job
task automatic test_pause_retry();
  lzf_axi_txn job;
  lzf_axi_txn txn;
  int la_bad = LEND_READ_BASE;
  int bad_row;
  int rounds = 0;
  int same_pause = 0;
  int later_pause = 0;
  bring_up(0);
  pause_read_pool();
  write_reg(0, REG_LADDER_STEPS, 2);
  write_reg(0, REG_LADDER0, (2 << 16) | (1 << 8) | 6'h3f);
  write_reg(0, REG_LADDER0 + 4, (31 << 16) | (31 << 8) | 6'h2c);
  bad_row = line_row(0, la_bad);
  damage_line(0, la_bad, 2, 0);
  lzf_txn_mark_bad(0, la_bad, now_ps());
  lend_clear();

  while (lend_retries == 0 && rounds < 8) begin
    int la = pause_fresh_line();
    int waited = 0;
    int first_index;
    preload_line(0, la, random_line());
    job = write_line(0, 0, la, random_line());
    lend_watch_start(line_row(0, la));
    while (!lend_program && !job.done && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    first_index = lend_confirmed.size();
    watch_row[0] = bad_row;
    watch_row_refs[0].delete();
    txn = read_line(0, 8, la_bad);
    axi[0].wait_txn(txn);
    watch_row[0] = -1;
    check_all_slverr(txn);
    if (watch_row_refs[0].size() != 3) begin
      report_error($sformatf("pause_retry: uncorrectable read with 2 ladder steps sensed %0d times",
                             watch_row_refs[0].size()));
    end
    axi[0].wait_txn(job);
    lend_watch_stop();
    if (job.bresp != RESP_OKAY) report_error("pause_retry: program B not OKAY");

    // Lent senses of the bad row: a retry in the pause of its first attempt
    // has no job command between them
    for (int k = first_index; k < lend_confirmed.size(); k++) begin
      if (lend_confirmed[k].row != bad_row || !lend_confirmed[k].retry) continue;
      if (k > first_index && lend_confirmed[k-1].row == bad_row &&
          lend_confirmed[k-1].since_command + 1 == lend_confirmed[k].since_command) begin
        same_pause++;
      end else begin
        later_pause++;
      end
    end
    rounds++;
  end
  $display("pause_retry: %0d rounds, %0d lent retries (%0d in the same pause, %0d in a later one)",
           rounds, lend_retries, same_pause, later_pause);
  if (lend_retries == 0) report_error("pause_retry: no retry was granted at a pause point");
  if (same_pause != 0) cover_hit("pause.retry_same_pause");
  if (later_pause != 0) cover_hit("pause.retry_later_pause");
  pause_expect_count(int'(lend_total), "pause_retry");
endtask

// pause_off: with PAUSE_READS 0 a read that arrives in a job waits for all
// of it, as in 1.0, and PAUSE_COUNT stays 0
task automatic test_pause_off();
  lzf_axi_txn txn;
  int programs = 0;
  int in_job = 0;
  int id = 0;
  bring_up(0);
  pause_read_pool();
  pause_set_reads(0, 0);
  lend_clear();
  lend_reader_reads.delete();
  lend_stream_stop = 1'b0;
  fork
    begin
      for (int k = 0; k < 24; k++) begin
        int la = pause_fresh_line();
        preload_line(0, la, random_line());
        txn = k % 3 == 2 ? random_write(0, id, la, 1'b0) : write_line(0, id, la, random_line());
        pause_program(id, la, txn, RESP_OKAY, "pause_off");
        id = (id + 1) % 4;
        programs++;
      end
      lend_stream_stop = 1'b1;
    end
    pause_reader(30);
  join
  axi[0].wait_idle();

  // Every AR that rose between a job's first and last command is taken after the last
  foreach (lend_ars[k]) begin
    foreach (lend_job_begin[w]) begin
      if (w >= lend_window_end.size()) break;
      if (lend_ars[k].rise >= lend_job_begin[w] && lend_ars[k].rise <= lend_window_end[w]) begin
        in_job++;
        if (lend_ars[k].rise + lend_ars[k].wait_cycles <= lend_window_end[w]) begin
          report_error($sformatf(
                       "pause_off: a read that rose at cycle %0d was accepted at cycle %0d, before the job's last command at %0d",
                       lend_ars[k].rise, lend_ars[k].rise + lend_ars[k].wait_cycles,
                       lend_window_end[w]));
        end
      end
    end
  end
  $display("pause_off: %0d programs, %0d reads arrived during a job, %0d lent", programs, in_job,
           lend_total);
  if (in_job < 20) report_error($sformatf("pause_off: only %0d reads arrived during a job", in_job));
  if (lend_total != 0) report_error($sformatf("pause_off: %0d reads lent", lend_total));
  pause_expect_count(0, "pause_off");
endtask

// pause_cfg_change: PAUSE_READS lowered to 1 and then written to 0 in a job
// under a read stream. Lending keeps the new limit from the next decision,
// and the job completes.
task automatic test_pause_cfg_change();
  lzf_axi_txn job;
  int la;
  int lent_at_change;
  int lent_after_lowering;
  int lent_at_off;
  int lowered_rounds = 0;
  int waited;
  bring_up(0);
  pause_read_pool();
  lend_clear();
  lend_stream_stop = 1'b0;
  fork
    pause_read_stream();
  join_none

  for (int round = 0; round < 3; round++) begin
    string what = $sformatf("pause_cfg_change round %0d", round);
    pause_set_reads(0, PAUSE_READS_RESET);
    la = pause_fresh_line();
    preload_line(0, la, random_line());
    job = write_line(0, 0, la, random_line());
    lend_watch_start(line_row(0, la));

    // Lower the limit once the job has lent a few reads
    waited = 0;
    while (lend_job_lent < 3 + round && !job.done && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (job.done) begin
      report_error({what, ": the job ended before it lent three reads"});
      lend_watch_stop();
      continue;
    end
    pause_set_reads(0, 1);
    lent_at_change = lend_job_lent;
    waited = 0;
    while (lend_job_lent < lent_at_change + 2 && !job.done && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (lend_job_lent >= lent_at_change + 2) begin
      lowered_rounds++;
      cover_hit("pause.lent_after_lowering");
    end

    // Then off: the job still completes and lends nothing more
    lent_after_lowering = lend_job_lent - lent_at_change;
    pause_set_reads(0, 0);
    lent_at_off = lend_job_lent;
    axi[0].wait_txn(job, 30000);
    if (!job.done) report_error({what, ": the job did not complete with lending off"});
    lend_watch_stop();
    $display("%s: %0d reads lent at PAUSE_READS 4, %0d at 1, %0d after the write of 0", what,
             lent_at_change, lent_after_lowering, lend_job_lent - lent_at_off);
  end
  lend_stream_stop = 1'b1;
  axi[0].wait_idle();
  if (lowered_rounds == 0) report_error("pause_cfg_change: no job lent reads after PAUSE_READS 1");
  pause_expect_count(int'(lend_total), "pause_cfg_change");
  pause_set_reads(0, PAUSE_READS_RESET);
endtask

// pause_throughput: program throughput under a mixed load with lending on
// and off, reported only
task automatic pause_throughput_run(input int reads_per_command, output longint unsigned cycles,
                                    output int reads);
  lzf_axi_txn txns[$];
  longint unsigned begin_cycle;
  int programs = 32;
  pause_set_reads(0, reads_per_command);
  lend_clear();
  lend_reader_reads.delete();
  lend_stream_stop = 1'b0;
  begin_cycle = cycle;
  fork
    begin
      for (int k = 0; k < programs; k++) begin
        int la = pause_fresh_line();
        while (axi[0].outstanding >= 6) @(posedge clk);
        preload_line(0, la, random_line());
        txns.push_back(k % 4 == 3 ? random_write(0, k % 4, la, 1'b0) :
                       write_line(0, k % 4, la, random_line()));
      end
      foreach (txns[k]) axi[0].wait_txn(txns[k], 200000);
      cycles = cycle - begin_cycle;
      lend_stream_stop = 1'b1;
    end
    pause_reader(10);
  join
  axi[0].wait_idle();
  reads = lend_reader_reads.size();
endtask

task automatic test_pause_throughput();
  longint unsigned cycles[2];
  int reads[2];
  int lent;
  int count_before;
  int count_after;
  bring_up(0);
  pause_read_pool();
  read_reg(0, REG_PAUSE_COUNT, count_before);
  pause_throughput_run(PAUSE_READS_RESET, cycles[0], reads[0]);
  read_reg(0, REG_PAUSE_COUNT, count_after);
  lent = count_after - count_before;
  pause_throughput_run(0, cycles[1], reads[1]);
  for (int k = 0; k < 2; k++) begin
    $display("pause_throughput: lending %s: 32 programs in %0d cycles (%0.1f cycles per program), %0d reads beside them",
             k == 0 ? "on " : "off", cycles[k], real'(cycles[k]) / 32.0, reads[k]);
  end
  $display("pause_throughput: %0d reads lent with lending on", lent);
  if (lent == 0) report_error("pause_throughput: no read lent with lending on");
  pause_set_reads(0, PAUSE_READS_RESET);
endtask

// pause_retry_own_line: the read of line X fails decode at step 0 while a
// full write to X becomes ready, so X's program is granted with the retry
// pending. The retry is not lent during that program, and after it the retry
// senses again at step 0 and returns the new line.
typedef struct {
  longint unsigned cycle;
  bit pulse;
  ref_set_t refs;
} lend_row_command_t;

int lend_log_row = -1;
lend_row_command_t lend_row_log[$];

always @(posedge clk) begin
  if (lend_log_row >= 0 && mac_cmd_valid[0] === 1'b1 && mac_ready[0] === 1'b1 &&
      int'(mac_cmd_row[0]) == lend_log_row) begin
    lend_row_log.push_back('{cycle: cycle, pulse: mac_cmd_op[0] == MOP_PULSE,
                             refs: mac_cmd_refs[0]});
  end
end

function automatic bit lend_job_command(input lend_row_command_t command);
  return command.pulse || command.refs == VERIFY_LO_RESET || command.refs == VERIFY_HI_RESET;
endfunction

task automatic test_pause_retry_own_line();
  lzf_axi_txn read;
  lzf_axi_txn write;
  line_t data = random_line();
  int la;
  int row;
  int count_before;
  int count_after;
  int first = -1;
  int last = -1;
  int waited = 0;
  string what = "pause_retry_own_line";

  // A long sense, so that the write to X is ready before X's decode fails
  bring_up(0);
  pause_read_pool();
  pause_timing(0, 15, 24);
  write_reg(0, REG_LADDER_STEPS, 1);
  write_reg(0, REG_LADDER0, (2 << 16) | (1 << 8) | 6'h3f);
  lend_clear();
  la = pause_fresh_line();
  row = line_row(0, la);
  preload_line(0, la, random_line());
  damage_line(0, la, 2, 0);
  lzf_txn_mark_bad(0, la, now_ps());
  lend_log_row = row;
  lend_row_log.delete();
  read_reg(0, REG_PAUSE_COUNT, count_before);

  read = read_line(0, 8, la);
  while (read.handle < 0 && waited < 1000) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(2);
  write = write_line(0, 0, la, data);
  write.w_early = 1'b1;
  lend_watch_start(row);

  // Other reads during the program, once it has begun
  waited = 0;
  while (!lend_program && !write.done && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  lend_stream_stop = 1'b0;
  fork
    pause_read_stream();
  join_none
  axi[0].wait_txn(write);
  lend_stream_stop = 1'b1;
  axi[0].wait_txn(read);
  axi[0].wait_idle();
  lend_watch_stop();
  lend_log_row = -1;
  read_reg(0, REG_PAUSE_COUNT, count_after);

  // The log of X's row: the first attempt, the program, the retry at step 0
  foreach (lend_row_log[k]) begin
    if (!lend_job_command(lend_row_log[k])) continue;
    if (first < 0) first = k;
    last = k;
  end
  if (first < 0) begin
    report_error({what, ": no program of the line seen"});
    return;
  end
  if (first != 1 || lend_row_log[0].refs != READ_REFS) begin
    report_error($sformatf("%s: %0d senses of the row before its program, expected the first attempt alone",
                           what, first));
  end else begin
    cover_hit("pause.retry_waits_for_own_program");
  end
  for (int k = first + 1; k < last; k++) begin
    if (!lend_job_command(lend_row_log[k])) begin
      report_error($sformatf("%s: read sense of the row at cycle %0d inside its program (%s)", what,
                             lend_row_log[k].cycle, refs_text(lend_row_log[k].refs)));
    end
  end
  if (last + 1 >= lend_row_log.size()) begin
    report_error({what, ": no retry sense of the row after the program"});
  end else if (lend_row_log[last+1].refs != READ_REFS) begin
    report_error($sformatf("%s: the retry after the program sensed with %s, expected step 0 (%s)",
                           what, refs_text(lend_row_log[last+1].refs), refs_text(READ_REFS)));
  end
  if (count_after == count_before) report_error({what, ": no read lent during the program"});
  $display("%s: %0d commands on the row, program from %0d to %0d, %0d reads lent", what,
           lend_row_log.size(), first, last, count_after - count_before);
  expect_read(read, data, {what, ": read of the line"});
  pause_timing(0, 8, 24);
  retry_own_line_move();
endtask

// A gap move of a line Y that decodes uncorrectable at every step, with two reads of Y kept open
// throughout, so they are lent in the move's pauses and sense the source row. Y has two odd-bit
// errors, which no step corrects, and one even-bit error, which sends its decode through the
// solver, so a read lent in the move's last pause is still in the decoder when the move completes.
// More even-bit errors than the code corrects would do as well, but they can be miscorrected. Every read of Y
// that reaches the new row has to start its ladder there at step 0, so after the move the new row
// is sensed as often at step 0 as at step 1 (LADDER_STEPS 1).
int move_source_row = -1;
lend_row_command_t move_source_log[$];

always @(posedge clk) begin
  if (move_source_row >= 0 && mac_cmd_valid[0] === 1'b1 && mac_ready[0] === 1'b1 &&
      int'(mac_cmd_row[0]) == move_source_row) begin
    move_source_log.push_back('{cycle: cycle, pulse: mac_cmd_op[0] == MOP_PULSE,
                                refs: mac_cmd_refs[0]});
  end
end

bit move_reader_stop;
lzf_axi_txn move_reader_txns[$];

task automatic own_move_reader(input int la);
  int open;
  int id = 0;
  while (!move_reader_stop) begin
    open = 0;
    foreach (move_reader_txns[k]) begin
      if (!move_reader_txns[k].done && !move_reader_txns[k].aborted) open++;
    end
    if (open < 2) begin
      move_reader_txns.push_back(read_line(0, 9 + id % 4, la));
      id++;
    end
    @(posedge clk);
  end
endtask

task automatic retry_own_line_move();
  int gap;
  int interval_before = gap_interval[0];
  int la_trigger;
  int la_move;
  int dest_row;
  int first = -1;
  int last = -1;
  int step0 = 0;
  int step1 = 0;
  int late_source = 0;
  longint unsigned last_pulse = 0;
  bit moved;
  lzf_axi_txn trigger;
  string what = "pause_retry_own_line move";

  // The move copies the slot below the gap, in the map that the earlier part left
  wait_quiet(0);
  host_enable(0, 1'b0);
  gap = model_reg(0, REG_GAP);
  gap_interval[0] = 1;
  la_move = lzf_txn_slot_la(0, gap - 1);
  dest_row = lzf_txn_slot_row(0, gap);
  preload_line(0, la_move, random_line());
  damage_line(0, la_move, 2, 1);
  lzf_txn_mark_bad(0, la_move, now_ps());
  la_trigger = pause_fresh_line();
  preload_line(0, la_trigger, random_line());
  bring_up(0);
  pause_timing(0, 3, 24);
  lend_log_row = dest_row;
  lend_row_log.delete();
  move_source_row = lzf_txn_slot_row(0, gap - 1);
  move_source_log.delete();

  // Reads of X until the move has completed and a little after
  trigger = write_line(0, 0, la_trigger, random_line());
  move_reader_stop = 1'b0;
  move_reader_txns.delete();
  fork
    own_move_reader(la_move);
  join_none
  wait_map_seq(0, 1, what, moved);
  wait_cycles(200);
  move_reader_stop = 1'b1;
  axi[0].wait_idle();
  wait_quiet(0);
  lend_log_row = -1;
  move_source_row = -1;
  if (!moved) begin
    gap_interval[0] = interval_before;
    pause_timing(0, 8, 24);
    return;
  end
  lzf_txn_gap_move(0);
  expect_start_gap(0, what);
  if (!trigger.done || trigger.bresp != RESP_OKAY) report_error({what, ": trigger write not OKAY"});
  foreach (move_reader_txns[k]) begin
    if (!move_reader_txns[k].done) report_error($sformatf("%s: read %0d of the moved line not done", what, k));
  end

  // The new row: the move's commands, then reads at step 0 and step 1 in equal numbers
  foreach (lend_row_log[k]) begin
    if (!lend_job_command(lend_row_log[k])) continue;
    if (first < 0) first = k;
    last = k;
  end
  if (last < 0) begin
    report_error({what, ": no move command on the new row"});
    gap_interval[0] = interval_before;
    pause_timing(0, 8, 24);
    return;
  end
  for (int k = last + 1; k < lend_row_log.size(); k++) begin
    if (lend_row_log[k].refs == READ_REFS) step0++;
    else step1++;
  end
  if (step0 == 0 || step0 != step1) begin
    report_error($sformatf("%s: the new row was sensed %0d times at step 0 and %0d times at step 1 after the move, expected equal numbers",
                           what, step0, step1));
  end

  // A read lent after the move's last pulse, which is the one that can still be in the decoder
  // when the move completes
  foreach (lend_row_log[k]) if (lend_row_log[k].pulse) last_pulse = lend_row_log[k].cycle;
  foreach (move_source_log[k]) begin
    if (!move_source_log[k].pulse && move_source_log[k].cycle > last_pulse) late_source++;
  end
  if (late_source == 0) report_error({what, ": no read of the source row lent after the move's last pulse"});
  $display("%s: %0d reads of the moved line, new row sensed %0d times at step 0 and %0d at step 1, %0d source senses after the last pulse",
           what, move_reader_txns.size(), step0, step1, late_source);
  gap_interval[0] = interval_before;
  pause_timing(0, 8, 24);
endtask

`LZF_TOP_TEST(pause_latency, test_pause_latency())
`LZF_TOP_TEST(pause_phases, test_pause_phases())
`LZF_TOP_TEST(pause_own_line, test_pause_own_line())
`LZF_TOP_TEST(pause_retry, test_pause_retry())
`LZF_TOP_TEST(pause_off, test_pause_off())
`LZF_TOP_TEST(pause_cfg_change, test_pause_cfg_change())
`LZF_TOP_TEST(pause_throughput, test_pause_throughput())
`LZF_TOP_TEST(pause_retry_own_line, test_pause_retry_own_line())
