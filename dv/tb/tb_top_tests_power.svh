// Top-level power state tests, included in tb_top

localparam int PWR_CTRL_SLEEP_EN = 'h8;
localparam int PWR_CTRL_PD_EN = 'h10;
localparam int PWR_T_PWRUP_RESET = 16;
localparam int PWR_SLEEP_IDLE_RESET = 256;

// Power-down entry may come this many cycles after the idle count reaches SLEEP_IDLE
localparam int PWR_ENTRY_SLACK = 8;

// Port monitor of the power states. It follows, from the pins alone, the open AXI transactions,
// the last busy cycle, power-down entry and exit and the first command after a power-up.
int unsigned pwr_t_pwrup[INSTANCES] = '{PWR_T_PWRUP_RESET, PWR_T_PWRUP_RESET};
int unsigned pwr_sleep_idle[INSTANCES] = '{PWR_SLEEP_IDLE_RESET, PWR_SLEEP_IDLE_RESET};
int pwr_open_reads[INSTANCES];
int pwr_open_writes[INSTANCES];
longint unsigned pwr_last_busy[INSTANCES];
longint unsigned pwr_down_rise[INSTANCES];
longint unsigned pwr_down_fall[INSTANCES];
int unsigned pwr_down_rises[INSTANCES];
int unsigned pwr_down_falls[INSTANCES];
bit pwr_up_pending[INSTANCES];
int pwr_up_gaps[INSTANCES][$];
longint unsigned pwr_last_command[INSTANCES];
longint unsigned pwr_last_verify[INSTANCES];
int pwr_last_verify_row[INSTANCES] = '{-1, -1};
int unsigned pwr_commands_down[INSTANCES];
longint unsigned pwr_ctrl_written[INSTANCES];

// Handshake timing of the next AR or AW after a probe is armed: first cycle of the valid, the
// handshake, and the first R beat or the B response
typedef struct {
  bit armed;
  int state;
  longint unsigned valid_at;
  longint unsigned handshake_at;
  longint unsigned response_at;
} pwr_probe_t;

pwr_probe_t pwr_ar_probe[INSTANCES];
pwr_probe_t pwr_aw_probe[INSTANCES];

for (genvar i = 0; i < INSTANCES; i++) begin : g_power_mon
  logic down_q;
  always @(posedge clk) begin
    bit ar_hs;
    bit aw_hs;
    bit w_hs;
    bit r_hs;
    bit b_hs;
    ar_hs = g_inst[i].axi_bus.arvalid === 1'b1 && g_inst[i].axi_bus.arready === 1'b1;
    aw_hs = g_inst[i].axi_bus.awvalid === 1'b1 && g_inst[i].axi_bus.awready === 1'b1;
    w_hs = g_inst[i].axi_bus.wvalid === 1'b1 && g_inst[i].axi_bus.wready === 1'b1;
    r_hs = g_inst[i].axi_bus.rvalid === 1'b1 && g_inst[i].axi_bus.rready === 1'b1;
    b_hs = g_inst[i].axi_bus.bvalid === 1'b1 && g_inst[i].axi_bus.bready === 1'b1;
    if (rst_n[i] !== 1'b1) begin
      // A reset that drops power-down is a fall like any other, and TIMING0 and SLEEP
      // go back to their reset values
      if (down_q === 1'b1) begin
        pwr_down_fall[i] = cycle;
        pwr_down_falls[i]++;
        pwr_up_pending[i] = 1'b1;
      end
      down_q <= 1'b0;
      pwr_open_reads[i] = 0;
      pwr_open_writes[i] = 0;
      pwr_t_pwrup[i] = PWR_T_PWRUP_RESET;
      pwr_sleep_idle[i] = PWR_SLEEP_IDLE_RESET;
      pwr_last_busy[i] = cycle;
      pwr_ar_probe[i].state = 0;
      pwr_aw_probe[i].state = 0;
    end else begin
      if (g_inst[i].axi_bus.arvalid === 1'b1 || g_inst[i].axi_bus.awvalid === 1'b1 ||
          pwr_open_reads[i] != 0 || pwr_open_writes[i] != 0 || mac_cmd_valid[i] === 1'b1 ||
          mac_pulse_en[i] === 1'b1 || cur_req_units[i] !== '0) begin
        pwr_last_busy[i] = cycle;
      end
      if (ar_hs) pwr_open_reads[i]++;
      if (r_hs && g_inst[i].axi_bus.rlast === 1'b1) pwr_open_reads[i]--;
      if (aw_hs) pwr_open_writes[i]++;
      if (b_hs) pwr_open_writes[i]--;

      // Power-down entry waits for a quiet block and SLEEP_IDLE idle cycles
      if (mac_power_down[i] === 1'b1 && down_q !== 1'b1) begin
        pwr_down_rise[i] = cycle;
        pwr_down_rises[i]++;
        if (trace) $display("%0d: instance %0d power-down rises", cycle, i);
        if (pwr_open_reads[i] != 0 || pwr_open_writes[i] != 0 || cur_req_units[i] !== '0 ||
            mac_pulse_en[i] === 1'b1) begin
          report_error($sformatf(
                       "instance %0d: power-down raised with %0d reads and %0d writes open, request %0d",
                       i, pwr_open_reads[i], pwr_open_writes[i], cur_req_units[i]));
        end else if (cycle - pwr_last_busy[i] < pwr_sleep_idle[i]) begin
          report_error($sformatf(
                       "instance %0d: power-down raised %0d cycles after the last activity, SLEEP_IDLE is %0d",
                       i, cycle - pwr_last_busy[i], pwr_sleep_idle[i]));
        end
      end
      if (mac_power_down[i] !== 1'b1 && down_q === 1'b1) begin
        pwr_down_fall[i] = cycle;
        pwr_down_falls[i]++;
        pwr_up_pending[i] = 1'b1;
        if (trace) $display("%0d: instance %0d power-down falls", cycle, i);
      end
      down_q <= mac_power_down[i];

      // Powered down: no command, no pulse and no AXI handshake
      if (mac_power_down[i] === 1'b1) begin
        if (mac_cmd_valid[i] === 1'b1 || mac_pulse_en[i] === 1'b1) begin
          pwr_commands_down[i]++;
          report_error($sformatf("instance %0d: macro command or pulse while powered down", i));
        end
        if (ar_hs || aw_hs || w_hs) begin
          report_error($sformatf("instance %0d: AXI handshake while powered down", i));
        end
      end

      // The first command after power-down falls waits T_PWRUP cycles and mac_ready
      if (mac_cmd_valid[i] === 1'b1 && mac_ready[i] === 1'b1) begin
        pwr_last_command[i] = cycle;
        if (pwr_up_pending[i]) begin
          pwr_up_pending[i] = 1'b0;
          pwr_up_gaps[i].push_back(int'(cycle - pwr_down_fall[i]));
          if (cycle - pwr_down_fall[i] < pwr_t_pwrup[i]) begin
            report_error($sformatf(
                         "instance %0d: first command %0d cycles after power-down fell, T_PWRUP is %0d",
                         i, cycle - pwr_down_fall[i], pwr_t_pwrup[i]));
          end
        end
        if (mac_cmd_op[i] == MOP_SENSE &&
            (mac_cmd_refs[i] == VERIFY_LO_RESET || mac_cmd_refs[i] == VERIFY_HI_RESET)) begin
          pwr_last_verify[i] = cycle;
          pwr_last_verify_row[i] = int'(mac_cmd_row[i]);
        end
      end

      // Wake probes
      if (pwr_ar_probe[i].armed) begin
        if (pwr_ar_probe[i].state == 0 && g_inst[i].axi_bus.arvalid === 1'b1) begin
          pwr_ar_probe[i].valid_at = cycle;
          pwr_ar_probe[i].state = 1;
        end
        if (pwr_ar_probe[i].state == 1 && ar_hs) begin
          pwr_ar_probe[i].handshake_at = cycle;
          pwr_ar_probe[i].state = 2;
        end else if (pwr_ar_probe[i].state == 2 && g_inst[i].axi_bus.rvalid === 1'b1) begin
          pwr_ar_probe[i].response_at = cycle;
          pwr_ar_probe[i].state = 3;
          pwr_ar_probe[i].armed = 1'b0;
        end
      end
      if (pwr_aw_probe[i].armed) begin
        if (pwr_aw_probe[i].state == 0 && g_inst[i].axi_bus.awvalid === 1'b1) begin
          pwr_aw_probe[i].valid_at = cycle;
          pwr_aw_probe[i].state = 1;
        end
        if (pwr_aw_probe[i].state == 1 && aw_hs) begin
          pwr_aw_probe[i].handshake_at = cycle;
          pwr_aw_probe[i].state = 2;
        end else if (pwr_aw_probe[i].state == 2 && b_hs) begin
          pwr_aw_probe[i].response_at = cycle;
          pwr_aw_probe[i].state = 3;
          pwr_aw_probe[i].armed = 1'b0;
        end
      end
    end
  end

  // Power-down falls in the instant of a reset
  always @(negedge rst_n[i]) begin
    #1ps;
    if (cycle > 0 && mac_power_down[i] !== 1'b0) begin
      report_error($sformatf("instance %0d: power-down still high after reset", i));
    end
  end
end

// APB accesses that must complete in their first access cycle: every read and every write to
// a register that is not a map register. Checked while pwr_apb_check is set.
bit pwr_apb_check[INSTANCES];
int unsigned pwr_apb_accesses[INSTANCES];

for (genvar i = 0; i < INSTANCES; i++) begin : g_power_apb
  logic access_q;
  always @(posedge clk) begin
    bit access;
    access = rst_n[i] === 1'b1 && g_inst[i].apb_bus.psel === 1'b1 &&
             g_inst[i].apb_bus.penable === 1'b1;
    if (pwr_apb_check[i] && access && access_q !== 1'b1) begin
      bit map_write;
      int addr;
      addr = int'(g_inst[i].apb_bus.paddr) & 'hffc;
      map_write = g_inst[i].apb_bus.pwrite === 1'b1 && (addr inside {[REG_START : REG_REWRITE]} ||
                                                        addr inside {[REG_REGION0 : 'h3fc]});
      pwr_apb_accesses[i]++;
      if (!map_write && g_inst[i].apb_bus.pready !== 1'b1) begin
        report_error($sformatf("instance %0d: APB %s of 0x%03x not done in its first access cycle",
                               i, g_inst[i].apb_bus.pwrite === 1'b1 ? "write" : "read", addr));
      end
    end
    access_q <= access && g_inst[i].apb_bus.pready !== 1'b1;
  end
end

// Register helpers

task automatic pwr_set_ctrl(input int inst, input bit sleep, input bit power_down,
                            input bit scrub_pause = 1'b1);
  write_reg(inst, REG_CTRL, CTRL_HOST_EN | (map_sync[inst] ? CTRL_MAP_SYNC : 0) |
            (scrub_pause ? CTRL_SCRUB_PAUSE : 0) | (sleep ? PWR_CTRL_SLEEP_EN : 0) |
            (power_down ? PWR_CTRL_PD_EN : 0));
  pwr_ctrl_written[inst] = cycle;
endtask

task automatic pwr_set_sleep_idle(input int inst, input int cycles);
  write_reg(inst, REG_SLEEP, cycles);
  pwr_sleep_idle[inst] = cycles;
endtask

// T_PWRUP in the controller and the macro model; ready_after is the macro's own power-up time,
// -1 for T_PWRUP
task automatic pwr_set_pwrup(input int inst, input int cycles, input int ready_after = -1);
  write_reg(inst, REG_TIMING0, (cycles << 8) | t_sense);
  pwr_t_pwrup[inst] = cycles;
  if (inst == 0) begin
    g_inst[0].u_macro.t_pwrup = cycles;
    g_inst[0].u_macro.set_pwrup_ready(ready_after);
  end else begin
    g_inst[1].u_macro.t_pwrup = cycles;
    g_inst[1].u_macro.set_pwrup_ready(ready_after);
  end
endtask

// Wait for power-down to rise, at most limit cycles; 0 if it did not
task automatic pwr_wait_down(input int inst, input int limit, input string what, output bit seen);
  int waited = 0;
  while (mac_power_down[inst] !== 1'b1 && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  seen = mac_power_down[inst] === 1'b1;
  // The monitor samples the same edge
  @(posedge clk);
  if (!seen) begin
    report_error($sformatf("instance %0d: %s: no power-down within %0d cycles (SLEEP_IDLE %0d)", inst,
                           what, limit, pwr_sleep_idle[inst]));
  end
endtask

// Light sleep cannot be seen at the pins without power-down, so we wait past SLEEP_IDLE idle
// cycles counted from the later of the last activity and the CTRL write
task automatic pwr_wait_light_sleep(input int inst);
  longint unsigned from;
  from = pwr_last_busy[inst] > pwr_ctrl_written[inst] ? pwr_last_busy[inst] : pwr_ctrl_written[inst];
  while (cycle < from + pwr_sleep_idle[inst] + 2 * PWR_ENTRY_SLACK) @(posedge clk);
endtask

function automatic int pwr_line(input int inst, input int k);
  return 'ha00 + 64 * inst + k;
endfunction

// Preloaded lines of a power test
task automatic pwr_lines(input int inst, input int count);
  traffic_lines[inst].delete();
  for (int k = 0; k < count; k++) begin
    traffic_lines[inst].push_back(pwr_line(inst, k));
    preload_line(inst, pwr_line(inst, k), random_line());
  end
endtask

// Wake-up timing: with the valid rising in sleeping cycle w, power-down falls in w+1, the AR can
// be taken in w+1 from light sleep and in the cycle after the power-up wait from power-down, and
// the first beat of a clean read follows tSENSE+5 cycles after the handshake as in Run. The Power
// states section puts that beat one cycle earlier (w+tSENSE+5), which disagrees with the
// handshake-to-beat time of Acceptance and timing; we hold the block to the latter.
task automatic pwr_check_wake_timing(input int inst, input longint unsigned valid_at,
                                     input longint unsigned beat_at, input bit power_down,
                                     input int ready_after, input string what);
  int limit;
  if (power_down) begin
    if (pwr_down_fall[inst] <= valid_at) begin
      report_error($sformatf("instance %0d: %s: power-down did not fall after the valid rose", inst, what));
    end else if (pwr_down_fall[inst] != valid_at + 1) begin
      report_error($sformatf("instance %0d: %s: power-down fell %0d cycles after the valid rose, expected 1",
                             inst, what, longint'(pwr_down_fall[inst]) - longint'(valid_at)));
    end
  end
  if (beat_at == 0) return;
  limit = power_down ? (ready_after > int'(pwr_t_pwrup[inst]) ? ready_after : int'(pwr_t_pwrup[inst])) +
                       t_sense + 7 : t_sense + 6;
  if (int'(beat_at - valid_at) > limit) begin
    report_error($sformatf("instance %0d: %s: first R beat %0d cycles after ARVALID rose in %s, limit %0d",
                           inst, what, beat_at - valid_at, power_down ? "power-down" : "light sleep",
                           limit));
  end
endtask

// Checks of one wake by an AR: no handshake in the first cycle of ARVALID while asleep, first
// beat within tSENSE+5 of the handshake
task automatic pwr_check_ar_wake(input int inst, input lzf_axi_txn txn, input string what,
                                 input bit power_down = 1'b0, input int ready_after = 0);
  int wake;
  int first_beat;
  axi[inst].wait_txn(txn, 20000);
  @(posedge clk);
  if (pwr_ar_probe[inst].state != 3) begin
    report_error($sformatf("instance %0d: %s: the read did not complete", inst, what));
    return;
  end
  wake = int'(pwr_ar_probe[inst].handshake_at - pwr_ar_probe[inst].valid_at);
  first_beat = int'(pwr_ar_probe[inst].response_at - pwr_ar_probe[inst].handshake_at);
  $display("%s: instance %0d: AR handshake %0d cycles after ARVALID rose, first beat %0d cycles after it",
           what, inst, wake, first_beat);
  if (wake == 0) begin
    report_error($sformatf("instance %0d: %s: AR taken in the first cycle of ARVALID while asleep",
                           inst, what));
  end
  if (first_beat > t_sense + 5) begin
    report_error($sformatf("instance %0d: %s: first R beat %0d cycles after the AR handshake, limit %0d",
                           inst, what, first_beat, t_sense + 5));
  end
  pwr_check_wake_timing(inst, pwr_ar_probe[inst].valid_at, pwr_ar_probe[inst].response_at,
                        power_down, ready_after, what);
  expect_read(txn, model_line(inst, txn.addr / 64), what);
endtask

// sleep_during_verify: SLEEP_EN and PD_EN are set while a program verifies. Power-down must wait
// for the job, its B response and SLEEP_IDLE idle cycles after them, and the line reads back.
task automatic sleep_verify_instance(input int inst);
  int idle_values[4] = '{48, 16, 200, 100};
  for (int round = 0; round < 4; round++) begin
    int la = pwr_line(inst, round);
    int row = line_row(inst, la);
    int waited = 0;
    bit seen;
    longint unsigned requested;
    longint unsigned idle_from;
    line_t data = random_line();
    lzf_axi_txn write;
    lzf_axi_txn read;
    pwr_set_sleep_idle(inst, idle_values[round]);
    write = write_line(inst, round, la, data);
    wait_row_pulse(inst, row, write, seen);
    if (!seen) begin
      report_error($sformatf("instance %0d: sleep_during_verify: no pulse on row %0d", inst, row));
      continue;
    end
    // The verify after the first pulses
    while (!(pwr_last_verify_row[inst] == row && pwr_last_verify[inst] > last_pulse_cycle[inst]) &&
           waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    requested = cycle;
    pwr_set_ctrl(inst, 1'b1, 1'b1);
    if (write.done) begin
      report_error($sformatf("instance %0d: sleep_during_verify: the job ended before the request",
                             inst));
    end
    axi[inst].wait_txn(write, 20000);
    pwr_wait_down(inst, 20000, "sleep_during_verify", seen);
    idle_from = pwr_last_busy[inst];
    $display("sleep_during_verify: instance %0d round %0d: sleep set at %0d, last activity %0d, power-down at %0d (SLEEP_IDLE %0d)",
             inst, round, requested, idle_from, pwr_down_rise[inst], pwr_sleep_idle[inst]);
    if (seen && pwr_down_rise[inst] > idle_from + pwr_sleep_idle[inst] + PWR_ENTRY_SLACK) begin
      report_error($sformatf("instance %0d: sleep_during_verify: power-down %0d cycles after the last activity, SLEEP_IDLE %0d",
                             inst, pwr_down_rise[inst] - idle_from, pwr_sleep_idle[inst]));
    end
    if (write.bresp != RESP_OKAY) report_error("sleep_during_verify: write not OKAY");
    pwr_ar_probe[inst] = '{armed: 1'b1, default: 0};
    read = read_line(inst, 4 + round, la);
    pwr_check_ar_wake(inst, read, "sleep_during_verify", 1'b1, pwr_t_pwrup[inst]);
    expect_read(read, data, "sleep_during_verify, read after the wake");
    pwr_set_ctrl(inst, 1'b0, 1'b0);
    wait_quiet(inst);
  end
endtask

task automatic test_sleep_during_verify();
  for (int i = 0; i < INSTANCES; i++) begin
    bring_up(i);
    pwr_lines(i, 4);
  end
  fork
    sleep_verify_instance(0);
    sleep_verify_instance(1);
  join
endtask

// sleep_wake_ar and sleep_wake_aw: light sleep and power-down, woken by a read or a write,
// with several T_PWRUP values and macros that come up early or late
task automatic sleep_wake_instance(input int inst, input bit by_write);
  int pwrups[4] = '{PWR_T_PWRUP_RESET, 40, 5, 24};
  int readies[4] = '{-1, 3, 30, -1};
  string what = by_write ? "sleep_wake_aw" : "sleep_wake_ar";
  pwr_set_sleep_idle(inst, 32);
  for (int round = 0; round < 8; round++) begin
    bit power_down = round % 2 == 1;
    int la = traffic_lines[inst][round % traffic_lines[inst].size()];
    bit seen;
    lzf_axi_txn txn;
    pwr_set_pwrup(inst, pwrups[round/2], readies[round/2]);
    pwr_set_ctrl(inst, 1'b1, power_down);
    if (power_down) pwr_wait_down(inst, 2000, what, seen);
    else pwr_wait_light_sleep(inst);
    wait_cycles($urandom % 40);
    if (by_write) begin
      line_t data = random_line();
      int wake;
      pwr_aw_probe[inst] = '{armed: 1'b1, default: 0};
      txn = write_line(inst, round % IDS, la, data);
      txn.w_early = $urandom % 2;
      axi[inst].wait_txn(txn, 20000);
      // The probe samples the same edge as the bus model
      @(posedge clk);
      if (pwr_aw_probe[inst].state != 3) begin
        report_error($sformatf("instance %0d: %s: the write did not complete", inst, what));
      end else begin
        wake = int'(pwr_aw_probe[inst].handshake_at - pwr_aw_probe[inst].valid_at);
        $display("%s: instance %0d round %0d: AW handshake %0d cycles after AWVALID rose, B %0d cycles after it",
                 what, inst, round, wake,
                 pwr_aw_probe[inst].response_at - pwr_aw_probe[inst].handshake_at);
        if (wake == 0) begin
          report_error($sformatf("instance %0d: %s: AW taken in the first cycle of AWVALID while asleep",
                                 inst, what));
        end
        pwr_check_wake_timing(inst, pwr_aw_probe[inst].valid_at, 0, power_down, 0, what);
      end
      if (txn.bresp != RESP_OKAY) report_error($sformatf("instance %0d: %s: B not OKAY", inst, what));
      txn = read_line(inst, 8, la);
      axi[inst].wait_txn(txn, 20000);
      expect_read(txn, data, {what, ", read back"});
    end else begin
      pwr_ar_probe[inst] = '{armed: 1'b1, default: 0};
      txn = read_line(inst, round % IDS, la);
      pwr_check_ar_wake(inst, txn, what, power_down,
                        readies[round/2] < 0 ? pwrups[round/2] : readies[round/2]);
    end
    if (power_down && pwr_up_gaps[inst].size() != 0) begin
      $display("%s: instance %0d round %0d: first command %0d cycles after power-down fell (T_PWRUP %0d, macro ready after %0d)",
               what, inst, round, pwr_up_gaps[inst][$], pwrups[round/2],
               readies[round/2] < 0 ? pwrups[round/2] : readies[round/2]);
    end
  end
  pwr_set_ctrl(inst, 1'b0, 1'b0);
  pwr_set_pwrup(inst, PWR_T_PWRUP_RESET);
endtask

task automatic test_sleep_wake(input bit by_write);
  for (int i = 0; i < INSTANCES; i++) begin
    bring_up(i);
    pwr_lines(i, 4);
  end
  fork
    sleep_wake_instance(0, by_write);
    sleep_wake_instance(1, by_write);
  join
  for (int i = 0; i < INSTANCES; i++) begin
    if (pwr_up_gaps[i].size() < 4) begin
      report_error($sformatf("instance %0d: %0d commands after a power-up, expected 4", i,
                             pwr_up_gaps[i].size()));
    end
  end
endtask

// power_down_pwrup: PD_EN, entered from Run or by setting PD_EN in light sleep; wakes by AR,
// by AW, by clearing SLEEP_EN and by clearing PD_EN, with T_PWRUP of 0 to 60 and macros that come
// up before or after it; power-down stays high while nothing happens
task automatic pwrup_instance(input int inst);
  int pwrups[5] = '{PWR_T_PWRUP_RESET, 60, 2, 0, 33};
  int readies[5] = '{-1, 4, 25, 6, -1};
  pwr_set_sleep_idle(inst, 20);
  for (int round = 0; round < 20; round++) begin
    int kind = round % 4;
    int la = traffic_lines[inst][round % traffic_lines[inst].size()];
    int ready_after = readies[round/4] < 0 ? pwrups[round/4] : readies[round/4];
    int falls;
    int gaps;
    int idle;
    bit seen;
    lzf_axi_txn txn;
    pwr_set_pwrup(inst, pwrups[round/4], readies[round/4]);
    if ($urandom % 2 == 0) begin
      pwr_set_ctrl(inst, 1'b1, 1'b1);
    end else begin
      // Light sleep first; setting PD_EN then powers the macro down in the next cycle
      pwr_set_ctrl(inst, 1'b1, 1'b0);
      pwr_wait_light_sleep(inst);
      if (mac_power_down[inst] !== 1'b0) begin
        report_error($sformatf("instance %0d: power_down_pwrup: power-down with PD_EN clear", inst));
      end
      pwr_set_ctrl(inst, 1'b1, 1'b1);
      wait_cycles(3);
      if (mac_power_down[inst] !== 1'b1) begin
        report_error($sformatf("instance %0d: power_down_pwrup: PD_EN set in light sleep, no power-down 3 cycles later",
                               inst));
      end
    end
    pwr_wait_down(inst, 1000, "power_down_pwrup", seen);

    // Nothing wakes a quiet block
    idle = 20 + $urandom % 200;
    falls = pwr_down_falls[inst];
    wait_cycles(idle);
    if (pwr_down_falls[inst] != falls) begin
      report_error($sformatf("instance %0d: power_down_pwrup: power-down fell with no wake-up", inst));
    end
    gaps = pwr_up_gaps[inst].size();
    case (kind)
      0: begin
        pwr_ar_probe[inst] = '{armed: 1'b1, default: 0};
        txn = read_line(inst, round % IDS, la);
        pwr_check_ar_wake(inst, txn, "power_down_pwrup, read", 1'b1, ready_after);
      end
      1: begin
        line_t data = random_line();
        pwr_aw_probe[inst] = '{armed: 1'b1, default: 0};
        txn = write_line(inst, round % IDS, la, data);
        axi[inst].wait_txn(txn, 20000);
        @(posedge clk);
        pwr_check_wake_timing(inst, pwr_aw_probe[inst].valid_at, 0, 1'b1, 0, "power_down_pwrup, write");
        if (txn.bresp != RESP_OKAY) report_error("power_down_pwrup: write not OKAY");
      end
      default: begin
        // Clearing SLEEP_EN, or PD_EN, ends power-down; with PD_EN cleared the block goes back to
        // light sleep once it has powered up and been quiet again
        if (kind == 2) pwr_set_ctrl(inst, 1'b0, 1'b1);
        else pwr_set_ctrl(inst, 1'b1, 1'b0);
        wait_cycles(3);
        if (mac_power_down[inst] !== 1'b0) begin
          report_error($sformatf("instance %0d: power_down_pwrup: power-down high 3 cycles after %s was cleared",
                                 inst, kind == 2 ? "SLEEP_EN" : "PD_EN"));
        end
        wait_cycles(ready_after + $urandom % 40);
        if (kind == 3) pwr_wait_light_sleep(inst);
        txn = read_line(inst, round % IDS, la);
        axi[inst].wait_txn(txn, 20000);
        expect_read(txn, model_line(inst, la), "power_down_pwrup, read after the clear");
        if (mac_power_down[inst] !== 1'b0) begin
          report_error($sformatf("instance %0d: power_down_pwrup: power-down again with %s clear", inst,
                                 kind == 2 ? "SLEEP_EN" : "PD_EN"));
        end
      end
    endcase
    if (pwr_up_gaps[inst].size() == gaps) begin
      report_error($sformatf("instance %0d: power_down_pwrup: no command after the power-up", inst));
    end else begin
      $display("power_down_pwrup: instance %0d round %0d wake %0d: first command %0d cycles after power-down fell (T_PWRUP %0d, macro ready after %0d)",
               inst, round, kind, pwr_up_gaps[inst][$], pwrups[round/4], ready_after);
      if (pwr_up_gaps[inst][$] < ready_after) begin
        report_error($sformatf("instance %0d: power_down_pwrup: command before the macro was ready", inst));
      end
    end
  end
  pwr_set_ctrl(inst, 1'b0, 1'b0);
  pwr_set_pwrup(inst, PWR_T_PWRUP_RESET);
endtask

task automatic test_power_down_pwrup();
  for (int i = 0; i < INSTANCES; i++) begin
    bring_up(i);
    pwr_lines(i, 3);
  end
  fork
    pwrup_instance(0);
    pwrup_instance(1);
  join
  for (int i = 0; i < INSTANCES; i++) begin
    $display("power_down_pwrup: instance %0d: %0d power-downs, macro model last gap %0d",
             i, pwr_down_rises[i],
             i == 0 ? g_inst[0].u_macro.last_pwrup_gap() : g_inst[1].u_macro.last_pwrup_gap());
  end
endtask

// sleep_patrol_wake: with the patrol running, SLEEP_IDLE below SCRUB_IDLE and PD_EN set, the
// block powers down between patrol visits and a visit that becomes due wakes it
task automatic patrol_wake_instance(input int inst);
  localparam int SCRUB_IDLE = 400;
  int visits = 0;
  int wakes = 0;
  longint unsigned window_end;
  int last_falls;
  pwr_set_sleep_idle(inst, 40);
  write_reg(inst, REG_SCRUB, (32'h0332_0000) | SCRUB_IDLE);
  pwr_set_ctrl(inst, 1'b1, 1'b1, 1'b0);
  window_end = cycle + 8 * SCRUB_IDLE;
  last_falls = pwr_down_falls[inst];
  while (cycle < window_end) begin
    int commands = all_commands[inst];
    longint unsigned fall;
    bit seen;
    pwr_wait_down(inst, SCRUB_IDLE, "sleep_patrol_wake", seen);
    if (!seen) break;
    while (mac_power_down[inst] === 1'b1 && cycle < window_end) @(posedge clk);
    if (mac_power_down[inst] === 1'b1) break;
    fall = cycle;
    wakes++;
    // The visit that woke the block comes after the power-up
    while (all_commands[inst] == commands && cycle < fall + 200) @(posedge clk);
    if (all_commands[inst] == commands) begin
      report_error($sformatf("instance %0d: sleep_patrol_wake: woke at %0d with no command", inst, fall));
    end else visits++;
  end
  $display("sleep_patrol_wake: instance %0d: %0d wakes, %0d with a patrol command, %0d power-downs",
           inst, wakes, visits, pwr_down_rises[inst]);
  if (visits < 3) begin
    report_error($sformatf("instance %0d: sleep_patrol_wake: %0d patrol wakes in %0d cycles, expected at least 3",
                           inst, visits, 8 * SCRUB_IDLE));
  end
  pwr_set_ctrl(inst, 1'b0, 1'b0);
endtask

task automatic test_sleep_patrol_wake();
  for (int i = 0; i < INSTANCES; i++) begin
    bring_up(i);
    pwr_lines(i, 4);
  end
  fork
    patrol_wake_instance(0);
    patrol_wake_instance(1);
  join
endtask

// sleep_apb: register accesses while powered down complete without wait states and do not wake
// the block, map writes are refused (HOST_EN is set), and the region ages keep advancing
localparam int PWR_EPOCH_SHIFT = 6;

task automatic sleep_apb_instance(input int inst);
  int ages_before[4];
  int ages_after[4];
  longint unsigned read_before;
  longint unsigned read_after;
  int value;
  int falls;
  bit seen;
  write_reg(inst, REG_EPOCH, PWR_EPOCH_SHIFT);
  pwr_set_sleep_idle(inst, 24);
  pwr_set_ctrl(inst, 1'b1, 1'b1);
  pwr_wait_down(inst, 1000, "sleep_apb", seen);
  falls = pwr_down_falls[inst];
  pwr_apb_check[inst] = 1'b1;
  read_before = cycle;
  for (int r = 0; r < 4; r++) read_reg(inst, REG_AGE0 + 4 * r, ages_before[r]);
  for (int k = 0; k < 20; k++) begin
    int addr;
    case ($urandom % 5)
      0: write_reg(inst, REG_IRQ_ENABLE, $urandom & 'h1ff);
      1: write_reg(inst, REG_ARB, $urandom % 256);
      2: write_reg(inst, REG_START, $urandom % 100);
      3: read_reg(inst, REG_STATUS, value);
      default: read_reg(inst, REG_ID, value);
    endcase
    read_reg(inst, REG_IRQ_ENABLE, value);
    read_reg(inst, REG_ARB, value);
    wait_cycles(40 + $urandom % 60);
  end
  wait_cycles(20 * (1 << PWR_EPOCH_SHIFT));
  read_after = cycle;
  for (int r = 0; r < 4; r++) read_reg(inst, REG_AGE0 + 4 * r, ages_after[r]);
  pwr_apb_check[inst] = 1'b0;
  if (seen && (pwr_down_falls[inst] != falls || mac_power_down[inst] !== 1'b1)) begin
    report_error($sformatf("instance %0d: sleep_apb: register accesses woke the block", inst));
  end
  for (int r = 0; r < 4; r++) begin
    int elapsed = int'((read_after - read_before) >> PWR_EPOCH_SHIFT);
    $display("sleep_apb: instance %0d: AGE%0d %0d then %0d over %0d cycles asleep", inst, r,
             ages_before[r], ages_after[r], read_after - read_before);
    if (ages_after[r] - ages_before[r] < elapsed - 1 || ages_after[r] - ages_before[r] > elapsed + 1) begin
      report_error($sformatf("instance %0d: sleep_apb: AGE%0d advanced by %0d over %0d epochs asleep",
                             inst, r, ages_after[r] - ages_before[r], elapsed));
    end
  end
  pwr_set_ctrl(inst, 1'b0, 1'b0);
  write_reg(inst, REG_EPOCH, 20);
endtask

task automatic test_sleep_apb();
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  fork
    sleep_apb_instance(0);
    sleep_apb_instance(1);
  join
endtask

// reset_in_sleep: each controller is reset while in light sleep and while powered down, with an
// AR and an AW valid in the first cycle after the reset, then the map is restored and every
// line of the set reads back
task automatic reset_sleep_instance(input int inst, input bit power_down);
  bit seen;
  pwr_set_sleep_idle(inst, 30);
  pwr_set_ctrl(inst, 1'b1, power_down);
  if (power_down) begin
    pwr_wait_down(inst, 1000, "reset_in_sleep", seen);
    wait_cycles($urandom % 30);
  end else begin
    pwr_wait_light_sleep(inst);
    wait_cycles($urandom % 30);
  end
  reset_assert(inst);
  recover_after_reset(inst, 3 + $urandom % 4);
endtask

task automatic test_reset_in_sleep();
  for (int i = 0; i < INSTANCES; i++) begin
    set_test_map(i);
    save_map(i);
    bring_up(i);
    pwr_lines(i, 4);
  end
  fork
    begin
      reset_sleep_instance(0, 1'b0);
      reset_sleep_instance(0, 1'b1);
    end
    begin
      reset_sleep_instance(1, 1'b1);
      reset_sleep_instance(1, 1'b0);
    end
  join
  for (int i = 0; i < INSTANCES; i++) begin
    $display("reset_in_sleep: instance %0d: %0d power-downs", i, pwr_down_rises[i]);
  end
endtask

`LZF_TOP_TEST(sleep_during_verify, test_sleep_during_verify())
`LZF_TOP_TEST(sleep_wake_ar, test_sleep_wake(1'b0))
`LZF_TOP_TEST(sleep_wake_aw, test_sleep_wake(1'b1))
`LZF_TOP_TEST(power_down_pwrup, test_power_down_pwrup())
`LZF_TOP_TEST(sleep_patrol_wake, test_sleep_patrol_wake())
`LZF_TOP_TEST(sleep_apb, test_sleep_apb())
`LZF_TOP_TEST(reset_in_sleep, test_reset_in_sleep())
