// Unit test of the power manager: group clock enables, sleep entry, wake-up and power-down

module tb_pwr;
  import lzf_pkg::*;

  localparam time CLK_PERIOD = 10ns;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg = '0;

  logic arvalid = 1'b0;
  logic awvalid = 1'b0;
  logic wvalid = 1'b0;
  logic rd_idle = 1'b1;
  logic wr_idle = 1'b1;
  logic lb_empty = 1'b1;
  logic arb_idle = 1'b1;
  logic mp_idle = 1'b1;
  logic dec_idle = 1'b1;
  logic pv_idle = 1'b1;
  logic cs_idle = 1'b1;
  units_t req_units = '0;
  units_t grant_units = '0;
  logic scrub_idle = 1'b1;
  logic scrub_due = 1'b0;
  logic arb_mp_sense_valid = 1'b0;
  logic pv_mp_sense_valid = 1'b0;
  logic cs_mp_pulse_valid = 1'b0;
  logic sense_valid = 1'b0;
  logic job_valid = 1'b0;
  logic mac_ready = 1'b1;

  logic front_en;
  logic port_en;
  logic dec_en;
  logic job_en;
  logic host_open;
  logic mp_usable;
  logic power_down;

  int errors = 0;
  int unsigned cycle = 0;

  always #(CLK_PERIOD / 2) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog: a run that has not finished by now is hung
  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;

  always @(posedge clk) begin
    if (cycle == WATCHDOG_CYCLES) begin
      $display("FAIL tb_pwr: cycle watchdog at %0d cycles", cycle);
      $fatal(1, "cycle watchdog");
    end
  end

  lzf_pwr_mgr dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_i               (cfg),
      .s_axi_arvalid_i     (arvalid),
      .s_axi_awvalid_i     (awvalid),
      .s_axi_wvalid_i      (wvalid),
      .rd_idle_i           (rd_idle),
      .wr_idle_i           (wr_idle),
      .lb_empty_i          (lb_empty),
      .arb_idle_i          (arb_idle),
      .mp_idle_i           (mp_idle),
      .dec_idle_i          (dec_idle),
      .pv_idle_i           (pv_idle),
      .cs_idle_i           (cs_idle),
      .cur_req_units_i     (req_units),
      .cur_grant_units_i   (grant_units),
      .scrub_pwr_idle_i    (scrub_idle),
      .scrub_pwr_due_i     (scrub_due),
      .arb_mp_sense_valid_i(arb_mp_sense_valid),
      .pv_mp_sense_valid_i (pv_mp_sense_valid),
      .cs_mp_pulse_valid_i (cs_mp_pulse_valid),
      .mp_sense_valid_i    (sense_valid),
      .arb_pv_job_valid_i  (job_valid),
      .pwr_front_clk_en_o  (front_en),
      .pwr_port_clk_en_o   (port_en),
      .pwr_dec_clk_en_o    (dec_en),
      .pwr_job_clk_en_o    (job_en),
      .pwr_host_open_o     (host_open),
      .pwr_mp_usable_o     (mp_usable),
      .mac_ready_i         (mac_ready),
      .mac_power_down      (power_down)
  );

  // The same inputs on a two-bank power manager. It follows the one-bank one while both ready bits
  // copy mac_ready, and check_two_banks then drives them apart.
  logic pair_split = 1'b0;
  logic [1:0] ready_pair = 2'b11;
  logic [1:0] mac_ready2;
  logic front_en2;
  logic port_en2;
  logic dec_en2;
  logic job_en2;
  logic host_open2;
  logic mp_usable2;
  logic [1:0] power_down2;

  assign mac_ready2 = pair_split ? ready_pair : {2{mac_ready}};

  lzf_pwr_mgr #(
      .BANKS(2)
  ) dut2 (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_i               (cfg),
      .s_axi_arvalid_i     (arvalid),
      .s_axi_awvalid_i     (awvalid),
      .s_axi_wvalid_i      (wvalid),
      .rd_idle_i           (rd_idle),
      .wr_idle_i           (wr_idle),
      .lb_empty_i          (lb_empty),
      .arb_idle_i          (arb_idle),
      .mp_idle_i           (mp_idle),
      .dec_idle_i          (dec_idle),
      .pv_idle_i           (pv_idle),
      .cs_idle_i           (cs_idle),
      .cur_req_units_i     (req_units),
      .cur_grant_units_i   (grant_units),
      .scrub_pwr_idle_i    (scrub_idle),
      .scrub_pwr_due_i     (scrub_due),
      .arb_mp_sense_valid_i(arb_mp_sense_valid),
      .pv_mp_sense_valid_i (pv_mp_sense_valid),
      .cs_mp_pulse_valid_i (cs_mp_pulse_valid),
      .mp_sense_valid_i    (sense_valid),
      .arb_pv_job_valid_i  (job_valid),
      .pwr_front_clk_en_o  (front_en2),
      .pwr_port_clk_en_o   (port_en2),
      .pwr_dec_clk_en_o    (dec_en2),
      .pwr_job_clk_en_o    (job_en2),
      .pwr_host_open_o     (host_open2),
      .pwr_mp_usable_o     (mp_usable2),
      .mac_ready_i         (mac_ready2),
      .mac_power_down      (power_down2)
  );

  int mirror_errors = 0;
  int split_cycles = 0;

  always @(posedge clk) begin
    if (power_down2[0] !== power_down2[1]) begin
      mirror_errors++;
      $error("two banks: power-down bits differ (cycle %0d)", cycle);
    end
    if (!pair_split && rst_n && ({front_en2, port_en2, dec_en2, job_en2, host_open2, mp_usable2,
                                  power_down2[0]} !== {front_en, port_en, dec_en, job_en, host_open,
                                                       mp_usable, power_down})) begin
      mirror_errors++;
      $error("two banks: outputs differ from one bank with both ready bits equal (cycle %0d)",
             cycle);
    end
    if (pair_split) split_cycles++;
  end

  task automatic fail(input string message);
    errors++;
    $error("%s (cycle %0d)", message, cycle);
  endtask

  // Inputs change after the falling edge, outputs are checked just before the rising one
  task automatic step(input int count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic expect_state(input string what, input bit open, input bit down);
    #4;
    if (host_open !== open || power_down !== down) begin
      fail($sformatf(
           "%s: host open %b power-down %b, expected %b %b", what, host_open, power_down, open, down
           ));
    end
  endtask

  // Cycles from now until the host port closes, with every input quiet
  task automatic cycles_to_close(output int count);
    count = 0;
    while (host_open === 1'b1 && count < 1000) begin
      step();
      count++;
    end
  endtask

  task automatic check_gates();
    step();
    #4;
    if (front_en || port_en || dec_en || job_en) fail("a gate open on an idle block");
    arvalid = 1'b1;
    #1;
    if (!front_en) fail("front end gated with AR valid");
    step();
    arvalid = 1'b0;
    #1;
    if (!front_en) fail("front end lost its extra cycle");
    step();
    #1;
    if (front_en) fail("front end open two cycles after its work");
    arb_mp_sense_valid = 1'b1;
    #1;
    if (!port_en) fail("macro port gated with a sense offered");
    step();
    arb_mp_sense_valid = 1'b0;
    sense_valid = 1'b1;
    #1;
    if (!dec_en) fail("decoder gated with a captured sense");
    step();
    sense_valid = 1'b0;
    job_valid   = 1'b1;
    #1;
    if (!job_en) fail("sequencer gated with a job grant");
    step();
    job_valid = 1'b0;
    pv_idle   = 1'b0;
    step(5);
    #1;
    if (!job_en) fail("sequencer gated during a job");
    pv_idle = 1'b1;
    step(3);
  endtask

  task automatic check_sleep_entry();
    int count;
    cfg.sleep_idle = 16'd5;
    cfg.sleep_en   = 1'b1;
    cycles_to_close(count);
    if (count > 7) fail($sformatf("light sleep after %0d cycles, SLEEP_IDLE 5", count));
    expect_state("light sleep", 1'b0, 1'b0);
    // Quiet count from a busy cycle: sleep exactly after five quiet ones
    arvalid = 1'b1;
    step();
    expect_state("woken by AR", 1'b1, 1'b0);
    pv_idle = 1'b0;
    arvalid = 1'b0;
    step(3);
    pv_idle = 1'b1;
    for (int k = 1; k <= 4; k++) begin
      step();
      expect_state($sformatf("after quiet cycle %0d awake", k), 1'b1, 1'b0);
    end
    step();
    expect_state("asleep after five quiet cycles", 1'b0, 1'b0);
    // Current still granted holds the block awake
    awvalid = 1'b1;
    step();
    awvalid = 1'b0;
    grant_units = 8'd4;
    step(20);
    expect_state("awake while units are held", 1'b1, 1'b0);
    grant_units = '0;
    scrub_idle  = 1'b0;
    step(20);
    expect_state("awake while the patrol is inside a line", 1'b1, 1'b0);
    scrub_idle = 1'b1;
    step(7);
    expect_state("asleep again", 1'b0, 1'b0);
    if (front_en || port_en || dec_en || job_en) fail("a gate open in light sleep");
    // AR while asleep reaches no gate until the port opens
    arvalid = 1'b1;
    #1;
    if (front_en) fail("front end clocked by an AR in sleep");
    step();
    arvalid = 1'b0;
    step(7);
    // A due patrol and a cleared SLEEP_EN both wake the block
    scrub_due = 1'b1;
    step();
    expect_state("woken by a due patrol", 1'b1, 1'b0);
    scrub_due = 1'b0;
    step(7);
    expect_state("asleep before SLEEP_EN falls", 1'b0, 1'b0);
    cfg.sleep_en = 1'b0;
    step();
    expect_state("woken by SLEEP_EN clear", 1'b1, 1'b0);
    step(20);
    expect_state("no sleep with SLEEP_EN clear", 1'b1, 1'b0);
  endtask

  task automatic check_power_down();
    int low_cycles;
    cfg.timing.t_pwrup = 8'd10;
    cfg.pd_en = 1'b1;
    cfg.sleep_en = 1'b1;
    step(7);
    expect_state("powered down", 1'b0, 1'b1);
    if (mp_usable) fail("macro usable while powered down");
    // Wake with the macro slow to come ready
    mac_ready = 1'b0;
    arvalid   = 1'b1;
    step();
    expect_state("power-down released", 1'b0, 1'b0);
    low_cycles = 1;
    while (!host_open && low_cycles < 100) begin
      if (low_cycles == 14) mac_ready = 1'b1;
      step();
      #4;
      low_cycles++;
    end
    if (low_cycles != 15) fail($sformatf("awake in counted cycle %0d, expected 15", low_cycles));
    // With the macro ready at once, T_PWRUP + 1 cycles after the fall
    arvalid = 1'b0;
    step(7);
    expect_state("powered down again", 1'b0, 1'b1);
    awvalid = 1'b1;
    step();
    low_cycles = 1;
    #4;
    while (!host_open && low_cycles < 100) begin
      if (mp_usable) fail("macro usable before the power-up wait ends");
      step();
      #4;
      low_cycles++;
    end
    // The fall is in the first counted cycle, so Run starts T_PWRUP + 1 cycles after it
    if (low_cycles != 12) fail($sformatf("awake in counted cycle %0d, expected 12", low_cycles));
    awvalid   = 1'b0;
    // PD_EN set in light sleep, then cleared in power-down
    cfg.pd_en = 1'b0;
    step(7);
    expect_state("light sleep", 1'b0, 1'b0);
    cfg.pd_en = 1'b1;
    step();
    expect_state("power-down from light sleep", 1'b0, 1'b1);
    cfg.pd_en = 1'b0;
    step();
    expect_state("PD_EN clear releases the macro", 1'b0, 1'b0);
    step(11);
    expect_state("awake after PD_EN clear", 1'b1, 1'b0);
    // Reset in power-down
    cfg.pd_en = 1'b1;
    step(8);
    expect_state("powered down before reset", 1'b0, 1'b1);
    rst_n = 1'b0;
    #1;
    if (power_down !== 1'b0 || host_open !== 1'b1) fail("reset in power-down");
    step(2);
    rst_n = 1'b1;
    cfg.sleep_en = 1'b0;
    cfg.pd_en = 1'b0;
  endtask

  // Edges after a reset release until the macro is usable
  task automatic edges_to_usable(output int edges, input int ready_edge);
    edges = 0;
    while (mp_usable !== 1'b1 && edges < 1000) begin
      @(posedge clk);
      #1;
      edges++;
      if (edges == ready_edge) mac_ready = 1'b1;
      if (edges == 10 && port_en) fail("macro port clocked during the power-up wait");
    end
  endtask

  task automatic check_reset_wait();
    int edges;
    cfg.timing.t_pwrup = 8'd16;
    // Macro ready at once: usable after the edge that ends cycle T_PWRUP
    mac_ready = 1'b1;
    rst_n = 1'b0;
    step(2);
    rst_n = 1'b1;
    if (mp_usable) fail("macro usable right after reset");
    edges_to_usable(edges, 0);
    if (edges != 17) fail($sformatf("usable %0d edges after reset, expected 17", edges));
    // Macro slow to come ready: usable on the first edge that sees mac_ready
    mac_ready = 1'b0;
    rst_n = 1'b0;
    step(2);
    rst_n = 1'b1;
    edges_to_usable(edges, 24);
    if (edges != 25) fail($sformatf("usable %0d edges after reset, expected 25", edges));
    step(3);
  endtask

  // Two banks: a wake-up and the wait after reset end only in a cycle with both ready bits high
  task automatic check_two_banks();
    int count;
    cfg.timing.t_pwrup = 8'd4;
    cfg.pd_en = 1'b1;
    cfg.sleep_en = 1'b1;
    step(8);
    if (power_down2 !== 2'b11) fail("two banks: not both banks powered down");
    pair_split = 1'b1;
    ready_pair = 2'b00;
    arvalid = 1'b1;
    step();
    arvalid = 1'b0;
    #4;
    if (power_down2 !== 2'b00) fail("two banks: not both banks released together");
    // Each bank ready in turn, never both in one cycle
    for (int k = 0; k < 20; k++) begin
      ready_pair = (k % 2 == 0) ? 2'b01 : 2'b10;
      step();
      #4;
      if (host_open2 || mp_usable2) fail("two banks: awake with one bank ready");
    end
    ready_pair = 2'b11;
    count = 0;
    while (!host_open2 && count < 10) begin
      step();
      #4;
      count++;
    end
    if (count != 1) fail($sformatf("two banks: awake %0d cycles after both ready, expected 1",
                                   count));
    if (!mp_usable2) fail("two banks: not usable after the wake-up");
    // Reset wait with one bank late
    cfg.sleep_en = 1'b0;
    cfg.pd_en = 1'b0;
    ready_pair = 2'b01;
    rst_n = 1'b0;
    step(2);
    rst_n = 1'b1;
    count = 0;
    while (mp_usable2 !== 1'b1 && count < 100) begin
      @(posedge clk);
      #1;
      count++;
      if (count == 30) ready_pair = 2'b11;
    end
    if (count != 31) fail($sformatf("two banks: usable %0d edges after reset, expected 31", count));
    if (mp_usable !== 1'b1) fail("one bank: not usable after reset");
    pair_split = 1'b0;
    step(3);
  endtask

  initial begin
    cfg.sleep_idle = 16'd256;
    cfg.timing.t_pwrup = 8'd16;
    step(3);
    rst_n = 1'b1;
    #1;
    if (!(front_en && port_en && dec_en && job_en)) fail("gates closed right after reset");
    step(3);
    check_gates();
    check_sleep_entry();
    check_power_down();
    check_reset_wait();
    check_two_banks();
    step(5);
    errors += mirror_errors;
    if (split_cycles == 0) fail("two banks: ready bits never driven apart");
    if (errors != 0) begin
      $fatal(1, "FAIL tb_pwr: %0d errors", errors);
    end else begin
      $display("PASS tb_pwr: %0d cycles", cycle);
      $finish;
    end
  end

  initial begin
    #1ms;
    $fatal(1, "FAIL tb_pwr: time-out");
  end

endmodule
