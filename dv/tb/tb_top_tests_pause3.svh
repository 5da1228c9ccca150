// Top-level tests of the 1.0 wait bounds with lending at its reset setting, included in tb_top

localparam int LENDBOUND_ARB_RESET = 'h0000_0408;

// Reads of scrub_host_latency and read_behind_move with lending on, per instance. A read whose
// ARVALID rose in a job's program part is either lent by that job, and then held to the
// write-pausing bound, or it waits for the job's last verify sense and is held to the 1.0 bound,
// as is a read that rose after the program part. A read lent by a job after waiting through the
// job's source part has no bound of its own and is only counted.
int lendbound_bound[INSTANCES];
int lendbound_count_before[INSTANCES];
int lendbound_log_from[INSTANCES];
int lendbound_lent[INSTANCES];
int lendbound_lent_worst_wait[INSTANCES];
int lendbound_lent_worst_beat[INSTANCES];
int lendbound_behind[INSTANCES];
int lendbound_behind_worst_wait[INSTANCES];
int lendbound_behind_worst_handshake[INSTANCES];
int lendbound_behind_worst_beat[INSTANCES];
int lendbound_behind_in_pair[INSTANCES];
int lendbound_after_source[INSTANCES];
int lendbound_other[INSTANCES];
int lendbound_last_pairs[INSTANCES];

function automatic int lendbound_log_size(input int inst);
  return lending_log[inst].size();
endfunction

function automatic levels_t lendbound_peek(input int inst, input int row, input ref_set_t refs);
  if (inst == 0) return g_inst[0].u_macro.peek_row(row, refs);
  return g_inst[1].u_macro.peek_row(row, refs);
endfunction

// Wait for the verify pair on a row whose two senses find every cell at the line's target, the
// last verify of a job without stuck cells. Returns at a random cycle from its VERIFY_LO sense to
// about tSENSE cycles after its VERIFY_HI sense, so that an AR raised next rises in the pair or in
// the job's completion. Returns with seen clear once a program command on another row shows that
// the job has ended.
task automatic lendbound_wait_last_pair(input int inst, input int row, input line_t data,
                                        input int fmt, output bit seen);
  levels_t target;
  int next = lending_log[inst].size();
  longint unsigned since = cycle;
  lzf_ref_encode(data, 8'h00, 1'(fmt), target);
  seen = 1'b0;
  while (cycle - since < LENDING_LIMIT) begin
    for (int k = next; k < lending_log[inst].size(); k++) begin
      lending_cmd_t entry = lending_log[inst][k];
      if ((entry.pulse || entry.verify) && entry.row != row) return;
      if (entry.verify_lo && entry.row == row && lendbound_peek(inst, row, LENDING_VERIFY_LO) == target &&
          lendbound_peek(inst, row, LENDING_VERIFY_HI) == target) begin
        seen = 1'b1;
        lendbound_last_pairs[inst]++;
        wait_cycles($urandom % (2 * t_sense - 1));
        return;
      end
    end
    next = lending_log[inst].size();
    @(posedge clk);
  end
endtask

// Line that the running save took from its slot: the last line of the list sensed with the read
// references
function automatic int lendbound_saved_line(input int inst, input int lines[$]);
  for (int c = maint_log[inst].size() - 1; c >= 0; c--) begin
    if (maint_log[inst][c].pulse || maint_log[inst][c].refs != READ_REFS) continue;
    foreach (lines[k]) if (line_row(inst, lines[k]) == maint_log[inst][c].row) return lines[k];
  end
  return -1;
endfunction

task automatic lendbound_start(input int inst);
  int arb;
  int timing0;
  int timing1;
  int sense;
  int width = 1;
  read_reg(inst, REG_ARB, arb);
  if (arb != LENDBOUND_ARB_RESET) begin
    report_error($sformatf("instance %0d: ARB reads 0x%08x, expected its reset value 0x%08x", inst,
                           arb, LENDBOUND_ARB_RESET));
  end
  read_reg(inst, REG_TIMING0, timing0);
  read_reg(inst, REG_TIMING1, timing1);
  sense = timing0 & 'hf;
  if (sense != t_sense) begin
    report_error($sformatf("instance %0d: TIMING0.T_SENSE reads %0d, the testbench assumes %0d", inst,
                           sense, t_sense));
  end
  for (int field = 0; field < 3; field++) begin
    int value = (timing1 >> (8 * field)) & 'hff;
    if (value > width) width = value;
  end
  lendbound_bound[inst] = sense + width + 2 > 3 * sense + 16 ? sense + width + 2 : 3 * sense + 16;
  read_reg(inst, LENDING_REG_PAUSE_COUNT, lendbound_count_before[inst]);
  lendbound_log_from[inst] = lending_log[inst].size();
  lendbound_lent[inst] = 0;
  lendbound_lent_worst_wait[inst] = 0;
  lendbound_lent_worst_beat[inst] = 0;
  lendbound_behind[inst] = 0;
  lendbound_behind_worst_wait[inst] = 0;
  lendbound_behind_worst_handshake[inst] = 0;
  lendbound_behind_worst_beat[inst] = 0;
  lendbound_behind_in_pair[inst] = 0;
  lendbound_after_source[inst] = 0;
  lendbound_other[inst] = 0;
  lendbound_last_pairs[inst] = 0;
endtask

function automatic void lendbound_tally_behind(input int inst, input pwr2_behind_t result,
                                               input string what);
  int ar_wait = int'(result.handshake_at - result.valid_at);
  lendbound_behind[inst]++;
  if (ar_wait > lendbound_behind_worst_wait[inst]) lendbound_behind_worst_wait[inst] = ar_wait;
  if (result.handshake_after > lendbound_behind_worst_handshake[inst]) begin
    lendbound_behind_worst_handshake[inst] = result.handshake_after;
  end
  if (result.beat_after > lendbound_behind_worst_beat[inst]) begin
    lendbound_behind_worst_beat[inst] = result.beat_after;
  end
  $display("%s: behind the last verify sense of row %0d (cycle %0d): ARVALID %0d, handshake %0d, first beat %0d cycles after it",
           what, result.job_row, result.job_cycle, result.valid_after, result.handshake_after,
           result.beat_after);
  pwr2_check_behind(inst, what, result);
endfunction

// Sort one read of pwr2_read_behind_job once its job has completed and check it. Returns 1 when
// the read waited behind a job's last verify sense.
function automatic bit lendbound_classify(input int inst, input pwr2_behind_t result, input int from,
                                          input string what);
  lending_span_t spans[$];
  int sense = -1;
  int lent = -1;
  int arrived = -1;
  int ar_wait;
  int beat;
  if (result.sense_at == 0) return 1'b0;
  for (int k = from; k < lending_log[inst].size(); k++) begin
    if (lending_log[inst][k].cycle == result.sense_at && lending_log[inst][k].row == result.row &&
        !lending_log[inst][k].pulse && !lending_log[inst][k].verify) begin
      sense = k;
      break;
    end
  end
  if (sense < 0) begin
    report_error($sformatf("instance %0d: %s: the read's sense at cycle %0d is not in the command log",
                           inst, what, result.sense_at));
    return 1'b0;
  end
  lending_spans(inst, from, spans);
  foreach (spans[k]) begin
    if (spans[k].first < sense && sense < spans[k].last) lent = k;
    if (result.valid_at >= spans[k].first_cycle && result.valid_at <= spans[k].last_cycle) arrived = k;
  end
  ar_wait = int'(result.handshake_at - result.valid_at);
  beat = int'(result.response_at - result.handshake_at);

  // Rose in a program part: lent by that job, or behind its last verify
  if (arrived >= 0) begin
    if (lent == arrived) begin
      lendbound_lent[inst]++;
      if (ar_wait > lendbound_lent_worst_wait[inst]) lendbound_lent_worst_wait[inst] = ar_wait;
      if (beat > lendbound_lent_worst_beat[inst]) lendbound_lent_worst_beat[inst] = beat;
      $display("%s: lent by the job on row %0d (program part cycles %0d to %0d): ARVALID at cycle %0d, handshake %0d cycles later, first beat %0d after that",
               what, spans[arrived].row, spans[arrived].first_cycle, spans[arrived].last_cycle,
               result.valid_at, ar_wait, beat);
      if (ar_wait > lendbound_bound[inst]) begin
        report_error($sformatf("instance %0d: %s: read lent by the job on row %0d: ARVALID rose at cycle %0d in its program part (cycles %0d to %0d), AR handshake %0d cycles later, bound %0d",
                               inst, what, spans[arrived].row, result.valid_at,
                               spans[arrived].first_cycle, spans[arrived].last_cycle, ar_wait,
                               lendbound_bound[inst]));
      end
      return 1'b0;
    end
    if (lent < 0 && result.in_scope && result.job_cycle == spans[arrived].last_cycle) begin
      lendbound_behind_in_pair[inst]++;
      lendbound_tally_behind(inst, result, what);
      return 1'b1;
    end
    report_error($sformatf("instance %0d: %s: ARVALID rose at cycle %0d in the program part of row %0d (cycles %0d to %0d), and the read, sensed at cycle %0d after a command on row %0d at cycle %0d, was neither lent by that job nor taken behind its last verify sense",
                           inst, what, result.valid_at, spans[arrived].row, spans[arrived].first_cycle,
                           spans[arrived].last_cycle, result.sense_at, result.job_row, result.job_cycle));
    lendbound_other[inst]++;
    return 1'b0;
  end

  // Rose outside every program part
  if (lent >= 0) begin
    lendbound_after_source[inst]++;
    $display("%s: lent by the job on row %0d after ARVALID rose at cycle %0d, before its program part",
             what, spans[lent].row, result.valid_at);
    return 1'b0;
  end
  if (result.in_scope) begin
    lendbound_tally_behind(inst, result, what);
    return 1'b1;
  end
  pwr2_check_behind(inst, what, result);
  lendbound_other[inst]++;
  $display("%s: ARVALID at cycle %0d, outside every program part and not behind a last verify sense",
           what, result.valid_at);
  return 1'b0;
endfunction

task automatic lendbound_finish(input int inst, input string what);
  lending_span_t spans[$];
  $display("%s: instance %0d: %0d reads lent in the program part they arrived in, worst AR wait %0d cycles (bound %0d), worst first beat %0d cycles after the handshake (limit %0d)",
           what, inst, lendbound_lent[inst], lendbound_lent_worst_wait[inst], lendbound_bound[inst],
           lendbound_lent_worst_beat[inst], t_sense + 5);
  $display("%s: instance %0d: %0d reads waited behind a job's last verify sense (%0d rose in the last verify pair, %0d after it), worst AR wait %0d cycles, handshake %0d (bound %0d) and first beat %0d (bound %0d) cycles after that sense",
           what, inst, lendbound_behind[inst], lendbound_behind_in_pair[inst],
           lendbound_behind[inst] - lendbound_behind_in_pair[inst], lendbound_behind_worst_wait[inst],
           lendbound_behind_worst_handshake[inst], t_sense + 13, lendbound_behind_worst_beat[inst],
           2 * t_sense + 18);
  $display("%s: instance %0d: %0d reads lent after a source part, %0d others; %0d offers in a last verify pair",
           what, inst, lendbound_after_source[inst], lendbound_other[inst], lendbound_last_pairs[inst]);
  if (lendbound_lent[inst] == 0) begin
    report_error($sformatf("instance %0d: %s: no read was lent in the program part it arrived in", inst,
                           what));
  end
  if (lendbound_behind[inst] == 0) begin
    report_error($sformatf("instance %0d: %s: no read waited behind a job's last verify sense", inst,
                           what));
  end
  lending_spans(inst, lendbound_log_from[inst], spans);
  lending_check_count(inst, lendbound_count_before[inst], spans, what);
endtask

// scrub_host_latency_lending: scrub_host_latency at the reset PAUSE_READS
task automatic test_scrub_host_latency_lending();
  lendbound_start(0);
  test_scrub_host_latency(1'b1);
  lendbound_finish(0, "scrub_host_latency_lending");
endtask

// read_behind_move_lending: read_behind_move at the reset PAUSE_READS
task automatic test_read_behind_move_lending();
  for (int i = 0; i < INSTANCES; i++) lendbound_start(i);
  test_read_behind_move(1'b1);
  for (int i = 0; i < INSTANCES; i++) lendbound_finish(i, "read_behind_move_lending");
endtask

`LZF_TOP_TEST(scrub_host_latency_lending, test_scrub_host_latency_lending())
`LZF_TOP_TEST(read_behind_move_lending, test_read_behind_move_lending())
