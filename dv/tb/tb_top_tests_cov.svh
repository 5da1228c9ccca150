// Top-level tests written for places the other tests do not reach, included in tb_top

// sleep_idle_zero: SLEEP_IDLE 0 sleeps after one quiet cycle, as SLEEP_IDLE 1 would, and a
// SLEEP_IDLE written below a running idle count sleeps at once. Each power-down is left by a
// read or a write, which must complete with the right data.
task automatic sleep_idle_zero_instance(input int inst);
  string what = "sleep_idle_zero";
  for (int round = 0; round < 4; round++) begin
    int la = traffic_lines[inst][round % traffic_lines[inst].size()];
    longint unsigned from;
    longint unsigned lowered;
    bit seen;
    lzf_axi_txn txn;
    if (round % 2 == 0) begin
      pwr_set_sleep_idle(inst, 0);
      pwr_set_ctrl(inst, 1'b1, 1'b1);
      pwr_wait_down(inst, 200, what, seen);
      if (!seen) return;
      from = pwr_last_busy[inst] > pwr_ctrl_written[inst] ? pwr_last_busy[inst] :
          pwr_ctrl_written[inst];
      if (pwr_down_rise[inst] <= pwr_last_busy[inst]) begin
        report_error($sformatf("instance %0d: %s: power-down rose in a busy cycle", inst, what));
      end else if (pwr_down_rise[inst] > from + 1 + PWR_ENTRY_SLACK) begin
        report_error($sformatf("instance %0d: %s: power-down rose %0d cycles after the block fell quiet, SLEEP_IDLE 0",
                               inst, what, pwr_down_rise[inst] - from));
      end
    end else begin
      // The count passes 100 with SLEEP_IDLE at 400, then SLEEP_IDLE drops to 50
      pwr_set_sleep_idle(inst, 400);
      pwr_set_ctrl(inst, 1'b1, 1'b1);
      wait_cycles(150);
      if (mac_power_down[inst] !== 1'b0) begin
        report_error($sformatf("instance %0d: %s: power-down before SLEEP_IDLE quiet cycles", inst, what));
      end
      pwr_set_sleep_idle(inst, 50);
      lowered = cycle;
      pwr_wait_down(inst, 200, what, seen);
      if (!seen) return;
      if (pwr_down_rise[inst] > lowered + PWR_ENTRY_SLACK) begin
        report_error($sformatf("instance %0d: %s: power-down rose %0d cycles after SLEEP_IDLE fell below the idle count",
                               inst, what, pwr_down_rise[inst] - lowered));
      end
    end
    wait_cycles($urandom % 20);
    if (round < 2) begin
      pwr_ar_probe[inst] = '{armed: 1'b1, default: 0};
      txn = read_line(inst, round % IDS, la);
      pwr_check_ar_wake(inst, txn, what, 1'b1, int'(pwr_t_pwrup[inst]));
    end else begin
      line_t data = random_line();
      txn = write_line(inst, round % IDS, la, data);
      axi[inst].wait_txn(txn, 20000);
      if (!txn.done || txn.bresp != RESP_OKAY) begin
        report_error($sformatf("instance %0d: %s: write after power-down not OKAY", inst, what));
      end
      txn = read_line(inst, 8, la);
      axi[inst].wait_txn(txn, 20000);
      expect_read(txn, data, {what, ", read back"});
    end

    // Back to Run before the next round changes SLEEP_IDLE
    pwr_set_ctrl(inst, 1'b0, 1'b0);
  end
  pwr_set_sleep_idle(inst, PWR_SLEEP_IDLE_RESET);
endtask

task automatic test_sleep_idle_zero();
  for (int i = 0; i < INSTANCES; i++) begin
    bring_up(i);
    pwr_lines(i, 4);
  end
  fork
    sleep_idle_zero_instance(0);
    sleep_idle_zero_instance(1);
  join
endtask

// age_saturate: with an epoch step in every cycle, region ages restored at and just below
// 0xFFFF read 0xFFFF and stay there, and a young age restored beside them keeps counting
task automatic test_age_saturate();
  int restored[3] = '{'hffff, 'hfffe, 0};
  longint unsigned written[INSTANCES][3];
  for (int i = 0; i < INSTANCES; i++) begin
    write_reg(i, REG_EPOCH, 0);
    for (int r = 0; r < 3; r++) begin
      write_reg(i, REG_AGE0 + 4 * r, restored[r]);
      written[i][r] = cycle;
    end
  end
  wait_cycles(100);
  for (int i = 0; i < INSTANCES; i++) begin
    for (int r = 0; r < 3; r++) begin
      int age;
      read_reg(i, REG_AGE0 + 4 * r, age);
      if (restored[r] != 0 && age != 'hffff) begin
        report_error($sformatf("instance %0d: age_saturate: AGE%0d reads 0x%04x, restored 0x%04x, expected 0xffff",
                               i, r, age, restored[r]));
      end else if (restored[r] == 0 && (age < 90 || age > int'(cycle - written[i][r]) + 1)) begin
        report_error($sformatf("instance %0d: age_saturate: AGE%0d reads %0d, %0d cycles after its restore to 0",
                               i, r, age, cycle - written[i][r]));
      end
    end
  end
endtask

// retry_recovers: a host read of an aged line that the region's codes cannot read returns its
// data OKAY from the first ladder step whose codes can, for that step at 1 to 8 of 8 steps. Steps
// before it repeat the region's codes, and from it on r1 is raised by five. Of two aged lines, one
// decodes clean there and one, with an odd cell flipped as well, decodes corrected.
function automatic int aged_status(input int la, input ref_set_t refs, input line_t expected);
  line_t data;
  int odd_status;
  int even_status;
  int even_bits;
  bit fmt;
  bit [7:0] flags;
  levels_t levels = g_inst[0].u_macro.peek_row(line_row(0, la), refs);
  lzf_ref_decode(levels, 1'(line_fmt(0, la)), data, odd_status, even_status, even_bits, fmt, flags);
  if (odd_status == REF_UNCORR || even_status == REF_UNCORR) return REF_UNCORR;
  if (data != expected) return -1;
  return (odd_status == REF_CORR || even_status == REF_CORR) ? REF_CORR : REF_CLEAN;
endfunction

task automatic test_retry_recovers();
  localparam int RAISE = 5;
  int lines[2] = '{'h330, 'h331};
  line_t data[2];
  ref_set_t raised = '{r2: READ_REFS.r2, r1: READ_REFS.r1 + RAISE, r0: READ_REFS.r0};
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  write_reg(0, REG_LADDER_STEPS, 8);

  // Level-10 cells drift above r1 as in fill_ladder; data are drawn until the region's codes
  // find the line uncorrectable and the raised ones read it clean, or corrected
  g_inst[0].u_macro.set_drift(0.11, 0.0, 1.0);
  foreach (lines[n]) begin
    int draws = 0;
    int wanted = n == 0 ? REF_CLEAN : REF_CORR;
    bit setup_holds;
    do begin
      data[n] = random_line();
      preload_line(0, lines[n], data[n]);
      if (n == 1) damage_line(0, lines[n], 1, 0);
      g_inst[0].u_macro.set_age(line_row(0, lines[n]), 1000.0);
      draws++;
      setup_holds = aged_status(lines[n], READ_REFS, data[n]) == REF_UNCORR
          && aged_status(lines[n], raised, data[n]) == wanted;
    end while (!setup_holds && draws < 40);
    if (!setup_holds) begin
      report_error($sformatf("set-up: no aged line that reads %s with r1 raised by %0d",
                             n == 0 ? "clean" : "corrected", RAISE));
      return;
    end
  end

  for (int step = 1; step <= 8; step++) begin
    for (int j = 0; j < 8; j++) write_reg(0, REG_LADDER0 + 4 * j, j >= step - 1 ? RAISE << 8 : 0);
    foreach (lines[n]) begin
      lzf_axi_txn txn;
      string what = $sformatf("retry_recovers, step %0d, %s line", step, n == 0 ? "clean" : "corrected");
      watch_row[0] = line_row(0, lines[n]);
      watch_row_refs[0].delete();
      txn = read_line(0, n, lines[n]);
      axi[0].wait_txn(txn);
      expect_read(txn, data[n], what);
      if (watch_row_refs[0].size() != step + 1) begin
        report_error($sformatf("%s: %0d senses, expected %0d", what, watch_row_refs[0].size(), step + 1));
      end else if (watch_row_refs[0][step] != raised || watch_row_refs[0][step - 1] != READ_REFS) begin
        report_error($sformatf("%s: last two senses with r1 codes %0d and %0d, expected %0d and %0d", what,
                               watch_row_refs[0][step - 1].r1, watch_row_refs[0][step].r1,
                               READ_REFS.r1, raised.r1));
      end
    end
  end
  watch_row[0] = -1;

  // Whole-line writes program the aged rows afresh, and they read back at step 0
  foreach (lines[n]) begin
    lzf_axi_txn txn;
    data[n] = random_line();
    txn = write_line(0, n, lines[n], data[n]);
    axi[0].wait_txn(txn);
    if (txn.bresp != RESP_OKAY) report_error("retry_recovers: write of an aged line not OKAY");
    txn = read_line(0, n, lines[n]);
    axi[0].wait_txn(txn);
    expect_read(txn, data[n], "retry_recovers, read after the write");
  end
endtask

// light_sleep_patrol: with SLEEP_EN set and PD_EN clear, a patrol that falls due wakes the block
// from light sleep, makes its visit and lets the block sleep again. The macro stays powered, the
// visits keep coming, clearing SLEEP_EN between two visits wakes the block as well, and a read
// afterwards returns its data.
task automatic light_sleep_patrol_instance(input int inst);
  localparam int SCRUB_IDLE = 400;
  longint unsigned window_end;
  longint unsigned last_command;
  int visits = 0;
  int rises = pwr_down_rises[inst];
  int commands = all_commands[inst];
  lzf_axi_txn txn;
  pwr_set_sleep_idle(inst, 40);
  write_reg(inst, REG_SCRUB, (32'h0332_0000) | SCRUB_IDLE);
  pwr_set_ctrl(inst, 1'b1, 1'b0, 1'b0);
  window_end = cycle + 8 * SCRUB_IDLE;
  last_command = cycle;
  while (cycle < window_end) begin
    @(posedge clk);
    if (all_commands[inst] != commands) begin
      // A command after a quiet spell longer than SLEEP_IDLE starts a visit
      if (cycle - last_command > 100) visits++;
      last_command = cycle;
      commands = all_commands[inst];
    end
  end
  $display("light_sleep_patrol: instance %0d: %0d visits in %0d cycles", inst, visits, 8 * SCRUB_IDLE);
  if (visits < 3) begin
    report_error($sformatf("instance %0d: light_sleep_patrol: %0d patrol visits in %0d cycles, expected at least 3",
                           inst, visits, 8 * SCRUB_IDLE));
  end
  if (pwr_down_rises[inst] != rises) begin
    report_error($sformatf("instance %0d: light_sleep_patrol: power-down with PD_EN clear", inst));
  end

  // Clearing SLEEP_EN between two visits, once the block has slept again, wakes it too
  while (cycle - last_command < 100) @(posedge clk);
  pwr_set_ctrl(inst, 1'b0, 1'b0, 1'b0);
  wait_cycles(5);
  txn = read_line(inst, 0, traffic_lines[inst][0]);
  axi[inst].wait_txn(txn, 20000);
  expect_read(txn, model_line(inst, traffic_lines[inst][0]), "light_sleep_patrol, read");
  if (pwr_down_rises[inst] != rises) begin
    report_error($sformatf("instance %0d: light_sleep_patrol: power-down with PD_EN clear", inst));
  end
  pwr_set_ctrl(inst, 1'b0, 1'b0);
endtask

task automatic test_light_sleep_patrol();
  for (int i = 0; i < INSTANCES; i++) begin
    bring_up(i);
    pwr_lines(i, 4);
  end
  fork
    light_sleep_patrol_instance(0);
    light_sleep_patrol_instance(1);
  join
endtask

`LZF_TOP_TEST(sleep_idle_zero, test_sleep_idle_zero())
`LZF_TOP_TEST(age_saturate, test_age_saturate())
`LZF_TOP_TEST(retry_recovers, test_retry_recovers())
`LZF_TOP_TEST(light_sleep_patrol, test_light_sleep_patrol())
