// Top-level tests of the power-up wait, macro ready stalls, sleep entry behind line jobs and
// migration turned off, included in tb_top

localparam int PWR2_REG_VERSION = 'h01c;
localparam int PWR2_VERSION = 'h0000_0100;

// Power-up wait at the macro port
//
// f is the first cycle with mac_power_down low after a power-down, or the first cycle after the
// block leaves reset, and u the first cycle at or after f + T_PWRUP with mac_ready high. The
// port must keep mac_cmd_valid low in every cycle from f to u + 1. After a reset we take f one
// cycle after the first cycle with rst_n high, which is no later than the specified f, so the
// window checked may end a cycle early but never flags a legal command.
bit pwr2_wait_active[INSTANCES];
longint unsigned pwr2_wait_from[INSTANCES];
longint unsigned pwr2_wait_until[INSTANCES];
bit pwr2_wait_ready_seen[INSTANCES];
bit pwr2_wait_after_reset[INSTANCES];
int unsigned pwr2_waits[INSTANCES];
int unsigned pwr2_reset_waits[INSTANCES];
int unsigned pwr2_early_waits[INSTANCES];
int unsigned pwr2_late_waits[INSTANCES];
int unsigned pwr2_late_reset_waits[INSTANCES];
int unsigned pwr2_wait_violations[INSTANCES];
bit pwr2_wait_early[INSTANCES];
longint unsigned pwr2_ready_low_at[INSTANCES];
longint unsigned pwr2_reset_at[INSTANCES];
bit pwr2_ready_low_at_reset[INSTANCES];
int unsigned pwr2_resets_in_stall[INSTANCES];
int unsigned pwr2_entries_in_stall[INSTANCES];

// AXI closed during a wake-up
//
// After a power-down the block stays closed to AXI until it is in Run, which it enters at the end
// of u, the first cycle at or after f + T_PWRUP with mac_ready high (Power states, Wake-up, in
// doc/interface.rst). No AR or AW handshake may come before u + 1, so never before
// f + T_PWRUP + 1, however early the macro is ready. A wake-up after a reset is not one, because
// the block leaves reset in Run. Checked while pwr2_axi_check is set.
bit pwr2_axi_check[INSTANCES];
bit pwr2_axi_closed[INSTANCES];
bit pwr2_axi_waiting[INSTANCES];
longint unsigned pwr2_axi_from[INSTANCES];
int unsigned pwr2_axi_held[INSTANCES];
int unsigned pwr2_axi_violations[INSTANCES];

for (genvar i = 0; i < INSTANCES; i++) begin : g_power2_mon
  logic down_q;
  logic in_reset_q = 1'b1;
  always @(posedge clk) begin
    bit start;
    bit after_reset;
    bit ar_hs;
    bit aw_hs;
    start = 1'b0;
    after_reset = 1'b0;
    ar_hs = g_inst[i].axi_bus.arvalid === 1'b1 && g_inst[i].axi_bus.arready === 1'b1;
    aw_hs = g_inst[i].axi_bus.awvalid === 1'b1 && g_inst[i].axi_bus.awready === 1'b1;
    if (rst_n[i] !== 1'b1) begin
      pwr2_axi_closed[i] = 1'b0;
      if (in_reset_q !== 1'b1) begin
        pwr2_reset_at[i] = cycle;
        pwr2_ready_low_at_reset[i] = mac_ready[i] !== 1'b1;
        if (mac_ready[i] !== 1'b1) pwr2_resets_in_stall[i]++;
      end
      pwr2_wait_active[i] = 1'b0;
      in_reset_q <= 1'b1;
      down_q <= 1'b0;
    end else begin
      if (in_reset_q === 1'b1) begin
        start = 1'b1;
        after_reset = 1'b1;
      end else if (down_q === 1'b1 && mac_power_down[i] !== 1'b1) begin
        start = 1'b1;
      end
      in_reset_q <= 1'b0;
      down_q <= mac_power_down[i];

      // Ready-low cycles of the macro outside power-down and commands
      if (mac_ready[i] !== 1'b1 && mac_power_down[i] !== 1'b1 && mac_cmd_valid[i] !== 1'b1) begin
        pwr2_ready_low_at[i] = cycle;
      end

      // Entry while the macro held ready low in the SLEEP_IDLE window before it
      if (mac_power_down[i] === 1'b1 && down_q !== 1'b1 &&
          cycle - pwr2_ready_low_at[i] <= pwr_sleep_idle[i]) begin
        pwr2_entries_in_stall[i]++;
      end

      if (start) begin
        pwr2_wait_active[i] = 1'b1;
        pwr2_wait_from[i] = after_reset ? cycle + 1 : cycle;
        pwr2_wait_ready_seen[i] = 1'b0;
        pwr2_wait_early[i] = 1'b0;
        pwr2_wait_after_reset[i] = after_reset;
        pwr2_waits[i]++;
        if (after_reset) pwr2_reset_waits[i]++;
      end
      // No AR or AW taken from f to u
      if (start && !after_reset) begin
        pwr2_axi_closed[i] = 1'b1;
        pwr2_axi_waiting[i] = 1'b0;
        pwr2_axi_from[i] = cycle;
      end
      if (pwr2_axi_closed[i]) begin
        if (pwr2_axi_check[i] && (ar_hs || aw_hs)) begin
          pwr2_axi_violations[i]++;
          report_error($sformatf(
                       "instance %0d: %s taken %0d cycles after power-down fell, before the wake-up ended (T_PWRUP %0d)",
                       i, ar_hs ? "AR" : "AW", cycle - pwr2_axi_from[i], pwr_t_pwrup[i]));
        end
        if (pwr2_axi_check[i] && !pwr2_axi_waiting[i] &&
            (g_inst[i].axi_bus.arvalid === 1'b1 || g_inst[i].axi_bus.awvalid === 1'b1)) begin
          pwr2_axi_waiting[i] = 1'b1;
          pwr2_axi_held[i]++;
        end
        if (cycle >= pwr2_axi_from[i] + pwr_t_pwrup[i] && mac_ready[i] === 1'b1) begin
          pwr2_axi_closed[i] = 1'b0;
        end
      end

      if (pwr2_wait_active[i] && cycle >= pwr2_wait_from[i]) begin
        if (mac_cmd_valid[i] === 1'b1) begin
          pwr2_wait_violations[i]++;
          report_error($sformatf(
                       "instance %0d: mac_cmd_valid high %0d cycles into the power-up wait (T_PWRUP %0d, %s)",
                       i, cycle - pwr2_wait_from[i], pwr_t_pwrup[i],
                       pwr2_wait_ready_seen[i] ? "mac_ready seen after T_PWRUP" :
                                                 "mac_ready not yet high after T_PWRUP"));
          pwr2_wait_active[i] = 1'b0;
        end else if (pwr2_wait_ready_seen[i] && cycle >= pwr2_wait_until[i]) begin
          pwr2_wait_active[i] = 1'b0;
        end else if (!pwr2_wait_ready_seen[i]) begin
          if (cycle < pwr2_wait_from[i] + pwr_t_pwrup[i]) begin
            if (mac_ready[i] === 1'b1 && !pwr2_wait_early[i]) begin
              pwr2_wait_early[i] = 1'b1;
              pwr2_early_waits[i]++;
            end
          end else begin
            if (cycle == pwr2_wait_from[i] + pwr_t_pwrup[i] && mac_ready[i] !== 1'b1) begin
              pwr2_late_waits[i]++;
              if (pwr2_wait_after_reset[i]) pwr2_late_reset_waits[i]++;
            end
            if (mac_ready[i] === 1'b1) begin
              pwr2_wait_ready_seen[i] = 1'b1;
              pwr2_wait_until[i] = cycle + 1;
            end
          end
        end
      end
    end
  end
end

// Common steps

function automatic void pwr2_ready_stalls(input int inst, input int percent, input int max_cycles);
  if (inst == 0) g_inst[0].u_macro.set_ready_stalls(percent, max_cycles);
  else g_inst[1].u_macro.set_ready_stalls(percent, max_cycles);
endfunction

// Cycles the macro model's current ready-low window has left
function automatic int unsigned pwr2_stall_left(input int inst);
  return inst == 0 ? g_inst[0].u_macro.stall_left : g_inst[1].u_macro.stall_left;
endfunction

function automatic int unsigned pwr2_stall_windows(input int inst);
  return inst == 0 ? g_inst[0].u_macro.ready_stall_windows() :
                     g_inst[1].u_macro.ready_stall_windows();
endfunction

// Power-down must rise within SLEEP_IDLE and the entry slack of the later of the last activity
// and the CTRL write. A job that ends without a B response is still running after its last
// command, for the decode of its verify and its completion, which job_tail allows for.
task automatic pwr2_check_entry(input int inst, input string what, input int job_tail = 0);
  longint unsigned from;
  from = pwr_last_busy[inst] > pwr_ctrl_written[inst] ? pwr_last_busy[inst] : pwr_ctrl_written[inst];
  if (pwr_down_rise[inst] > from + pwr_sleep_idle[inst] + PWR_ENTRY_SLACK + job_tail) begin
    report_error($sformatf("instance %0d: %s: power-down %0d cycles after the block fell quiet, SLEEP_IDLE %0d",
                           inst, what, pwr_down_rise[inst] - from, pwr_sleep_idle[inst]));
  end
endtask

// The last power-up wait was checked, and its first command came no earlier than f + T_PWRUP + 2
task automatic pwr2_check_first_command(input int inst, input int gaps_before, input string what);
  if (pwr_up_gaps[inst].size() == gaps_before) begin
    report_error($sformatf("instance %0d: %s: no command after the power-up", inst, what));
  end else if (pwr_up_gaps[inst][$] < int'(pwr_t_pwrup[inst]) + 2) begin
    report_error($sformatf("instance %0d: %s: first command %0d cycles after power-down fell, T_PWRUP %0d allows %0d at the earliest",
                           inst, what, pwr_up_gaps[inst][$], pwr_t_pwrup[inst],
                           pwr_t_pwrup[inst] + 2));
  end
endtask

// A few random requests over the test's lines, checked by the scoreboard, then idle
task automatic pwr2_traffic(input int inst, input int ops);
  traffic(inst, ops, 4);
  axi[inst].wait_idle(40000);
endtask

// power_down_mac_ready_early: after each power-down the macro raises ready well before T_PWRUP
// ends. No command may be valid at the port until T_PWRUP cycles and a ready cycle after them
// have passed, and requests after the wake are served correctly.
task automatic ready_early_instance(input int inst);
  int pwrups[6] = '{PWR_T_PWRUP_RESET, 40, 24, 8, 60, 16};
  int readies[6] = '{3, 1, 10, 2, 5, 0};
  pwr_set_sleep_idle(inst, 20);
  pwr2_axi_check[inst] = 1'b1;
  for (int round = 0; round < 12; round++) begin
    int kind = round % 3;
    int la = traffic_lines[inst][round % traffic_lines[inst].size()];
    int early = pwr2_early_waits[inst];
    int waits = pwr2_waits[inst];
    int gaps = pwr_up_gaps[inst].size();
    string what = $sformatf("power_down_mac_ready_early round %0d", round);
    bit seen;
    lzf_axi_txn txn;
    pwr_set_pwrup(inst, pwrups[round%6], readies[round%6]);
    pwr_set_ctrl(inst, 1'b1, 1'b1);
    pwr_wait_down(inst, 2000, what, seen);
    if (!seen) continue;
    pwr2_check_entry(inst, what);
    wait_cycles($urandom % 50);
    case (kind)
      0: begin
        pwr_ar_probe[inst] = '{armed: 1'b1, default: 0};
        txn = read_line(inst, round % IDS, la);
        pwr_check_ar_wake(inst, txn, what, 1'b1, pwrups[round%6]);
      end
      1: begin
        line_t data = random_line();
        txn = write_line(inst, round % IDS, la, data);
        axi[inst].wait_txn(txn, 20000);
        if (txn.bresp != RESP_OKAY) report_error($sformatf("instance %0d: %s: write not OKAY", inst, what));
        txn = read_line(inst, 8, la);
        axi[inst].wait_txn(txn, 20000);
        expect_read(txn, data, what);
      end
      default: begin
        // Clearing PD_EN ends power-down; a read then waits for the power-up
        pwr_set_ctrl(inst, 1'b0, 1'b0);
        txn = read_line(inst, round % IDS, la);
        axi[inst].wait_txn(txn, 20000);
        expect_read(txn, model_line(inst, la), what);
      end
    endcase
    pwr_set_ctrl(inst, 1'b0, 1'b0);
    pwr2_traffic(inst, 12);
    if (pwr2_waits[inst] == waits) begin
      report_error($sformatf("instance %0d: %s: no power-up wait was seen at the port", inst, what));
    end else if (pwr2_early_waits[inst] == early) begin
      report_error($sformatf("instance %0d: %s: the macro was not ready early in the wait (T_PWRUP %0d, ready after %0d)",
                             inst, what, pwrups[round%6], readies[round%6]));
    end
    pwr2_check_first_command(inst, gaps, what);
    if (pwr_up_gaps[inst].size() != gaps) begin
      $display("%s: instance %0d: first command %0d cycles after power-down fell (T_PWRUP %0d, macro ready after %0d)",
               what, inst, pwr_up_gaps[inst][$], pwrups[round%6], readies[round%6]);
    end
  end
  pwr2_axi_check[inst] = 1'b0;
  pwr_set_pwrup(inst, PWR_T_PWRUP_RESET);

  // Reads and writes issued while powered down must have waited in some of the wake-ups
  if (pwr2_axi_held[inst] == 0) begin
    report_error($sformatf("instance %0d: power_down_mac_ready_early: no AR or AW was held in a wake-up",
                           inst));
  end
endtask

task automatic test_power_down_mac_ready_early();
  for (int i = 0; i < INSTANCES; i++) begin
    bring_up(i);
    pwr_lines(i, 6);
  end
  fork
    ready_early_instance(0);
    ready_early_instance(1);
  join
  for (int i = 0; i < INSTANCES; i++) begin
    $display("power_down_mac_ready_early: instance %0d: %0d power-up waits, %0d with ready early, %0d commands in a wait, %0d with AR or AW held, %0d taken early",
             i, pwr2_waits[i], pwr2_early_waits[i], pwr2_wait_violations[i], pwr2_axi_held[i],
             pwr2_axi_violations[i]);
  end
endtask

// mac_ready_power_down: the macro drops ready at random while idle, around power-down entry and
// across the power-up. Entry still comes SLEEP_IDLE quiet cycles after the last activity, the
// wait runs until T_PWRUP has passed and the macro is ready, and traffic is served throughout.
task automatic ready_power_down_instance(input int inst);
  pwr_set_sleep_idle(inst, 24);
  pwr2_ready_stalls(inst, 25, 20);
  for (int round = 0; round < 10; round++) begin
    int la = traffic_lines[inst][round % traffic_lines[inst].size()];
    int gaps = pwr_up_gaps[inst].size();
    string what = $sformatf("mac_ready_power_down round %0d", round);
    bit seen;
    lzf_axi_txn txn;
    pwr_set_pwrup(inst, round % 2 ? 12 : PWR_T_PWRUP_RESET);
    pwr2_traffic(inst, 8);
    pwr_set_ctrl(inst, 1'b1, 1'b1);
    pwr_wait_down(inst, 2000, what, seen);
    if (!seen) continue;
    pwr2_check_entry(inst, what);
    wait_cycles($urandom % 40);

    // The stalls go on across the wake; half of the rounds make them near certain
    if (round % 2 == 1) pwr2_ready_stalls(inst, 100, 24);
    if (round % 3 == 0) begin
      line_t data = random_line();
      txn = write_line(inst, round % IDS, la, data);
      axi[inst].wait_txn(txn, 20000);
      if (txn.bresp != RESP_OKAY) report_error($sformatf("instance %0d: %s: write not OKAY", inst, what));
    end else begin
      pwr_ar_probe[inst] = '{armed: 1'b1, default: 0};
      txn = read_line(inst, round % IDS, la);
      axi[inst].wait_txn(txn, 20000);
      expect_read(txn, model_line(inst, la), what);
    end
    pwr2_ready_stalls(inst, 25, 20);
    pwr2_check_first_command(inst, gaps, what);
    pwr_set_ctrl(inst, 1'b0, 1'b0);
  end
  pwr2_ready_stalls(inst, 0, 0);
  pwr2_traffic(inst, 20);
  pwr_set_pwrup(inst, PWR_T_PWRUP_RESET);
  $display("mac_ready_power_down: instance %0d: %0d ready-low windows, %0d entries with ready low in the idle window, %0d waits, %0d with ready low at T_PWRUP",
           inst, pwr2_stall_windows(inst), pwr2_entries_in_stall[inst], pwr2_waits[inst],
           pwr2_late_waits[inst]);
  if (pwr2_entries_in_stall[inst] == 0) begin
    report_error($sformatf("instance %0d: mac_ready_power_down: no power-down entry overlapped a ready-low window",
                           inst));
  end
  if (pwr2_late_waits[inst] == 0) begin
    report_error($sformatf("instance %0d: mac_ready_power_down: no power-up wait outlasted T_PWRUP by a ready-low window",
                           inst));
  end
endtask

task automatic test_mac_ready_power_down();
  for (int i = 0; i < INSTANCES; i++) begin
    bring_up(i);
    pwr_lines(i, 6);
  end
  fork
    ready_power_down_instance(0);
    ready_power_down_instance(1);
  join
endtask

// mac_ready_reset: resets during traffic, each asserted while the macro holds ready low, and
// with ready stalls across the power-up wait that follows. No command may reach the port in the
// wait, and after the map is restored every line reads back.
task automatic ready_reset_instance(input int inst, input int resets);
  for (int k = 0; k < resets; k++) begin
    int waited = 0;
    wait_cycles(600 + $urandom % 600);
    traffic_pause[inst] = 1'b1;
    pwr2_ready_stalls(inst, 60, 24);
    while (!(pwr2_stall_left(inst) > 2 && mac_cmd_valid[inst] !== 1'b1 && mac_pulse_en[inst] !== 1'b1) &&
           waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    set_abort_allowed(inst, 1'b1);
    reset_assert(inst);
    pwr2_ready_stalls(inst, 100, 30);
    // Poll the release. The Verilator build dereferences a null pointer at start-up when a wait
    // statement in a forked block reads a task argument.
    fork
      begin
        while (rst_n[inst] !== 1'b1) @(posedge clk);
        wait_cycles(PWR_T_PWRUP_RESET + 6);
        pwr2_ready_stalls(inst, 20, 12);
      end
    join_none
    recover_after_reset(inst, 3 + $urandom % 4);
    set_abort_allowed(inst, 1'b0);
    traffic_pause[inst] = 1'b0;
  end
  pwr2_ready_stalls(inst, 0, 0);
endtask

task automatic test_mac_ready_reset();
  int resets = 3;
  for (int i = 0; i < INSTANCES; i++) begin
    set_test_map(i);
    save_map(i);
    make_line_set(i, 8);
    bring_up(i);
    axi[i].r_ready_percent = 80;
    axi[i].b_ready_percent = 80;
  end
  fork
    traffic(0, 500);
    traffic(1, 500);
    ready_reset_instance(0, resets);
    ready_reset_instance(1, resets);
  join
  for (int i = 0; i < INSTANCES; i++) begin
    axi[i].wait_idle(40000);
    $display("mac_ready_reset: instance %0d: %0d resets, %0d asserted with ready low, %0d waits after a reset, %0d of them with ready low at T_PWRUP, %0d pulses cut",
             i, resets, pwr2_resets_in_stall[i], pwr2_reset_waits[i], pwr2_late_reset_waits[i],
             i == 0 ? g_inst[0].u_macro.aborted_pulses() : g_inst[1].u_macro.aborted_pulses());
    if (pwr2_resets_in_stall[i] < resets) begin
      report_error($sformatf("instance %0d: mac_ready_reset: %0d of %0d resets came with ready low",
                             i, pwr2_resets_in_stall[i], resets));
    end
    if (pwr2_late_reset_waits[i] == 0) begin
      report_error($sformatf("instance %0d: mac_ready_reset: no wait after a reset outlasted T_PWRUP by a ready-low window",
                             i));
    end
  end
endtask

// Sleep requested behind work in flight

function automatic int pwr2_count(input int unsigned counts[int], input int row);
  return counts.exists(row) ? int'(counts[row]) : 0;
endfunction

// Half of a line written with random strobes, so that its entry needs a fill read
function automatic lzf_axi_txn pwr2_partial_write(input int inst, input int id, input int la);
  longint unsigned beats[$];
  bit [7:0] strobes[$];
  for (int beat = 0; beat < BEATS / 2; beat++) begin
    beats.push_back({$urandom, $urandom});
    strobes.push_back(beat == 0 ? 8'hff : 8'($urandom));
  end
  return axi[inst].write(id, la * 64, BEATS / 2 - 1, 3, BURST_INCR, beats, strobes);
endfunction

// sleep_during_fill: SLEEP_EN and PD_EN are set right after the fill read of a partial write
// was taken by the macro, before its program pulses. Power-down waits for the program, the B
// response and SLEEP_IDLE quiet cycles, and the merged line reads back after the wake.
task automatic sleep_fill_instance(input int inst);
  int idle_values[4] = '{40, 16, 120, 64};
  for (int round = 0; round < 4; round++) begin
    int la = pwr_line(inst, round);
    int row = line_row(inst, la);
    int senses = pwr2_count(row_senses[inst], row);
    int pulses = pwr2_count(row_pulses[inst], row);
    int pulses_at_request;
    int waited = 0;
    string what = $sformatf("sleep_during_fill round %0d", round);
    bit seen;
    lzf_axi_txn write;
    lzf_axi_txn read;
    pwr_set_sleep_idle(inst, idle_values[round]);
    write = pwr2_partial_write(inst, round, la);
    while (pwr2_count(row_senses[inst], row) == senses && !write.done && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    pulses_at_request = pwr2_count(row_pulses[inst], row);
    pwr_set_ctrl(inst, 1'b1, 1'b1);

    // The corner: the fill read was sensed and its program had not started
    if (pwr2_count(row_senses[inst], row) == senses || write.done || pulses_at_request != pulses) begin
      report_error($sformatf("instance %0d: %s: sleep not requested between the fill read and the program (senses %0d, pulses %0d, B %0d)",
                             inst, what, pwr2_count(row_senses[inst], row) - senses,
                             pulses_at_request - pulses, write.done));
    end
    axi[inst].wait_txn(write, 20000);
    if (!write.done || write.bresp != RESP_OKAY) begin
      report_error($sformatf("instance %0d: %s: partial write not OKAY", inst, what));
    end
    if (pwr2_count(row_pulses[inst], row) == pulses_at_request) begin
      report_error($sformatf("instance %0d: %s: the program did not pulse the row", inst, what));
    end
    pwr_wait_down(inst, 20000, what, seen);
    if (seen) pwr2_check_entry(inst, what);
    $display("%s: instance %0d: sleep set %0d cycles after the fill sense, power-down %0d cycles after the last activity (SLEEP_IDLE %0d)",
             what, inst, waited, pwr_down_rise[inst] - pwr_last_busy[inst], pwr_sleep_idle[inst]);
    pwr_ar_probe[inst] = '{armed: 1'b1, default: 0};
    read = read_line(inst, 4 + round, la);
    pwr_check_ar_wake(inst, read, what, 1'b1, pwr_t_pwrup[inst]);
    pwr_set_ctrl(inst, 1'b0, 1'b0);
    wait_quiet(inst);
  end
endtask

task automatic test_sleep_during_fill();
  for (int i = 0; i < INSTANCES; i++) begin
    bring_up(i);
    pwr_lines(i, 4);
  end
  fork
    sleep_fill_instance(0);
    sleep_fill_instance(1);
  join
endtask

// sleep_during_patrol: REFRESH_BITS 1 and a line with one corrected bit at slot 6. SLEEP_EN and
// PD_EN are set as the patrol senses that line, so the request falls into the visit that saves
// the line to the gap row. Power-down waits for the save and its restore, and the refreshed line
// and its neighbours read back.
task automatic sleep_patrol_instance(input int inst);
  localparam int SLOT = 6;
  int row = line_row(inst, SLOT);
  int from;
  int gap_pulses_after = 0;
  int row_commands_after = 0;
  longint unsigned requested;
  longint unsigned last_job_command = 0;
  longint unsigned since = cycle;
  bit found = 1'b0;
  bit seen;
  bit uncorr;
  bit fmt;
  int value;
  lzf_axi_txn txn;

  pwr_set_sleep_idle(inst, 40);
  maint_log_on[inst] = 1'b1;
  maint_ctrl(inst, 1'b1, 1'b0);
  from = maint_log[inst].size();
  while (!found && cycle - since < MAINT_LIMIT) begin
    for (int c = from; c < maint_log[inst].size(); c++) begin
      if (!maint_log[inst][c].pulse && maint_log[inst][c].refs == READ_REFS &&
          maint_log[inst][c].row == row) begin
        found = 1'b1;
      end
    end
    from = maint_log[inst].size();
    if (!found) @(posedge clk);
  end
  if (!found) begin
    report_error($sformatf("instance %0d: sleep_during_patrol: the patrol did not visit slot %0d", inst,
                           SLOT));
    return;
  end

  // The next visit only after the wake, so that the block can fall quiet
  scrub_config(inst, 600, 1);
  pwr_set_ctrl(inst, 1'b1, 1'b1, 1'b0);
  requested = cycle;
  pwr_wait_down(inst, 20000, "sleep_during_patrol", seen);
  if (!seen) return;
  pwr2_check_entry(inst, "sleep_during_patrol", t_sense + 13);

  // The corner: the save programmed the gap row after the request, and the restore followed;
  // both ended before power-down rose
  foreach (maint_log[inst][c]) begin
    if (maint_log[inst][c].cycle < requested) continue;
    if (maint_log[inst][c].cycle < pwr_down_rise[inst]) last_job_command = maint_log[inst][c].cycle;
    if (maint_log[inst][c].pulse && maint_log[inst][c].row == MAINT_GAP_ROW) gap_pulses_after++;
    if (maint_log[inst][c].pulse && maint_log[inst][c].row == row) row_commands_after++;
  end
  read_reg(inst, REG_REWRITE, value);
  $display("sleep_during_patrol: instance %0d: sleep set at %0d, %0d save pulses after it, %0d restore pulses, last job command %0d, power-down at %0d",
           inst, requested, gap_pulses_after, row_commands_after, last_job_command,
           pwr_down_rise[inst]);
  if (gap_pulses_after == 0) begin
    report_error($sformatf("instance %0d: sleep_during_patrol: no save pulse after the sleep request",
                           inst));
  end
  if (row_commands_after == 0) begin
    report_error($sformatf("instance %0d: sleep_during_patrol: no restore before power-down", inst));
  end
  if (value < 0) begin
    report_error($sformatf("instance %0d: sleep_during_patrol: REWRITE.VALID set in power-down", inst));
  end
  expect_reg(inst, REG_MAP_SEQ, -1, 2, "sleep_during_patrol: save and restore, two map changes");

  // Wake, pause, read back
  pwr_set_ctrl(inst, 1'b0, 1'b0, 1'b0);
  scrub_settle(inst);
  if (corrected_bits(inst, row, 1'b0, uncorr, fmt) != 0 || uncorr) begin
    report_error($sformatf("instance %0d: sleep_during_patrol: slot %0d not clean after its refresh",
                           inst, SLOT));
  end
  for (int slot = 1; slot < 10; slot++) begin
    txn = read_line(inst, slot % IDS, slot);
    axi[inst].wait_txn(txn, 20000);
    expect_read(txn, model_line(inst, slot), "sleep_during_patrol, read back");
  end
  lzf_txn_map_hw_changed(inst);
  save_map(inst);
  scan_map(inst, "sleep_during_patrol");
endtask

task automatic test_sleep_during_patrol();
  for (int i = 0; i < INSTANCES; i++) begin
    scrub_config(i, 4, 1);
    for (int slot = 1; slot < 10; slot++) preload_line(i, slot, random_line());
    damaged_line(i, 6, 0, 1);
    lzf_txn_map_hw_changed(i);
    bring_up(i);
  end
  fork
    sleep_patrol_instance(0);
    sleep_patrol_instance(1);
  join
endtask

// sleep_during_map_hold: MAP_SYNC set and MAP_ACK behind MAP_SEQ, so the host programs are held
// with their B responses. SLEEP_EN and PD_EN set during the hold must not power down while the
// writes are open; reads go on. After MAP_ACK the writes complete OKAY, the block sleeps, and
// every line reads back after the wake.
task automatic sleep_map_hold_instance(input int inst);
  localparam int HELD = 3;
  lzf_axi_txn writes[$];
  lzf_axi_txn txn;
  int seq;
  int status;
  int rises;
  bit seen;

  pwr_set_sleep_idle(inst, 32);
  read_reg(inst, REG_MAP_SEQ, seq);
  write_reg(inst, REG_MAP_ACK, (seq + 1) & 'hffff);
  for (int k = 0; k < HELD; k++) begin
    if (k == HELD - 1) writes.push_back(pwr2_partial_write(inst, k, pwr_line(inst, k)));
    else writes.push_back(write_line(inst, k, pwr_line(inst, k), random_line()));
  end
  wait_all_w(writes);
  pwr_set_ctrl(inst, 1'b1, 1'b1);
  rises = pwr_down_rises[inst];

  // The corner: busy and held at the request, no B yet
  read_reg(inst, REG_STATUS, status);
  if ((status & 3) != 3) begin
    report_error($sformatf("instance %0d: sleep_during_map_hold: STATUS 0x%0x at the sleep request, expected BUSY and MAP_HOLD",
                           inst, status));
  end

  // Reads go on during the hold
  txn = read_line(inst, 4, pwr_line(inst, 3));
  axi[inst].wait_txn(txn, 20000);
  expect_read(txn, model_line(inst, pwr_line(inst, 3)), "sleep_during_map_hold, read in the hold");
  wait_cycles(4 * pwr_sleep_idle[inst] + 100);
  foreach (writes[k]) begin
    if (writes[k].done) begin
      report_error($sformatf("instance %0d: sleep_during_map_hold: %s acknowledged in the hold", inst,
                             writes[k].describe()));
    end
  end
  if (pwr_down_rises[inst] != rises || mac_power_down[inst] === 1'b1) begin
    report_error($sformatf("instance %0d: sleep_during_map_hold: power-down with held writes open", inst));
  end

  // Release
  read_reg(inst, REG_MAP_SEQ, seq);
  write_reg(inst, REG_MAP_ACK, seq);
  foreach (writes[k]) begin
    axi[inst].wait_txn(writes[k], 20000);
    if (!writes[k].done || writes[k].bresp != RESP_OKAY) begin
      report_error($sformatf("instance %0d: sleep_during_map_hold: %s not OKAY after MAP_ACK", inst,
                             writes[k].describe()));
    end
  end
  pwr_wait_down(inst, 20000, "sleep_during_map_hold", seen);
  if (seen) pwr2_check_entry(inst, "sleep_during_map_hold");
  $display("sleep_during_map_hold: instance %0d: held %0d writes over %0d cycles with SLEEP_EN set, power-down %0d cycles after the last B",
           inst, HELD, 4 * pwr_sleep_idle[inst] + 100, pwr_down_rise[inst] - pwr_last_busy[inst]);
  for (int k = 0; k < HELD; k++) begin
    if (k == 0) pwr_ar_probe[inst] = '{armed: 1'b1, default: 0};
    txn = read_line(inst, 8 + k, pwr_line(inst, k));
    if (k == 0) pwr_check_ar_wake(inst, txn, "sleep_during_map_hold", 1'b1, pwr_t_pwrup[inst]);
    else begin
      axi[inst].wait_txn(txn, 20000);
      expect_read(txn, model_line(inst, pwr_line(inst, k)), "sleep_during_map_hold, read back");
    end
  end
  pwr_set_ctrl(inst, 1'b0, 1'b0);
endtask

task automatic test_sleep_during_map_hold();
  for (int i = 0; i < INSTANCES; i++) begin
    map_sync[i] = 1'b1;
    bring_up(i);
    pwr_lines(i, 4);
  end
  fork
    sleep_map_hold_instance(0);
    sleep_map_hold_instance(1);
  join
endtask

// migrate_off: MIGRATE_WEAR 4 on instance 0 and 7 on instance 1, wear thresholds 0x10, 0x20 and
// 0x40, and region 1 worn past all three by host programs with the patrol running. The region
// stays at t=2 (REGION1 0, no map change, no MIGRATE_DONE) while PCOUNT1 keeps counting, and its
// lines stay at t=2. Software then names the region: the next program is at t=4, the patrol
// migrates the region, MIGRATE clears with MIGRATE_DONE, and the data read back.
task automatic migrate_off_instance(input int inst);
  localparam int PROGRAMS = 12;
  localparam int PCOUNT_START = 'h3a;
  int lines[3] = '{1030, 1031, 1100};
  int value;
  int seq;
  longint unsigned since;
  bit reached;
  lzf_axi_txn txn;
  string what = $sformatf("migrate_off instance %0d", inst);

  for (int k = 0; k < PROGRAMS; k++) begin
    txn = write_line(inst, k % IDS, lines[k%2], random_line());
    axi[inst].wait_txn(txn, MAINT_LIMIT);
    if (!txn.done || txn.bresp != RESP_OKAY) report_error($sformatf("%s: write not OKAY", what));
  end
  wait_cycles(3000);
  expect_reg(inst, MAINT_REG_PCOUNT0 + 4, -1, PCOUNT_START + PROGRAMS, {what, ": PCOUNT1 keeps counting"});
  expect_reg(inst, REG_REGION0 + 4, 3, 0, {what, ": REGION1 stays at t=2 with migration off"});
  expect_reg(inst, REG_MAP_SEQ, -1, 0, {what, ": no map change with migration off"});
  expect_reg(inst, REG_IRQ_STATUS, 1 << IRQ_MIGRATE_DONE, 0, {what, ": no MIGRATE_DONE"});
  foreach (lines[k]) begin
    if (row_format(inst, line_row(inst, lines[k]), 1'b0) != 0) begin
      report_error($sformatf("%s: line %0d not at t=2 with migration off", what, lines[k]));
    end
  end

  // The corner: the region's count is past the last threshold
  read_reg(inst, MAINT_REG_PCOUNT0 + 4, value);
  if (value < 'h40) report_error($sformatf("%s: PCOUNT1 0x%0x, not past WEAR_THRESH2", what, value));

  // Software migration
  maint_ctrl(inst, 1'b0, 1'b1);
  wait_quiet(inst);
  write_reg(inst, REG_REGION0 + 4, 3);
  maint_ctrl(inst, 1'b1, 1'b0);
  expect_reg(inst, REG_REGION0 + 4, 3, 3, {what, ": REGION1 named by software"});
  txn = write_line(inst, 0, lines[1], random_line());
  axi[inst].wait_txn(txn, MAINT_LIMIT);
  if (row_format(inst, line_row(inst, lines[1]), 1'b1) != 1) begin
    report_error($sformatf("%s: program in the named region not at t=4", what));
  end
  wait_patrol_past(inst, 2050, reached, 1_000_000);
  scrub_settle(inst);
  if (!reached) return;
  expect_reg(inst, REG_REGION0 + 4, 3, 1, {what, ": REGION1 after the migration"});
  expect_reg(inst, REG_IRQ_STATUS, 1 << IRQ_MIGRATE_DONE, 1 << IRQ_MIGRATE_DONE, {what, ": MIGRATE_DONE"});
  read_reg(inst, REG_MAP_SEQ, seq);
  $display("%s: PCOUNT1 0x%0x with REGION1 at t=2, %0d map changes by the software migration",
           what, value, seq);
  foreach (lines[k]) begin
    if (row_format(inst, line_row(inst, lines[k]), 1'b1) != 1) begin
      report_error($sformatf("%s: line %0d not migrated", what, lines[k]));
    end
    txn = read_line(inst, k, lines[k]);
    axi[inst].wait_txn(txn, 20000);
    expect_read(txn, model_line(inst, lines[k]), {what, ", read back"});
  end
  if (row_format(inst, line_row(inst, 100), 1'b0) != 0) begin
    report_error($sformatf("%s: slot 100 in region 0 changed format", what));
  end

  // The saves wore region 31 past every threshold too, and it stays at t=2
  read_reg(inst, MAINT_REG_PCOUNT0 + 4 * 31, value);
  expect_reg(inst, REG_REGION0 + 4 * 31, 3, 0, {what, ": REGION31 worn by the saves"});
  $display("%s: PCOUNT31 0x%0x after the saves, REGION31 at t=2", what, value);
  lzf_txn_map_hw_changed(inst);
  save_map(inst);
  scan_map(inst, what);
endtask

task automatic test_migrate_off();
  for (int i = 0; i < INSTANCES; i++) begin
    scrub_config(i, 2, 0, 3, i == 0 ? 4 : 7);
    write_reg(i, MAINT_REG_WEAR_THRESH0, 'h10);
    write_reg(i, MAINT_REG_WEAR_THRESH0 + 4, 'h20);
    write_reg(i, MAINT_REG_WEAR_THRESH0 + 8, 'h40);
    write_reg(i, MAINT_REG_PCOUNT0 + 4, 'h3a);
    preload_line(i, 1030, random_line());
    preload_line(i, 1031, random_line());
    preload_line(i, 1100, random_line());
    preload_line(i, 100, random_line());
    lzf_txn_map_hw_changed(i);
    bring_up(i);
    maint_log_on[i] = 1'b1;
    maint_ctrl(i, 1'b1, 1'b0);
  end
  fork
    migrate_off_instance(0);
    migrate_off_instance(1);
  join
endtask

// Host read behind a program-ending job
//
// A read of a clean line whose ARVALID rises while a job holds the macro. Its sense must be the
// first command after the job's last one, a verify sense taken in cycle c. When ARVALID rose no
// later than c + tSENSE, the AR handshake must come by c + tSENSE + 13, the first R beat by
// c + 2 tSENSE + 18 and within tSENSE + 5 of the handshake.
typedef struct {
  bit in_scope;
  bit verify_before;
  int job_row;
  int valid_after;
  int handshake_after;
  int beat_after;
  int ar_wait;
  int row;
  longint unsigned job_cycle;
  longint unsigned sense_at;
  longint unsigned valid_at;
  longint unsigned handshake_at;
  longint unsigned response_at;
} pwr2_behind_t;

// With lending on a read may also be lent by the job, which only the job's later commands show,
// so the bounds are left to the caller once the job has completed
task automatic pwr2_read_behind_job(input int inst, input int la, input int id, input string what,
                                    output pwr2_behind_t result, input bit lending = 1'b0);
  lzf_axi_txn txn;
  int row = line_row(inst, la);
  int sense_index = -1;
  maint_cmd_t previous;
  longint unsigned c;
  result = '{in_scope: 1'b0, verify_before: 1'b0, job_row: -1, default: 0};
  pwr_ar_probe[inst] = '{armed: 1'b1, default: 0};
  txn = read_line(inst, id, la);
  axi[inst].wait_txn(txn, 20000);
  @(posedge clk);
  if (pwr_ar_probe[inst].state != 3) begin
    report_error($sformatf("instance %0d: %s: the read did not complete", inst, what));
    return;
  end
  expect_read(txn, model_line(inst, la), what);
  result.ar_wait = int'(pwr_ar_probe[inst].handshake_at - pwr_ar_probe[inst].valid_at);
  for (int k = 0; k < maint_log[inst].size(); k++) begin
    if (maint_log[inst][k].cycle >= pwr_ar_probe[inst].handshake_at && !maint_log[inst][k].pulse &&
        maint_log[inst][k].refs == READ_REFS && maint_log[inst][k].row == row) begin
      sense_index = k;
      break;
    end
  end
  if (sense_index <= 0) begin
    report_error($sformatf("instance %0d: %s: no sense of row %0d after the AR handshake", inst, what,
                           row));
    return;
  end
  previous = maint_log[inst][sense_index-1];
  c = previous.cycle;
  result.row = row;
  result.job_cycle = c;
  result.sense_at = maint_log[inst][sense_index].cycle;
  result.valid_at = pwr_ar_probe[inst].valid_at;
  result.handshake_at = pwr_ar_probe[inst].handshake_at;
  result.response_at = pwr_ar_probe[inst].response_at;
  result.job_row = previous.row;
  result.verify_before = !previous.pulse && previous.refs != READ_REFS;
  result.valid_after = int'(longint'(pwr_ar_probe[inst].valid_at) - longint'(c));
  result.handshake_after = int'(longint'(pwr_ar_probe[inst].handshake_at) - longint'(c));
  result.beat_after = int'(longint'(pwr_ar_probe[inst].response_at) - longint'(c));
  if (pwr_ar_probe[inst].response_at - pwr_ar_probe[inst].handshake_at > t_sense + 5) begin
    report_error($sformatf("instance %0d: %s: first R beat %0d cycles after the AR handshake, limit %0d",
                           inst, what, pwr_ar_probe[inst].response_at - pwr_ar_probe[inst].handshake_at,
                           t_sense + 5));
  end

  result.in_scope = result.verify_before && result.valid_after <= t_sense &&
                    pwr_ar_probe[inst].valid_at + 1 < pwr_ar_probe[inst].handshake_at;
  if (!lending) pwr2_check_behind(inst, what, result);
endtask

// The 1.0 bounds of a read behind a job's last verify sense (cycle c)
function automatic void pwr2_check_behind(input int inst, input string what,
                                          input pwr2_behind_t result);
  // A read that waited behind a job: the job's verify sense must come right before it
  if (result.valid_at <= result.job_cycle && !result.verify_before) begin
    report_error($sformatf("instance %0d: %s: the command before the read's sense, on row %0d at cycle %0d, is not a verify sense",
                           inst, what, result.job_row, result.job_cycle));
  end
  if (!result.in_scope) return;
  if (result.handshake_after > t_sense + 13) begin
    report_error($sformatf("instance %0d: %s: AR handshake %0d cycles after the job's last verify sense (ARVALID at %0d), bound %0d",
                           inst, what, result.handshake_after, result.valid_after, t_sense + 13));
  end
  if (result.beat_after > 2 * t_sense + 18) begin
    report_error($sformatf("instance %0d: %s: first R beat %0d cycles after the job's last verify sense, bound %0d",
                           inst, what, result.beat_after, 2 * t_sense + 18));
  end
endfunction

// read_behind_move: GAP_INTERVAL 1, so every host program is followed by a gap move. A read of a
// clean line is offered at a random time during the program. It waits for the program alone and
// goes before the move, within the bound above. With lending on, every other read is offered
// instead in the program's last verify pair or its completion, and reads that the jobs lend are
// held to the write-pausing bound (see tb_top_tests_pause3.svh).
task automatic read_behind_move_instance(input int inst, input int rounds, input bit lending = 1'b0);
  int behind_program = 0;
  int behind_move = 0;
  int out_of_scope = 0;
  int worst_handshake = 0;
  int worst_beat = 0;
  for (int round = 0; round < rounds; round++) begin
    int write_la = 10 + round % 6;
    int read_la = round % 10;
    int write_row = line_row(inst, write_la);
    int seq;
    int from = lendbound_log_size(inst);
    string what = $sformatf("read_behind_move instance %0d round %0d", inst, round);
    bit seen;
    bit moved;
    bit behind;
    line_t data;
    pwr2_behind_t result;
    lzf_axi_txn write;
    read_reg(inst, REG_MAP_SEQ, seq);
    data = random_line();
    write = write_line(inst, round % 4, write_la, data);
    wait_row_pulse(inst, write_row, write, seen);
    if (!seen) begin
      report_error($sformatf("%s: no pulse on row %0d", what, write_row));
      continue;
    end
    if (lending && round % 2 == 1) begin
      lendbound_wait_last_pair(inst, write_row, data, line_fmt(inst, write_la), seen);
    end else begin
      wait_cycles($urandom % 240);
    end
    pwr2_read_behind_job(inst, read_la, 4 + round % 4, what, result, lending);
    axi[inst].wait_txn(write, MAINT_LIMIT);
    if (!write.done || write.bresp != RESP_OKAY) report_error($sformatf("%s: write not OKAY", what));
    wait_map_seq(inst, (seq + 1) & 'hffff, what, moved);
    wait_quiet(inst);
    behind = lending ? lendbound_classify(inst, result, from, what) : result.in_scope;
    if (!behind) out_of_scope++;
    else if (result.job_row == write_row) behind_program++;
    else behind_move++;
    if (behind) begin
      if (result.handshake_after > worst_handshake) worst_handshake = result.handshake_after;
      if (result.beat_after > worst_beat) worst_beat = result.beat_after;
      $display("%s: ARVALID %0d, handshake %0d, first beat %0d cycles after the last verify sense of %s",
               what, result.valid_after, result.handshake_after, result.beat_after,
               result.job_row == write_row ? "the host program" : "the gap move");
    end
    if (moved) begin
      lzf_txn_gap_move(inst);
      expect_start_gap(inst, what);
    end
  end
  $display("read_behind_move: instance %0d: %0d reads behind a host program, %0d behind a move, %0d out of scope; worst handshake %0d (bound %0d), worst first beat %0d (bound %0d) after the last verify",
           inst, behind_program, behind_move, out_of_scope, worst_handshake, t_sense + 13, worst_beat,
           2 * t_sense + 18);
  if (!lending && behind_program < rounds / 3) begin
    report_error($sformatf("instance %0d: read_behind_move: only %0d of %0d reads waited behind a host program",
                           inst, behind_program, rounds));
  end
  scan_map(inst, "read_behind_move");
endtask

task automatic test_read_behind_move(input bit lending = 1'b0);
  int rounds = 24;
  void'($value$plusargs("OPS=%d", rounds));
  for (int i = 0; i < INSTANCES; i++) begin
    move_setup(i, 0, 40, 1);
    for (int la = 0; la < 16; la++) preload_line(i, la, random_line());
    bring_up(i);

    // Lending off, so that every read waits for the job as the bound assumes
    if (!lending) write_reg(i, REG_ARB, 'h08);
    maint_log_on[i] = 1'b1;
  end
  fork
    read_behind_move_instance(0, rounds, lending);
    read_behind_move_instance(1, rounds, lending);
  join
endtask

// scrub_host_latency, second part: reads offered during patrol visits that save their line. With
// lending on, every other read is offered in the save's last verify pair or its completion
// instead, and each attempt waits for the restore, so that the read can be told lent or not.
task automatic scrub_host_latency_saves(input int lines[$], input bit lending = 1'b0);
  localparam int SAVES = 12;
  int position = 0;
  int behind_save = 0;
  int behind_other = 0;
  int out_of_scope = 0;
  int worst_handshake = 0;
  int worst_beat = 0;
  int worst_wait = 0;
  int attempts = 0;
  int seq;
  int damaged[$];

  // Lines ahead of the patrol, each with one corrected bit
  for (int c = maint_log[0].size() - 1; c >= 0; c--) begin
    if (!maint_log[0][c].pulse && maint_log[0][c].refs == READ_REFS && maint_log[0][c].row < 'h2000) begin
      position = maint_log[0][c].row;
      break;
    end
  end
  lzf_txn_map_hw_changed(0);
  for (int k = 0; k < (lending ? 2 * SAVES : SAVES) + 8; k++) begin
    damaged_line(0, position + 40 + 12 * k, 0, 1);
    damaged.push_back(position + 40 + 12 * k);
  end
  scrub_config(0, 4, 1);

  while (lending ? attempts < 2 * SAVES : behind_save < SAVES && attempts < 4 * SAVES) begin
    int from = maint_log[0].size();
    int log_from = lendbound_log_size(0);
    int save_seq;
    bit saving = 1'b0;
    bit behind;
    longint unsigned since = cycle;
    pwr2_behind_t result;
    attempts++;
    if (lending) read_reg(0, REG_MAP_SEQ, save_seq);
    while (!saving && cycle - since < MAINT_LIMIT) begin
      for (int c = from; c < maint_log[0].size(); c++) begin
        if (maint_log[0][c].pulse && maint_log[0][c].row == MAINT_GAP_ROW) saving = 1'b1;
      end
      from = maint_log[0].size();
      if (!saving) @(posedge clk);
    end
    if (!saving) begin
      report_error("scrub_host_latency: the patrol made no save");
      break;
    end
    if (lending && attempts % 2 == 0) begin
      int saved_la = lendbound_saved_line(0, damaged);
      bit seen;
      if (saved_la >= 0) begin
        lendbound_wait_last_pair(0, MAINT_GAP_ROW, model_line(0, saved_la), line_fmt(0, saved_la),
                                 seen);
      end
    end else begin
      wait_cycles($urandom % 160);
    end
    pwr2_read_behind_job(0, lines[attempts%16], attempts % 4,
                         $sformatf("scrub_host_latency save %0d", attempts), result, lending);
    if (lending) begin
      bit restored;
      wait_map_seq(0, (save_seq + 2) & 'hffff, "scrub_host_latency restore", restored);
      behind = lendbound_classify(0, result, log_from, $sformatf("scrub_host_latency save %0d", attempts));
    end else begin
      behind = result.in_scope;
    end
    if (!behind) out_of_scope++;
    else if (result.job_row == MAINT_GAP_ROW) behind_save++;
    else behind_other++;
    if (behind) begin
      if (result.handshake_after > worst_handshake) worst_handshake = result.handshake_after;
      if (result.beat_after > worst_beat) worst_beat = result.beat_after;
      if (result.ar_wait > worst_wait) worst_wait = result.ar_wait;
    end
  end
  read_reg(0, REG_MAP_SEQ, seq);
  $display("scrub_host_latency: %0d reads behind a save, %0d behind a restore, %0d out of scope, %0d map changes; worst AR wait %0d cycles, handshake %0d (bound %0d) and first beat %0d (bound %0d) cycles after the last verify sense",
           behind_save, behind_other, out_of_scope, seq, worst_wait, worst_handshake, t_sense + 13,
           worst_beat, 2 * t_sense + 18);
  if (!lending && behind_save < SAVES) begin
    report_error($sformatf("scrub_host_latency: only %0d reads waited behind a save, expected %0d",
                           behind_save, SAVES));
  end
endtask

`LZF_TOP_TEST(power_down_mac_ready_early, test_power_down_mac_ready_early())
`LZF_TOP_TEST(mac_ready_power_down, test_mac_ready_power_down())
`LZF_TOP_TEST(mac_ready_reset, test_mac_ready_reset())
`LZF_TOP_TEST(sleep_during_fill, test_sleep_during_fill())
`LZF_TOP_TEST(sleep_during_patrol, test_sleep_during_patrol())
`LZF_TOP_TEST(sleep_during_map_hold, test_sleep_during_map_hold())
`LZF_TOP_TEST(migrate_off, test_migrate_off())
`LZF_TOP_TEST(read_behind_move, test_read_behind_move())
