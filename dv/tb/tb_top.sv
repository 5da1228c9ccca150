// Top-level testbench: two controllers with their own macros and resets, one current budget
`timescale 1ns / 1ps

module tb_top;
  import lzf_pkg::*;
  import tb_top_pkg::*;
  import lzf_txn_model_pkg::*;
  import lzf_ref_codec_pkg::*;
  import lzf_axi_bfm_pkg::*;
  import lzf_apb_bfm_pkg::*;

  localparam int INSTANCES = 2;
  localparam real CLK_PERIOD = 12.5;

  // Register byte addresses
  localparam int REG_ID = 'h000;
  localparam int REG_CTRL = 'h004;
  localparam int REG_STATUS = 'h008;
  localparam int REG_IRQ_STATUS = 'h00c;
  localparam int REG_IRQ_ENABLE = 'h010;
  localparam int REG_MAP_SEQ = 'h014;
  localparam int REG_MAP_ACK = 'h018;
  localparam int REG_TIMING0 = 'h020;
  localparam int REG_TIMING1 = 'h024;
  localparam int REG_CUR_WEIGHT = 'h02c;
  localparam int REG_LADDER_STEPS = 'h064;
  localparam int REG_LADDER0 = 'h0c0;
  localparam int REG_CNT_CORR_ODD = 'h400;
  localparam int REG_LOG_STATUS = 'h410;
  localparam int REG_LOG_POP = 'h414;
  localparam int REG_WEAR = 'h034;
  localparam int REG_ARB = 'h030;
  localparam int REG_START = 'h100;
  localparam int REG_GAP = 'h104;
  localparam int REG_SPARE_PTR = 'h108;
  localparam int REG_REWRITE = 'h10c;
  localparam int REG_REGION0 = 'h180;
  localparam int REG_RETIRE0 = 'h200;

  localparam int CTRL_HOST_EN = 'h1;
  localparam int CTRL_MAP_SYNC = 'h2;
  localparam int CTRL_SCRUB_PAUSE = 'h4;

  // Reset values of the read and verify references
  localparam ref_set_t READ_REFS = '{r2: 6'd40, r1: 6'd22, r0: 6'd17};

  logic clk = 1'b0;
  logic [INSTANCES-1:0] rst_n;
  logic mac_rst_n;

  always #(CLK_PERIOD / 2) clk = ~clk;

  // Current port
  units_t [INSTANCES-1:0] cur_req_units;
  units_t [INSTANCES-1:0] cur_req_min;
  units_t [INSTANCES-1:0] cur_grant_units;
  logic [INSTANCES-1:0][31:0] units_in_flight;
  int unsigned budget_units = 200;

  // Macro pins
  logic mac_cmd_valid[INSTANCES];
  macro_op_e mac_cmd_op[INSTANCES];
  row_t mac_cmd_row[INSTANCES];
  ref_set_t mac_cmd_refs[INSTANCES];
  pulse_kind_e mac_cmd_kind[INSTANCES];
  cell_mask_t mac_cmd_mask[INSTANCES];
  logic mac_pulse_en[INSTANCES];
  levels_t mac_levels[INSTANCES];
  logic mac_power_down[INSTANCES];
  logic mac_ready[INSTANCES];
  logic irq[INSTANCES];

  longint unsigned no_beats[$];
  bit [7:0] no_strobes[$];

  virtual lzf_axi_if axi_vif[INSTANCES];
  virtual lzf_apb_if apb_vif[INSTANCES];

  for (genvar i = 0; i < INSTANCES; i++) begin : g_inst
    lzf_axi_if axi_bus (.clk(clk));
    lzf_apb_if apb_bus (.clk(clk));

    assign axi_bus.rst_n = rst_n[i];

    initial begin
      axi_vif[i] = axi_bus;
      apb_vif[i] = apb_bus;
    end

    lzf_pcmc u_dut (
        .clk            (clk),
        .rst_n          (rst_n[i]),
        .s_axi_awid     (axi_bus.awid),
        .s_axi_awaddr   (axi_bus.awaddr),
        .s_axi_awlen    (axi_bus.awlen),
        .s_axi_awsize   (axi_bus.awsize),
        .s_axi_awburst  (axi_bus.awburst),
        .s_axi_awlock   (axi_bus.awlock),
        .s_axi_awcache  (axi_bus.awcache),
        .s_axi_awprot   (axi_bus.awprot),
        .s_axi_awvalid  (axi_bus.awvalid),
        .s_axi_awready  (axi_bus.awready),
        .s_axi_wdata    (axi_bus.wdata),
        .s_axi_wstrb    (axi_bus.wstrb),
        .s_axi_wlast    (axi_bus.wlast),
        .s_axi_wvalid   (axi_bus.wvalid),
        .s_axi_wready   (axi_bus.wready),
        .s_axi_bid      (axi_bus.bid),
        .s_axi_bresp    (axi_bus.bresp),
        .s_axi_bvalid   (axi_bus.bvalid),
        .s_axi_bready   (axi_bus.bready),
        .s_axi_arid     (axi_bus.arid),
        .s_axi_araddr   (axi_bus.araddr),
        .s_axi_arlen    (axi_bus.arlen),
        .s_axi_arsize   (axi_bus.arsize),
        .s_axi_arburst  (axi_bus.arburst),
        .s_axi_arlock   (axi_bus.arlock),
        .s_axi_arcache  (axi_bus.arcache),
        .s_axi_arprot   (axi_bus.arprot),
        .s_axi_arvalid  (axi_bus.arvalid),
        .s_axi_arready  (axi_bus.arready),
        .s_axi_rid      (axi_bus.rid),
        .s_axi_rdata    (axi_bus.rdata),
        .s_axi_rresp    (axi_bus.rresp),
        .s_axi_rlast    (axi_bus.rlast),
        .s_axi_rvalid   (axi_bus.rvalid),
        .s_axi_rready   (axi_bus.rready),
        .psel           (apb_bus.psel),
        .penable        (apb_bus.penable),
        .pwrite         (apb_bus.pwrite),
        .paddr          (apb_bus.paddr),
        .pwdata         (apb_bus.pwdata),
        .pstrb          (apb_bus.pstrb),
        .pprot          (apb_bus.pprot),
        .prdata         (apb_bus.prdata),
        .pready         (apb_bus.pready),
        .pslverr        (apb_bus.pslverr),
        .irq            (irq[i]),
        .cur_req_units  (cur_req_units[i]),
        .cur_req_min    (cur_req_min[i]),
        .cur_grant_units(cur_grant_units[i]),
        .mac_cmd_valid  (mac_cmd_valid[i]),
        .mac_cmd_op     (mac_cmd_op[i]),
        .mac_cmd_row    (mac_cmd_row[i]),
        .mac_cmd_refs   (mac_cmd_refs[i]),
        .mac_cmd_kind   (mac_cmd_kind[i]),
        .mac_cmd_mask   (mac_cmd_mask[i]),
        .mac_pulse_en   (mac_pulse_en[i]),
        .mac_levels     (mac_levels[i]),
        .mac_power_down (mac_power_down[i]),
        .mac_ready      (mac_ready[i])
    );

    lzf_macro_model #(
        .SEED(1 + i),
        .NAME(i == 0 ? "macro0" : "macro1")
    ) u_macro (
        .clk                (clk),
        .rst_n              (mac_rst_n),
        .mac_cmd_valid      (mac_cmd_valid[i]),
        .mac_cmd_op         (mac_cmd_op[i]),
        .mac_cmd_row        (mac_cmd_row[i]),
        .mac_cmd_refs       (mac_cmd_refs[i]),
        .mac_cmd_kind       (mac_cmd_kind[i]),
        .mac_cmd_mask       (mac_cmd_mask[i]),
        .mac_pulse_en       (mac_pulse_en[i]),
        .mac_levels         (mac_levels[i]),
        .mac_power_down     (mac_power_down[i]),
        .mac_ready          (mac_ready[i]),
        .mac_units_in_flight(units_in_flight[i])
    );
  end

  lzf_budget_model #(
      .CONTROLLERS(INSTANCES),
      .BUDGET     (200)
  ) u_budget (
      .clk            (clk),
      .rst_n          (mac_rst_n),
      .cur_req_units  (cur_req_units),
      .cur_req_min    (cur_req_min),
      .cur_grant_units(cur_grant_units),
      .units_in_flight(units_in_flight)
  );

  function automatic void set_budget(input int unsigned units);
    budget_units = units;
    u_budget.set_budget(units);
  endfunction

  lzf_axi_master axi[INSTANCES];
  lzf_apb_master apb[INSTANCES];

  string test_name;
  int unsigned seed = 1;
  longint unsigned cycle;
  longint unsigned timeout_cycles = 3_000_000;
  int t_sense = 8;
  bit scan_enable = 1'b1;
  bit stuck_injected[INSTANCES];

  // Monitors

  // Macro command counts: senses with the read references (host and fill
  // reads) and every command
  int unsigned read_senses[INSTANCES];
  int unsigned all_commands[INSTANCES];
  int unsigned pulse_commands[INSTANCES];
  int last_pulse_row[INSTANCES];
  longint unsigned last_pulse_cycle[INSTANCES];
  pulse_kind_e last_pulse_kind[INSTANCES];
  int watch_row[INSTANCES] = '{-1, -1};
  int unsigned watch_row_senses[INSTANCES];
  int unsigned row_senses[INSTANCES][int];
  int unsigned row_pulses[INSTANCES][int];
  ref_set_t watch_row_refs[INSTANCES][$];
  int unsigned pulse_units[INSTANCES];
  int unsigned weights[INSTANCES][3];
  longint unsigned current_peak;
  longint unsigned last_activity[INSTANCES];

  always @(posedge clk) cycle <= cycle + 1;

  bit trace;
  initial trace = $test$plusargs("TRACE");

  for (genvar i = 0; i < INSTANCES; i++) begin : g_mon
    always @(posedge clk) begin
      if (mac_cmd_valid[i] === 1'b1) begin
        if (trace) begin
          $display("%0d: instance %0d macro %s row %0d refs %0d/%0d/%0d kind %0d cells %0d", cycle, i,
                   mac_cmd_op[i] == MOP_SENSE ? "sense" : "pulse", mac_cmd_row[i],
                   mac_cmd_refs[i].r2, mac_cmd_refs[i].r1, mac_cmd_refs[i].r0, mac_cmd_kind[i],
                   $countones(mac_cmd_mask[i]));
        end
        all_commands[i]++;
        if (mac_cmd_op[i] == MOP_SENSE) begin
          if (mac_cmd_refs[i] == READ_REFS) read_senses[i]++;
          if (mac_cmd_refs[i] == READ_REFS && int'(mac_cmd_row[i]) == watch_row[i]) begin
            watch_row_senses[i]++;
          end
          if (int'(mac_cmd_row[i]) == watch_row[i]) watch_row_refs[i].push_back(mac_cmd_refs[i]);
          if (row_senses[i].exists(int'(mac_cmd_row[i]))) row_senses[i][int'(mac_cmd_row[i])]++;
          else row_senses[i][int'(mac_cmd_row[i])] = 1;
        end else begin
          pulse_commands[i]++;
          if (row_pulses[i].exists(int'(mac_cmd_row[i]))) row_pulses[i][int'(mac_cmd_row[i])]++;
          else row_pulses[i][int'(mac_cmd_row[i])] = 1;
          last_pulse_row[i] <= int'(mac_cmd_row[i]);
          last_pulse_cycle[i] <= cycle;
          last_pulse_kind[i] <= mac_cmd_kind[i];
          pulse_units[i] <= $countones(mac_cmd_mask[i]) * weights[i][mac_cmd_kind[i]];
        end
      end
    end

    // Nothing is accepted or driven while the controller is in reset
    always @(posedge clk) begin
      if (rst_n[i] !== 1'b1 && cycle > 0) begin
        if (g_inst[i].axi_bus.awready !== 1'b0 || g_inst[i].axi_bus.wready !== 1'b0 ||
            g_inst[i].axi_bus.arready !== 1'b0) begin
          report_error($sformatf("instance %0d: AXI ready high in reset", i));
        end
        if (g_inst[i].apb_bus.pready !== 1'b0) begin
          report_error($sformatf("instance %0d: PREADY high in reset", i));
        end
        if (mac_pulse_en[i] !== 1'b0 || cur_req_units[i] !== '0 || cur_req_min[i] !== '0 ||
            mac_cmd_valid[i] !== 1'b0 || mac_power_down[i] !== 1'b0 || irq[i] !== 1'b0) begin
          report_error($sformatf("instance %0d: pulse, request, command, power-down or irq in reset",
                                 i));
        end
      end
    end

    // The block leaves reset at the second edge after the release and its
    // readies rise no earlier than the edge after that
    int unsigned edges_since_release;
    always @(posedge clk) begin
      if (rst_n[i] !== 1'b1) edges_since_release = 0;
      else if (edges_since_release < 8) edges_since_release++;
      if (cycle > 0 && edges_since_release >= 1 && edges_since_release <= 3) begin
        if (g_inst[i].axi_bus.awready !== 1'b0 || g_inst[i].axi_bus.wready !== 1'b0 ||
            g_inst[i].axi_bus.arready !== 1'b0 || g_inst[i].apb_bus.pready !== 1'b0) begin
          report_error($sformatf("instance %0d: a ready is high %0d edges after the reset release", i,
                                 edges_since_release));
        end
      end
    end

    // PRDATA is zero outside read accesses
    always @(posedge clk) begin
      if (rst_n[i] === 1'b1 && g_inst[i].apb_bus.prdata !== '0 &&
          !(g_inst[i].apb_bus.psel && g_inst[i].apb_bus.penable && !g_inst[i].apb_bus.pwrite)) begin
        report_error($sformatf("instance %0d: PRDATA 0x%08x outside a read access", i,
                               g_inst[i].apb_bus.prdata));
      end
    end

    // Last cycle with any port activity: an AXI or APB transfer, a macro
    // command or a busy macro, current requested
    always @(posedge clk) begin
      if (g_inst[i].axi_bus.awvalid === 1'b1 || g_inst[i].axi_bus.wvalid === 1'b1 ||
          g_inst[i].axi_bus.arvalid === 1'b1 || g_inst[i].axi_bus.rvalid === 1'b1 ||
          g_inst[i].axi_bus.bvalid === 1'b1 || g_inst[i].apb_bus.psel === 1'b1 ||
          mac_cmd_valid[i] === 1'b1 || mac_ready[i] !== 1'b1 || mac_pulse_en[i] === 1'b1 ||
          cur_req_units[i] !== '0 || rst_n[i] !== 1'b1) begin
        last_activity[i] <= cycle;
      end
    end

    // Current port changes, traced
    units_t traced_request;
    units_t traced_minimum;
    units_t traced_grant;
    always @(posedge clk) begin
      if (trace && {cur_req_units[i], cur_req_min[i], cur_grant_units[i]} !==
                   {traced_request, traced_minimum, traced_grant}) begin
        $display("%0d: instance %0d current request %0d minimum %0d grant %0d", cycle, i,
                 cur_req_units[i], cur_req_min[i], cur_grant_units[i]);
      end
      traced_request <= cur_req_units[i];
      traced_minimum <= cur_req_min[i];
      traced_grant <= cur_grant_units[i];
    end

    // Units in flight never above the grant
    always @(posedge clk) begin
      if (rst_n[i] === 1'b1 && mac_pulse_en[i] === 1'b1 && pulse_units[i] > cur_grant_units[i]) begin
        report_error($sformatf("instance %0d: %0d units in flight with a grant of %0d", i,
                               pulse_units[i], cur_grant_units[i]));
      end
    end

    // A reset clears pulse enable and request at once. The power-on reset is
    // left out: from a random start the synchronized reset may already be
    // low, and the flops then clear only at the first clock edge.
    always @(negedge rst_n[i]) begin
      if (mac_pulse_en[i] === 1'b1) cover_hit("reset.in_pulse");
      #1ps;
      if (cycle > 0 && (mac_pulse_en[i] !== 1'b0 || cur_req_units[i] !== '0)) begin
        report_error($sformatf("instance %0d: pulse enable or request still high after reset", i));
      end
    end
  end

  // Total current in flight never above the budget
  always @(posedge clk) begin
    int unsigned total;
    for (int i = 0; i < INSTANCES; i++) begin
      if (cur_req_units[i] != 0 && cur_grant_units[i] == 0) cover_hit("current.request_waits");
      if (cur_grant_units[i] != 0 && cur_grant_units[i] == cur_req_min[i] &&
          cur_grant_units[i] < cur_req_units[i]) begin
        cover_hit("current.grant_at_minimum");
      end
    end
    if (mac_pulse_en[0] === 1'b1 && mac_pulse_en[1] === 1'b1) cover_hit("current.both_pulsing");
    total = 0;
    for (int i = 0; i < INSTANCES; i++) begin
      if (mac_pulse_en[i] === 1'b1) total += pulse_units[i];
    end
    if (total > current_peak) current_peak = total;
    if (total > budget_units) begin
      report_error($sformatf("%0d units in flight over a budget of %0d", total, budget_units));
    end
  end

  // Timeout
  always @(posedge clk) begin
    if (cycle == timeout_cycles) begin
      report_error($sformatf("test %s timed out after %0d cycles", test_name, cycle));
      finish_test();
    end
  end

  // Environment tasks

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic void load_weights(input int inst);
    int value;
    int mask;
    void'(lzf_txn_apb_read(inst, REG_CUR_WEIGHT, value, mask));
    weights[inst][PK_RESET] = value & 'hff;
    weights[inst][PK_SET] = (value >> 8) & 'hff;
    weights[inst][PK_PSET] = (value >> 16) & 'hff;
  endfunction

  task automatic write_reg(input int inst, input int addr, input int value);
    apb[inst].write(addr, value);
    if (addr == REG_CUR_WEIGHT) load_weights(inst);
  endtask

  task automatic read_reg(input int inst, input int addr, output int value);
    apb[inst].read(addr, value);
  endtask

  // Bring-up as software does it: no gap moves during a test unless asked
  int gap_interval[INSTANCES] = '{'hffff, 'hffff};
  bit map_sync[INSTANCES];

  task automatic bring_up(input int inst);
    int value;
    read_reg(inst, REG_ID, value);
    write_reg(inst, REG_WEAR, gap_interval[inst]);
    host_enable(inst, 1'b1);
  endtask

  task automatic host_enable(input int inst, input bit on);
    write_reg(inst, REG_CTRL, (on ? CTRL_HOST_EN : 0) | (map_sync[inst] ? CTRL_MAP_SYNC : 0) |
              CTRL_SCRUB_PAUSE);
  endtask

  task automatic wait_quiet(input int inst, input int limit = 100000);
    int value;
    int polls = 0;
    axi[inst].wait_idle(limit);
    do begin
      read_reg(inst, REG_STATUS, value);
      polls++;
    end while ((value & 1) != 0 && polls < limit / 4);
    if ((value & 1) != 0) report_error($sformatf("instance %0d: STATUS.BUSY stays set", inst));
  endtask

  // Map registers, saved and restored as software does across a reset
  typedef int map_copy_t[int];
  map_copy_t saved_map[INSTANCES];

  task automatic save_map(input int inst);
    int value;
    int addr;
    saved_map[inst].delete();
    read_reg(inst, REG_MAP_SEQ, value);
    if (value != 0) lzf_txn_map_hw_changed(inst);
    for (addr = REG_START; addr <= REG_REWRITE; addr += 4) begin
      read_reg(inst, addr, value);
      saved_map[inst][addr] = value;
    end
    for (int k = 0; k < 32; k++) begin
      read_reg(inst, REG_REGION0 + 4 * k, value);
      saved_map[inst][REG_REGION0+4*k] = value;
    end
    for (int k = 0; k < 64; k++) begin
      read_reg(inst, REG_RETIRE0 + 4 * k, value);
      saved_map[inst][REG_RETIRE0+4*k] = value;
    end
    if (saved_map[inst].first(addr)) begin
      do lzf_txn_map_adopt(inst, addr, saved_map[inst][addr]); while (saved_map[inst].next(addr));
    end
  endtask

  task automatic restore_map(input int inst);
    int addr;
    if (saved_map[inst].first(addr)) begin
      do begin
        if (saved_map[inst][addr] != 0 || addr == REG_GAP) write_reg(inst, addr, saved_map[inst][addr]);
      end while (saved_map[inst].next(addr));
    end
  endtask

  // Backdoor access to the arrays

  function automatic levels_t mac_peek(input int inst, input int row);
    if (inst == 0) return g_inst[0].u_macro.peek_row(row, READ_REFS);
    return g_inst[1].u_macro.peek_row(row, READ_REFS);
  endfunction

  function automatic void mac_poke(input int inst, input int row, input levels_t levels);
    if (inst == 0) g_inst[0].u_macro.load_row(row, levels);
    else g_inst[1].u_macro.load_row(row, levels);
  endfunction

  function automatic int line_row(input int inst, input int la);
    int row;
    int region;
    int fmt;
    void'(lzf_txn_translate(inst, la, row, region, fmt));
    return row;
  endfunction

  function automatic int line_fmt(input int inst, input int la);
    int row;
    int region;
    int fmt;
    void'(lzf_txn_translate(inst, la, row, region, fmt));
    return fmt;
  endfunction

  function automatic line_t random_line();
    line_t data;
    for (int k = 0; k < LINE_BITS / 32; k++) data[32*k+:32] = $urandom;
    return data;
  endfunction

  // Store a line through the reference encoder, as if it had been programmed
  function automatic void preload_line(input int inst, input int la, input line_t data);
    levels_t levels;
    lzf_ref_encode(data, 8'h00, 1'(line_fmt(inst, la)), levels);
    mac_poke(inst, line_row(inst, la), levels);
    lzf_txn_preload(inst, la, data, line_fmt(inst, la), now_ps());
  endfunction

  // Flip the odd bit (level[1] and level[0] both change) or the even bit
  // (level[0]) of a few data cells of a line's row
  function automatic void damage_line(input int inst, input int la, input int odd_cells,
                                      input int even_cells);
    levels_t levels;
    int row = line_row(inst, la);
    int cell_index;
    int used[int];
    levels = mac_peek(inst, row);
    for (int k = 0; k < odd_cells + even_cells; k++) begin
      do cell_index = $urandom % DATA_CELLS; while (used.exists(cell_index));
      used[cell_index] = 1;
      if (k < odd_cells) levels[2*cell_index+:2] = ~levels[2*cell_index+:2];
      else levels[2*cell_index] = ~levels[2*cell_index];
    end
    mac_poke(inst, row, levels);
  endfunction

  // Full-line write and read helpers
  function automatic lzf_axi_txn write_line(input int inst, input int id, input int la,
                                            input line_t data);
    longint unsigned beats[$];
    bit [7:0] strobes[$];
    for (int beat = 0; beat < BEATS; beat++) begin
      beats.push_back(data[64*beat+:64]);
      strobes.push_back(8'hff);
    end
    return axi[inst].write(id, la * 64, 7, 3, BURST_INCR, beats, strobes);
  endfunction

  function automatic lzf_axi_txn read_line(input int inst, input int id, input int la);
    return axi[inst].read(id, la * 64, 7, 3, BURST_INCR);
  endfunction

  function automatic lzf_axi_txn random_write(input int inst, input int id, input int la,
                                              input bit full);
    int addr;
    int len;
    int size;
    int burst;
    longint unsigned beats[$];
    bit [7:0] strobes[$];
    lzf_axi_master::random_burst(la, full, addr, len, size, burst);
    lzf_axi_master::random_strobes(addr, len, size, burst, !full && ($urandom % 4 == 0), strobes);
    return axi[inst].write(id, addr, len, size, burst, beats, strobes);
  endfunction

  function automatic lzf_axi_txn random_read(input int inst, input int id, input int la,
                                             input bit full);
    int addr;
    int len;
    int size;
    int burst;
    lzf_axi_master::random_burst(la, full, addr, len, size, burst);
    return axi[inst].read(id, addr, len, size, burst);
  endfunction

  // End-of-test scan: every line the test touched decodes at its translated
  // row to the expected data, and no two lines share a row
  task automatic scan_arrays();
    int value;
    int la;
    int row;
    int region;
    int fmt;
    int state;
    int lines;
    int odd_status;
    int even_status;
    int even_bits;
    bit decoded_fmt;
    bit [7:0] flags;
    bit [511:0] expected;
    bit [63:0] known;
    bit [511:0] data;
    levels_t levels;
    int owner[int];
    for (int inst = 0; inst < INSTANCES; inst++) begin
      read_reg(inst, REG_MAP_SEQ, value);
      if (value != 0) begin
        $display("instance %0d: %0d map changes by hardware, scanning through the live map", inst,
                 value);
        lzf_txn_map_hw_changed(inst);
        save_map(inst);
      end
      owner.delete();
      lines = 0;
      la = lzf_txn_next_line(inst, -1);
      while (la >= 0) begin
        state = lzf_txn_line_expect(inst, la, expected, known, fmt);
        void'(lzf_txn_translate(inst, la, row, region, fmt));
        if (owner.exists(row)) begin
          report_error($sformatf("instance %0d: lines 0x%04x and 0x%04x share row %0d", inst,
                                 owner[row], la, row));
        end
        owner[row] = la;
        if (state == LINE_KNOWN) begin
          levels = mac_peek(inst, row);
          lzf_ref_decode(levels, 1'(fmt), data, odd_status, even_status, even_bits, decoded_fmt,
                         flags);
          lines++;
          if (odd_status == REF_UNCORR || even_status == REF_UNCORR) begin
            report_error($sformatf("instance %0d: line 0x%04x at row %0d is uncorrectable (%0d/%0d)",
                                   inst, la, row, odd_status, even_status));
          end else begin
            for (int k = 0; k < LINE_BYTES; k++) begin
              if (known[k] && data[8*k+:8] != expected[8*k+:8]) begin
                report_error($sformatf(
                             "instance %0d: line 0x%04x at row %0d byte %0d is 0x%02x, expected 0x%02x",
                             inst, la, row, k, data[8*k+:8], expected[8*k+:8]));
                break;
              end
            end
            if (int'(decoded_fmt) != fmt) begin
              report_error($sformatf("instance %0d: line 0x%04x stored with format %0d, region has %0d",
                                     inst, la, decoded_fmt, fmt));
            end
            if (flags != 0 && !stuck_injected[inst]) begin
              report_error($sformatf("instance %0d: line 0x%04x stored with flags 0x%02x", inst, la,
                                     flags));
            end
            flip_scan_check(inst, la, row, fmt, expected, known, flags);
          end
        end
        la = lzf_txn_next_line(inst, la);
      end
      $display("instance %0d: scanned %0d lines", inst, lines);
    end
  endtask

  // Map scan during a test: the model's map is a bijection (checked over
  // every logical line), and every line the test touched decodes at its row
  // to its expected data. The caller keeps the model's map equal to the
  // block's, by prediction or by adopting the live registers.
  task automatic scan_map(input int inst, input string what);
    int la;
    int row;
    int region;
    int fmt;
    int state;
    int odd_status;
    int even_status;
    int even_bits;
    bit decoded_fmt;
    bit [7:0] flags;
    bit [511:0] expected;
    bit [63:0] known;
    bit [511:0] data;
    if (lzf_txn_map_check(inst) != 0) begin
      report_error($sformatf("instance %0d: %s: map is not a bijection: %s", inst, what,
                             lzf_txn_message()));
    end
    la = lzf_txn_next_line(inst, -1);
    while (la >= 0) begin
      state = lzf_txn_line_expect(inst, la, expected, known, fmt);
      void'(lzf_txn_translate(inst, la, row, region, fmt));
      if (state == LINE_KNOWN) begin
        lzf_ref_decode(mac_peek(inst, row), 1'(fmt), data, odd_status, even_status, even_bits,
                       decoded_fmt, flags);
        if (odd_status == REF_UNCORR || even_status == REF_UNCORR) begin
          report_error($sformatf("instance %0d: %s: line 0x%04x at row %0d is uncorrectable", inst,
                                 what, la, row));
        end else begin
          for (int k = 0; k < LINE_BYTES; k++) begin
            if (known[k] && data[8*k+:8] != expected[8*k+:8]) begin
              report_error($sformatf("instance %0d: %s: line 0x%04x at row %0d byte %0d is 0x%02x, expected 0x%02x",
                                     inst, what, la, row, k, data[8*k+:8], expected[8*k+:8]));
              break;
            end
          end
        end
      end
      la = lzf_txn_next_line(inst, la);
    end
  endtask

  // Every test is a class of its own whose run method calls the test's task, and the main process
  // runs the one that +TEST names. Verilator inlines every task into its caller, so a dispatch
  // that called the tasks directly would put every test into one generated function, which took
  // over half an hour to build. A method is compiled on its own.
  virtual class lzf_top_test;
    pure virtual task run();
  endclass

  lzf_top_test top_tests[string];

`define LZF_TOP_TEST(NAME, CALL) \
  class lzf_top_test_``NAME extends lzf_top_test; \
    virtual task run(); \
      CALL; \
    endtask \
  endclass \
  initial begin \
    lzf_top_test_``NAME test = new; \
    top_tests[`"NAME`"] = test; \
  end

  `include "tb_top_tests.svh"
  `include "tb_top_tests_flip.svh"
  `include "tb_top_tests_maint.svh"
  `include "tb_top_tests_power.svh"
  `include "tb_top_tests_retry.svh"
  `include "tb_top_tests_corner.svh"
  `include "tb_top_tests_cov.svh"
  `include "tb_top_tests_mut.svh"
  `include "tb_top_tests_power2.svh"
  `include "tb_top_tests_retire.svh"
  `include "tb_top_tests_corner2.svh"
  `include "tb_top_tests_pause.svh"
  `include "tb_top_tests_pause2.svh"
  `include "tb_top_tests_pause3.svh"
  `include "tb_top_tests_pause4.svh"
  `include "tb_top_tests_slots.svh"
  `include "tb_top_tests_banks.svh"
  `include "tb_top_tests_banks2.svh"
`undef LZF_TOP_TEST

  task automatic finish_test();
    for (int k = 0; k < lzf_txn_cover(0); k++) cover_hit("read.byte_from_open_write");
    for (int k = 0; k < lzf_txn_cover(1); k++) cover_hit("read.during_write_to_line");
    cover_report();
    if (errors == 0) $display("PASS: %s seed %0d, %0d cycles", test_name, seed, cycle);
    else $display("FAIL: %s seed %0d, %0d error(s)", test_name, seed, errors);
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("TIMEOUT=%d", timeout_cycles));
    void'($urandom(seed));
    // Reset falls just after time zero, so that it acts on a random start too
    rst_n = '1;
    mac_rst_n = 1'b1;
    #1ps;
    rst_n = '0;
    mac_rst_n = 1'b0;
    lzf_txn_init();
    for (int i = 0; i < INSTANCES; i++) load_weights(i);

    #1ps;
    for (int i = 0; i < INSTANCES; i++) begin
      axi[i] = new(axi_vif[i], i);
      apb[i] = new(apb_vif[i], i);
      apb[i].idle();
      axi[i].start();
    end
    // A netlist turns an undriven AR field into an unknown ARREADY, because the ready decodes
    // the address before ARVALID. Netlist runs drive the request fields to zero until the first
    // request, as a real master drives some value.
    if ($test$plusargs("NETLIST")) begin
      for (int i = 0; i < INSTANCES; i++) begin
        axi_vif[i].awid <= '0;
        axi_vif[i].awaddr <= '0;
        axi_vif[i].awlen <= '0;
        axi_vif[i].awsize <= '0;
        axi_vif[i].awburst <= '0;
        axi_vif[i].awlock <= 1'b0;
        axi_vif[i].wdata <= '0;
        axi_vif[i].wstrb <= '0;
        axi_vif[i].wlast <= 1'b0;
        axi_vif[i].arid <= '0;
        axi_vif[i].araddr <= '0;
        axi_vif[i].arlen <= '0;
        axi_vif[i].arsize <= '0;
        axi_vif[i].arburst <= '0;
        axi_vif[i].arlock <= 1'b0;
      end
    end
    repeat (4) @(posedge clk);
    mac_rst_n <= 1'b1;
    rst_n <= '1;
    repeat (4) @(posedge clk);

    if (!top_tests.exists(test_name)) begin
      report_error($sformatf("unknown test %s", test_name));
      finish_test();
    end
    top_tests[test_name].run();

    for (int i = 0; i < INSTANCES; i++) wait_quiet(i);
    if (scan_enable) scan_arrays();
    for (int i = 0; i < INSTANCES; i++) begin
      $display("instance %0d: %0d reads (%0d SLVERR), %0d writes (%0d SLVERR), %0d senses, %0d pulses",
               i, axi[i].read_count, axi[i].slverr_reads, axi[i].write_count,
               axi[i].slverr_writes, all_commands[i] - pulse_commands[i], pulse_commands[i]);
    end
    finish_test();
  end

endmodule
