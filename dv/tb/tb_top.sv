// Top-level testbench: two controllers with their own macros and resets, one current budget
`timescale 1ns / 1ps

// The two-bank build defines LZF_BANKS as 2
module tb_top #(
`ifdef LZF_BANKS
    parameter int BANKS = `LZF_BANKS
`else
    parameter int BANKS = 1
`endif
);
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
  localparam int REG_VERSION = 'h01c;
  localparam int REG_START1 = 'h110;
  localparam int REG_GAP1 = 'h114;
  localparam int REG_SPARE_PTR1 = 'h118;
  localparam int ADDR_VERIFY_LO = 'h05c;
  localparam int ADDR_VERIFY_HI = 'h060;
  localparam int VERSION_DUAL_BANK = 1 << 16;

  // Rows of one bank of the two-bank macro, and of each macro model
  localparam int BANK_ROWS = 16417;
  localparam int BANK_LINES = 16384;
  localparam int MODEL_ROWS = (BANKS == 2) ? BANK_ROWS : int'(lzf_pkg::ROWS);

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

  // Macro pins by bank, bank 1 idle with one bank. The arrays above are bank 0.
  logic port_cmd_valid[INSTANCES][2];
  macro_op_e port_cmd_op[INSTANCES][2];
  row_t port_cmd_row[INSTANCES][2];
  ref_set_t port_cmd_refs[INSTANCES][2];
  pulse_kind_e port_cmd_kind[INSTANCES][2];
  cell_mask_t port_cmd_mask[INSTANCES][2];
  logic port_pulse_en[INSTANCES][2];
  levels_t port_levels[INSTANCES][2];
  logic port_power_down[INSTANCES][2];
  logic port_ready[INSTANCES][2];
  logic [31:0] port_units_in_flight[INSTANCES][2];

  longint unsigned no_beats[$];
  bit [7:0] no_strobes[$];

  virtual lzf_axi_if axi_vif[INSTANCES];
  virtual lzf_apb_if apb_vif[INSTANCES];

  for (genvar i = 0; i < INSTANCES; i++) begin : g_inst
    lzf_axi_if axi_bus (.clk(clk));
    lzf_apb_if apb_bus (.clk(clk));

    assign axi_bus.rst_n = rst_n[i];

    // Macro port of the controller, bank b at index b
    logic [BANKS-1:0] dut_cmd_valid;
    macro_op_e [BANKS-1:0] dut_cmd_op;
    row_t [BANKS-1:0] dut_cmd_row;
    ref_set_t [BANKS-1:0] dut_cmd_refs;
    pulse_kind_e [BANKS-1:0] dut_cmd_kind;
    cell_mask_t [BANKS-1:0] dut_cmd_mask;
    logic [BANKS-1:0] dut_pulse_en;
    levels_t [BANKS-1:0] dut_levels;
    logic [BANKS-1:0] dut_power_down;
    logic [BANKS-1:0] dut_ready;

    for (genvar b = 0; b < 2; b++) begin : g_port
      if (b < BANKS) begin : g_used
        assign port_cmd_valid[i][b] = dut_cmd_valid[b];
        assign port_cmd_op[i][b] = dut_cmd_op[b];
        assign port_cmd_row[i][b] = dut_cmd_row[b];
        assign port_cmd_refs[i][b] = dut_cmd_refs[b];
        assign port_cmd_kind[i][b] = dut_cmd_kind[b];
        assign port_cmd_mask[i][b] = dut_cmd_mask[b];
        assign port_pulse_en[i][b] = dut_pulse_en[b];
        assign port_power_down[i][b] = dut_power_down[b];
        assign dut_levels[b] = port_levels[i][b];
        assign dut_ready[b] = port_ready[i][b];
      end else begin : g_idle
        assign port_cmd_valid[i][b] = 1'b0;
        assign port_cmd_op[i][b] = MOP_SENSE;
        assign port_cmd_row[i][b] = '0;
        assign port_cmd_refs[i][b] = '0;
        assign port_cmd_kind[i][b] = PK_RESET;
        assign port_cmd_mask[i][b] = '0;
        assign port_pulse_en[i][b] = 1'b0;
        assign port_power_down[i][b] = 1'b0;
      end
    end

    assign mac_cmd_valid[i] = port_cmd_valid[i][0];
    assign mac_cmd_op[i] = port_cmd_op[i][0];
    assign mac_cmd_row[i] = port_cmd_row[i][0];
    assign mac_cmd_refs[i] = port_cmd_refs[i][0];
    assign mac_cmd_kind[i] = port_cmd_kind[i][0];
    assign mac_cmd_mask[i] = port_cmd_mask[i][0];
    assign mac_pulse_en[i] = port_pulse_en[i][0];
    assign mac_levels[i] = port_levels[i][0];
    assign mac_power_down[i] = port_power_down[i][0];
    assign mac_ready[i] = port_ready[i][0];
    assign units_in_flight[i] = port_units_in_flight[i][0] + port_units_in_flight[i][1];

    initial begin
      axi_vif[i] = axi_bus;
      apb_vif[i] = apb_bus;
    end

`ifdef LZF_NETLIST
    // A netlist is synthesized for one configuration and keeps no parameter
    lzf_pcmc u_dut (
`else
    lzf_pcmc #(
        .BANKS(BANKS)
    ) u_dut (
`endif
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
        .mac_cmd_valid  (dut_cmd_valid),
        .mac_cmd_op     (dut_cmd_op),
        .mac_cmd_row    (dut_cmd_row),
        .mac_cmd_refs   (dut_cmd_refs),
        .mac_cmd_kind   (dut_cmd_kind),
        .mac_cmd_mask   (dut_cmd_mask),
        .mac_pulse_en   (dut_pulse_en),
        .mac_levels     (dut_levels),
        .mac_power_down (dut_power_down),
        .mac_ready      (dut_ready)
    );

    // Bank 0, the whole macro with one bank
    lzf_macro_model #(
        .SEED(1 + i),
        .ROWS(MODEL_ROWS),
        .NAME(i == 0 ? "macro0" : "macro1")
    ) u_macro (
        .clk                (clk),
        .rst_n              (mac_rst_n),
        .mac_cmd_valid      (port_cmd_valid[i][0]),
        .mac_cmd_op         (port_cmd_op[i][0]),
        .mac_cmd_row        (port_cmd_row[i][0]),
        .mac_cmd_refs       (port_cmd_refs[i][0]),
        .mac_cmd_kind       (port_cmd_kind[i][0]),
        .mac_cmd_mask       (port_cmd_mask[i][0]),
        .mac_pulse_en       (port_pulse_en[i][0]),
        .mac_levels         (port_levels[i][0]),
        .mac_power_down     (port_power_down[i][0]),
        .mac_ready          (port_ready[i][0]),
        .mac_units_in_flight(port_units_in_flight[i][0])
    );

    // Bank 1, present in both builds so that the helpers can name it, idle with one bank
    lzf_macro_model #(
        .SEED(11 + i),
        .ROWS(BANK_ROWS),
        .NAME(i == 0 ? "macro0 bank 1" : "macro1 bank 1")
    ) u_macro1 (
        .clk                (clk),
        .rst_n              (mac_rst_n),
        .mac_cmd_valid      (port_cmd_valid[i][1]),
        .mac_cmd_op         (port_cmd_op[i][1]),
        .mac_cmd_row        (port_cmd_row[i][1]),
        .mac_cmd_refs       (port_cmd_refs[i][1]),
        .mac_cmd_kind       (port_cmd_kind[i][1]),
        .mac_cmd_mask       (port_cmd_mask[i][1]),
        .mac_pulse_en       (port_pulse_en[i][1]),
        .mac_levels         (port_levels[i][1]),
        .mac_power_down     (port_power_down[i][1]),
        .mac_ready          (port_ready[i][1]),
        .mac_units_in_flight(port_units_in_flight[i][1])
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

  // Per bank: commands taken, stream senses (not a verify sense), units of the last pulse
  int unsigned bank_senses[INSTANCES][2];
  int unsigned bank_pulses[INSTANCES][2];
  int unsigned bank_stream_senses[INSTANCES][2];
  int unsigned bank_pulse_units[INSTANCES][2];
  longint last_stream_sense[INSTANCES] = '{-1000, -1000};
  bit check_stream_spacing = (BANKS == 2);

  // Controller settings that the monitors need, kept by write_reg
  int sense_cycles[INSTANCES] = '{8, 8};
  ref_set_t verify_lo[INSTANCES] = '{2{'{r2: 6'd38, r1: 6'd21, r0: 6'd16}}};
  ref_set_t verify_hi[INSTANCES] = '{2{'{r2: 6'd42, r1: 6'd23, r0: 6'd18}}};

  // Command log: every command taken by a bank, while cmd_log_on is set
  typedef struct {
    longint unsigned cycle;
    int bank;
    bit pulse;
    int row;
    ref_set_t refs;
    pulse_kind_e kind;
    int cells;
    longint unsigned grant_waits;
  } port_cmd_t;
  port_cmd_t cmd_log[INSTANCES][$];
  bit cmd_log_on[INSTANCES];

  // Cycles in which current was requested and none granted, since the start
  longint unsigned grant_wait_cycles[INSTANCES];

  always @(posedge clk) cycle <= cycle + 1;

  bit trace;
  initial trace = $test$plusargs("TRACE");

  for (genvar i = 0; i < INSTANCES; i++) begin : g_mon
    // Rows are testbench rows (see tb_row), so with two banks row_senses and the watched row
    // tell the banks apart
    always @(posedge clk) begin
      int row;
      for (int b = 0; b < BANKS; b++) begin
        if (port_cmd_valid[i][b] === 1'b1) begin
          row = tb_row(b, int'(port_cmd_row[i][b]));
          if (trace) begin
            $display("%0d: instance %0d macro %s%s row %0d refs %0d/%0d/%0d kind %0d cells %0d",
                     cycle, i, port_cmd_op[i][b] == MOP_SENSE ? "sense" : "pulse",
                     BANKS == 2 ? $sformatf(" bank %0d", b) : "", port_cmd_row[i][b],
                     port_cmd_refs[i][b].r2, port_cmd_refs[i][b].r1, port_cmd_refs[i][b].r0,
                     port_cmd_kind[i][b], $countones(port_cmd_mask[i][b]));
          end
          all_commands[i]++;
          if (port_cmd_op[i][b] == MOP_SENSE) begin
            if (port_cmd_refs[i][b] == READ_REFS) read_senses[i]++;
            if (port_cmd_refs[i][b] == READ_REFS && row == watch_row[i]) begin
              watch_row_senses[i]++;
            end
            if (row == watch_row[i]) watch_row_refs[i].push_back(port_cmd_refs[i][b]);
            if (row_senses[i].exists(row)) row_senses[i][row]++;
            else row_senses[i][row] = 1;
          end else begin
            pulse_commands[i]++;
            if (row_pulses[i].exists(row)) row_pulses[i][row]++;
            else row_pulses[i][row] = 1;
            last_pulse_row[i] <= row;
            last_pulse_cycle[i] <= cycle;
            last_pulse_kind[i] <= port_cmd_kind[i][b];
            pulse_units[i] <= $countones(port_cmd_mask[i][b]) * weights[i][port_cmd_kind[i][b]];
            bank_pulse_units[i][b] <= $countones(port_cmd_mask[i][b]) *
                weights[i][port_cmd_kind[i][b]];
          end
        end
      end
    end

    // Commands taken, by bank: counts, the command log and the spacing of stream senses
    always @(posedge clk) begin
      for (int b = 0; b < BANKS; b++) begin
        if (port_cmd_valid[i][b] === 1'b1 && port_ready[i][b] === 1'b1 &&
            port_power_down[i][b] !== 1'b1) begin
          if (cmd_log_on[i]) begin
            cmd_log[i].push_back('{cycle: cycle, bank: b, pulse: port_cmd_op[i][b] != MOP_SENSE,
                                   row: int'(port_cmd_row[i][b]), refs: port_cmd_refs[i][b],
                                   kind: port_cmd_kind[i][b],
                                   cells: $countones(port_cmd_mask[i][b]),
                                   grant_waits: grant_wait_cycles[i]});
          end
          if (port_cmd_op[i][b] != MOP_SENSE) bank_pulses[i][b]++;
          else begin
            bank_senses[i][b]++;
            if (stream_sense(i, port_cmd_refs[i][b])) begin
              bank_stream_senses[i][b]++;
              if (check_stream_spacing && longint'(cycle) - last_stream_sense[i] <
                  sense_cycles[i] + 1) begin
                report_error($sformatf(
                             "instance %0d: stream sense of bank %0d row %0d %0d cycles after the last one, tSENSE %0d",
                             i, b, port_cmd_row[i][b], longint'(cycle) - last_stream_sense[i],
                             sense_cycles[i]));
              end
              last_stream_sense[i] = longint'(cycle);
            end
          end
        end
      end
    end

    always @(posedge clk) begin
      if (rst_n[i] === 1'b1 && cur_req_units[i] != 0 && cur_grant_units[i] == 0) begin
        grant_wait_cycles[i]++;
      end
    end

    // Two banks: pulse enable in one bank at most, power-down the same in both
    if (BANKS == 2) begin : g_two_banks
      always @(posedge clk) begin
        if (rst_n[i] === 1'b1 && port_pulse_en[i][0] === 1'b1 && port_pulse_en[i][1] === 1'b1) begin
          report_error($sformatf("instance %0d: pulse enable high in both banks", i));
        end
        if (port_power_down[i][0] !== port_power_down[i][1]) begin
          report_error($sformatf("instance %0d: power-down %b in bank 0 and %b in bank 1", i,
                                 port_power_down[i][0], port_power_down[i][1]));
        end
        if (port_cmd_valid[i][0] === 1'b1 && port_ready[i][0] === 1'b1 &&
            port_cmd_valid[i][1] === 1'b1 && port_ready[i][1] === 1'b1) begin
          cover_hit("banks.commands_in_both");
        end
        if (port_pulse_en[i][1] === 1'b1 && port_cmd_valid[i][0] === 1'b1 &&
            port_cmd_op[i][0] == MOP_SENSE) begin
          cover_hit("banks.bank0_sense_in_bank1_pulse");
        end
        if (port_pulse_en[i][0] === 1'b1 && port_cmd_valid[i][1] === 1'b1 &&
            port_cmd_op[i][1] == MOP_SENSE) begin
          cover_hit("banks.bank1_sense_in_bank0_pulse");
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
        if (g_inst[i].dut_pulse_en !== '0 || cur_req_units[i] !== '0 || cur_req_min[i] !== '0 ||
            g_inst[i].dut_cmd_valid !== '0 || g_inst[i].dut_power_down !== '0 ||
            irq[i] !== 1'b0) begin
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
          port_cmd_valid[i][0] === 1'b1 || port_cmd_valid[i][1] === 1'b1 ||
          port_ready[i][0] !== 1'b1 || (BANKS == 2 && port_ready[i][1] !== 1'b1) ||
          port_pulse_en[i][0] === 1'b1 || port_pulse_en[i][1] === 1'b1 || cur_req_units[i] !== '0 ||
          rst_n[i] !== 1'b1) begin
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

    // Units in flight never above the grant, summed over the banks
    always @(posedge clk) begin
      int unsigned flight;
      flight = 0;
      for (int b = 0; b < BANKS; b++) begin
        if (port_pulse_en[i][b] === 1'b1) flight += (BANKS == 1) ? pulse_units[i] : bank_pulse_units[i][b];
      end
      if (rst_n[i] === 1'b1 && flight > cur_grant_units[i]) begin
        report_error($sformatf("instance %0d: %0d units in flight with a grant of %0d", i,
                               flight, cur_grant_units[i]));
      end
    end

    // A reset clears pulse enable and request at once. The power-on reset is
    // left out: from a random start the synchronized reset may already be
    // low, and the flops then clear only at the first clock edge.
    always @(negedge rst_n[i]) begin
      if (port_pulse_en[i][0] === 1'b1 || port_pulse_en[i][1] === 1'b1) cover_hit("reset.in_pulse");
      #1ps;
      if (cycle > 0 && (g_inst[i].dut_pulse_en !== '0 || cur_req_units[i] !== '0 ||
                        (BANKS == 2 && (g_inst[i].dut_cmd_valid !== '0 ||
                                        g_inst[i].dut_power_down !== '0)))) begin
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
    if ((port_pulse_en[0][0] === 1'b1 || port_pulse_en[0][1] === 1'b1) &&
        (port_pulse_en[1][0] === 1'b1 || port_pulse_en[1][1] === 1'b1)) begin
      cover_hit("current.both_pulsing");
    end
    total = 0;
    for (int i = 0; i < INSTANCES; i++) begin
      for (int b = 0; b < BANKS; b++) begin
        if (port_pulse_en[i][b] === 1'b1) total += (BANKS == 1) ? pulse_units[i] : bank_pulse_units[i][b];
      end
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
    if (addr == REG_TIMING0) sense_cycles[inst] = (value & 'hff) == 0 ? 1 : value & 'hff;
    if (addr == ADDR_VERIFY_LO) verify_lo[inst] = ref_set_from_reg(value);
    if (addr == ADDR_VERIFY_HI) verify_hi[inst] = ref_set_from_reg(value);
  endtask

  function automatic ref_set_t ref_set_from_reg(input int value);
    return '{r2: 6'(value >> 16), r1: 6'(value >> 8), r0: 6'(value)};
  endfunction

  // A sense of the stream: any sense whose references are not a verify set
  function automatic bit stream_sense(input int inst, input ref_set_t refs);
    return refs != verify_lo[inst] && refs != verify_hi[inst];
  endfunction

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
    for (addr = REG_START; addr <= (BANKS == 2 ? REG_SPARE_PTR1 : REG_REWRITE); addr += 4) begin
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
        if (saved_map[inst][addr] != 0 || addr == REG_GAP || addr == REG_GAP1) begin
          write_reg(inst, addr, saved_map[inst][addr]);
        end
      end while (saved_map[inst].next(addr));
    end
  endtask

  // Banks. A testbench row is bank * BANK_ROWS + row with two banks and the row with one, so
  // that one number names a row of either bank's macro model.

  function automatic int tb_row(input int bank, input int row);
    return (BANKS == 2) ? bank * BANK_ROWS + row : row;
  endfunction

  function automatic int row_bank(input int row);
    return (BANKS == 2) ? row / BANK_ROWS : 0;
  endfunction

  function automatic int bank_row(input int row);
    return (BANKS == 2) ? row % BANK_ROWS : row;
  endfunction

  function automatic int bank_la(input int bank, input int line);
    return (bank << 14) | (line & (BANK_LINES - 1));
  endfunction

  function automatic int line_bank(input int inst, input int la);
    return lzf_txn_la_bank(inst, la);
  endfunction

  // Testbench row of a slot of a bank under the model's map
  function automatic int slot_row(input int inst, input int bank, input int slot);
    return tb_row(bank, lzf_txn_slot_row_bank(inst, bank, slot));
  endfunction

  // The test fails at once unless both controllers have the banks it was written for
  task automatic require_banks(input int banks);
    int value;
    if (BANKS != banks) begin
      report_error($sformatf("%s needs %0d bank(s), the testbench was built with %0d", test_name,
                             banks, BANKS));
      finish_test();
    end
    for (int i = 0; i < INSTANCES; i++) begin
      read_reg(i, REG_VERSION, value);
      if (((value & VERSION_DUAL_BANK) != 0) != (banks == 2)) begin
        report_error($sformatf("%s needs %0d bank(s), instance %0d has VERSION 0x%08x", test_name,
                               banks, i, value));
        finish_test();
      end
    end
  endtask

  // Backdoor access to the arrays, by testbench row

  function automatic levels_t mac_peek(input int inst, input int row);
    if (row_bank(row) == 1) begin
      if (inst == 0) return g_inst[0].u_macro1.peek_row(bank_row(row), READ_REFS);
      return g_inst[1].u_macro1.peek_row(bank_row(row), READ_REFS);
    end
    if (inst == 0) return g_inst[0].u_macro.peek_row(row, READ_REFS);
    return g_inst[1].u_macro.peek_row(row, READ_REFS);
  endfunction

  // Levels of a row as a sense with other references would return them
  function automatic levels_t mac_peek_refs(input int inst, input int row, input ref_set_t refs);
    if (row_bank(row) == 1) begin
      if (inst == 0) return g_inst[0].u_macro1.peek_row(bank_row(row), refs);
      return g_inst[1].u_macro1.peek_row(bank_row(row), refs);
    end
    if (inst == 0) return g_inst[0].u_macro.peek_row(row, refs);
    return g_inst[1].u_macro.peek_row(row, refs);
  endfunction

  function automatic void mac_poke(input int inst, input int row, input levels_t levels);
    if (row_bank(row) == 1) begin
      if (inst == 0) g_inst[0].u_macro1.load_row(bank_row(row), levels);
      else g_inst[1].u_macro1.load_row(bank_row(row), levels);
    end else if (inst == 0) g_inst[0].u_macro.load_row(row, levels);
    else g_inst[1].u_macro.load_row(row, levels);
  endfunction

  // Testbench row, region and format of a line under the model's map
  function automatic int line_place(input int inst, input int la, output int region, output int fmt);
    int bank;
    int row;
    if (BANKS == 1) begin
      void'(lzf_txn_translate(inst, la, row, region, fmt));
      return row;
    end
    void'(lzf_txn_translate_bank(inst, la, bank, row, region, fmt));
    return tb_row(bank, row);
  endfunction

  function automatic int line_row(input int inst, input int la);
    int region;
    int fmt;
    return line_place(inst, la, region, fmt);
  endfunction

  // Macro model settings of every bank of a controller

  task automatic mac_set_timing(input int inst, input int sense, input int reset_width,
                                input int set_width, input int pset_width);
    write_reg(inst, REG_TIMING0, (16 << 8) | sense);
    write_reg(inst, REG_TIMING1, (pset_width << 16) | (set_width << 8) | reset_width);
    if (inst == 0) begin
      g_inst[0].u_macro.set_timing(sense, 16, reset_width, set_width, pset_width);
      g_inst[0].u_macro1.set_timing(sense, 16, reset_width, set_width, pset_width);
      t_sense = sense;
    end else begin
      g_inst[1].u_macro.set_timing(sense, 16, reset_width, set_width, pset_width);
      g_inst[1].u_macro1.set_timing(sense, 16, reset_width, set_width, pset_width);
    end
  endtask

  function automatic void mac_set_min_widths(input int inst, input int reset_width,
                                             input int set_width, input int pset_width);
    if (inst == 0) begin
      g_inst[0].u_macro.set_min_widths(reset_width, set_width, pset_width);
      g_inst[0].u_macro1.set_min_widths(reset_width, set_width, pset_width);
    end else begin
      g_inst[1].u_macro.set_min_widths(reset_width, set_width, pset_width);
      g_inst[1].u_macro1.set_min_widths(reset_width, set_width, pset_width);
    end
  endfunction

  function automatic void mac_set_overshoot(input int inst, input real p);
    if (inst == 0) begin
      g_inst[0].u_macro.set_overshoot(p);
      g_inst[0].u_macro1.set_overshoot(p);
    end else begin
      g_inst[1].u_macro.set_overshoot(p);
      g_inst[1].u_macro1.set_overshoot(p);
    end
  endfunction

  function automatic void mac_set_spread(input int inst, input int level, input real sigma);
    if (inst == 0) begin
      g_inst[0].u_macro.set_spread(level, sigma);
      g_inst[0].u_macro1.set_spread(level, sigma);
    end else begin
      g_inst[1].u_macro.set_spread(level, sigma);
      g_inst[1].u_macro1.set_spread(level, sigma);
    end
  endfunction

  function automatic void mac_set_drift(input int inst, input real nu, input real ratio,
                                        input real t0);
    if (inst == 0) begin
      g_inst[0].u_macro.set_drift(nu, ratio, t0);
      g_inst[0].u_macro1.set_drift(nu, ratio, t0);
    end else begin
      g_inst[1].u_macro.set_drift(nu, ratio, t0);
      g_inst[1].u_macro1.set_drift(nu, ratio, t0);
    end
  endfunction

  // Each bank draws its errors from a seed of its own
  function automatic void mac_set_raw_ber(input int inst, input real p, input int unsigned seed);
    if (inst == 0) begin
      g_inst[0].u_macro.set_raw_ber(p, seed);
      g_inst[0].u_macro1.set_raw_ber(p, seed + 7919);
    end else begin
      g_inst[1].u_macro.set_raw_ber(p, seed);
      g_inst[1].u_macro1.set_raw_ber(p, seed + 7919);
    end
  endfunction

  function automatic void mac_set_stuck(input int inst, input int row, input int cell_index,
                                        input int level);
    if (row_bank(row) == 1) begin
      if (inst == 0) g_inst[0].u_macro1.set_stuck(bank_row(row), cell_index, level);
      else g_inst[1].u_macro1.set_stuck(bank_row(row), cell_index, level);
    end else if (inst == 0) g_inst[0].u_macro.set_stuck(row, cell_index, level);
    else g_inst[1].u_macro.set_stuck(row, cell_index, level);
  endfunction

  function automatic void mac_set_age(input int inst, input int row, input real seconds);
    if (row_bank(row) == 1) begin
      if (inst == 0) g_inst[0].u_macro1.set_age(bank_row(row), seconds);
      else g_inst[1].u_macro1.set_age(bank_row(row), seconds);
    end else if (inst == 0) g_inst[0].u_macro.set_age(row, seconds);
    else g_inst[1].u_macro.set_age(row, seconds);
  endfunction

  function automatic void mac_set_ready_stalls(input int inst, input int bank, input int percent,
                                               input int max_cycles);
    if (bank == 1) begin
      if (inst == 0) g_inst[0].u_macro1.set_ready_stalls(percent, max_cycles);
      else g_inst[1].u_macro1.set_ready_stalls(percent, max_cycles);
    end else if (inst == 0) g_inst[0].u_macro.set_ready_stalls(percent, max_cycles);
    else g_inst[1].u_macro.set_ready_stalls(percent, max_cycles);
  endfunction

  function automatic void mac_set_pwrup_ready(input int inst, input int bank, input int cycles);
    if (bank == 1) begin
      if (inst == 0) g_inst[0].u_macro1.set_pwrup_ready(cycles);
      else g_inst[1].u_macro1.set_pwrup_ready(cycles);
    end else if (inst == 0) g_inst[0].u_macro.set_pwrup_ready(cycles);
    else g_inst[1].u_macro.set_pwrup_ready(cycles);
  endfunction

  function automatic int unsigned mac_errors(input int inst);
    if (inst == 0) return g_inst[0].u_macro.errors() + g_inst[0].u_macro1.errors();
    return g_inst[1].u_macro.errors() + g_inst[1].u_macro1.errors();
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
        row = line_place(inst, la, region, fmt);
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
      row = line_place(inst, la, region, fmt);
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
`undef LZF_TOP_TEST

  // The tests of two banks are marked, and a test without the mark fails at once in the two-bank
  // build
  bit two_bank_tests[string];

`define LZF_TOP_TEST(NAME, CALL) \
  class lzf_top_test_``NAME extends lzf_top_test; \
    virtual task run(); \
      CALL; \
    endtask \
  endclass \
  initial begin \
    lzf_top_test_``NAME test = new; \
    top_tests[`"NAME`"] = test; \
    two_bank_tests[`"NAME`"] = 1'b1; \
  end

  `include "tb_top_tests_banks.svh"
  `include "tb_top_tests_banks2.svh"
  `include "tb_top_tests_lbcopy.svh"
  `include "tb_top_tests_resid.svh"
  `include "tb_top_tests_maint2.svh"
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
    if (BANKS != 1) begin
      for (int i = 0; i < INSTANCES; i++) begin
        if (lzf_txn_set_banks(i, BANKS) != 0) report_error(lzf_txn_message());
      end
    end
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
    if (BANKS == 2 && !two_bank_tests.exists(test_name)) begin
      report_error($sformatf("%s is a test of one bank, and the testbench was built with two", test_name));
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
