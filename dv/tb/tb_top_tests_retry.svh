// Top-level tests of retries racing programs and of a macro that holds its ready low, included in tb_top

// A command that waits for mac_ready keeps mac_cmd_valid high and its fields stable until it is
// taken. A reset of the controller may drop it.
int unsigned rty_held_commands[INSTANCES];
int unsigned rty_held_cycles[INSTANCES];

for (genvar i = 0; i < INSTANCES; i++) begin : g_retry_hold
  logic waiting_q;
  logic taken_q;
  logic [$bits(macro_op_e)+$bits(row_t)+$bits(ref_set_t)+$bits(pulse_kind_e)+CELLS-1:0] fields_q;
  always @(posedge clk) begin
    logic [$bits(macro_op_e)+$bits(row_t)+$bits(ref_set_t)+$bits(pulse_kind_e)+CELLS-1:0] fields;
    fields = {mac_cmd_op[i], mac_cmd_row[i], mac_cmd_refs[i], mac_cmd_kind[i], mac_cmd_mask[i]};
    if (rst_n[i] === 1'b1 && waiting_q === 1'b1) begin
      rty_held_cycles[i]++;
      if (mac_cmd_valid[i] !== 1'b1) begin
        report_error($sformatf("instance %0d: mac_cmd_valid fell before mac_ready", i));
      end else if (fields !== fields_q) begin
        report_error($sformatf("instance %0d: macro command fields changed while waiting for mac_ready",
                               i));
      end
    end
    if (rst_n[i] === 1'b1 && mac_cmd_valid[i] === 1'b1 && mac_ready[i] !== 1'b1 &&
        waiting_q !== 1'b1) begin
      rty_held_commands[i]++;
    end
    // Valid is low in the cycle after a command is taken
    if (rst_n[i] === 1'b1 && taken_q === 1'b1 && mac_cmd_valid[i] !== 1'b0) begin
      report_error($sformatf("instance %0d: mac_cmd_valid high in the cycle after a command was taken", i));
    end
    taken_q <= rst_n[i] === 1'b1 && mac_cmd_valid[i] === 1'b1 && mac_ready[i] === 1'b1;
    waiting_q <= rst_n[i] === 1'b1 && mac_cmd_valid[i] === 1'b1 && mac_ready[i] !== 1'b1;
    fields_q <= fields;
  end
end

// Commands taken on one watched row, in order: senses with their codes and pulses
typedef struct {
  bit pulse;
  ref_set_t refs;
  longint unsigned at;
} rty_event_t;

int rty_row[INSTANCES] = '{-1, -1};
rty_event_t rty_events[INSTANCES][$];

for (genvar i = 0; i < INSTANCES; i++) begin : g_retry_log
  always @(posedge clk) begin
    if (rty_row[i] >= 0 && mac_cmd_valid[i] === 1'b1 && mac_ready[i] === 1'b1 &&
        int'(mac_cmd_row[i]) == rty_row[i]) begin
      rty_events[i].push_back('{pulse: mac_cmd_op[i] == MOP_PULSE, refs: mac_cmd_refs[i], at: cycle});
    end
  end
end

function automatic bit rty_is_verify(input ref_set_t refs);
  return refs == VERIFY_LO_RESET || refs == VERIFY_HI_RESET;
endfunction

// Codes of ladder step k: the base codes plus the signed offsets, saturating at 0 and 63
function automatic ref_set_t rty_step_refs(input ref_set_t base, input int offsets[$][3], input int k);
  ref_set_t refs = base;
  int code;
  if (k == 0) return base;
  code = int'(base.r0) + offsets[k-1][0];
  refs.r0 = 6'(code < 0 ? 0 : code > 63 ? 63 : code);
  code = int'(base.r1) + offsets[k-1][1];
  refs.r1 = 6'(code < 0 ? 0 : code > 63 ? 63 : code);
  code = int'(base.r2) + offsets[k-1][2];
  refs.r2 = 6'(code < 0 ? 0 : code > 63 ? 63 : code);
  return refs;
endfunction

function automatic int rty_ladder_word(input int offsets[3]);
  return ((offsets[2] & 'h3f) << 16) | ((offsets[1] & 'h3f) << 8) | (offsets[0] & 'h3f);
endfunction

// retry_race: a read of an odd-uncorrectable line retries on a ladder whose codes lie past
// VERIFY_LO and VERIFY_HI but between the level means, so the preloaded line reads the same at
// every step. A whole-line write to that line lands at a random point of the ladder, and its
// program may complete between two attempts. The next attempt must start again at step 0: the
// fresh row, sensed with a step past the verify margin, misreads many cells and the code can
// miscorrect them into OKAY with wrong data.
int rty_races[INSTANCES];
int rty_okay[INSTANCES];
int rty_stale[INSTANCES];

task automatic retry_race_instance(input int inst, input int rounds);
  int steps = 4 + $urandom % 5;
  int offsets[$][3];
  ref_set_t refs[$];
  string text = "";
  write_reg(inst, REG_LADDER_STEPS, steps);
  // Every step gets its own codes, so a sense tells its step
  refs.push_back(READ_REFS);
  for (int k = 0; k < steps; k++) begin
    int codes[3];
    int step_offsets[3];
    ref_set_t step_refs;
    do begin
      codes[0] = 17 + $urandom % 2;
      if ($urandom % 10 < 7) begin
        // Above VERIFY_HI (r1 23, r2 42), below the means of levels 01 and 00
        codes[1] = 24 + $urandom % 3;
        codes[2] = 43 + $urandom % 10;
      end else begin
        // Below VERIFY_LO (r1 21, r2 38), above the means of levels 10 and 01
        codes[1] = 19 + $urandom % 2;
        codes[2] = 27 + $urandom % 11;
      end
      step_refs = '{r2: 6'(codes[2]), r1: 6'(codes[1]), r0: 6'(codes[0])};
    end while (step_refs inside {refs});
    step_offsets[0] = codes[0] - int'(READ_REFS.r0);
    step_offsets[1] = codes[1] - int'(READ_REFS.r1);
    step_offsets[2] = codes[2] - int'(READ_REFS.r2);
    offsets.push_back(step_offsets);
    refs.push_back(step_refs);
    write_reg(inst, REG_LADDER0 + 4 * k, rty_ladder_word(step_offsets));
  end
  for (int k = 0; k <= steps; k++) begin
    if (refs[k] != rty_step_refs(READ_REFS, offsets, k)) report_error("retry_race: ladder codes");
    text = {text, " ", refs_text(refs[k])};
  end
  $display("retry_race: instance %0d: %0d steps, codes%s", inst, steps, text);

  for (int round = 0; round < rounds; round++) begin
    int la = 'hb00 + 64 * inst + round;
    int row = line_row(inst, la);
    int waited = 0;
    int delay = $urandom % (24 * steps + 24);
    int expected_step = 0;
    int read_senses = 0;
    bit programmed = 1'b0;
    bit raced = 1'b0;
    line_t data;
    lzf_axi_txn read;
    lzf_axi_txn write;
    lzf_axi_txn after;
    preload_line(inst, la, random_line());
    damage_line(inst, la, 2, 0);
    lzf_txn_mark_bad(inst, la, now_ps());
    rty_events[inst].delete();
    rty_row[inst] = row;
    read = read_line(inst, 0, la);
    while (rty_events[inst].size() == 0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (waited == 2000) report_error($sformatf("instance %0d: retry_race: the read did not sense", inst));
    wait_cycles(delay);
    data = random_line();
    write = write_line(inst, 1, la, data);
    axi[inst].wait_txn(read, 20000);
    rty_row[inst] = -1;
    axi[inst].wait_txn(write, 20000);

    // Read senses follow the ladder, and start again at step 0 after a program of the row
    foreach (rty_events[inst][n]) begin
      rty_event_t event_seen = rty_events[inst][n];
      if (event_seen.pulse || rty_is_verify(event_seen.refs)) begin
        programmed = 1'b1;
        continue;
      end
      if (programmed && read_senses > 0) begin
        raced = 1'b1;
        expected_step = 0;
        if (event_seen.refs != refs[0]) begin
          int kept = -1;
          foreach (refs[k]) if (refs[k] == event_seen.refs && kept < 0) kept = k;
          rty_stale[inst]++;
          report_error($sformatf(
                       "instance %0d: retry_race round %0d: after a program of row %0d completed, the read sensed it at cycle %0d with %s (step %0d), expected step 0 (%s)",
                       inst, round, row, event_seen.at, refs_text(event_seen.refs), kept,
                       refs_text(refs[0])));
          if (kept >= 0) expected_step = kept;
        end
      end
      programmed = 1'b0;
      read_senses++;
      if (expected_step > steps) begin
        report_error($sformatf("instance %0d: retry_race round %0d: sense %0d of the read past the last step",
                               inst, round, read_senses));
      end else if (event_seen.refs != refs[expected_step]) begin
        report_error($sformatf("instance %0d: retry_race round %0d: sense %0d with %s, expected step %0d (%s)",
                               inst, round, read_senses, refs_text(event_seen.refs), expected_step,
                               refs_text(refs[expected_step])));
      end
      expected_step++;
    end
    if (raced) rty_races[inst]++;

    // OKAY only with the new line; SLVERR is allowed, the line was bad at the AR
    if (read.done && read.resp.size() != 0 && read.resp[0] == RESP_OKAY) begin
      rty_okay[inst]++;
      expect_read(read, data, $sformatf("retry_race instance %0d round %0d%s", inst, round,
                                        raced ? ", program between attempts" : ""));
    end
    if (write.bresp != RESP_OKAY) begin
      report_error($sformatf("instance %0d: retry_race round %0d: write not OKAY", inst, round));
    end
    after = read_line(inst, 2, la);
    axi[inst].wait_txn(after, 20000);
    expect_read(after, data, $sformatf("retry_race instance %0d round %0d, after B", inst, round));
    if (trace) begin
      $display("retry_race: instance %0d round %0d: delay %0d, %0d read senses, %s, %s", inst, round,
               delay, read_senses, raced ? "program between attempts" : "no program between",
               read.resp.size() != 0 && read.resp[0] == RESP_OKAY ? "OKAY" : "SLVERR");
    end
  end
endtask

task automatic test_retry_race();
  int rounds = 16;
  void'($value$plusargs("OPS=%d", rounds));
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  fork
    retry_race_instance(0, rounds);
    retry_race_instance(1, rounds);
  join
  for (int i = 0; i < INSTANCES; i++) begin
    $display("retry_race: instance %0d: %0d rounds, %0d with a program between two attempts, %0d read OKAY, %0d stale steps",
             i, rounds, rty_races[i], rty_okay[i], rty_stale[i]);
  end
  if (rty_races[0] + rty_races[1] == 0) begin
    report_error("retry_race: no program completed between two attempts of a read");
  end
endtask

// rand_mac_ready: random traffic with error bursts, corrected and uncorrectable lines and a
// two-step ladder, against macros that drop ready for 0 to 20 cycles at random while idle
int rty_done_reads[INSTANCES];

bit rty_watch_stop;

task automatic rty_watchdog(input int limit);
  longint completed_before[INSTANCES];
  int since[INSTANCES];
  for (int i = 0; i < INSTANCES; i++) since[i] = 0;
  while (!rty_watch_stop) begin
    @(posedge clk);
    for (int i = 0; i < INSTANCES; i++) begin
      if (axi[i].outstanding == 0 || axi[i].completed != completed_before[i]) since[i] = 0;
      else since[i]++;
      completed_before[i] = axi[i].completed;
      if (since[i] == limit) begin
        report_error($sformatf("instance %0d: no transaction completed for %0d cycles with %0d open",
                               i, limit, axi[i].outstanding));
        traffic_stop[0] = 1'b1;
        traffic_stop[1] = 1'b1;
      end
    end
  end
endtask

task automatic test_rand_mac_ready();
  int ops = 250;
  int percent = 3 + $urandom % 15;
  int kinds[3] = '{0, 0, 0};
  string stall_arg;
  void'($value$plusargs("OPS=%d", ops));
  if ($value$plusargs("MAC_READY_STALL=%s", stall_arg)) percent = -1;
  if (percent >= 0) begin
    g_inst[0].u_macro.set_ready_stalls(percent, 20);
    g_inst[1].u_macro.set_ready_stalls(percent, 20);
  end
  traffic_error_percent = 8;
  for (int i = 0; i < INSTANCES; i++) begin
    write_reg(i, REG_LADDER_STEPS, 2);
    write_reg(i, REG_LADDER0, (1 << 16) | (1 << 8) | 6'h3f);
    write_reg(i, REG_LADDER0 + 4, (6'h3f << 16) | (6'h3f << 8) | 1);
    bring_up(i);
    make_line_set(i, 6);
    axi[i].r_ready_percent = 70;
    axi[i].b_ready_percent = 70;
  end
  fork
    rty_watchdog(20000);
  join_none
  for (int phase = 0; phase < 3 && !traffic_stop[0] && !traffic_stop[1]; phase++) begin
    for (int i = 0; i < INSTANCES; i++) begin
      lzf_axi_txn txn;
      axi[i].wait_idle();
      foreach (traffic_lines[i][k]) txn = write_line(i, k, traffic_lines[i][k], random_line());
      wait_quiet(i);
      foreach (traffic_lines[i][k]) begin
        int kind = $urandom % 3;
        kinds[kind]++;
        if (kind == 1) damage_line(i, traffic_lines[i][k], 1, 2);
        if (kind == 2) begin
          damage_line(i, traffic_lines[i][k], 2, 0);
          lzf_txn_mark_bad(i, traffic_lines[i][k], now_ps());
        end
      end
    end
    fork
      traffic(0, ops);
      traffic(1, ops);
    join
  end
  for (int i = 0; i < INSTANCES; i++) axi[i].wait_idle(40000);
  rty_watch_stop = 1'b1;
  for (int i = 0; i < INSTANCES; i++) begin
    int unsigned windows = i == 0 ? g_inst[0].u_macro.ready_stall_windows() :
                                    g_inst[1].u_macro.ready_stall_windows();
    $display("rand_mac_ready: instance %0d: %0d ready-low windows, %0d commands held for ready over %0d cycles, %0d reads (%0d SLVERR)",
             i, windows, rty_held_commands[i], rty_held_cycles[i], axi[i].read_count,
             axi[i].slverr_reads);
    if (windows == 0 || rty_held_commands[i] == 0) begin
      report_error($sformatf("instance %0d: rand_mac_ready: no command waited for ready", i));
    end
  end
  $display("rand_mac_ready: %0d clean, %0d correctable and %0d uncorrectable line phases", kinds[0],
           kinds[1], kinds[2]);
endtask

`LZF_TOP_TEST(retry_race, test_retry_race())
`LZF_TOP_TEST(rand_mac_ready, test_rand_mac_ready())
