// Top-level tests, included in tb_top

bit traffic_pause[INSTANCES];
bit traffic_stop[INSTANCES];
int traffic_lines[INSTANCES][$];
int traffic_error_percent = 0;

// An error burst on a line: FIXED, reserved type, size above 3, INCR past
// the line or a WRAP of illegal length or alignment
function automatic void random_error_burst(input int la, output int addr, output int len,
                                           output int size, output int burst);
  addr = la * 64 + 8 * ($urandom % 8);
  len = $urandom % 8;
  size = 3;
  burst = BURST_INCR;
  case ($urandom % 5)
    0: burst = BURST_FIXED;
    1: burst = 3;
    2: size = 4 + $urandom % 4;
    3: begin
      addr = la * 64 + 56 - 8 * ($urandom % 4);
      len = 8 - (addr % 64) / 8 + $urandom % 4;
    end
    default: begin
      burst = BURST_WRAP;
      if ($urandom % 2 == 0) len = 2;
      else begin
        len = 3;
        addr = la * 64 + 4;
      end
    end
  endcase
endfunction

int traffic_ids = IDS;

function automatic int random_id();
  return $urandom % traffic_ids;
endfunction

// Random reads and writes over the instance's line set, with random W
// timing; stops after ops requests or when traffic_stop is set
task automatic traffic(input int inst, input int ops, input int max_open = 16);
  lzf_axi_txn txn;
  int la;
  for (int op = 0; op < ops && !traffic_stop[inst]; op++) begin
    while ((axi[inst].outstanding >= max_open || traffic_pause[inst]) && !traffic_stop[inst]) begin
      @(posedge clk);
    end
    if (traffic_stop[inst]) break;
    la = traffic_lines[inst][$urandom%traffic_lines[inst].size()];
    if (traffic_error_percent > 0 && $urandom % 100 < traffic_error_percent) begin
      int addr;
      int len;
      int size;
      int burst;
      random_error_burst(la, addr, len, size, burst);
      if ($urandom % 2 == 0) txn = axi[inst].read(random_id(), addr, len, size, burst);
      else begin
        txn = axi[inst].write(random_id(), addr, len, size, burst, no_beats, no_strobes);
        if ($urandom % 3 == 0) txn.w_early = 1'b1;
        if ($urandom % 4 == 0) txn.w_gap = 1 + $urandom % 3;
      end
    end else if ($urandom % 100 < 55) begin
      txn = random_read(inst, random_id(), la, $urandom % 3 == 0);
      txn.lock = $urandom % 16 == 0;
    end else begin
      txn = random_write(inst, random_id(), la, $urandom % 4 == 0);
      txn.lock = $urandom % 16 == 0;
      if ($urandom % 3 == 0) txn.w_delay = $urandom % 12;
      if ($urandom % 3 == 0) txn.w_early = 1'b1;
      if ($urandom % 4 == 0) txn.w_gap = 1 + $urandom % 3;
    end
    if ($urandom % 4 == 0) wait_cycles($urandom % 6);
  end
endtask

// Lines of a traffic set: a few neighbours, one in another region and the
// last logical line, preloaded so that partial writes and reads have data
task automatic make_line_set(input int inst, input int count);
  int la;
  traffic_lines[inst].delete();
  for (int k = 0; k < count; k++) begin
    case (k % 4)
      0: la = 'h10 + k;
      1: la = 'h400 + k;
      2: la = 'h7fff - k;
      default: la = $urandom % LINES;
    endcase
    traffic_lines[inst].push_back(la);
    preload_line(inst, la, random_line());
  end
endtask

// smoke and random_init
task automatic smoke_instance(input int inst);
  lzf_axi_txn txns[$];
  int lines[$] = '{5, 6, 'h401, 'h7ffe};
  foreach (lines[k]) txns.push_back(write_line(inst, k, lines[k], random_line()));
  foreach (txns[k]) axi[inst].wait_txn(txns[k]);
  txns.delete();
  foreach (lines[k]) txns.push_back(read_line(inst, 4 + k, lines[k]));
  foreach (lines[k]) txns.push_back(random_write(inst, 8 + k, lines[k], 1'b0));
  foreach (lines[k]) txns.push_back(random_read(inst, 12 + k, lines[k], 1'b0));
  foreach (txns[k]) axi[inst].wait_txn(txns[k]);
  foreach (lines[k]) txns.push_back(read_line(inst, k, lines[k]));
  axi[inst].wait_idle();
endtask

task automatic test_smoke();
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  fork
    smoke_instance(0);
    smoke_instance(1);
  join
endtask

// rand_traffic
task automatic test_rand_traffic();
  int ops = 400;
  int line_count = 6;
  int budget = 0;
  void'($value$plusargs("OPS=%d", ops));
  void'($value$plusargs("LINES=%d", line_count));
  if ($value$plusargs("BUDGET=%d", budget)) set_budget(budget);
  for (int i = 0; i < INSTANCES; i++) begin
    bring_up(i);
    make_line_set(i, line_count);
    axi[i].r_ready_percent = 60;
    axi[i].b_ready_percent = 60;
    axi[i].ar_gap = 2;
    axi[i].aw_gap = 2;
  end
  fork
    traffic(0, ops);
    traffic(1, ops);
  join
endtask

// bad_burst
task automatic test_bad_burst();
  int base = 'h20 * 64;
  int bursts[$][4];
  int commands_before;
  lzf_axi_txn txn;
  lzf_axi_txn txns[$];
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  preload_line(0, 'h20, random_line());
  preload_line(0, 'h21, random_line());

  // addr, len, size, burst
  bursts.push_back('{base, 3, 3, BURST_FIXED});
  bursts.push_back('{base, 3, 3, 3});
  bursts.push_back('{base, 8, 3, BURST_INCR});
  bursts.push_back('{base + 'h38, 1, 3, BURST_INCR});
  bursts.push_back('{base + 'h3e, 1, 2, BURST_INCR});
  bursts.push_back('{base, 255, 0, BURST_INCR});
  bursts.push_back('{base + 1, 63, 0, BURST_INCR});
  bursts.push_back('{base, 0, 4, BURST_INCR});
  bursts.push_back('{base, 1, 7, BURST_INCR});
  bursts.push_back('{base, 2, 3, BURST_WRAP});
  bursts.push_back('{base + 4, 1, 3, BURST_WRAP});
  bursts.push_back('{base, 15, 3, BURST_WRAP});
  bursts.push_back('{base, 0, 3, BURST_WRAP});

  wait_cycles(20);
  commands_before = all_commands[0];
  foreach (bursts[k]) begin
    txns.push_back(axi[0].read(random_id(), bursts[k][0], bursts[k][1], bursts[k][2], bursts[k][3]));
    txns.push_back(axi[0].write(random_id(), bursts[k][0], bursts[k][1], bursts[k][2], bursts[k][3],
                                no_beats, no_strobes));
  end
  axi[0].wait_idle();
  foreach (txns[k]) begin
    if (!txns[k].write && txns[k].data.size() != txns[k].beats()) begin
      report_error($sformatf("%s returned %0d beats", txns[k].describe(), txns[k].data.size()));
    end
  end
  if (all_commands[0] != commands_before) begin
    report_error($sformatf("error bursts issued %0d macro commands", all_commands[0] - commands_before));
  end

  // Legal bursts at the edges of the rules
  txns.delete();
  txns.push_back(axi[0].read(1, base, 63, 0, BURST_INCR));
  txns.push_back(axi[0].read(2, base + 'h3c, 15, 2, BURST_WRAP));
  txns.push_back(axi[0].read(3, base + 'h3f, 0, 3, BURST_INCR));
  txns.push_back(axi[0].write(4, base + 'h45, 58, 0, BURST_INCR, no_beats, no_strobes));
  txns.push_back(axi[0].read(5, base + 'h40, 7, 3, BURST_WRAP));

  // Exclusive access is served as a normal one and answered OKAY
  txn = write_line(0, 6, 'h20, random_line());
  txn.lock = 1'b1;
  txn = read_line(0, 6, 'h20);
  txn.lock = 1'b1;
  axi[0].wait_idle();
  if (txn.resp.size() == 0 || txn.resp[0] != RESP_OKAY) begin
    report_error("exclusive read not answered OKAY");
  end
endtask

// host_en
task automatic host_en_requests(input int inst, input int la);
  int commands_before = all_commands[inst];
  lzf_axi_txn txns[$];
  txns.push_back(read_line(inst, 1, la));
  txns.push_back(write_line(inst, 2, la, random_line()));
  txns.push_back(random_read(inst, 3, la, 1'b0));
  txns.push_back(random_write(inst, 3, la, 1'b0));
  axi[inst].wait_idle();
  foreach (txns[k]) begin
    if (txns[k].write ? txns[k].bresp != RESP_SLVERR : txns[k].resp[0] != RESP_SLVERR) begin
      report_error($sformatf("instance %0d: %s with HOST_EN clear not answered SLVERR", inst,
                             txns[k].describe()));
    end
  end
  if (all_commands[inst] != commands_before) begin
    report_error($sformatf("instance %0d: %0d macro commands with HOST_EN clear", inst,
                           all_commands[inst] - commands_before));
  end
endtask

task automatic test_host_en();
  lzf_axi_txn txn;
  for (int i = 0; i < INSTANCES; i++) begin
    write_reg(i, REG_WEAR, 'hffff);
    preload_line(i, 'h30, random_line());
  end
  wait_cycles(30);
  host_en_requests(0, 'h30);
  host_en_requests(1, 'h30);
  bring_up(0);
  bring_up(1);
  txn = write_line(0, 0, 'h30, random_line());
  txn = read_line(0, 0, 'h30);
  txn = read_line(1, 0, 'h30);
  axi[0].wait_idle();
  axi[1].wait_idle();
  wait_quiet(0);
  host_enable(0, 1'b0);
  wait_cycles(20);
  host_en_requests(0, 'h30);
  host_enable(0, 1'b1);
  txn = read_line(0, 0, 'h30);
endtask

// reset_mid_traffic and reset_mid_pulse
task automatic set_test_map(input int inst);
  write_reg(inst, REG_START, 'h123);
  write_reg(inst, REG_GAP, 20000);
  write_reg(inst, REG_REGION0 + 4 * 2, 1);
  write_reg(inst, REG_SPARE_PTR, 4);
  write_reg(inst, REG_RETIRE0 + 4 * 5, 32'h8000_0000 | (3 << 16) | 'h40);
endtask

// Reset one controller away from the clock edge; the model and the bus
// model drop its open work. The release falls on an edge, so a request
// offered at that edge is valid in the first cycle after reset.
task automatic reset_assert(input int inst);
  #1ns;
  rst_n[inst] = 1'b0;
  lzf_txn_reset(inst, now_ps());
  load_weights(inst);
endtask

task automatic reset_release(input int inst);
  rst_n[inst] <= 1'b1;
endtask

// After a reset: an access in the first cycle gets SLVERR, then software
// restores the map and reads back every line of the set
task automatic recover_after_reset(input int inst, input int reset_cycles);
  lzf_axi_txn early[$];
  int id_value;
  @(posedge clk);
  early.push_back(read_line(inst, 1, traffic_lines[inst][0]));
  early.push_back(write_line(inst, 2, traffic_lines[inst][1], random_line()));

  // An APB access started in reset waits for PREADY
  fork
    read_reg(inst, REG_ID, id_value);
  join_none
  wait_cycles(reset_cycles);
  reset_release(inst);
  wait fork;
  foreach (early[k]) axi[inst].wait_txn(early[k], 2000);
  cover_hit("reset.access_in_first_cycle");
  foreach (early[k]) begin
    if (early[k].write ? early[k].bresp != RESP_SLVERR : early[k].resp[0] != RESP_SLVERR) begin
      report_error($sformatf("instance %0d: %s in the first cycle after reset not SLVERR", inst,
                             early[k].describe()));
    end
  end
  restore_map(inst);
  write_reg(inst, REG_IRQ_ENABLE, 1 << IRQ_MAP_CHANGE);
  bring_up(inst);
  for (int k = 0; k < traffic_lines[inst].size(); k++) begin
    early.push_back(read_line(inst, k % IDS, traffic_lines[inst][k]));
  end
  axi[inst].wait_idle();
endtask

// Software's copy of the map: on each map change it reads the map, saves
// it and acknowledges it through MAP_ACK, so held programs may go on
bit keeper_pause[INSTANCES];
bit keeper_busy[INSTANCES];
bit keeper_stop;
int map_saves[INSTANCES];

task automatic map_keeper(input int inst);
  int seen;
  int again;
  int waited;
  while (!keeper_stop) begin
    waited = 0;
    while ((irq[inst] !== 1'b1 && waited < 400 || keeper_pause[inst] || rst_n[inst] !== 1'b1) &&
           !keeper_stop) begin
      @(posedge clk);
      waited++;
    end
    if (keeper_stop) break;
    keeper_busy[inst] = 1'b1;
    read_reg(inst, REG_MAP_SEQ, seen);
    if (seen != 0) begin
      lzf_txn_map_hw_changed(inst);
      do begin
        read_reg(inst, REG_MAP_SEQ, seen);
        save_map(inst);
        read_reg(inst, REG_MAP_SEQ, again);
      end while (again != seen);
      write_reg(inst, REG_IRQ_STATUS, 1 << IRQ_MAP_CHANGE);
      write_reg(inst, REG_MAP_ACK, seen);
      map_saves[inst]++;
    end
    keeper_busy[inst] = 1'b0;
  end
endtask

function automatic void set_abort_allowed(input int inst, input bit on);
  if (inst == 0) g_inst[0].u_macro.set_abort_allowed(on);
  else g_inst[1].u_macro.set_abort_allowed(on);
endfunction

task automatic reset_during_traffic(input int inst);
  wait_cycles(1500 + $urandom % 1000);
  traffic_pause[inst] = 1'b1;
  keeper_pause[inst] = 1'b1;
  while (keeper_busy[inst]) @(posedge clk);
  @(posedge clk);
  // The reset may cut a pulse short, which is legal only around the reset
  set_abort_allowed(inst, 1'b1);
  reset_assert(inst);
  recover_after_reset(inst, 6);
  set_abort_allowed(inst, 1'b0);
  traffic_pause[inst] = 1'b0;
  keeper_pause[inst] = 1'b0;
endtask

// With moves, a gap move is due every few programs and MAP_SYNC is set, so
// that resets fall after moves and after writes through a moved map
task automatic test_reset_mid_traffic(input bit moves, input bit random_map = 1'b0);
  for (int i = 0; i < INSTANCES; i++) begin
    gap_interval[i] = moves ? 6 : 'hffff;
    map_sync[i] = moves;
    if (random_map) begin
      set_random_map(i);
      save_map(i);
    end else begin
      set_test_map(i);
      save_map(i);
      make_line_set(i, 8);
    end
    write_reg(i, REG_IRQ_ENABLE, 1 << IRQ_MAP_CHANGE);
    bring_up(i);
    axi[i].r_ready_percent = 80;
    axi[i].b_ready_percent = 80;
  end
  fork
    map_keeper(0);
    map_keeper(1);
    begin
      fork
        traffic(0, 600);
        traffic(1, 600);
        begin
          reset_during_traffic(0);
          reset_during_traffic(1);
          wait_cycles(1000);
          reset_during_traffic(0);
        end
      join

      // With MAP_SYNC a move after the keeper stops would hold the open
      // writes for good, so the keeper runs until the traffic has drained
      axi[0].wait_idle();
      axi[1].wait_idle();
      keeper_stop = 1'b1;
    end
  join
  $display("reset_mid_traffic: map saved %0d and %0d times, %0d and %0d pulses cut by a reset",
           map_saves[0], map_saves[1], g_inst[0].u_macro.aborted_pulses(),
           g_inst[1].u_macro.aborted_pulses());
  for (int i = 0; i < INSTANCES; i++) begin
    if (moves && map_saves[i] == 0) begin
      report_error($sformatf("instance %0d: no map change happened, so no reset followed a move", i));
    end
  end
endtask

task automatic writer(input int inst, input int count);
  lzf_axi_txn txn;
  for (int k = 0; k < count && !traffic_stop[inst]; k++) begin
    while ((axi[inst].outstanding >= 4 || traffic_pause[inst]) && !traffic_stop[inst]) @(posedge clk);
    txn = write_line(inst, k % IDS, traffic_lines[inst][k%traffic_lines[inst].size()], random_line());
  end
endtask

task automatic reset_in_pulse(input int inst);
  int waited = 0;
  while (!(mac_pulse_en[inst] === 1'b1 && last_pulse_kind[inst] == PK_RESET) && waited < 50000) begin
    @(posedge clk);
    waited++;
  end
  if (waited == 50000) begin
    report_error($sformatf("instance %0d: no RESET pulse to cut", inst));
    return;
  end
  traffic_pause[inst] = 1'b1;
  $display("instance %0d: reset in a RESET pulse of %0d units at cycle %0d", inst, pulse_units[inst],
           cycle);
  reset_assert(inst);
  recover_after_reset(inst, 5);
  traffic_pause[inst] = 1'b0;
endtask

task automatic test_reset_mid_pulse();
  g_inst[0].u_macro.set_abort_allowed(1'b1);
  g_inst[1].u_macro.set_abort_allowed(1'b1);
  for (int i = 0; i < INSTANCES; i++) begin
    write_reg(i, REG_WEAR, 'hffff);
    bring_up(i);
    save_map(i);
    make_line_set(i, 8);
  end
  fork
    writer(0, 40);
    writer(1, 40);
    begin
      reset_in_pulse(0);
      reset_in_pulse(1);
    end
  join
endtask

// r1_combining
task automatic test_r1_combining();
  lzf_axi_txn first;
  lzf_axi_txn second;
  lzf_axi_txn txns[$];
  int la;
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  for (int round = 0; round < 6; round++) begin
    la = 'h50 + round;
    preload_line(0, la, random_line());
    first = axi[0].write(0, la * 64, 3, 3, BURST_INCR, no_beats, no_strobes);
    second = axi[0].write(1, la * 64 + 32, 3, 3, BURST_INCR, no_beats, no_strobes);
    second.w_delay = 40 + 20 * round;
    second.w_early = round % 2 == 1;
    axi[0].wait_idle();
    if (first.bresp != RESP_OKAY || second.bresp != RESP_OKAY) report_error("R1 writes not OKAY");
    first = read_line(0, 2, la);
    axi[0].wait_idle();
  end

  // Runs of 8-byte and 1-byte stores to one line
  for (int round = 0; round < 4; round++) begin
    la = 'h60 + round;
    preload_line(0, la, random_line());
    txns.delete();
    for (int k = 0; k < 8; k++) begin
      if (round < 2) begin
        txns.push_back(axi[0].write(k, la * 64 + 8 * k, 0, 3, BURST_INCR, no_beats, no_strobes));
      end else begin
        txns.push_back(axi[0].write(k, la * 64 + 9 * k, 0, 0, BURST_INCR, no_beats, no_strobes));
      end
      txns[k].w_early = round % 2 == 1;
      txns[k].w_delay = $urandom % 4;
    end
    txns.push_back(read_line(0, 9, la));
    axi[0].wait_idle();
    first = read_line(0, 9, la);
    axi[0].wait_idle();
  end
endtask

// r2_w_waits_r
task automatic test_r2_w_waits_r();
  lzf_axi_txn writes[$];
  lzf_axi_txn reads[$];
  int waited;
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  for (int k = 0; k < 8; k++) preload_line(0, 'h80 + k, random_line());
  for (int round = 0; round < 4; round++) begin
    writes.delete();
    reads.delete();
    for (int k = 0; k < 4; k++) begin
      if (round % 2 == 0) writes.push_back(write_line(0, k, 'h80 + k, random_line()));
      else writes.push_back(random_write(0, k, 'h80 + k, 1'b0));
      writes[k].w_hold = 1'b1;
    end
    waited = 0;
    while (!(writes[0].aw_done && writes[1].aw_done && writes[2].aw_done && writes[3].aw_done) &&
           waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (waited == 2000) report_error("R2: the four AWs were not accepted");
    for (int k = 0; k < 4; k++) reads.push_back(read_line(0, 4 + k, 'h84 + k));
    for (int k = 0; k < 4; k++) begin
      axi[0].wait_txn(reads[k], 5000);
      for (int beat = 0; beat < writes[k].beats() && beat < reads[k].data.size(); beat++) begin
        writes[k].data[beat] = reads[k].data[beat] ^ 64'h5a5a_0000_0000_a5a5;
      end
      axi[0].release_w(writes[k]);
    end
    foreach (writes[k]) axi[0].wait_txn(writes[k], 20000);
  end
endtask

// r3_read_during_program
task automatic test_r3_read_during_program();
  lzf_axi_txn write;
  lzf_axi_txn read;
  line_t data;
  int row;
  int pulses;
  int waited;
  int served = 0;
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  for (int round = 0; round < 6; round++) begin
    int la = 'h90 + round;
    preload_line(0, la, random_line());
    row = line_row(0, la);
    data = random_line();
    pulses = pulse_commands[0];
    write = write_line(0, round, la, data);
    waited = 0;
    while (!(pulse_commands[0] != pulses && last_pulse_row[0] == row) && !write.done &&
           waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (write.done || waited == 20000) begin
      report_error($sformatf("R3: no pulse seen on row %0d commands_before B", row));
      continue;
    end
    watch_row[0] = row;
    watch_row_senses[0] = 0;
    read = read_line(0, 8 + round, la);
    axi[0].wait_txn(read);
    if (!write.done && read.done) begin
      served++;
      cover_hit("read.served_during_program");
    end
    else report_error($sformatf("R3: read of line 0x%04x completed after the write's B", la));

    // No sense with the read references on that row until the job ends
    axi[0].wait_txn(write);
    if (watch_row_senses[0] != 0) begin
      report_error($sformatf("R3: read of line 0x%04x sensed the array %0d times", la,
                             watch_row_senses[0]));
    end
    foreach (read.data[beat]) begin
      if (read.data[beat] != data[64*beat+:64]) begin
        report_error($sformatf("R3: read of line 0x%04x beat %0d returned old data", la, beat));
      end
    end
    watch_row[0] = -1;
    axi[0].wait_idle();
  end
  $display("R3: %0d reads served from lines in mid-program", served);
endtask

// per_id_order
task automatic test_per_id_order();
  lzf_axi_txn reads[$];
  int lines[$];
  int overtakes = 0;
  lzf_axi_txn txn;
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  for (int k = 0; k < 24; k++) begin
    lines.push_back('h100 + 3 * k);
    preload_line(0, lines[k], random_line());
    if (k % 3 == 0) damage_line(0, lines[k], 0, 2);
  end
  // Slow R fills all read slots
  axi[0].r_ready_percent = 3;
  for (int k = 0; k < 12; k++) txn = random_read(0, k % 4, lines[k], 1'b1);
  axi[0].wait_idle();

  axi[0].r_ready_percent = 70;
  axi[0].b_ready_percent = 70;
  for (int k = 0; k < 240; k++) begin
    int id = $urandom % 3;
    int la = lines[$urandom%lines.size()];
    while (axi[0].outstanding >= 14) @(posedge clk);
    case ($urandom % 10)
      0: txn = axi[0].read(id, la * 64, 8, 3, BURST_INCR);
      1: txn = axi[0].write(id, la * 64, 0, 3, BURST_FIXED, no_beats, no_strobes);
      2, 3: txn = write_line(0, id, la, random_line());
      default: begin
        txn = random_read(0, id, la, $urandom % 2 == 0);
        reads.push_back(txn);
      end
    endcase
  end
  axi[0].wait_idle();
  foreach (reads[a]) begin
    for (int b = a + 1; b < reads.size() && b < a + 16; b++) begin
      if (reads[b].id != reads[a].id && reads[b].done_ps < reads[a].done_ps) begin
        overtakes++;
        cover_hit("read.overtaken_by_other_id");
      end
    end
  end
  $display("per_id_order: %0d reads overtaken by younger reads of other IDs", overtakes);
endtask

// uncorrectable
function automatic void make_even_uncorrectable(input int inst, input int la);
  levels_t levels;
  levels_t damaged;
  line_t data;
  int odd_status;
  int even_status;
  int even_bits;
  bit fmt;
  bit [7:0] flags;
  int row = line_row(inst, la);
  int cell_index;
  levels = mac_peek(inst, row);
  do begin
    damaged = levels;
    for (int k = 0; k < 3 + 2 * line_fmt(inst, la); k++) begin
      cell_index = $urandom % DATA_CELLS;
      damaged[2*cell_index] = ~damaged[2*cell_index];
    end
    lzf_ref_decode(damaged, 1'(line_fmt(inst, la)), data, odd_status, even_status, even_bits, fmt,
                   flags);
  end while (even_status != REF_UNCORR || odd_status != REF_CLEAN);
  mac_poke(inst, row, damaged);
endfunction

task automatic check_all_slverr(input lzf_axi_txn txn);
  foreach (txn.resp[k]) begin
    if (txn.resp[k] != RESP_SLVERR || txn.data[k] != 0) begin
      report_error($sformatf("%s beat %0d: RRESP %0d data 0x%016x on an uncorrectable line",
                             txn.describe(), k, txn.resp[k], txn.data[k]));
    end
  end
endtask

task automatic test_uncorrectable();
  lzf_axi_txn txns[$];
  lzf_axi_txn txn;
  int la_odd = 'h200;
  int la_even = 'h201;
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  txns.push_back(write_line(0, 0, la_odd, random_line()));
  txns.push_back(write_line(0, 1, la_even, random_line()));
  txns.push_back(write_line(0, 2, 'h202, random_line()));
  axi[0].wait_idle();
  wait_quiet(0);
  damage_line(0, la_odd, 2, 0);
  lzf_txn_mark_bad(0, la_odd, now_ps());
  make_even_uncorrectable(0, la_even);
  lzf_txn_mark_bad(0, la_even, now_ps());

  txns.delete();
  for (int n = 0; n < 2; n++) begin
    int la = n == 0 ? la_odd : la_even;
    txns.push_back(read_line(0, 3, la));
    txns.push_back(axi[0].read(4, la * 64 + 24, 3, 3, BURST_WRAP));
    txns.push_back(axi[0].read(5, la * 64 + 3, 0, 0, BURST_INCR));
    txns.push_back(read_line(0, 6, 'h202));
  end
  axi[0].wait_idle();
  foreach (txns[k]) begin
    if (txns[k].addr / 64 != 'h202) check_all_slverr(txns[k]);
  end

  // A partial write to a bad line fails its fill and leaves the line alone
  txn = axi[0].write(7, la_odd * 64 + 8, 0, 3, BURST_INCR, no_beats, no_strobes);
  axi[0].wait_idle();
  if (txn.bresp != RESP_SLVERR) report_error("partial write to an uncorrectable line not SLVERR");
  txn = read_line(0, 8, la_odd);
  axi[0].wait_idle();
  check_all_slverr(txn);

  // A full write makes it good again
  txn = write_line(0, 9, la_odd, random_line());
  txn = write_line(0, 9, la_even, random_line());
  axi[0].wait_idle();
  txn = read_line(0, 10, la_odd);
  txn = read_line(0, 10, la_even);
endtask

// perf_clean and perf_corrected
task automatic measure_reads(input int inst, input lzf_axi_txn reads[$], input string label,
                             input int limit, input bit utilization);
  longint worst = 0;
  longint total = 0;
  longint cycles;
  real mean;
  real busy;
  foreach (reads[k]) begin
    cycles = (reads[k].first_beat_ps - reads[k].start_ps) / longint'(CLK_PERIOD * 1000.0);
    total += cycles;
    if (cycles > worst) worst = cycles;
  end
  mean = real'(total) / real'(reads.size());
  $display("%s: %0d reads, first-beat latency max %0d mean %0.2f cycles (limit %0d)", label,
           reads.size(), worst, mean, limit);
  if (worst > limit) begin
    report_error($sformatf("%s: first-beat latency %0d cycles over the limit %0d", label, worst,
                           limit));
  end
  if (utilization) begin
    busy = real'(axi[inst].r_beats) /
        real'((axi[inst].r_last_ps - axi[inst].r_first_ps) / longint'(CLK_PERIOD * 1000.0) + 1);
    $display("%s: R-channel utilization %0.1f%% (limit 80%%)", label, 100.0 * busy);
    if (busy < 0.80) report_error($sformatf("%s: R-channel utilization %0.3f below 0.80", label, busy));
  end
endtask

task automatic test_perf_clean();
  lzf_axi_txn reads[$];
  int lines[$];
  int count = 1000;
  void'($value$plusargs("OPS=%d", count));
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  for (int k = 0; k < 64; k++) begin
    lines.push_back($urandom % LINES);
    preload_line(0, lines[k], random_line());
  end
  axi[0].r_ready_percent = 100;
  wait_cycles(20);
  axi[0].r_beats = 0;
  for (int k = 0; k < count; k++) reads.push_back(read_line(0, 0, lines[$urandom%64]));
  axi[0].wait_idle();
  measure_reads(0, reads, "perf_clean", t_sense + 5, 1'b1);
endtask

task automatic test_perf_corrected();
  lzf_axi_txn txns[$];
  lzf_axi_txn reads[$];
  int lines[2][$];
  for (int i = 0; i < INSTANCES; i++) write_reg(i, REG_REGION0 + 4 * 1, 1);
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  for (int k = 0; k < 16; k++) begin
    lines[0].push_back('h040 + k);
    lines[1].push_back('h440 + k);
    txns.push_back(write_line(0, k, lines[0][k], random_line()));
    txns.push_back(write_line(0, k, lines[1][k], random_line()));
  end
  axi[0].wait_idle();
  wait_quiet(0);
  for (int k = 0; k < 16; k++) begin
    damage_line(0, lines[0][k], 1, 2);
    damage_line(0, lines[1][k], 1, 4);
  end
  axi[0].r_ready_percent = 100;
  for (int fmt = 0; fmt < 2; fmt++) begin
    reads.delete();
    for (int pass = 0; pass < 13; pass++) begin
      for (int k = 0; k < lines[fmt].size(); k++) begin
        reads.push_back(read_line(0, 0, lines[fmt][k]));
      end
    end
    axi[0].wait_idle();
    measure_reads(0, reads, fmt == 0 ? "perf_corrected t=2" : "perf_corrected t=4",
                  t_sense + (fmt == 0 ? 36 : 52), 1'b0);
  end
endtask

// budget_stress
task automatic progress_watch(input int limit);
  longint completed_before[INSTANCES];
  longint since[INSTANCES];
  for (int i = 0; i < INSTANCES; i++) since[i] = 0;
  while (!(traffic_stop[0] && traffic_stop[1])) begin
    @(posedge clk);
    for (int i = 0; i < INSTANCES; i++) begin
      if (axi[i].outstanding == 0 || axi[i].completed != completed_before[i]) since[i] = 0;
      else since[i]++;
      completed_before[i] = axi[i].completed;
      if (since[i] == limit) begin
        report_error($sformatf("instance %0d: no progress for %0d cycles with %0d writes open", i,
                               limit, axi[i].outstanding));
        traffic_stop[0] = 1'b1;
        traffic_stop[1] = 1'b1;
      end
    end
  end
endtask

task automatic test_budget_stress();
  set_budget(6);
  for (int i = 0; i < INSTANCES; i++) begin
    bring_up(i);
    make_line_set(i, 8);
  end
  fork
    begin
      fork
        writer(0, 24);
        writer(1, 24);
      join
      axi[0].wait_idle();
      axi[1].wait_idle();
      traffic_stop[0] = 1'b1;
      traffic_stop[1] = 1'b1;
    end
    progress_watch(40000);
  join
  $display("budget_stress: peak %0d units in flight against a budget of %0d", current_peak,
           budget_units);
endtask

// telemetry
task automatic expect_reg(input int inst, input int addr, input int mask, input int value,
                          input string what);
  int seen;
  read_reg(inst, addr, seen);
  if ((seen & mask) != value) begin
    report_error($sformatf("instance %0d: %s: register 0x%03x reads 0x%08x, expected 0x%08x under 0x%08x",
                           inst, what, addr, seen, value, mask));
  end
endtask

task automatic expect_counters(input int corr_odd, input int corr_even, input int uncorr_odd,
                               input int uncorr_even, input string what);
  expect_reg(0, REG_CNT_CORR_ODD, -1, corr_odd, {what, ", CNT_CORR_ODD"});
  expect_reg(0, REG_CNT_CORR_ODD + 4, -1, corr_even, {what, ", CNT_CORR_EVEN"});
  expect_reg(0, REG_CNT_CORR_ODD + 8, -1, uncorr_odd, {what, ", CNT_UNCORR_ODD"});
  expect_reg(0, REG_CNT_CORR_ODD + 12, -1, uncorr_even, {what, ", CNT_UNCORR_EVEN"});
endtask

task automatic read_and_wait(input int la);
  lzf_axi_txn txn = read_line(0, 0, la);
  axi[0].wait_txn(txn);
endtask

task automatic test_telemetry();
  int la_odd = 'h300;
  int la_even = 'h301;
  int la_corr = 'h302;
  int la_clean = 'h303;
  lzf_axi_txn txn;
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  write_reg(0, REG_IRQ_ENABLE, 'hff);
  for (int la = la_odd; la <= la_clean; la++) txn = write_line(0, la - la_odd, la, random_line());
  axi[0].wait_idle();
  wait_quiet(0);
  damage_line(0, la_odd, 2, 0);
  lzf_txn_mark_bad(0, la_odd, now_ps());
  make_even_uncorrectable(0, la_even);
  lzf_txn_mark_bad(0, la_even, now_ps());
  damage_line(0, la_corr, 1, 2);
  expect_counters(0, 0, 0, 0, "after reset");

  read_and_wait(la_clean);
  read_and_wait(la_corr);
  expect_counters(1, 1, 0, 0, "after a corrected read");
  expect_reg(0, REG_IRQ_STATUS, 'hff, 0, "no cause after clean and corrected reads");
  if (irq[0] !== 1'b0) report_error("irq high with no cause");

  read_and_wait(la_odd);
  expect_counters(1, 1, 1, 0, "after an odd-uncorrectable read");
  expect_reg(0, REG_IRQ_STATUS, 'hff, 1 << IRQ_UNCORR_READ, "UNCORR_READ after an uncorrectable read");
  if (irq[0] !== 1'b1) report_error("irq low with UNCORR_READ set and enabled");
  read_and_wait(la_even);
  expect_counters(1, 1, 1, 1, "after an even-uncorrectable read");
  expect_reg(0, REG_LOG_STATUS, 'h10f, 2, "two logged addresses");
  expect_reg(0, REG_LOG_POP, -1, la_odd * 64, "oldest logged address");
  expect_reg(0, REG_LOG_POP, -1, la_even * 64, "second logged address");
  expect_reg(0, REG_LOG_POP, -1, 0, "empty log");
  expect_reg(0, REG_LOG_STATUS, 'h10f, 0, "log emptied");

  write_reg(0, REG_IRQ_STATUS, 1 << IRQ_UNCORR_READ);
  expect_reg(0, REG_IRQ_STATUS, 'hff, 0, "UNCORR_READ cleared");
  wait_cycles(2);
  if (irq[0] !== 1'b0) report_error("irq still high after its cause was cleared");

  // A fill failure sets its own cause and is neither counted nor logged
  txn = axi[0].write(1, la_odd * 64 + 16, 0, 3, BURST_INCR, no_beats, no_strobes);
  axi[0].wait_idle();
  expect_reg(0, REG_IRQ_STATUS, 'hff, 1 << IRQ_FILL_FAIL, "FILL_FAIL after a failed fill read");
  expect_counters(1, 1, 1, 1, "after a failed fill read");
  expect_reg(0, REG_LOG_STATUS, 'h10f, 0, "fill read not logged");
  write_reg(0, REG_IRQ_STATUS, 'hff);

  // Nine uncorrectable reads overflow the log of eight
  for (int k = 0; k < 9; k++) read_and_wait(la_odd);
  expect_reg(0, REG_LOG_STATUS, 'h10f, 'h108, "full log with overflow");
  expect_reg(0, REG_IRQ_STATUS, 1 << IRQ_LOG_OVERFLOW, 1 << IRQ_LOG_OVERFLOW, "LOG_OVERFLOW cause");
  for (int k = 0; k < 8; k++) expect_reg(0, REG_LOG_POP, -1, la_odd * 64, "logged address");
  expect_reg(0, REG_LOG_STATUS, 'h10f, 0, "overflow cleared with the last entry");
  expect_counters(1, 1, 10, 1, "after ten odd-uncorrectable reads");
endtask

// retry_ladder
task automatic test_retry_ladder();
  int la_bad = 'h310;
  int la_good = 'h311;
  lzf_axi_txn txn;
  ref_set_t expected[$];
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  write_reg(0, REG_LADDER_STEPS, 2);

  // Step 1 moves the codes by small amounts, step 2 saturates them at 0 and 63
  write_reg(0, REG_LADDER0, (2 << 16) | (1 << 8) | 6'h3f);
  write_reg(0, REG_LADDER0 + 4, (31 << 16) | (31 << 8) | 6'h2c);
  expected.push_back(READ_REFS);
  expected.push_back('{r2: 6'd42, r1: 6'd23, r0: 6'd16});
  expected.push_back('{r2: 6'd63, r1: 6'd53, r0: 6'd0});

  txn = write_line(0, 0, la_bad, random_line());
  txn = write_line(0, 1, la_good, random_line());
  axi[0].wait_idle();
  wait_quiet(0);
  damage_line(0, la_bad, 2, 0);
  lzf_txn_mark_bad(0, la_bad, now_ps());

  for (int round = 0; round < 2; round++) begin
    watch_row[0] = line_row(0, la_good);
    watch_row_refs[0].delete();
    read_and_wait(la_good);
    if (watch_row_refs[0].size() != 1) begin
      report_error($sformatf("clean read sensed %0d times", watch_row_refs[0].size()));
    end
    watch_row[0] = line_row(0, la_bad);
    watch_row_refs[0].delete();
    txn = read_line(0, 1, la_bad);
    axi[0].wait_txn(txn);
    check_all_slverr(txn);
    if (watch_row_refs[0].size() != 3) begin
      report_error($sformatf("uncorrectable read with 2 ladder steps sensed %0d times",
                             watch_row_refs[0].size()));
    end
    foreach (watch_row_refs[0][k]) begin
      if (k < 3 && watch_row_refs[0][k] != expected[k]) begin
        report_error($sformatf("ladder step %0d sensed with codes %0d/%0d/%0d, expected %0d/%0d/%0d", k,
                               watch_row_refs[0][k].r2, watch_row_refs[0][k].r1,
                               watch_row_refs[0][k].r0, expected[k].r2, expected[k].r1,
                               expected[k].r0));
      end
    end
  end
  watch_row[0] = -1;
endtask

// fill_ladder
// Whether a line decodes to its data with the given codes, or is uncorrectable with them
function automatic bit decodes_with(input int la, input ref_set_t refs, input line_t expected,
                                    input bit good);
  line_t data;
  int odd_status;
  int even_status;
  int even_bits;
  bit fmt;
  bit [7:0] flags;
  bit uncorrectable;
  levels_t levels = g_inst[0].u_macro.peek_row(line_row(0, la), refs);
  lzf_ref_decode(levels, 1'(line_fmt(0, la)), data, odd_status, even_status, even_bits, fmt, flags);
  uncorrectable = odd_status == REF_UNCORR || even_status == REF_UNCORR;
  return good ? !uncorrectable && data == expected : uncorrectable;
endfunction

function automatic int fill_senses(input ref_set_t expected[$], input string what);
  int count = 0;
  foreach (watch_row_refs[0][k]) begin
    if (!(watch_row_refs[0][k] inside {expected})) continue;
    if (count < expected.size() && watch_row_refs[0][k] != expected[count]) begin
      report_error($sformatf("%s: fill read %0d sensed with codes %0d/%0d/%0d, expected %0d/%0d/%0d",
                             what, count, watch_row_refs[0][k].r2, watch_row_refs[0][k].r1,
                             watch_row_refs[0][k].r0, expected[count].r2, expected[count].r1,
                             expected[count].r0));
    end
    count++;
  end
  return count;
endfunction

task automatic test_fill_ladder();
  int la_aged = 'h320;
  int la_bad = 'h321;
  int draws = 0;
  bit setup_holds;
  line_t data;
  lzf_axi_txn txn;
  ref_set_t expected[$];
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  write_reg(0, REG_IRQ_ENABLE, 'hff);
  write_reg(0, REG_LADDER_STEPS, 2);

  // Step 1 raises r1 by one code, too little for the aged line, and step 2 by five
  write_reg(0, REG_LADDER0, 1 << 8);
  write_reg(0, REG_LADDER0 + 4, 5 << 8);
  expected.push_back(READ_REFS);
  expected.push_back('{r2: 6'd40, r1: 6'd23, r0: 6'd17});
  expected.push_back('{r2: 6'd40, r1: 6'd27, r0: 6'd17});

  // Every cell drifts with the mean coefficient, so after 1,000 s every level-10 cell sits at
  // about 32 kOhm, above r1 until step 2 (24.9, 28.8 and 51.8 kOhm), and level 01 at 98 kOhm
  // Many wrong odd bits can look like one that the odd code corrects, so data are drawn until
  // steps 0 and 1 are uncorrectable and step 2 decodes to the data.
  g_inst[0].u_macro.set_drift(0.11, 0.0, 1.0);
  do begin
    data = random_line();
    preload_line(0, la_aged, data);
    g_inst[0].u_macro.set_age(line_row(0, la_aged), 1000.0);
    draws++;
    setup_holds = decodes_with(la_aged, expected[0], data, 1'b0)
        && decodes_with(la_aged, expected[1], data, 1'b0)
        && decodes_with(la_aged, expected[2], data, 1'b1);
  end while (!setup_holds && draws < 20);
  if (!setup_holds) report_error("set-up: no aged line that needs exactly two ladder steps");
  preload_line(0, la_bad, random_line());
  damage_line(0, la_bad, 2, 0);
  lzf_txn_mark_bad(0, la_bad, now_ps());

  // A partial write whose fill read corrects at the last step lands
  watch_row[0] = line_row(0, la_aged);
  watch_row_refs[0].delete();
  txn = axi[0].write(0, la_aged * 64 + 8, 1, 3, BURST_INCR, no_beats, no_strobes);
  axi[0].wait_idle();
  wait_quiet(0);
  if (txn.bresp != RESP_OKAY) report_error("partial write with a fill read at step 2 not OKAY");
  if (fill_senses(expected, "aged line") != 3) begin
    report_error($sformatf("aged line: %0d fill reads, expected 3", fill_senses(expected, "")));
  end
  watch_row_refs[0].delete();
  txn = read_line(0, 1, la_aged);
  axi[0].wait_idle();
  if (watch_row_refs[0].size() != 1) begin
    report_error($sformatf("read-back of the written line sensed %0d times",
                           watch_row_refs[0].size()));
  end

  // A fill read that stays uncorrectable through every step fails the write
  watch_row[0] = line_row(0, la_bad);
  watch_row_refs[0].delete();
  txn = axi[0].write(2, la_bad * 64 + 16, 0, 3, BURST_INCR, no_beats, no_strobes);
  axi[0].wait_idle();
  wait_quiet(0);
  if (txn.bresp != RESP_SLVERR) report_error("partial write to an uncorrectable line not SLVERR");
  if (watch_row_refs[0].size() != 3 || fill_senses(expected, "bad line") != 3) begin
    report_error($sformatf("bad line: %0d senses, expected the three fill reads only",
                           watch_row_refs[0].size()));
  end
  watch_row[0] = -1;

  // Fill reads are neither counted nor logged, and only the failed one sets FILL_FAIL
  expect_counters(0, 0, 0, 0, "after the fill reads");
  expect_reg(0, REG_LOG_STATUS, 'h10f, 0, "fill reads not logged");
  expect_reg(0, REG_IRQ_STATUS, 'hff, 1 << IRQ_FILL_FAIL, "FILL_FAIL after the failed fill");
endtask

// map_busy
task automatic test_map_busy();
  lzf_axi_txn txn;
  int status;
  write_reg(0, REG_WEAR, 'hffff);
  write_reg(0, REG_START, 5);
  axi[0].r_ready_percent = 0;
  txn = read_line(0, 0, 1);
  while (!txn.aw_done && txn.start_ps == 0) @(posedge clk);
  wait_cycles(30);
  read_reg(0, REG_STATUS, status);
  if ((status & 1) == 0) report_error("STATUS.BUSY clear with a read waiting for R");
  lzf_txn_set_busy(0, 1);
  write_reg(0, REG_START, 7);
  write_reg(0, REG_GAP, 100);
  lzf_txn_set_busy(0, 0);
  axi[0].r_ready_percent = 100;
  axi[0].wait_idle();
  wait_quiet(0);
  write_reg(0, REG_START, 9);
  read_reg(0, REG_START, status);
  scan_enable = 1'b0;
endtask

// read_flood: a write must get through a stream of reads that never stops
task automatic test_read_flood();
  lzf_axi_txn write;
  lzf_axi_txn txn;
  int lines[$];
  int limits[$] = '{8, 1, 0};
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  for (int k = 0; k < 16; k++) begin
    lines.push_back('h500 + k);
    preload_line(0, lines[k], random_line());
  end
  // With a limit, a lone write passes the stream. With 0 reads never yield
  // by count, so only the full-buffer rule lets the first of four writes in.
  foreach (limits[n]) begin
    write_reg(0, 'h030, limits[n]);
    for (int round = 0; round < 4; round++) begin
      lzf_axi_txn writes[$];
      int waited = 0;
      int acknowledged = 0;
      for (int k = 0; k < 12; k++) txn = read_line(0, k % 4, lines[$urandom%16]);
      for (int k = 0; k < (limits[n] == 0 ? 4 : 1); k++) begin
        writes.push_back(write_line(0, 5 + k, 'h520 + 4 * round + k, random_line()));
      end
      while (acknowledged == 0 && waited < 20000) begin
        if (axi[0].ar_queue.size() < 4) txn = read_line(0, $urandom % 4, lines[$urandom%16]);
        @(posedge clk);
        waited++;
        foreach (writes[k]) acknowledged += writes[k].done;
      end
      if (acknowledged == 0) begin
        report_error($sformatf("READ_RUN_LIMIT %0d: no write acknowledged under a read stream",
                               limits[n]));
      end else begin
        $display("read_flood: READ_RUN_LIMIT %0d, first write acknowledged after %0d cycles",
                 limits[n], waited);
      end
      axi[0].wait_idle();
    end
  end
endtask

// timing: other sense and pulse times on the controller and the macro alike
task automatic set_timing(input int inst, input int sense, input int reset_width,
                          input int set_width, input int pset_width);
  write_reg(inst, REG_TIMING0, (16 << 8) | sense);
  write_reg(inst, REG_TIMING1, (pset_width << 16) | (set_width << 8) | reset_width);
  if (inst == 0) g_inst[0].u_macro.set_timing(sense, 16, reset_width, set_width, pset_width);
  else g_inst[1].u_macro.set_timing(sense, 16, reset_width, set_width, pset_width);
endtask

task automatic test_timing();
  lzf_axi_txn reads[$];
  lzf_axi_txn txn;
  int senses[$] = '{2, 15, 5};
  int lines[$];
  for (int k = 0; k < 8; k++) lines.push_back('h600 + k);
  foreach (senses[n]) begin
    for (int i = 0; i < INSTANCES; i++) begin
      set_timing(i, senses[n], 2 + n, 12 + 7 * n, 4 + 2 * n);
      bring_up(i);
    end
    t_sense = senses[n];
    for (int k = 0; k < 8; k++) begin
      txn = write_line(0, k, lines[k], random_line());
      txn = write_line(1, k, lines[k], random_line());
    end
    axi[0].wait_idle();
    axi[1].wait_idle();
    for (int k = 0; k < 4; k++) txn = random_write(0, k, lines[k], 1'b0);
    axi[0].wait_idle();
    reads.delete();
    for (int k = 0; k < 20; k++) begin
      reads.push_back(read_line(0, 0, lines[$urandom%8]));
      axi[0].wait_idle();
    end
    measure_reads(0, reads, $sformatf("timing tSENSE %0d, single reads", senses[n]),
                  senses[n] + 5, 1'b0);
    reads.delete();
    for (int k = 0; k < 100; k++) reads.push_back(read_line(0, 0, lines[$urandom%8]));
    axi[0].wait_idle();
    measure_reads(0, reads, $sformatf("timing tSENSE %0d, back to back", senses[n]),
                  senses[n] + 5, 1'b0);
    wait_quiet(0);
    wait_quiet(1);
    host_enable(0, 1'b0);
    host_enable(1, 1'b0);
  end
  t_sense = 8;
  for (int i = 0; i < INSTANCES; i++) host_enable(i, 1'b1);
endtask

// map_sync_hold: with MAP_SYNC set and MAP_ACK behind MAP_SEQ, host programs
// are held while a stream of reads goes on, with the line buffer full of
// held writes and well past READ_RUN_LIMIT reads
task automatic test_map_sync_hold();
  localparam int HELD = 4;
  localparam int STREAM = 200;
  lzf_axi_txn writes[$];
  lzf_axi_txn reads[$];
  lzf_axi_txn hits[$];
  lzf_axi_txn txn;
  line_t held_data[HELD];
  int held_lines[HELD];
  int other_lines[$];
  int pulses_before;
  int commands_before;
  int seq;
  int waited;
  longint latency;
  longint worst = 0;

  map_sync[0] = 1'b1;
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  for (int k = 0; k < HELD; k++) begin
    held_lines[k] = 'h700 + 5 * k;
    preload_line(0, held_lines[k], random_line());
  end
  for (int k = 0; k < 16; k++) begin
    other_lines.push_back('h740 + 3 * k);
    preload_line(0, other_lines[k], random_line());
  end

  // Hold: MAP_ACK differs from MAP_SEQ
  read_reg(0, REG_MAP_SEQ, seq);
  write_reg(0, REG_MAP_ACK, (seq + 1) & 'hffff);
  expect_reg(0, REG_STATUS, 'h2, 'h2, "MAP_HOLD with MAP_ACK behind MAP_SEQ");

  // Four writes fill the line buffer and must stay unacknowledged: three
  // full lines and the first half of the last one, which needs a fill read
  pulses_before = pulse_commands[0];
  foreach (held_lines[k]) row_senses[0][line_row(0, held_lines[k])] = 0;
  for (int k = 0; k < HELD; k++) begin
    held_data[k] = random_line();
    if (k < HELD - 1) begin
      writes.push_back(write_line(0, k, held_lines[k], held_data[k]));
    end else begin
      longint unsigned beats[$];
      bit [7:0] strobes[$];
      bit [511:0] old_data;
      bit [63:0] known;
      int fmt;
      void'(lzf_txn_line_expect(0, held_lines[k], old_data, known, fmt));
      for (int beat = 0; beat < BEATS / 2; beat++) begin
        beats.push_back(held_data[k][64*beat+:64]);
        strobes.push_back(8'hff);
      end
      held_data[k][LINE_BITS-1:LINE_BITS/2] = old_data[LINE_BITS-1:LINE_BITS/2];
      writes.push_back(axi[0].write(k, held_lines[k] * 64, BEATS / 2 - 1, 3, BURST_INCR, beats,
                                    strobes));
    end
  end
  waited = 0;
  while (waited < 2000) begin
    int sent = 0;
    foreach (writes[k]) sent += writes[k].aw_done && writes[k].w_sent == writes[k].beats();
    if (sent == HELD) break;
    @(posedge clk);
    waited++;
  end
  if (waited == 2000) report_error("map_sync_hold: the held writes were not all taken");
  wait_cycles(200);

  // Reads of other lines, 8 open at a time, one ID, R always ready, with
  // READ_RUN_LIMIT at 8 and then at 1
  axi[0].r_ready_percent = 100;
  for (int k = 0; k < STREAM; k++) begin
    if (k == STREAM / 2) begin
      foreach (reads[n]) axi[0].wait_txn(reads[n], 2000);
      write_reg(0, REG_ARB, 1);
    end
    while (axi[0].outstanding - HELD >= 8) @(posedge clk);
    reads.push_back(read_line(0, 8, other_lines[$urandom%other_lines.size()]));
  end
  foreach (reads[k]) axi[0].wait_txn(reads[k], 2000);
  foreach (reads[k]) begin
    if (!reads[k].done) continue;
    latency = (reads[k].first_beat_ps - reads[k].start_ps) / longint'(CLK_PERIOD * 1000.0);
    if (latency > worst) worst = latency;
  end
  begin
    int completed = 0;
    foreach (reads[k]) completed += reads[k].done;
    $display("map_sync_hold: %0d of %0d reads completed with %0d programs held, first-beat latency max %0d cycles",
             completed, STREAM, HELD, worst);
    if (completed != STREAM) report_error("map_sync_hold: reads stalled behind held programs");
  end
  if (worst > t_sense + 5) begin
    report_error($sformatf("map_sync_hold: clean read first beat after %0d cycles, limit %0d", worst,
                           t_sense + 5));
  end

  // Reads of the held full lines come from the line buffer without the
  // macro. The partial one senses the array and merges the held bytes.
  commands_before = all_commands[0];
  for (int k = 0; k < HELD; k++) hits.push_back(read_line(0, 9 + k, held_lines[k]));
  foreach (hits[k]) axi[0].wait_txn(hits[k], 2000);
  foreach (hits[k]) begin
    if (!hits[k].done) continue;
    for (int beat = 0; beat < BEATS; beat++) begin
      if (hits[k].resp[beat] != RESP_OKAY || hits[k].data[beat] != held_data[k][64*beat+:64]) begin
        report_error($sformatf("map_sync_hold: read of held line 0x%04x beat %0d: RRESP %0d data 0x%016x, expected OKAY 0x%016x",
                               held_lines[k], beat, hits[k].resp[beat], hits[k].data[beat],
                               held_data[k][64*beat+:64]));
        break;
      end
    end
  end
  if (all_commands[0] != commands_before + 1) begin
    report_error($sformatf("map_sync_hold: reads of held lines issued %0d macro commands, expected 1",
                           all_commands[0] - commands_before));
  end

  // Still held: no sense of a held row but the one read of the partial
  // line, no pulse, no B
  foreach (held_lines[k]) begin
    int row = line_row(0, held_lines[k]);
    int expected = k == HELD - 1 ? 1 : 0;
    if (row_senses[0][row] != expected) begin
      report_error($sformatf("map_sync_hold: held line 0x%04x sensed %0d times, expected %0d",
                             held_lines[k], row_senses[0][row], expected));
    end
  end
  if (pulse_commands[0] != pulses_before) begin
    report_error($sformatf("map_sync_hold: %0d pulses while programs were held",
                           pulse_commands[0] - pulses_before));
  end
  foreach (writes[k]) begin
    if (writes[k].done) report_error($sformatf("map_sync_hold: %s acknowledged while held",
                                               writes[k].describe()));
  end
  expect_reg(0, REG_STATUS, 'h3, 'h3, "BUSY and MAP_HOLD with held writes");

  // Release: MAP_ACK = MAP_SEQ
  read_reg(0, REG_MAP_SEQ, seq);
  write_reg(0, REG_MAP_ACK, seq);
  foreach (writes[k]) axi[0].wait_txn(writes[k], 50000);
  foreach (writes[k]) begin
    if (!writes[k].done || writes[k].bresp != RESP_OKAY) begin
      report_error($sformatf("map_sync_hold: %s not answered OKAY after the release (done %0d resp %0d)",
                             writes[k].describe(), writes[k].done, writes[k].bresp));
    end
  end
  $display("map_sync_hold: %0d pulses after the release", pulse_commands[0] - pulses_before);
  wait_quiet(0);
  expect_reg(0, REG_STATUS, 'h3, 'h0, "no hold and idle after the release");

  // The new data now come from the array
  for (int k = 0; k < HELD; k++) begin
    line_t data;
    int odd_status;
    int even_status;
    int even_bits;
    bit fmt;
    bit [7:0] flags;
    lzf_ref_decode(mac_peek(0, line_row(0, held_lines[k])), 1'b0, data, odd_status, even_status,
                   even_bits, fmt, flags);
    if (data != held_data[k] || odd_status != REF_CLEAN || even_status != REF_CLEAN) begin
      report_error($sformatf("map_sync_hold: line 0x%04x not in the array after the release",
                             held_lines[k]));
    end
    commands_before = read_senses[0];
    txn = read_line(0, 9, held_lines[k]);
    axi[0].wait_txn(txn, 2000);
    if (read_senses[0] == commands_before) begin
      report_error($sformatf("map_sync_hold: read of line 0x%04x after the release did not sense",
                             held_lines[k]));
    end
    foreach (txn.data[beat]) begin
      if (txn.data[beat] != held_data[k][64*beat+:64]) begin
        report_error($sformatf("map_sync_hold: line 0x%04x beat %0d reads 0x%016x from the array",
                               held_lines[k], beat, txn.data[beat]));
        break;
      end
    end
  end
endtask

// idle_activity: share of lzf_reg enable bits active per cycle, 100 cycles
// after the last activity, over 10,000 cycles, one controller at a time
task automatic test_idle_activity();
  localparam int SETTLE = 100;
  localparam int WINDOW = 10000;
  localparam real LIMIT = 2.0;
  real percent;
  longint unsigned started;
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  fork
    smoke_instance(0);
    smoke_instance(1);
  join
  for (int i = 0; i < INSTANCES; i++) wait_quiet(i);
  for (int i = 0; i < INSTANCES; i++) begin
    while (cycle < last_activity[i] + SETTLE) @(posedge clk);
    // Counting starts after the edge that ends the settling time
    @(posedge clk);
    started = cycle;
    lzf_act_pkg::start($sformatf("g_inst[%0d].u_dut.", i));
    repeat (WINDOW) @(posedge clk);
    lzf_act_pkg::stop();
    percent = lzf_act_pkg::active_percent();
    $display("idle_activity: instance %0d: %0d of %0d flop-bit edges enabled over %0d cycles, %0.3f%% (limit %0.1f%%)",
             i, lzf_act_pkg::active_bits, lzf_act_pkg::total_bits, WINDOW, percent, LIMIT);
    $display("idle_activity: instance %0d: %0.1f lzf_reg bits counted per cycle, gated or not, of %0d bound",
             i, real'(lzf_act_pkg::total_bits) / WINDOW, lzf_act_pkg::scope_bits());
    if (last_activity[i] >= started) begin
      report_error($sformatf("idle_activity: instance %0d was active in the window (cycle %0d)", i,
                             last_activity[i]));
    end
    if (lzf_act_pkg::total_bits == 0) begin
      report_error($sformatf("idle_activity: instance %0d: no lzf_reg counted", i));
    end else if (percent > LIMIT) begin
      report_error($sformatf("idle_activity: instance %0d: %0.3f%% of flop enables active, limit %0.1f%%",
                             i, percent, LIMIT));
    end
  end

  // Both controllers together, for reference
  lzf_act_pkg::start();
  repeat (WINDOW) @(posedge clk);
  lzf_act_pkg::stop();
  $display("idle_activity: both instances: %0d of %0d flop-bit edges enabled, %0.3f%%",
           lzf_act_pkg::active_bits, lzf_act_pkg::total_bits, lzf_act_pkg::active_percent());
endtask

// error_rate: lines stored through the reference encoder with persistent
// raw bit errors, each read once; failures per half as the Targets section
// defines them, written for the binomial check
task automatic test_error_rate();
  localparam real RAW_BER = 1.55e-3;
  int count = 20000;
  string out_dir = ".";
  lzf_axi_txn reads[$];
  line_t written[];
  line_t decoded[];
  bit [7:0] ref_flags[];
  bit ref_fmt[];
  int ref_odd[];
  int ref_even[];
  int odd_fail = 0;
  int even_fail = 0;
  int odd_port = 0;
  int even_port = 0;
  int ref_only = 0;
  int slverr = 0;
  int mismatches = 0;
  int ref_counts[4];
  int hw_counts[4];
  int fd;
  longint unsigned cycles_before;
  line_t even_mask;
  line_t odd_mask;
  for (int b = 0; b < LINE_BITS; b++) begin
    even_mask[b] = b % 2 == 0;
    odd_mask[b] = b % 2 == 1;
  end
  void'($value$plusargs("LINES=%d", count));
  void'($value$plusargs("OUT=%s", out_dir));
  written = new[count];
  decoded = new[count];
  ref_flags = new[count];
  ref_fmt = new[count];
  ref_odd = new[count];
  ref_even = new[count];
  ref_counts = '{0, 0, 0, 0};

  // Store the lines: every region at t=2, flags clear
  g_inst[0].u_macro.set_raw_ber(RAW_BER, seed);
  for (int la = 0; la < count; la++) begin
    levels_t levels;
    int even_bits;
    written[la] = random_line();
    lzf_ref_encode(written[la], 8'h00, 1'b0, levels);
    mac_poke(0, line_row(0, la), levels);
    lzf_ref_decode(mac_peek(0, line_row(0, la)), 1'b0, decoded[la], ref_odd[la], ref_even[la],
                   even_bits, ref_fmt[la], ref_flags[la]);
  end
  write_reg(0, REG_LADDER_STEPS, 0);
  bring_up(0);

  // Each line once, 8 open, R always ready
  axi[0].r_ready_percent = 100;
  cycles_before = cycle;
  for (int la = 0; la < count; la++) begin
    while (axi[0].outstanding >= 8) @(posedge clk);
    reads.push_back(read_line(0, la % 4, la));
  end
  axi[0].wait_idle();
  $display("error_rate: %0d lines read in %0d cycles", count, cycle - cycles_before);

  for (int la = 0; la < count; la++) begin
    bit hw_slverr = reads[la].resp.size() != 0 && reads[la].resp[0] == RESP_SLVERR;
    bit odd_uncorr = ref_odd[la] == REF_UNCORR;
    bit even_uncorr = ref_even[la] == REF_UNCORR;
    line_t flag_mask = '0;
    line_t returned;
    for (int j = 0; j < BEATS; j++) begin
      if (ref_flags[la][j]) flag_mask[64*j+:64] = even_mask[63:0];
    end
    if (ref_odd[la] == REF_CORR) ref_counts[0]++;
    if (ref_even[la] == REF_CORR) ref_counts[1]++;
    if (odd_uncorr) ref_counts[2]++;
    if (even_uncorr) ref_counts[3]++;
    if (!reads[la].done || reads[la].data.size() != BEATS) begin
      report_error($sformatf("error_rate: read of line 0x%04x incomplete", la));
      continue;
    end

    // The block must agree with the reference decoder on what it shows
    if (hw_slverr) slverr++;
    if (hw_slverr != (odd_uncorr || even_uncorr)) begin
      mismatches++;
      report_error($sformatf("error_rate: line 0x%04x: SLVERR %0d, reference statuses odd %0d even %0d",
                             la, hw_slverr, ref_odd[la], ref_even[la]));
    end
    for (int beat = 0; beat < BEATS; beat++) returned[64*beat+:64] = reads[la].data[beat];
    if (!hw_slverr && returned != decoded[la]) begin
      mismatches++;
      report_error($sformatf("error_rate: line 0x%04x: returned data differ from the reference decode",
                             la));
    end

    // Per the Targets section, with the decoder output of the reference
    // where the ports do not show it (flags, format, data under SLVERR)
    if (odd_uncorr || ((decoded[la] ^ written[la]) & odd_mask) != 0 || ref_flags[la] != 0 ||
        ref_fmt[la] != 1'b0) begin
      odd_fail++;
    end
    if (even_uncorr || ((decoded[la] ^ flag_mask ^ written[la]) & even_mask) != 0) even_fail++;
    if (hw_slverr || ref_flags[la] != 0 || ref_fmt[la] != 1'b0) ref_only++;

    // What the ports alone give: the uncorrectable counters and wrong bits
    // in data returned with OKAY
    if (!hw_slverr && ((returned ^ written[la]) & odd_mask) != 0) odd_port++;
    if (!hw_slverr && ((returned ^ written[la]) & even_mask) != 0) even_port++;
  end

  for (int k = 0; k < 4; k++) read_reg(0, REG_CNT_CORR_ODD + 4 * k, hw_counts[k]);
  odd_port += hw_counts[2];
  even_port += hw_counts[3];
  $display("error_rate: counters corr odd %0d even %0d, uncorr odd %0d even %0d (reference %0d %0d %0d %0d)",
           hw_counts[0], hw_counts[1], hw_counts[2], hw_counts[3], ref_counts[0], ref_counts[1],
           ref_counts[2], ref_counts[3]);
  for (int k = 0; k < 4; k++) begin
    if (hw_counts[k] != ref_counts[k]) begin
      report_error($sformatf("error_rate: error counter %0d reads %0d, reference decoder gives %0d", k,
                             hw_counts[k], ref_counts[k]));
    end
  end
  $display("error_rate: %0d lines, %0d SLVERR, failed halves odd %0d even %0d (ports only: odd %0d even %0d, %0d lines judged partly by the reference decoder)",
           count, slverr, odd_fail, even_fail, odd_port, even_port, ref_only);

  fd = $fopen({out_dir, "/error_rate.txt"}, "w");
  if (fd == 0) begin
    report_error($sformatf("error_rate: cannot write %s/error_rate.txt", out_dir));
    return;
  end
  $fdisplay(fd, "raw_ber %0.6e", RAW_BER);
  $fdisplay(fd, "lines %0d", count);
  $fdisplay(fd, "odd_fail %0d", odd_fail);
  $fdisplay(fd, "even_fail %0d", even_fail);
  $fdisplay(fd, "odd_port %0d", odd_port);
  $fdisplay(fd, "even_port %0d", even_port);
  $fdisplay(fd, "mismatches %0d", mismatches);
  $fclose(fd);
endtask

// age_restore: software saves the region program counts and ages with the
// map, restores them after a reset of the controller, and reads then sense
// with the references of the restored buckets, as before the reset
localparam int REG_EPOCH = 'h040;
localparam int REG_AGE_THRESH0 = 'h044;
localparam int REG_WEAR_THRESH0 = 'h050;
localparam int REG_REF_TABLE0 = 'h080;
localparam int REG_PCOUNT0 = 'h300;
localparam int REG_AGE0 = 'h380;
localparam int AGED_EPOCH_SHIFT = 8;
localparam int AGED_THRESH = 8;
localparam int WORN_THRESH = 4;
localparam int AGED_LINES = 6;

function automatic int ref_word(input ref_set_t refs);
  return {10'd0, refs.r2, 2'd0, refs.r1, 2'd0, refs.r0};
endfunction

// Table entry of a region after the register table: the number of
// thresholds at most the age, and at most the program count
function automatic int ref_entry(input int age, input int count);
  int age_bucket = 0;
  int wear_bucket = 0;
  int age_thresh[3] = '{AGED_THRESH, 'hffff, 'hffff};
  int wear_thresh[3] = '{WORN_THRESH, 'hff_ffff, 'hff_ffff};
  for (int k = 0; k < 3; k++) begin
    if (age_thresh[k] <= age) age_bucket++;
    if (wear_thresh[k] <= count) wear_bucket++;
  end
  return 4 * age_bucket + wear_bucket;
endfunction

// Bucket 1 starts after AGED_THRESH epochs and WORN_THRESH programs, and
// buckets 2 and 3 are out of reach. Only entry 5 holds usable references. The
// others read every cell as RESET, so a read through them returns zeros.
task automatic aged_config(input int inst);
  write_reg(inst, REG_AGE_THRESH0, AGED_THRESH);
  write_reg(inst, REG_AGE_THRESH0 + 4, 'hffff);
  write_reg(inst, REG_AGE_THRESH0 + 8, 'hffff);
  write_reg(inst, REG_WEAR_THRESH0, WORN_THRESH);
  write_reg(inst, REG_WEAR_THRESH0 + 4, 'hff_ffff);
  write_reg(inst, REG_WEAR_THRESH0 + 8, 'hff_ffff);
  for (int k = 0; k < 16; k++) write_reg(inst, REG_REF_TABLE0 + 4 * k, k == 5 ? ref_word(READ_REFS) : 0);
  write_reg(inst, REG_EPOCH, AGED_EPOCH_SHIFT);
endtask

// Every region's age lies between the epochs counted before and after its read
task automatic expect_ages(input int inst, input int base, input longint unsigned since,
                           input string what, output int ages[32]);
  longint unsigned first = (cycle - since) >> AGED_EPOCH_SHIFT;
  for (int r = 0; r < 32; r++) begin
    read_reg(inst, REG_AGE0 + 4 * r, ages[r]);
    if (ages[r] < base + first || ages[r] > base + ((cycle - since) >> AGED_EPOCH_SHIFT) + 1) begin
      report_error($sformatf("instance %0d: %s: AGE%0d reads %0d, expected %0d to %0d", inst, what, r,
                             ages[r], base + first,
                             base + ((cycle - since) >> AGED_EPOCH_SHIFT) + 1));
    end
  end
endtask

task automatic read_aged_lines(input int inst, input int lines[$], input ref_set_t expected,
                               input string what);
  lzf_axi_txn txn;
  foreach (lines[k]) begin
    watch_row[inst] = line_row(inst, lines[k]);
    watch_row_refs[inst].delete();
    txn = read_line(inst, k % IDS, lines[k]);
    axi[inst].wait_txn(txn);
    if (watch_row_refs[inst].size() != 1 || watch_row_refs[inst][0] != expected) begin
      report_error($sformatf("instance %0d: %s: line 0x%04x sensed %0d times, first with %0d/%0d/%0d, expected once with %0d/%0d/%0d",
                             inst, what, lines[k], watch_row_refs[inst].size(),
                             watch_row_refs[inst].size() ? watch_row_refs[inst][0].r2 : 0,
                             watch_row_refs[inst].size() ? watch_row_refs[inst][0].r1 : 0,
                             watch_row_refs[inst].size() ? watch_row_refs[inst][0].r0 : 0,
                             expected.r2, expected.r1, expected.r0));
    end
  end
  watch_row[inst] = -1;
endtask

task automatic test_age_restore();
  lzf_axi_txn txn;
  int lines[$];
  int ages[32];
  int saved_ages[32];
  int saved_counts[32];
  int value;
  int entry;
  ref_set_t table_refs[16];
  longint unsigned aged_since;

  for (int k = 0; k < 16; k++) table_refs[k] = k == 5 ? READ_REFS : '{r2: 6'd0, r1: 6'd0, r0: 6'd0};
  aged_config(0);
  aged_since = cycle;
  bring_up(0);

  // Programs into region 0, then age every region past the first threshold
  for (int k = 0; k < AGED_LINES; k++) begin
    lines.push_back('h20 + 3 * k);
    txn = write_line(0, k % IDS, lines[k], random_line());
  end
  axi[0].wait_idle();
  wait_quiet(0);
  while (cycle - aged_since < (AGED_THRESH + 3) << AGED_EPOCH_SHIFT) @(posedge clk);
  expect_reg(0, REG_PCOUNT0, -1, AGED_LINES, "program count of region 0");
  expect_ages(0, 0, aged_since, "ages before the reset", ages);
  entry = ref_entry(ages[0], AGED_LINES);
  if (entry != 5) report_error($sformatf("aged region 0 in table entry %0d, not 5", entry));
  read_aged_lines(0, lines, table_refs[entry], "read before the reset");

  // Software's save: the map, then the counts and ages
  save_map(0);
  for (int r = 0; r < 32; r++) begin
    read_reg(0, REG_PCOUNT0 + 4 * r, saved_counts[r]);
    read_reg(0, REG_AGE0 + 4 * r, saved_ages[r]);
  end
  aged_since = cycle;
  wait_quiet(0);

  reset_assert(0);
  wait_cycles(6);
  reset_release(0);
  wait_cycles(4);
  expect_reg(0, REG_PCOUNT0, -1, 0, "program count of region 0 after the reset");
  expect_reg(0, REG_AGE0, -1, 0, "age of region 0 after the reset");

  // Restore with host access off: counts and ages, configuration, map
  for (int r = 0; r < 32; r++) begin
    write_reg(0, REG_PCOUNT0 + 4 * r, saved_counts[r]);
    write_reg(0, REG_AGE0 + 4 * r, saved_ages[r]);
  end
  aged_since = cycle;
  aged_config(0);
  restore_map(0);
  for (int r = 0; r < 32; r++) begin
    expect_reg(0, REG_PCOUNT0 + 4 * r, -1, saved_counts[r], "restored program count");
  end

  // The references follow restored counters within 34 cycles
  wait_cycles(40);
  bring_up(0);
  entry = ref_entry(saved_ages[0], saved_counts[0]);
  read_aged_lines(0, lines, table_refs[entry], "read after the restore");

  // Ages count on from the restored values
  wait_cycles(3 << AGED_EPOCH_SHIFT);
  for (int r = 0; r < 32; r++) begin
    read_reg(0, REG_AGE0 + 4 * r, value);
    if (value < saved_ages[r] + (((cycle - aged_since) >> AGED_EPOCH_SHIFT) - 1) ||
        value > saved_ages[r] + ((cycle - aged_since) >> AGED_EPOCH_SHIFT) + 1) begin
      report_error($sformatf("AGE%0d reads %0d, %0d cycles after a restore to %0d", r, value,
                             cycle - aged_since, saved_ages[r]));
    end
  end
endtask

// Ordering tests: zero strobes, narrow WRAP reads of a combining line, B
// order behind a held entry, reads during a partial program, a read
// retried across a write

// Line content after a write: its strobed bytes inside each beat's window
function automatic line_t apply_write(input line_t data, input lzf_axi_txn txn);
  int low;
  int high;
  for (int beat = 0; beat < txn.beats(); beat++) begin
    if (lzf_txn_beat_range(txn.addr, txn.len, txn.size, txn.burst, beat, low, high) == 0) continue;
    for (int offset = low; offset < high; offset++) begin
      if (txn.strb[beat][offset%8]) data[8*offset+:8] = txn.data[beat][8*(offset%8)+:8];
    end
  end
  return data;
endfunction

// Content of a line as the model holds it, with no write open
function automatic line_t model_line(input int inst, input int la);
  bit [511:0] data;
  bit [63:0] known;
  int fmt;
  void'(lzf_txn_line_expect(inst, la, data, known, fmt));
  if (known != '1) report_error($sformatf("instance %0d: line 0x%04x is not fully known", inst, la));
  return data;
endfunction

// Every beat returns OKAY and the addressed 8-byte word of the expected line
task automatic expect_read(input lzf_axi_txn txn, input line_t expected, input string what);
  int low;
  int high;
  if (!txn.done || txn.data.size() != txn.beats()) begin
    report_error($sformatf("%s: %s did not complete", what, txn.describe()));
    return;
  end
  foreach (txn.data[beat]) begin
    void'(lzf_txn_beat_range(txn.addr, txn.len, txn.size, txn.burst, beat, low, high));
    if (txn.resp[beat] != RESP_OKAY || txn.data[beat] != expected[64*(low/8)+:64]) begin
      report_error($sformatf("%s: %s beat %0d: RRESP %0d data 0x%016x, expected OKAY 0x%016x",
                             what, txn.describe(), beat, txn.resp[beat], txn.data[beat],
                             expected[64*(low/8)+:64]));
      return;
    end
  end
endtask

// Random legal narrow burst (size 0 to 2) inside a line, INCR or WRAP
function automatic void random_narrow_burst(input int la, input bit wrap, output int addr,
                                            output int len, output int size, output int burst);
  do lzf_axi_master::random_burst(la, 1'b0, addr, len, size, burst);
  while (size > 2 || (burst == BURST_WRAP) != wrap);
endfunction

task automatic wait_all_w(input lzf_axi_txn txns[$], input int limit = 2000);
  int waited = 0;
  int sent;
  do begin
    sent = 0;
    foreach (txns[k]) sent += txns[k].aw_done && txns[k].w_sent == txns[k].beats();
    if (sent == txns.size()) return;
    @(posedge clk);
    waited++;
  end while (waited < limit);
  report_error($sformatf("%0d of %0d writes not taken in %0d cycles", txns.size() - sent,
                         txns.size(), limit));
endtask

task automatic wait_aw(input lzf_axi_txn txn, input int limit = 2000);
  int waited = 0;
  while (!txn.aw_done && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (!txn.aw_done) report_error($sformatf("%s: AW not accepted in %0d cycles", txn.describe(), limit));
endtask

// Wait for a pulse on a row before the write's B; 0 if none came
task automatic wait_row_pulse(input int inst, input int row, input lzf_axi_txn write,
                              output bit seen);
  int pulses = pulse_commands[inst];
  int waited = 0;
  seen = 1'b0;
  while (!write.done && waited < 20000) begin
    if (pulse_commands[inst] != pulses && last_pulse_row[inst] == row) begin
      seen = 1'b1;
      return;
    end
    @(posedge clk);
    waited++;
  end
endtask

// zero_strobes: writes with every strobe low leave the line alone, make no
// full entry and, on a bad line, fail their fill read
task automatic test_zero_strobes();
  int la = 'h820;
  int la_bad = 'h821;
  line_t old_data;
  line_t expected;
  lzf_axi_txn write;
  lzf_axi_txn half;
  lzf_axi_txn read;
  lzf_axi_txn reads[$];
  bit [7:0] zero[$];
  bit [7:0] strobes[$];
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  preload_line(0, la, random_line());
  preload_line(0, la_bad, random_line());
  damage_line(0, la_bad, 2, 0);
  lzf_txn_mark_bad(0, la_bad, now_ps());
  for (int beat = 0; beat < BEATS; beat++) zero.push_back(8'h00);

  // A whole-line burst with no strobe, read once its W is in: the entry is
  // partial, so the read must not be served from its data
  for (int round = 0; round < 2; round++) begin
    old_data = model_line(0, la);
    write = axi[0].write(round, la * 64, 7, 3, BURST_INCR, no_beats, zero);
    write.w_hold = round == 1;
    wait_aw(write);
    if (round == 0) wait_all_w('{write});
    reads.delete();
    reads.push_back(read_line(0, 4, la));
    reads.push_back(axi[0].read(5, la * 64 + 8 * ($urandom % 8), 7, 3, BURST_WRAP));
    if (round == 1) begin
      wait_cycles(40);
      axi[0].release_w(write);
    end
    axi[0].wait_idle();
    if (write.bresp != RESP_OKAY) report_error("zero_strobes: write with no strobe not OKAY");
    foreach (reads[k]) expect_read(reads[k], old_data, "zero_strobes");
    read = read_line(0, 6, la);
    axi[0].wait_idle();
    expect_read(read, old_data, "zero_strobes after B");
  end

  // Every strobe but one byte: the entry stays partial and the read merges
  // the old byte from the array
  old_data = model_line(0, la);
  for (int beat = 0; beat < BEATS; beat++) strobes.push_back(beat == 4 ? 8'hdf : 8'hff);
  write = axi[0].write(7, la * 64, 7, 3, BURST_INCR, no_beats, strobes);
  wait_all_w('{write});
  read = read_line(0, 8, la);
  axi[0].wait_idle();
  expected = apply_write(old_data, write);
  expect_read(read, expected, "zero_strobes, one byte unstrobed");

  // A half-line write and a no-strobe byte write merged in one entry
  old_data = model_line(0, la);
  half = axi[0].write(9, la * 64 + 32, 3, 3, BURST_INCR, no_beats, no_strobes);
  half.w_hold = 1'b1;
  write = axi[0].write(10, la * 64 + 3, 0, 0, BURST_INCR, no_beats, '{8'h00});
  wait_aw(write);
  axi[0].release_w(half);
  wait_all_w('{half, write});
  read = axi[0].read(11, la * 64 + 24, 3, 3, BURST_WRAP);
  axi[0].wait_idle();
  expected = apply_write(old_data, half);
  expect_read(read, expected, "zero_strobes merged with a half line");
  if (half.bresp != RESP_OKAY || write.bresp != RESP_OKAY) begin
    report_error("zero_strobes: merged writes not OKAY");
  end

  // On an uncorrectable line the fill read fails: B SLVERR, line still bad
  write = axi[0].write(12, la_bad * 64, 7, 3, BURST_INCR, no_beats, zero);
  axi[0].wait_idle();
  if (write.bresp != RESP_SLVERR) begin
    report_error("zero_strobes: write with no strobe to an uncorrectable line not SLVERR");
  end
  read = read_line(0, 13, la_bad);
  axi[0].wait_idle();
  check_all_slverr(read);
endtask

// wrap_combine: narrow writes of several IDs merged into one entry, with
// narrow WRAP reads of the line before, during and after their W data
task automatic test_wrap_combine();
  int la = 'h840;
  int addr;
  int len;
  int size;
  int burst;
  line_t expected;
  lzf_axi_txn writes[$];
  lzf_axi_txn reads[$];
  lzf_axi_txn txn;
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  preload_line(0, la, random_line());
  axi[0].r_ready_percent = 50;
  for (int round = 0; round < 8; round++) begin
    bit [7:0] strobes[$];
    expected = model_line(0, la);
    writes.delete();
    reads.delete();
    // Four writes fill the write slots
    for (int k = 0; k < 4; k++) begin
      random_narrow_burst(la, $urandom % 2 == 0, addr, len, size, burst);
      lzf_axi_master::random_strobes(addr, len, size, burst, $urandom % 3 == 0, strobes);
      txn = axi[0].write($urandom % 4, addr, len, size, burst, no_beats, strobes);
      txn.w_gap = $urandom % 3;
      writes.push_back(txn);
    end
    writes[0].w_hold = 1'b1;
    foreach (writes[k]) wait_aw(writes[k]);
    for (int k = 0; k < 4; k++) begin
      random_narrow_burst(la, 1'b1, addr, len, size, burst);
      reads.push_back(axi[0].read(4 + $urandom % 4, addr, len, size, burst));
    end
    wait_cycles($urandom % 30);
    axi[0].release_w(writes[0]);
    for (int k = 0; k < 6; k++) begin
      random_narrow_burst(la, 1'b1, addr, len, size, burst);
      reads.push_back(axi[0].read(4 + $urandom % 4, addr, len, size, burst));
      wait_cycles($urandom % 6);
    end
    axi[0].wait_idle();
    foreach (writes[k]) begin
      if (writes[k].bresp != RESP_OKAY) report_error($sformatf("wrap_combine: %s not OKAY",
                                                               writes[k].describe()));
      expected = apply_write(expected, writes[k]);
    end

    // After the B responses every narrow WRAP read sees the writes in AW order
    reads.delete();
    for (int k = 0; k < 6; k++) begin
      random_narrow_burst(la, 1'b1, addr, len, size, burst);
      if (k == 5) begin
        size = 3;
        len = 7;
        addr = la * 64 + 8 * ($urandom % 8);
      end
      reads.push_back(axi[0].read($urandom % 4, addr, len, size, burst));
    end
    axi[0].wait_idle();
    foreach (reads[k]) expect_read(reads[k], expected, "wrap_combine after B");
  end
endtask

// b_order_held_entry: a program held by MAP_SYNC collects writes of one ID
// to two lines, and a third write that merges into the first entry keeps
// its W back. The other entries' jobs complete: B of another ID goes out,
// the younger write of the held ID waits for the older one.
task automatic test_b_order_held_entry();
  int line_a = 'h860;
  int line_b = 'h861;
  int line_c = 'h862;
  int seq;
  int row_a;
  int waited;
  line_t expected_a;
  line_t expected_b;
  line_t expected_c;
  lzf_axi_txn first;
  lzf_axi_txn second;
  lzf_axi_txn other;
  lzf_axi_txn held;
  lzf_axi_txn reads[$];
  map_sync[0] = 1'b1;
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  for (int k = 0; k < 3; k++) preload_line(0, line_a + k, random_line());
  row_a = line_row(0, line_a);
  for (int round = 0; round < 4; round++) begin
    expected_a = model_line(0, line_a);
    expected_b = model_line(0, line_b);
    expected_c = model_line(0, line_c);
    axi[0].b_ready_percent = round % 2 == 0 ? 0 : 30;
    read_reg(0, REG_MAP_SEQ, seq);
    write_reg(0, REG_MAP_ACK, (seq + 1) & 'hffff);

    // First write to A is a whole line or its first half
    if (round < 2) first = write_line(0, 0, line_a, random_line());
    else first = axi[0].write(0, line_a * 64, 3, 3, BURST_INCR, no_beats, no_strobes);
    second = write_line(0, 0, line_b, random_line());
    other = write_line(0, 1, line_c, random_line());
    held = axi[0].write(2, line_a * 64 + 40, 1, 2, BURST_INCR, no_beats, no_strobes);
    held.w_hold = 1'b1;
    wait_all_w('{first, second, other});
    wait_aw(held);
    row_pulses[0][row_a] = 0;
    write_reg(0, REG_MAP_ACK, seq);

    // B of the other ID within its job, held back by BREADY for a while
    waited = 0;
    while (!other.done && waited < 5000) begin
      if (waited == 300) axi[0].b_ready_percent = 30;
      @(posedge clk);
      waited++;
    end
    if (!other.done) report_error("b_order_held_entry: B of the other ID did not come");
    wait_cycles(300);
    if (first.done || second.done || held.done) begin
      report_error($sformatf("b_order_held_entry: B of ID 0 or 2 while the entry of line 0x%04x waits for W (%0d %0d %0d)",
                             line_a, first.done, second.done, held.done));
    end
    if (row_pulses[0][row_a] != 0) begin
      report_error("b_order_held_entry: line A programmed before its last WLAST");
    end

    // A read of B meanwhile comes from its entry or the array with the new data
    reads.delete();
    reads.push_back(read_line(0, 3, line_b));
    axi[0].wait_txn(reads[0], 2000);
    expected_b = apply_write(expected_b, second);
    expect_read(reads[0], expected_b, "b_order_held_entry, line B before its B");

    axi[0].release_w(held);
    axi[0].wait_idle();
    if (first.bresp != RESP_OKAY || second.bresp != RESP_OKAY || held.bresp != RESP_OKAY ||
        other.bresp != RESP_OKAY) begin
      report_error("b_order_held_entry: writes not all OKAY");
    end
    if (second.done_ps < first.done_ps) report_error("b_order_held_entry: B order of ID 0 reversed");
    expected_a = apply_write(apply_write(expected_a, first), held);
    expected_c = apply_write(expected_c, other);
    reads.delete();
    reads.push_back(read_line(0, 4, line_a));
    reads.push_back(read_line(0, 5, line_b));
    reads.push_back(read_line(0, 6, line_c));
    axi[0].wait_idle();
    expect_read(reads[0], expected_a, "b_order_held_entry, line A");
    expect_read(reads[1], expected_b, "b_order_held_entry, line B");
    expect_read(reads[2], expected_c, "b_order_held_entry, line C");
  end
  axi[0].b_ready_percent = 100;
endtask

// partial_program_read: once the fill read of a partial write has merged,
// its entry is full, so reads of the line during the program are served from
// the line buffer with the merged data
task automatic test_partial_program_read();
  int addr;
  int len;
  int size;
  int burst;
  int row;
  bit seen;
  int served = 0;
  line_t expected;
  lzf_axi_txn write;
  lzf_axi_txn reads[$];
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  for (int round = 0; round < 6; round++) begin
    int la = 'h880 + round;
    bit [7:0] strobes[$];
    preload_line(0, la, random_line());
    expected = model_line(0, la);
    row = line_row(0, la);
    if (round < 2) begin
      write = axi[0].write(round, la * 64 + 16, 3, 3, BURST_INCR, no_beats, no_strobes);
    end else begin
      random_narrow_burst(la, round % 2 == 0, addr, len, size, burst);
      lzf_axi_master::random_strobes(addr, len, size, burst, 1'b0, strobes);
      write = axi[0].write(round, addr, len, size, burst, no_beats, strobes);
    end
    wait_row_pulse(0, row, write, seen);
    if (!seen) begin
      report_error($sformatf("partial_program_read: no pulse on row %0d before B", row));
      axi[0].wait_idle();
      continue;
    end
    expected = apply_write(expected, write);
    watch_row[0] = row;
    watch_row_senses[0] = 0;
    reads.delete();
    random_narrow_burst(la, 1'b1, addr, len, size, burst);
    reads.push_back(axi[0].read(8, addr, len, size, burst));
    reads.push_back(read_line(0, 9, la));
    foreach (reads[k]) axi[0].wait_txn(reads[k], 20000);
    if (reads[0].done && reads[1].done && !write.done) served++;
    else report_error($sformatf("partial_program_read: reads of line 0x%04x waited for the program",
                                la));
    axi[0].wait_txn(write);
    if (watch_row_senses[0] != 0) begin
      report_error($sformatf("partial_program_read: reads of line 0x%04x sensed its row %0d times",
                             la, watch_row_senses[0]));
    end
    watch_row[0] = -1;
    foreach (reads[k]) expect_read(reads[k], expected, "partial_program_read");
    axi[0].wait_idle();
  end
  $display("partial_program_read: %0d of 6 rounds served from the line buffer", served);
endtask

// retry_across_write: a read of an uncorrectable line climbs the ladder
// while a whole-line write to it arrives. Later reads hit the full entry at
// once, the first read gets SLVERR or the new data.
task automatic test_retry_across_write();
  int la = 'h8a0;
  int row;
  int waited;
  line_t data;
  lzf_axi_txn first;
  lzf_axi_txn write;
  lzf_axi_txn hits[$];
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  write_reg(0, REG_LADDER_STEPS, 4);
  for (int step = 0; step < 4; step++) write_reg(0, REG_LADDER0 + 4 * step, (1 << 16) | (1 << 8) | 1);
  row = line_row(0, la);
  for (int round = 0; round < 4; round++) begin
    preload_line(0, la, random_line());
    damage_line(0, la, 2, 0);
    lzf_txn_mark_bad(0, la, now_ps());
    watch_row[0] = row;
    watch_row_refs[0].delete();
    first = read_line(0, 0, la);
    waited = 0;
    while (watch_row_refs[0].size() == 0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (waited == 2000) report_error("retry_across_write: the read did not sense");
    wait_cycles(round * 4);
    data = random_line();
    write = write_line(0, 1, la, data);
    wait_all_w('{write});
    hits.delete();
    hits.push_back(read_line(0, 2, la));
    hits.push_back(axi[0].read(3, la * 64 + 8 * ($urandom % 8), 3, 3, BURST_WRAP));
    foreach (hits[k]) axi[0].wait_txn(hits[k], 20000);
    axi[0].wait_idle();
    watch_row[0] = -1;
    $display("retry_across_write: round %0d, %0d senses of the row, first read %s", round,
             watch_row_refs[0].size(),
             first.resp.size() != 0 && first.resp[0] == RESP_SLVERR ? "SLVERR" : "OKAY");
    if (first.resp.size() != 0 && first.resp[0] == RESP_OKAY) expect_read(first, data, "retry_across_write, first read");
    foreach (hits[k]) expect_read(hits[k], data, "retry_across_write, read after the W data");
    if (write.bresp != RESP_OKAY) report_error("retry_across_write: write not OKAY");
  end
endtask

// rand_map: random traffic through a random map (START, GAP, t=4 regions,
// retired slots) with lines on both sides of the gap and in the last slot;
// halfway the region formats change, so lines of the old format are read
// and filled before they are programmed in the new one
function automatic int line_at_base_slot(input int inst, input int base_slot);
  int start;
  int mask;
  void'(lzf_txn_apb_read(inst, REG_START, start, mask));
  return (base_slot - start + LINES) % LINES;
endfunction

task automatic set_random_map(input int inst);
  int gap = $urandom % (LINES + 1);
  int start = $urandom % LINES;
  int spare = 0;
  int row;
  int region;
  int fmt;
  write_reg(inst, REG_START, start);
  write_reg(inst, REG_GAP, gap);
  for (int k = 0; k < 32; k++) write_reg(inst, REG_REGION0 + 4 * k, $urandom % 2);

  // Lines around the gap, in the last base slot and a few more
  traffic_lines[inst].delete();
  if (gap > 0) traffic_lines[inst].push_back(line_at_base_slot(inst, gap - 1));
  if (gap < LINES) traffic_lines[inst].push_back(line_at_base_slot(inst, gap));
  traffic_lines[inst].push_back(line_at_base_slot(inst, LINES - 1));
  while (traffic_lines[inst].size() < 8) begin
    int la = $urandom % LINES;
    if (!(la inside {traffic_lines[inst]})) traffic_lines[inst].push_back(la);
  end

  // Two of them retired to spares, below SPARE_PTR
  write_reg(inst, REG_SPARE_PTR, 64);
  for (int k = 3; k < 5; k++) begin
    void'(lzf_txn_translate(inst, traffic_lines[inst][k], row, region, fmt));
    write_reg(inst, REG_RETIRE0 + 4 * (10 + k), 32'h8000_0000 | (spare << 16) | row);
    spare += 1 + $urandom % 20;
  end
  foreach (traffic_lines[inst][k]) preload_line(inst, traffic_lines[inst][k], random_line());
endtask

task automatic test_rand_map();
  int ops = 300;
  void'($value$plusargs("OPS=%d", ops));
  for (int i = 0; i < INSTANCES; i++) begin
    set_random_map(i);
    bring_up(i);
    axi[i].r_ready_percent = 70;
    axi[i].b_ready_percent = 70;
  end
  for (int phase = 0; phase < 2; phase++) begin
    if (phase == 1) begin
      for (int i = 0; i < INSTANCES; i++) begin
        wait_quiet(i);
        host_enable(i, 1'b0);
        for (int k = 0; k < 32; k++) write_reg(i, REG_REGION0 + 4 * k, $urandom % 2);
        host_enable(i, 1'b1);
      end
    end
    fork
      traffic(0, ops);
      traffic(1, ops);
    join
  end

  // Whole-line writes leave every line in its region's format for the scan
  for (int i = 0; i < INSTANCES; i++) begin
    lzf_axi_txn txn;
    axi[i].wait_idle();
    foreach (traffic_lines[i][k]) txn = write_line(i, k, traffic_lines[i][k], random_line());
    foreach (traffic_lines[i][k]) txn = read_line(i, k, traffic_lines[i][k]);
  end
endtask

// rand_damage: random traffic in phases; between phases every line is
// rewritten whole and then left clean, made correctable (one odd and two
// even errors, so reads need the solver) or odd-uncorrectable, with a
// ladder of two steps. The ladder codes stay between the verify references:
// a retry may sense a row that a program has just written, and codes past
// the verify margin then read many cells wrong, which the code can
// miscorrect.
task automatic test_rand_damage();
  int ops = 150;
  int kinds[3] = '{0, 0, 0};
  void'($value$plusargs("OPS=%d", ops));
  for (int i = 0; i < INSTANCES; i++) begin
    write_reg(i, REG_LADDER_STEPS, 2);
    write_reg(i, REG_LADDER0, (1 << 16) | (1 << 8) | 6'h3f);
    write_reg(i, REG_LADDER0 + 4, (6'h3f << 16) | (6'h3f << 8) | 1);
    bring_up(i);
    make_line_set(i, 6);
    axi[i].r_ready_percent = 70;
    axi[i].b_ready_percent = 70;
  end
  for (int phase = 0; phase < 4; phase++) begin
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
  $display("rand_damage: %0d clean, %0d correctable and %0d uncorrectable line phases", kinds[0],
           kinds[1], kinds[2]);
endtask

// latency_after_hits: a clean read accepted after an error burst, a
// line-buffer hit or a corrected read still gets its first beat within
// tSENSE+5 cycles of its AR, with R always ready
task automatic test_latency_after_hits();
  int seq;
  int held_line = 'h8c0;
  int corrected_line = 'h8c1;
  int clean_lines[$];
  longint latency;
  longint worst = 0;
  line_t held_data = random_line();
  lzf_axi_txn held;
  lzf_axi_txn earlier[$];
  lzf_axi_txn clean[$];
  map_sync[0] = 1'b1;
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  for (int k = 0; k < 8; k++) begin
    clean_lines.push_back('h8d0 + k);
    preload_line(0, clean_lines[k], random_line());
  end
  preload_line(0, corrected_line, random_line());
  damage_line(0, corrected_line, 1, 2);

  // A held whole-line write stays in the line buffer as a full entry
  read_reg(0, REG_MAP_SEQ, seq);
  write_reg(0, REG_MAP_ACK, (seq + 1) & 'hffff);
  preload_line(0, held_line, random_line());
  held = write_line(0, 15, held_line, held_data);
  wait_all_w('{held});
  axi[0].r_ready_percent = 100;
  for (int round = 0; round < 60; round++) begin
    lzf_axi_txn txn;
    case (round % 3)
      0: txn = axi[0].read(1, held_line * 64, 15, 2, BURST_INCR);
      1: txn = read_line(0, 2, held_line);
      default: txn = read_line(0, 3, corrected_line);
    endcase
    earlier.push_back(txn);
    if (round % 2 == 1) earlier.push_back(axi[0].read(4, held_line * 64, 7, 3, BURST_FIXED));
    wait_cycles(round % 5);
    clean.push_back(read_line(0, 0, clean_lines[$urandom%8]));
    foreach (earlier[k]) axi[0].wait_txn(earlier[k], 2000);
    axi[0].wait_txn(clean[round], 2000);
    if (round % 3 != 2) expect_read(txn, held_data, "latency_after_hits, held line");
  end
  foreach (clean[k]) begin
    if (!clean[k].done) continue;
    latency = (clean[k].first_beat_ps - clean[k].start_ps) / longint'(CLK_PERIOD * 1000.0);
    if (latency > worst) worst = latency;
  end
  $display("latency_after_hits: worst first-beat latency %0d cycles (limit %0d)", worst,
           t_sense + 5);
  if (worst > t_sense + 5) begin
    report_error($sformatf("latency_after_hits: clean read first beat after %0d cycles, limit %0d",
                           worst, t_sense + 5));
  end
  read_reg(0, REG_MAP_SEQ, seq);
  write_reg(0, REG_MAP_ACK, seq);
  axi[0].wait_idle();
endtask

// rand_errors: rand_traffic with one request in six an error burst, on the
// same IDs and lines, W data early or with gaps
task automatic test_rand_errors();
  traffic_error_percent = 16;
  test_rand_traffic();
endtask

// host_en_toggle: random traffic with error bursts while software clears
// and sets HOST_EN every few hundred cycles. Requests in flight at the
// change complete as they were accepted. Traffic waits while the register
// is written, so that no address handshake falls at the change.
task automatic quiet_handshakes(input int inst);
  traffic_pause[inst] = 1'b1;
  while (axi[inst].aw_queue.size() != 0 || axi[inst].ar_queue.size() != 0 ||
         axi_vif[inst].awvalid === 1'b1 || axi_vif[inst].arvalid === 1'b1) begin
    @(posedge clk);
  end
endtask

task automatic toggle_host_en(input int inst);
  int toggles = 0;
  bit on = 1'b1;
  while (!traffic_stop[inst]) begin
    wait_cycles(200 + $urandom % 1200);
    if (traffic_stop[inst]) break;
    quiet_handshakes(inst);
    on = !on;
    host_enable(inst, on);
    toggles++;
    traffic_pause[inst] = 1'b0;
  end
  if (!on) host_enable(inst, 1'b1);
  $display("host_en_toggle: instance %0d, HOST_EN changed %0d times", inst, toggles);
endtask

task automatic test_host_en_toggle();
  int ops = 500;
  void'($value$plusargs("OPS=%d", ops));
  traffic_error_percent = 5;
  for (int i = 0; i < INSTANCES; i++) begin
    bring_up(i);
    make_line_set(i, 6);
    axi[i].r_ready_percent = 60;
    axi[i].b_ready_percent = 60;
    axi[i].ar_gap = 2;
    axi[i].aw_gap = 2;
  end
  fork
    begin
      traffic(0, ops);
      traffic_stop[0] = 1'b1;
    end
    begin
      traffic(1, ops);
      traffic_stop[1] = 1'b1;
    end
    toggle_host_en(0);
    toggle_host_en(1);
  join
endtask

// rand_hold: random traffic on three IDs while software holds host
// programs through MAP_SYNC for a few hundred cycles at a time, and the
// master stops taking R or B for a while now and then
task automatic hold_programs(input int inst);
  int seq;
  int holds = 0;
  while (!traffic_stop[inst]) begin
    wait_cycles(100 + $urandom % 800);
    if (traffic_stop[inst]) break;
    read_reg(inst, REG_MAP_SEQ, seq);
    write_reg(inst, REG_MAP_ACK, (seq + 1) & 'hffff);
    expect_reg(inst, REG_STATUS, 'h2, 'h2, "MAP_HOLD while held");
    holds++;
    wait_cycles(200 + $urandom % 1500);
    write_reg(inst, REG_MAP_ACK, seq);
  end
  $display("rand_hold: instance %0d, programs held %0d times", inst, holds);
endtask

task automatic stall_responses(input int inst);
  int percents[4] = '{0, 5, 60, 100};
  while (!traffic_stop[inst]) begin
    axi[inst].r_ready_percent = percents[$urandom%4];
    axi[inst].b_ready_percent = percents[$urandom%4];
    wait_cycles(50 + $urandom % 600);
  end
  axi[inst].r_ready_percent = 100;
  axi[inst].b_ready_percent = 100;
endtask

task automatic test_rand_hold();
  int ops = 500;
  void'($value$plusargs("OPS=%d", ops));
  traffic_ids = 3;
  for (int i = 0; i < INSTANCES; i++) begin
    map_sync[i] = 1'b1;
    bring_up(i);
    make_line_set(i, 6);
  end
  fork
    begin
      traffic(0, ops);
      traffic_stop[0] = 1'b1;
    end
    begin
      traffic(1, ops);
      traffic_stop[1] = 1'b1;
    end
    hold_programs(0);
    hold_programs(1);
    stall_responses(0);
    stall_responses(1);
  join
endtask

// merge_at_select: a whole-line write, then a partial write and a read of
// the same line issued 0 to 11 cycles after its last W beat, so that across
// the sweep the AW and AR land before, at and after the cycle in which the
// arbiter selects the first entry. The partial write's W comes 40 cycles
// later. Both writes land in AW order, and the read returns the first
// write's bytes outside the second's window.
task automatic test_merge_at_select();
  line_t old_data;
  line_t first_data;
  line_t expected;
  lzf_axi_txn first;
  lzf_axi_txn second;
  lzf_axi_txn read;
  lzf_axi_txn after;
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  for (int delay = 0; delay < 12; delay++) begin
    int la = 'h8e0 + delay;
    int low = 16;
    int high = 32;
    preload_line(0, la, random_line());
    old_data = model_line(0, la);
    first_data = random_line();
    first = write_line(0, 0, la, first_data);
    wait_all_w('{first});
    wait_cycles(delay);
    second = axi[0].write(1, la * 64 + low, 1, 3, BURST_INCR, no_beats, no_strobes);
    second.w_delay = 40;
    read = read_line(0, 2, la);
    axi[0].wait_idle();
    if (first.bresp != RESP_OKAY || second.bresp != RESP_OKAY) begin
      report_error($sformatf("merge_at_select: delay %0d, writes not OKAY", delay));
    end
    if (read.done && read.data.size() == BEATS) begin
      for (int beat = 0; beat < BEATS; beat++) begin
        if ((8 * beat < low || 8 * beat >= high) && read.data[beat] != first_data[64*beat+:64]) begin
          report_error($sformatf("merge_at_select: delay %0d, read beat %0d 0x%016x, expected 0x%016x",
                                 delay, beat, read.data[beat], first_data[64*beat+:64]));
          break;
        end
      end
    end
    expected = apply_write(apply_write(old_data, first), second);
    after = read_line(0, 3, la);
    axi[0].wait_idle();
    expect_read(after, expected, $sformatf("merge_at_select, delay %0d, after B", delay));
  end
endtask

// retry_merge_full: programs held, so a partial write to an uncorrectable
// line waits in its entry. A read of the line fails its first sense and
// climbs the ladder while a whole-line write merges into that entry,
// swept across the retry. The read must end with SLVERR or with the whole
// line of the new write. retry_program_between: the same without the hold
// and the partial write, so the write's program can complete between two
// steps of the ladder.
task automatic test_retry_merge_full(input bit hold);
  int la = 'h900;
  int row;
  int seq;
  int waited;
  int okay_reads = 0;
  int steps_after_program = 0;
  line_t data;
  lzf_axi_txn partial;
  lzf_axi_txn full;
  lzf_axi_txn read;
  lzf_axi_txn after;
  map_sync[0] = hold;
  for (int i = 0; i < INSTANCES; i++) bring_up(i);
  write_reg(0, REG_LADDER_STEPS, 2);
  write_reg(0, REG_LADDER0, (1 << 16) | (1 << 8) | 6'h3f);
  write_reg(0, REG_LADDER0 + 4, (6'h3f << 16) | (6'h3f << 8) | 1);
  row = line_row(0, la);
  for (int delay = 0; delay < 24; delay++) begin
    preload_line(0, la, random_line());
    damage_line(0, la, 2, 0);
    lzf_txn_mark_bad(0, la, now_ps());
    if (hold) begin
      read_reg(0, REG_MAP_SEQ, seq);
      write_reg(0, REG_MAP_ACK, (seq + 1) & 'hffff);
      partial = axi[0].write(0, la * 64 + 32, 1, 2, BURST_INCR, no_beats, no_strobes);
      wait_all_w('{partial});
    end
    watch_row[0] = row;
    watch_row_refs[0].delete();
    read = read_line(0, 1, la);
    waited = 0;
    while (watch_row_refs[0].size() == 0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(delay);
    data = random_line();
    full = write_line(0, 2, la, data);
    axi[0].wait_txn(read, 5000);
    if (hold) write_reg(0, REG_MAP_ACK, seq);
    axi[0].wait_idle();
    watch_row[0] = -1;

    // A ladder step sensed after the program's verify senses
    begin
      bit verified = 1'b0;
      bit after_program = 1'b0;
      foreach (watch_row_refs[0][k]) begin
        if (watch_row_refs[0][k] == '{r2: 6'd38, r1: 6'd21, r0: 6'd16}) verified = 1'b1;
        else if (verified && watch_row_refs[0][k] != '{r2: 6'd42, r1: 6'd23, r0: 6'd18}) begin
          after_program = 1'b1;
        end
      end
      if (after_program) steps_after_program++;
    end
    if (read.resp.size() != 0 && read.resp[0] == RESP_OKAY) begin
      okay_reads++;
      expect_read(read, data, $sformatf("%s, delay %0d", test_name, delay));
    end
    if (full.bresp != RESP_OKAY || hold && partial.bresp != RESP_OKAY) begin
      report_error($sformatf("%s: delay %0d, writes not answered OKAY", test_name, delay));
    end
    after = read_line(0, 3, la);
    axi[0].wait_idle();
    expect_read(after, data, $sformatf("%s, delay %0d, after B", test_name, delay));
  end
  $display("%s: %0d of 24 reads answered OKAY, %0d with a ladder step after the program",
           test_name, okay_reads, steps_after_program);
endtask

// rand_timing: random traffic with error bursts and corrected lines at
// tSENSE 2, 3 and 15 with other pulse widths, where R rather than the
// macro sets the pace of clean reads
task automatic test_rand_timing();
  int ops = 150;
  int senses[3] = '{2, 3, 15};
  void'($value$plusargs("OPS=%d", ops));
  traffic_error_percent = 8;
  foreach (senses[n]) begin
    for (int i = 0; i < INSTANCES; i++) begin
      if (n > 0) begin
        wait_quiet(i);
        host_enable(i, 1'b0);
      end
      set_timing(i, senses[n], 2 + n, 12 + 7 * n, 4 + 2 * n);
      bring_up(i);
      make_line_set(i, 6);
      damage_line(i, traffic_lines[i][0], 1, 2);
      damage_line(i, traffic_lines[i][1], 0, 2);
      axi[i].r_ready_percent = n == 1 ? 100 : 70;
      axi[i].b_ready_percent = 70;
    end
    t_sense = senses[n];
    fork
      traffic(0, ops);
      traffic(1, ops);
    join
  end
  for (int i = 0; i < INSTANCES; i++) wait_quiet(i);
  t_sense = 8;
endtask

// Tests of the coverage holes: read references per bucket, saturated ladder
// codes, slot 32,768, other weights and verify settings, a failed program and
// a mixed decode stream

localparam int REG_PV_LIMITS = 'h028;
localparam int REG_VERIFY_LO = 'h05c;
localparam int REG_VERIFY_HI = 'h060;
localparam ref_set_t VERIFY_LO_RESET = '{r2: 6'd38, r1: 6'd21, r0: 6'd16};
localparam ref_set_t VERIFY_HI_RESET = '{r2: 6'd42, r1: 6'd23, r0: 6'd18};

// Senses of one instance, in command order
bit sense_log_on[INSTANCES];
int sense_log_rows[INSTANCES][$];
ref_set_t sense_log_refs[INSTANCES][$];

for (genvar i = 0; i < INSTANCES; i++) begin : g_sense_log
  always @(posedge clk) begin
    if (sense_log_on[i] && mac_cmd_valid[i] === 1'b1 && mac_cmd_op[i] == MOP_SENSE) begin
      sense_log_rows[i].push_back(int'(mac_cmd_row[i]));
      sense_log_refs[i].push_back(mac_cmd_refs[i]);
    end
  end
end

function automatic string refs_text(input ref_set_t refs);
  return $sformatf("%0d/%0d/%0d", refs.r0, refs.r1, refs.r2);
endfunction

// ref_buckets: regions age through every age bucket, and one of them is
// programmed through every wear bucket. Each read is checked against the
// table entry of the buckets that its region held for the 40 cycles before
// the read and until it completed, because a changed count reaches the
// references only after the sweep of up to 34 cycles.
localparam int BUCKET_EPOCH_SHIFT = 10;
localparam int BUCKET_PROGRAMS = 4;
localparam int BUCKET_SETTLE = 40;

int bucket_age_thresh[3] = '{3, 6, 9};
int bucket_wear_thresh[3] = '{4, 8, 12};
ref_set_t bucket_table[16];

function automatic int bucket_of(input int value, input int thresholds[3]);
  int bucket = 0;
  foreach (thresholds[k]) if (thresholds[k] <= value) bucket++;
  return bucket;
endfunction

// Every entry reads preloaded and verified lines alike: r0 16 to 18, r1 21
// to 23, r2 39 or 40, and none equals a verify reference
function automatic ref_set_t bucket_entry(input int k);
  return '{r2: 6'(39 + k / 9), r1: 6'(21 + (k / 3) % 3), r0: 6'(16 + k % 3)};
endfunction

task automatic bucket_read(input int la, input int programs, input string what,
                           output int entry);
  int row = line_row(0, la);
  int region = row >> 10;
  int age_before;
  int age_settled;
  int age_after;
  int count;
  int wear;
  lzf_axi_txn txn;
  entry = -1;
  for (int attempt = 0; attempt < 4; attempt++) begin
    read_reg(0, REG_AGE0 + 4 * region, age_before);
    read_reg(0, REG_PCOUNT0 + 4 * region, count);
    if (count != programs) begin
      report_error($sformatf("%s: PCOUNT%0d reads %0d after %0d programs", what, region, count,
                             programs));
    end
    wait_cycles(BUCKET_SETTLE);
    read_reg(0, REG_AGE0 + 4 * region, age_settled);
    if (bucket_of(age_before, bucket_age_thresh) != bucket_of(age_settled, bucket_age_thresh)) begin
      continue;
    end
    watch_row[0] = row;
    watch_row_refs[0].delete();
    txn = read_line(0, attempt, la);
    axi[0].wait_txn(txn);
    watch_row[0] = -1;
    read_reg(0, REG_AGE0 + 4 * region, age_after);
    if (bucket_of(age_after, bucket_age_thresh) != bucket_of(age_settled, bucket_age_thresh)) begin
      continue;
    end
    wear = bucket_of(programs, bucket_wear_thresh);
    entry = 4 * bucket_of(age_settled, bucket_age_thresh) + wear;
    cover_hit($sformatf("ref_buckets.entry%0d", entry));
    if (watch_row_refs[0].size() != 1 || watch_row_refs[0][0] != bucket_table[entry]) begin
      report_error($sformatf(
                   "%s: line 0x%04x (region %0d, age %0d, %0d programs) sensed %0d times, first with %s, expected once with REF_TABLE%0d %s",
                   what, la, region, age_settled, programs, watch_row_refs[0].size(),
                   watch_row_refs[0].size() ? refs_text(watch_row_refs[0][0]) : "-", entry,
                   refs_text(bucket_table[entry])));
    end
    return;
  end
  report_error($sformatf("%s: line 0x%04x: the age bucket moved during every attempt", what, la));
endtask

task automatic test_ref_buckets();
  int worn_lines[$] = '{'h0c10, 'h0c11, 'h0c12, 'h0c13};
  int aged_lines[$] = '{'h2410, 'h2411, 'h2412};
  int programs = 0;
  int age;
  int value;
  int entry;
  int entries[int];
  int non_verify_senses;
  ref_set_t table_values[$];
  longint unsigned epoch_set;
  lzf_axi_txn txn;

  for (int k = 0; k < 3; k++) begin
    write_reg(0, REG_AGE_THRESH0 + 4 * k, bucket_age_thresh[k]);
    write_reg(0, REG_WEAR_THRESH0 + 4 * k, bucket_wear_thresh[k]);
  end
  for (int k = 0; k < 16; k++) begin
    bucket_table[k] = bucket_entry(k);
    write_reg(0, REG_REF_TABLE0 + 4 * k, ref_word(bucket_table[k]));
  end
  write_reg(0, REG_EPOCH, BUCKET_EPOCH_SHIFT);
  epoch_set = cycle;
  foreach (worn_lines[k]) preload_line(0, worn_lines[k], random_line());
  foreach (aged_lines[k]) preload_line(0, aged_lines[k], random_line());
  bring_up(0);
  sense_log_on[0] = 1'b1;

  for (int phase = 0; phase < 4; phase++) begin
    // Wait for the phase's age bucket
    do begin
      read_reg(0, REG_AGE0, age);
      if (bucket_of(age, bucket_age_thresh) < phase) wait_cycles(64);
    end while (bucket_of(age, bucket_age_thresh) < phase);

    foreach (aged_lines[k]) begin
      bucket_read(aged_lines[k], 0, $sformatf("phase %0d, aged region", phase), entry);
      entries[entry] = 1;
    end
    foreach (worn_lines[k]) begin
      bucket_read(worn_lines[k], programs, $sformatf("phase %0d, worn region", phase), entry);
      entries[entry] = 1;
    end

    // Programs that take the worn region over its next wear threshold, one
    // per line so that none merge
    for (int k = 0; k < BUCKET_PROGRAMS; k++) begin
      txn = write_line(0, k, worn_lines[k%worn_lines.size()], random_line());
    end
    axi[0].wait_idle();
    wait_quiet(0);
    programs += BUCKET_PROGRAMS;
    foreach (worn_lines[k]) begin
      bucket_read(worn_lines[k], programs, $sformatf("phase %0d, worn region after programs",
                                                     phase), entry);
      entries[entry] = 1;
    end
  end

  // A table change reaches the references once the sweep has passed
  foreach (bucket_table[k]) table_values.push_back(bucket_table[k]);
  read_reg(0, REG_AGE0, age);
  entry = 4 * bucket_of(age, bucket_age_thresh);
  bucket_table[entry] = '{r2: 6'd41, r1: 6'd22, r0: 6'd18};
  bucket_table[entry+3] = '{r2: 6'd41, r1: 6'd23, r0: 6'd16};
  write_reg(0, REG_REF_TABLE0 + 4 * entry, ref_word(bucket_table[entry]));
  write_reg(0, REG_REF_TABLE0 + 4 * (entry + 3), ref_word(bucket_table[entry+3]));
  table_values.push_back(bucket_table[entry]);
  table_values.push_back(bucket_table[entry+3]);
  foreach (aged_lines[k]) bucket_read(aged_lines[k], 0, "after a table change, aged region", value);
  foreach (worn_lines[k]) begin
    bucket_read(worn_lines[k], programs, "after a table change, worn region", value);
  end

  // Every sense outside the verify pairs was one host read
  sense_log_on[0] = 1'b0;
  non_verify_senses = 0;
  foreach (sense_log_refs[0][k]) begin
    if (sense_log_refs[0][k] != VERIFY_LO_RESET && sense_log_refs[0][k] != VERIFY_HI_RESET) begin
      non_verify_senses++;
      if (!(sense_log_refs[0][k] inside {table_values})) begin
        report_error($sformatf("sense of row %0d with codes %s, which are in no table entry",
                               sense_log_rows[0][k], refs_text(sense_log_refs[0][k])));
      end
    end
  end
  if (non_verify_senses != axi[0].read_count) begin
    report_error($sformatf("%0d read senses for %0d host reads", non_verify_senses,
                           axi[0].read_count));
  end

  // Counts and ages of every region
  for (int r = 0; r < 32; r++) begin
    expect_reg(0, REG_PCOUNT0 + 4 * r, -1, r == 3 ? programs : 0, "program count");
    read_reg(0, REG_AGE0 + 4 * r, value);
    if (value + 1 < int'((cycle - epoch_set) >> BUCKET_EPOCH_SHIFT) ||
        value > int'((cycle - epoch_set) >> BUCKET_EPOCH_SHIFT) + 1) begin
      report_error($sformatf("AGE%0d reads %0d, %0d cycles after EPOCH_SHIFT was set to %0d", r,
                             value, cycle - epoch_set, BUCKET_EPOCH_SHIFT));
    end
  end
  $display("ref_buckets: %0d table entries used, %0d read senses, %0d programs", entries.size(),
           non_verify_senses, programs);
  if (entries.size() < 10) report_error($sformatf("only %0d table entries reached", entries.size()));
endtask

// ladder_saturate: eight ladder steps with offsets up to -32 and +31 on
// codes near both ends, on a line that stays uncorrectable at every step
localparam ref_set_t SATURATE_BASE = '{r2: 6'd55, r1: 6'd32, r0: 6'd10};

task automatic test_ladder_saturate();
  int la = 'h330;
  int offsets[8][3] = '{
      '{-32, -32, -32},
      '{31, 31, 31},
      '{-10, -31, 8},
      '{-11, 31, 9},
      '{31, -1, -31},
      '{0, 0, 0},
      '{-31, 30, -32},
      '{1, -32, 8}
  };
  ref_set_t expected[$];
  int draws = 0;
  bit all_bad;
  line_t data;
  lzf_axi_txn txn;
  int codes[3];

  expected.push_back(SATURATE_BASE);
  for (int step = 0; step < 8; step++) begin
    codes = '{int'(SATURATE_BASE.r0), int'(SATURATE_BASE.r1), int'(SATURATE_BASE.r2)};
    foreach (codes[k]) begin
      codes[k] += offsets[step][k];
      if (codes[k] < 0) codes[k] = 0;
      if (codes[k] > 63) codes[k] = 63;
    end
    expected.push_back('{r2: 6'(codes[2]), r1: 6'(codes[1]), r0: 6'(codes[0])});
  end

  write_reg(0, REG_REF_TABLE0, ref_word(SATURATE_BASE));
  write_reg(0, REG_LADDER_STEPS, 8);
  for (int step = 0; step < 8; step++) begin
    write_reg(0, REG_LADDER0 + 4 * step, ((offsets[step][2] & 'h3f) << 16) |
              ((offsets[step][1] & 'h3f) << 8) | (offsets[step][0] & 'h3f));
  end
  bring_up(0);
  write_reg(0, REG_IRQ_ENABLE, 'hff);

  // Data and damage drawn until no step decodes the line
  do begin
    data = random_line();
    preload_line(0, la, data);
    damage_line(0, la, 2, 0);
    all_bad = 1'b1;
    foreach (expected[k]) if (!decodes_with(la, expected[k], data, 1'b0)) all_bad = 1'b0;
    draws++;
  end while (!all_bad && draws < 100);
  if (!all_bad) begin
    report_error("no line found that stays uncorrectable at every ladder step");
    return;
  end
  lzf_txn_mark_bad(0, la, now_ps());

  for (int round = 0; round < 2; round++) begin
    watch_row[0] = line_row(0, la);
    watch_row_refs[0].delete();
    txn = read_line(0, round, la);
    axi[0].wait_txn(txn);
    watch_row[0] = -1;
    check_all_slverr(txn);
    if (watch_row_refs[0].size() != expected.size()) begin
      report_error($sformatf("read with 8 ladder steps sensed %0d times, expected %0d",
                             watch_row_refs[0].size(), expected.size()));
    end
    foreach (watch_row_refs[0][k]) begin
      if (k < expected.size() && watch_row_refs[0][k] != expected[k]) begin
        report_error($sformatf("ladder step %0d sensed with %s, expected %s", k,
                               refs_text(watch_row_refs[0][k]), refs_text(expected[k])));
      end
    end
  end
  expect_reg(0, REG_IRQ_STATUS, 1 << IRQ_UNCORR_READ, 1 << IRQ_UNCORR_READ,
             "UNCORR_READ after the last step");
endtask

// slot_32768: GAP below 32,768 and region 31 at t=4; the line of base slot
// 32,767 lives in slot and row 32,768, next to lines around the gap. Region
// 31 starts with a program count past WEAR_THRESH0, so its reads take
// REF_TABLE1, which differs from the REF_TABLE0 of region 0.
localparam int SLOT_START = 1000;
localparam int SLOT_GAP = 32700;
localparam int SLOT_COUNT31 = 'h500;
localparam ref_set_t SLOT_REFS31 = '{r2: 6'd39, r1: 6'd21, r0: 6'd18};

function automatic int spec_row(input int la);
  int base_slot = (la + SLOT_START) % LINES;
  return base_slot >= SLOT_GAP ? base_slot + 1 : base_slot;
endfunction

task automatic test_slot_32768();
  int base_slots[$] = '{SLOT_GAP - 2, SLOT_GAP - 1, SLOT_GAP, SLOT_GAP + 1, LINES - 2, LINES - 1, 0};
  int lines[$];
  int row;
  int region;
  int fmt;
  int seen;
  int odd_status;
  int even_status;
  int even_bits;
  bit decoded_fmt;
  bit [7:0] flags;
  line_t data;
  lzf_axi_txn txn;
  lzf_axi_txn txns[$];

  write_reg(0, REG_PCOUNT0 + 4 * 31, SLOT_COUNT31);
  write_reg(0, REG_REF_TABLE0 + 4, ref_word(SLOT_REFS31));
  write_reg(0, REG_START, SLOT_START);
  write_reg(0, REG_GAP, SLOT_GAP);
  write_reg(0, REG_REGION0 + 4 * 31, 1);
  expect_reg(0, REG_GAP, -1, SLOT_GAP, "GAP written with HOST_EN clear");
  expect_reg(0, REG_START, -1, SLOT_START, "START written with HOST_EN clear");
  expect_reg(0, REG_REGION0 + 4 * 31, -1, 1, "REGION31 written with HOST_EN clear");

  foreach (base_slots[k]) begin
    lines.push_back((base_slots[k] - SLOT_START + LINES) % LINES);
    void'(lzf_txn_translate(0, lines[k], row, region, fmt));
    if (row != spec_row(lines[k]) || region != (row >= LINES ? 31 : row >> 10)) begin
      report_error($sformatf("model translates line 0x%04x to row %0d region %0d, expected row %0d",
                             lines[k], row, region, spec_row(lines[k])));
    end
    preload_line(0, lines[k], random_line());
  end
  if (spec_row(lines[5]) != LINES) report_error("no line reaches slot 32,768");
  wait_cycles(BUCKET_SETTLE);
  bring_up(0);

  // Each line alone: a partial write (fill read), a whole-line write and a
  // read touch its own row only
  foreach (lines[k]) begin
    int expected_row = spec_row(lines[k]);
    int expected_region = expected_row >= LINES ? 31 : expected_row >> 10;
    int counts_before[2];
    ref_set_t expected_refs = expected_region == 31 ? SLOT_REFS31 : READ_REFS;
    read_reg(0, REG_PCOUNT0, counts_before[0]);
    read_reg(0, REG_PCOUNT0 + 4 * 31, counts_before[1]);
    sense_log_rows[0].delete();
    sense_log_refs[0].delete();
    sense_log_on[0] = 1'b1;
    row_pulses[0].delete();
    txn = random_write(0, 1, lines[k], 1'b0);
    axi[0].wait_idle();
    txn = read_line(0, 2, lines[k]);
    axi[0].wait_idle();
    txn = write_line(0, 3, lines[k], random_line());
    axi[0].wait_idle();
    txn = axi[0].read(4, lines[k] * 64 + 8, 3, 3, BURST_WRAP);
    axi[0].wait_idle();
    wait_quiet(0);
    sense_log_on[0] = 1'b0;
    if (sense_log_rows[0].size() == 0) begin
      report_error($sformatf("line 0x%04x: no sense", lines[k]));
    end
    foreach (sense_log_rows[0][n]) begin
      if (sense_log_rows[0][n] != expected_row) begin
        report_error($sformatf("line 0x%04x (base slot %0d): sense of row %0d, expected row %0d",
                               lines[k], base_slots[k], sense_log_rows[0][n], expected_row));
        break;
      end
      if (sense_log_refs[0][n] != VERIFY_LO_RESET && sense_log_refs[0][n] != VERIFY_HI_RESET &&
          sense_log_refs[0][n] != expected_refs) begin
        report_error($sformatf("line 0x%04x (row %0d, region %0d): read sense with %s, expected %s",
                               lines[k], expected_row, expected_region,
                               refs_text(sense_log_refs[0][n]), refs_text(expected_refs)));
        break;
      end
    end

    // Two programs, counted by the region of the slot
    expect_reg(0, REG_PCOUNT0 + 4 * expected_region, -1,
               counts_before[expected_region == 31] + 2,
               $sformatf("program count of region %0d after two programs of row %0d",
                         expected_region, expected_row));
    expect_reg(0, REG_PCOUNT0 + 4 * (expected_region == 31 ? 0 : 31), -1,
               counts_before[expected_region != 31],
               $sformatf("program count of the other region after programs of row %0d",
                         expected_row));
    if (row_pulses[0].size() != 1 || !row_pulses[0].exists(expected_row)) begin
      report_error($sformatf("line 0x%04x (base slot %0d): pulses on %0d rows, expected row %0d only",
                             lines[k], base_slots[k], row_pulses[0].size(), expected_row));
    end
    if (expected_row == LINES) cover_hit("slot_32768.row_32768");
  end

  // The line in row 32,768 is stored at t=4, the format of region 31
  lzf_ref_decode(mac_peek(0, LINES), 1'b1, data, odd_status, even_status, even_bits, decoded_fmt,
                 flags);
  if (odd_status == REF_UNCORR || even_status == REF_UNCORR || decoded_fmt != 1'b1 ||
      data != model_line(0, lines[5])) begin
    report_error($sformatf("row 32,768 decodes with status %0d/%0d and format %0d, or wrong data",
                           odd_status, even_status, decoded_fmt));
  end

  // All of them at once, with reads overlapping the writes
  foreach (lines[k]) txns.push_back(write_line(0, k, lines[k], random_line()));
  foreach (lines[k]) txns.push_back(random_read(0, 8 + k % 8, lines[k], 1'b0));
  foreach (lines[k]) txns.push_back(random_write(0, k, lines[k], 1'b0));
  axi[0].wait_idle();
  foreach (lines[k]) txns.push_back(read_line(0, k, lines[k]));
  axi[0].wait_idle();
  expect_reg(0, REG_GAP, -1, SLOT_GAP, "GAP after traffic");
  read_reg(0, REG_MAP_SEQ, seen);
  if (seen != 0) report_error($sformatf("MAP_SEQ %0d without a gap move or retirement", seen));
  if (row_senses[0].exists(SLOT_GAP) || row_pulses[0].exists(SLOT_GAP)) begin
    report_error("a command reached the gap row");
  end
endtask

// weights_verify: traffic with other current weights, request limits,
// verify references and program-and-verify limits on both controllers, on
// a small budget, with the budget model's watchdog on
localparam int WEIGHTS_BUDGET = 24;
localparam int REG_SCRUB = 'h038;
localparam int REG_SLEEP = 'h03c;
localparam int REG_UNMAPPED = 'h06c;

int weights_max_request[INSTANCES];
ref_set_t weights_verify[INSTANCES][2];

for (genvar i = 0; i < INSTANCES; i++) begin : g_weights_check
  always @(posedge clk) begin
    if (weights_max_request[i] != 0 && rst_n[i] === 1'b1) begin
      if (cur_req_units[i] > weights_max_request[i]) begin
        report_error($sformatf("instance %0d: request of %0d units over MAX_REQUEST %0d", i,
                               cur_req_units[i], weights_max_request[i]));
      end
      if (cur_req_units[i] != 0 && !(int'(cur_req_min[i]) inside {weights[i][PK_RESET],
                                                                  weights[i][PK_SET],
                                                                  weights[i][PK_PSET]})) begin
        report_error($sformatf("instance %0d: minimum of %0d units is no weight", i,
                               cur_req_min[i]));
      end
      if (mac_cmd_valid[i] === 1'b1 && mac_cmd_op[i] == MOP_SENSE &&
          mac_cmd_refs[i] != READ_REFS && mac_cmd_refs[i] != weights_verify[i][0] &&
          mac_cmd_refs[i] != weights_verify[i][1]) begin
        report_error($sformatf("instance %0d: sense of row %0d with %s, neither read nor verify codes",
                               i, mac_cmd_row[i], refs_text(mac_cmd_refs[i])));
      end
      if (mac_cmd_valid[i] === 1'b1 && mac_cmd_op[i] == MOP_SENSE &&
          mac_cmd_refs[i] == weights_verify[i][0]) begin
        cover_hit("weights_verify.verify_lo");
      end
    end
  end
end

task automatic weights_config(input int inst, input int reset_weight, input int set_weight,
                              input int pset_weight, input int max_request, input int pv_limits,
                              input ref_set_t verify_lo, input ref_set_t verify_hi);
  write_reg(inst, REG_CUR_WEIGHT, (max_request << 24) | (pset_weight << 16) | (set_weight << 8) |
            reset_weight);
  if (inst == 0) g_inst[0].u_macro.set_weights(reset_weight, set_weight, pset_weight);
  else g_inst[1].u_macro.set_weights(reset_weight, set_weight, pset_weight);
  write_reg(inst, REG_PV_LIMITS, pv_limits);
  write_reg(inst, REG_VERIFY_LO, ref_word(verify_lo));
  write_reg(inst, REG_VERIFY_HI, ref_word(verify_hi));
  expect_reg(inst, REG_PV_LIMITS, -1, pv_limits, "PV_LIMITS");
  weights_verify[inst][0] = verify_lo;
  weights_verify[inst][1] = verify_hi;
  weights_max_request[inst] = max_request;
endtask

task automatic test_weights_verify();
  int ops = 200;
  void'($value$plusargs("OPS=%d", ops));
  set_budget(WEIGHTS_BUDGET);
  u_budget.set_watchdog(40000);

  // Rounds SET 2, RESET 2, PSET 3, one odd and three even residual bits
  weights_config(0, 3, 5, 2, 16, (3 << 16) | (1 << 12) | (3 << 8) | (2 << 4) | 2,
                 '{r2: 6'd39, r1: 6'd20, r0: 6'd16}, '{r2: 6'd41, r1: 6'd24, r0: 6'd18});
  // Every round limit and residual at its largest, heavy weights
  weights_config(1, 11, 9, 7, 255, (7 << 16) | (7 << 12) | (15 << 8) | (15 << 4) | 15,
                 '{r2: 6'd38, r1: 6'd20, r0: 6'd16}, '{r2: 6'd42, r1: 6'd24, r0: 6'd18});
  for (int i = 0; i < INSTANCES; i++) begin
    int value;
    bring_up(i);
    write_reg(i, REG_IRQ_ENABLE, 'hff);

    // Patrol and sleep settings stay unused: SCRUB_PAUSE set, SLEEP_EN clear
    read_reg(i, REG_SCRUB, value);
    read_reg(i, REG_SLEEP, value);
    write_reg(i, REG_SCRUB, (2 << 24) | (1 << 20) | (5 << 16) | 'h0040);
    write_reg(i, REG_SLEEP, 'h0020);
    read_reg(i, REG_SCRUB, value);
    read_reg(i, REG_SLEEP, value);
    read_reg(i, REG_UNMAPPED, value);
    make_line_set(i, 8);
    axi[i].r_ready_percent = 80;
    axi[i].b_ready_percent = 80;
  end
  fork
    traffic(0, ops);
    traffic(1, ops);
  join
  for (int i = 0; i < INSTANCES; i++) begin
    axi[i].wait_idle();
    wait_quiet(i);
    expect_reg(i, REG_IRQ_STATUS, 'hff, 0, "no cause after traffic within the limits");
  end
  $display("weights_verify: peak %0d units in flight against a budget of %0d, longest waits %0d and %0d cycles",
           current_peak, budget_units, u_budget.longest_wait(0), u_budget.longest_wait(1));
  for (int i = 0; i < INSTANCES; i++) weights_max_request[i] = 0;
endtask

// write_fail and write_fail_limit: stuck cells that leave odd residual bits
// after the program, with no spare left (SPARE_PTR 64). Two bits are past
// the code, so B SLVERR with WRITE_FAIL. One bit is within the code but over
// RETIRE_ODD 0, so B OKAY with WRITE_FAIL.
task automatic stick_odd_cells(input int la, input line_t data, input int count);
  levels_t levels;
  int row = line_row(0, la);
  int used[int];
  int cell_index;
  logic [1:0] stuck_level;
  lzf_ref_encode(data, 8'h00, 1'(line_fmt(0, la)), levels);
  for (int k = 0; k < count; k++) begin
    do cell_index = $urandom % DATA_CELLS; while (used.exists(cell_index));
    used[cell_index] = 1;
    stuck_level = ~levels[2*cell_index+:2];
    g_inst[0].u_macro.set_stuck(row, cell_index, int'(stuck_level));
  end
  stuck_injected[0] = 1'b1;
endtask

task automatic write_fail_case(input int la, input int stuck, input int expected_resp,
                               input string what);
  line_t data = random_line();
  lzf_axi_txn txn;
  int value;
  stick_odd_cells(la, data, stuck);
  if (expected_resp == RESP_SLVERR) lzf_txn_allow_program_fail(0, la, 1);
  txn = write_line(0, 0, la, data);
  axi[0].wait_idle();
  wait_quiet(0);
  if (txn.bresp != expected_resp) begin
    report_error($sformatf("%s: B response %0d, expected %0d", what, txn.bresp, expected_resp));
  end
  expect_reg(0, REG_IRQ_STATUS, 'hff, 1 << IRQ_WRITE_FAIL, {what, ": WRITE_FAIL alone"});
  expect_reg(0, REG_SPARE_PTR, -1, 64, {what, ": SPARE_PTR"});
  expect_reg(0, REG_MAP_SEQ, -1, 0, {what, ": MAP_SEQ"});
  if (irq[0] !== 1'b1) report_error({what, ": irq low with WRITE_FAIL set"});

  txn = read_line(0, 1, la);
  axi[0].wait_idle();
  if (expected_resp == RESP_SLVERR) check_all_slverr(txn);
  else expect_read(txn, data, what);
  write_reg(0, REG_IRQ_STATUS, 'hff);
endtask

task automatic test_write_fail(input bit within_code);
  int la_stuck = 'h540;
  int la_clean = 'h542;
  lzf_axi_txn txn;
  write_reg(0, REG_SPARE_PTR, 64);
  bring_up(0);
  write_reg(0, REG_IRQ_ENABLE, 1 << IRQ_WRITE_FAIL);

  if (within_code) write_fail_case(la_stuck, 1, RESP_OKAY, "one stuck odd bit");
  else write_fail_case(la_stuck, 2, RESP_SLVERR, "two stuck odd bits");

  // A clean program next to it sets no cause
  txn = write_line(0, 2, la_clean, random_line());
  axi[0].wait_idle();
  wait_quiet(0);
  if (txn.bresp != RESP_OKAY) report_error("clean program not OKAY");
  expect_reg(0, REG_IRQ_STATUS, 'hff, 0, "no cause after a clean program");
  foreach (row_pulses[0][row]) begin
    if (row >= SPARE_BASE) report_error($sformatf("pulse on spare row %0d with no spare left", row));
  end
endtask

// mixed_decode: single-beat reads of clean and corrected lines back to back
// at tSENSE 2, so clean lines finish decode in the same cycle as corrected
// ones; data and per-ID order checked
task automatic test_mixed_decode();
  int lines[$];
  int ops = 600;
  int out_of_order = 0;
  lzf_axi_txn reads[$];
  lzf_axi_txn txn;
  longint last_done[IDS];
  void'($value$plusargs("OPS=%d", ops));
  write_reg(0, REG_REGION0 + 4 * 2, 1);
  set_timing(0, 2, 4, 24, 8);
  t_sense = 2;
  bring_up(0);
  for (int k = 0; k < 24; k++) begin
    lines.push_back(k % 3 == 2 ? 'h800 + k : 'h80 + k);
    preload_line(0, lines[k], random_line());
    case (k % 3)
      0: damage_line(0, lines[k], 1, 2);
      2: damage_line(0, lines[k], 1, 4);
      default: ;
    endcase
  end
  axi[0].r_ready_percent = 100;
  for (int k = 0; k < ops; k++) begin
    int la = lines[$urandom%lines.size()];
    while (axi[0].ar_queue.size() > 4) @(posedge clk);
    if ($urandom % 4 == 0) reads.push_back(read_line(0, $urandom % 4, la));
    else reads.push_back(axi[0].read($urandom % 4, la * 64 + 8 * ($urandom % 8), 0, 3, BURST_INCR));
  end
  axi[0].wait_idle();

  foreach (last_done[id]) last_done[id] = 0;
  foreach (reads[k]) begin
    if (!reads[k].done) continue;
    if (reads[k].done_ps < last_done[reads[k].id]) begin
      report_error($sformatf("%s completed before an earlier read of its ID", reads[k].describe()));
    end
    last_done[reads[k].id] = reads[k].done_ps;
    if (k > 0 && reads[k].id != reads[k-1].id && reads[k].done_ps < reads[k-1].done_ps) begin
      out_of_order++;
    end
  end
  $display("mixed_decode: %0d reads, %0d passed the read before them", reads.size(), out_of_order);
  if (out_of_order == 0) report_error("no read passed a slower one of another ID");
  t_sense = 8;
endtask

`LZF_TOP_TEST(smoke, test_smoke())
`LZF_TOP_TEST(random_init, test_smoke())
`LZF_TOP_TEST(rand_traffic, test_rand_traffic())
`LZF_TOP_TEST(bad_burst, test_bad_burst())
`LZF_TOP_TEST(host_en, test_host_en())
`LZF_TOP_TEST(reset_mid_traffic, test_reset_mid_traffic(1'b0))
`LZF_TOP_TEST(reset_after_move, test_reset_mid_traffic(1'b1))
`LZF_TOP_TEST(reset_mid_pulse, test_reset_mid_pulse())
`LZF_TOP_TEST(r1_combining, test_r1_combining())
`LZF_TOP_TEST(r2_w_waits_r, test_r2_w_waits_r())
`LZF_TOP_TEST(r3_read_during_program, test_r3_read_during_program())
`LZF_TOP_TEST(per_id_order, test_per_id_order())
`LZF_TOP_TEST(uncorrectable, test_uncorrectable())
`LZF_TOP_TEST(perf_clean, test_perf_clean())
`LZF_TOP_TEST(perf_corrected, test_perf_corrected())
`LZF_TOP_TEST(budget_stress, test_budget_stress())
`LZF_TOP_TEST(telemetry, test_telemetry())
`LZF_TOP_TEST(retry_ladder, test_retry_ladder())
`LZF_TOP_TEST(fill_ladder, test_fill_ladder())
`LZF_TOP_TEST(map_busy, test_map_busy())
`LZF_TOP_TEST(read_flood, test_read_flood())
`LZF_TOP_TEST(timing, test_timing())
`LZF_TOP_TEST(map_sync_hold, test_map_sync_hold())
`LZF_TOP_TEST(idle_activity, test_idle_activity())
`LZF_TOP_TEST(error_rate, test_error_rate())
`LZF_TOP_TEST(age_restore, test_age_restore())
`LZF_TOP_TEST(zero_strobes, test_zero_strobes())
`LZF_TOP_TEST(wrap_combine, test_wrap_combine())
`LZF_TOP_TEST(b_order_held_entry, test_b_order_held_entry())
`LZF_TOP_TEST(partial_program_read, test_partial_program_read())
`LZF_TOP_TEST(retry_across_write, test_retry_across_write())
`LZF_TOP_TEST(rand_map, test_rand_map())
`LZF_TOP_TEST(rand_damage, test_rand_damage())
`LZF_TOP_TEST(latency_after_hits, test_latency_after_hits())
`LZF_TOP_TEST(rand_errors, test_rand_errors())
`LZF_TOP_TEST(host_en_toggle, test_host_en_toggle())
`LZF_TOP_TEST(rand_hold, test_rand_hold())
`LZF_TOP_TEST(merge_at_select, test_merge_at_select())
`LZF_TOP_TEST(reset_rand_map, test_reset_mid_traffic(1'b0, 1'b1))
`LZF_TOP_TEST(retry_merge_full, test_retry_merge_full(1'b1))
`LZF_TOP_TEST(retry_program_between, test_retry_merge_full(1'b0))
`LZF_TOP_TEST(rand_timing, test_rand_timing())
`LZF_TOP_TEST(ref_buckets, test_ref_buckets())
`LZF_TOP_TEST(ladder_saturate, test_ladder_saturate())
`LZF_TOP_TEST(slot_32768, test_slot_32768())
`LZF_TOP_TEST(weights_verify, test_weights_verify())
`LZF_TOP_TEST(write_fail, test_write_fail(1'b0))
`LZF_TOP_TEST(write_fail_limit, test_write_fail(1'b1))
`LZF_TOP_TEST(mixed_decode, test_mixed_decode())
