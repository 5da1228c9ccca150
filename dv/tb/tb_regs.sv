// Unit test of the APB register file against the register table, with one bank and then with two

module tb_regs;
  import lzf_pkg::*;

  localparam time CLK_PERIOD = 10ns;

  typedef enum int {
    ACC_RW,
    ACC_RO,
    ACC_W1C
  } access_e;

  // Expected register table, typed in from the register map
  typedef struct {
    string name;
    logic [11:0] addr;
    access_e access;
    logic [31:0] reset_value;
    logic [31:0] mask;
  } reg_row_t;

  reg_row_t reg_table[$];

  // Configuration under test. Each has its own register file and map unit, and the other
  // units follow the one selected.
  int unsigned banks = 1;

  logic clk = 1'b0;
  logic rst_n;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  cfg_t cfg;
  map_wr_t reg_unit_wr;
  logic [11:2] reg_unit_addr;
  logic [31:0] wl_reg_rdata;
  logic wl_reg_hit;
  logic wl_reg_wr_err;
  logic [31:0] ref_reg_rdata;
  logic ref_reg_hit;
  logic ref_reg_wr_err;
  xlate_t xlate;
  ref_set_t ref_arb_codes;
  ref_set_t ref_pv_codes;
  region_event_t pv_prog = '0;
  logic [15:0] wl_map_seq = '0;
  logic wl_map_change = 1'b0;
  rd_event_t rd_tel_event = '0;
  logic pv_fill_fail = 1'b0;
  logic pv_write_fail = 1'b0;
  logic busy = 1'b0;
  logic paused = 1'b0;
  logic lend = 1'b0;
  logic irq;
  job_result_t pv_job_result = '0;
  resid_event_t pv_resid_event = '0;
  line_event_t scrub_tel_uncorr = '0;
  logic scrub_tel_migrate_done = 1'b0;
  logic reg_tel_read;
  logic reg_tel_write;
  logic [11:2] reg_tel_addr;
  logic [IRQ_W-1:0] reg_tel_wdata;
  logic [IRQ_W-1:0] reg_tel_wmask;
  logic [31:0] tel_reg_rdata;
  logic tel_reg_hit;
  logic tel_reg_read_only;

  int errors = 0;

  always #(CLK_PERIOD / 2) clk = ~clk;

  // Cycle watchdog: a run that has not finished by now is hung
  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  int unsigned watchdog_cycle = 0;

  always @(posedge clk) begin
    watchdog_cycle <= watchdog_cycle + 1;
    if (watchdog_cycle == WATCHDOG_CYCLES) begin
      $display("FAIL tb_regs: cycle watchdog at %0d cycles", watchdog_cycle);
      $fatal(1, "cycle watchdog");
    end
  end

  // Outputs of the register file of each configuration
  typedef struct packed {
    logic [31:0]      prdata;
    logic             pready;
    logic             pslverr;
    cfg_t             cfg;
    map_wr_t          reg_unit_wr;
    logic [11:2]      reg_unit_addr;
    logic             reg_tel_read;
    logic             reg_tel_write;
    logic [11:2]      reg_tel_addr;
    logic [IRQ_W-1:0] reg_tel_wdata;
    logic [IRQ_W-1:0] reg_tel_wmask;
  } regs_out_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic        hit;
    logic        wr_err;
  } wl_out_t;

  regs_out_t [1:0] regs_out;
  wl_out_t [1:0] wl_out;
  xlate_t [1:0] xlate_out;

  for (genvar config_index = 0; config_index < 2; config_index++) begin : g_config
    localparam int unsigned CONFIG_BANKS = config_index + 1;

    logic selected;

    assign selected = (banks == CONFIG_BANKS);

    lzf_regs #(
        .BANKS(CONFIG_BANKS)
    ) dut (
        .clk                (clk),
        .rst_n              (rst_n),
        .psel               (psel && selected),
        .penable            (penable && selected),
        .pwrite             (pwrite),
        .paddr              (paddr),
        .pwdata             (pwdata),
        .pstrb              (pstrb),
        .pprot              (pprot),
        .prdata             (regs_out[config_index].prdata),
        .pready             (regs_out[config_index].pready),
        .pslverr            (regs_out[config_index].pslverr),
        .cfg_o              (regs_out[config_index].cfg),
        .reg_unit_wr_o      (regs_out[config_index].reg_unit_wr),
        .reg_unit_addr_o    (regs_out[config_index].reg_unit_addr),
        .wl_reg_rdata_i     (wl_out[config_index].rdata),
        .wl_reg_hit_i       (wl_out[config_index].hit),
        .wl_reg_wr_err_i    (wl_out[config_index].wr_err),
        .ref_reg_rdata_i    (ref_reg_rdata),
        .ref_reg_hit_i      (ref_reg_hit),
        .ref_reg_wr_err_i   (ref_reg_wr_err),
        .reg_tel_read_o     (regs_out[config_index].reg_tel_read),
        .reg_tel_write_o    (regs_out[config_index].reg_tel_write),
        .reg_tel_addr_o     (regs_out[config_index].reg_tel_addr),
        .reg_tel_wdata_o    (regs_out[config_index].reg_tel_wdata),
        .reg_tel_wmask_o    (regs_out[config_index].reg_tel_wmask),
        .tel_reg_rdata_i    (tel_reg_rdata),
        .tel_reg_hit_i      (tel_reg_hit),
        .tel_reg_read_only_i(tel_reg_read_only),
        .wl_map_seq_i       (wl_map_seq),
        .busy_i             (busy),
        .arb_paused_i       (paused)
    );

    // The unit that holds the map registers. MAP_SEQ comes from the testbench, so the unit's own
    // count is left unconnected.
    lzf_wear_lvl #(
        .BANKS(CONFIG_BANKS)
    ) u_wear_lvl (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .cfg_i                 (regs_out[config_index].cfg),
        .arb_wl_pre_valid_i    (1'b0),
        .arb_wl_pre_load_i     (1'b0),
        .arb_wl_pre_host_i     (1'b0),
        .arb_wl_pre_retry_i    (1'b0),
        .rd_wl_host_la_i       ('0),
        .rd_wl_retry_la_i      ('0),
        .rd_wl_park_la_i       ('0),
        .arb_wl_slot_pick_i    ('0),
        .lb_wl_job_sum_i       ('0),
        .wl_lb_start_o         (),
        .wl_xlate_o            (xlate_out[config_index]),
        .reg_unit_wr_i         (regs_out[config_index].reg_unit_wr),
        .reg_unit_addr_i       (regs_out[config_index].reg_unit_addr),
        .wl_reg_rdata_o        (wl_out[config_index].rdata),
        .wl_reg_hit_o          (wl_out[config_index].hit),
        .wl_reg_wr_err_o       (wl_out[config_index].wr_err),
        .wl_map_seq_o          (),
        .wl_map_change_o       (),
        .pv_job_result_i       (selected ? pv_job_result : '0),
        .scrub_wl_region_i     ('0),
        .scrub_arb_patrol_i    ('0),
        .arb_wl_maint_start_i  (1'b0),
        .wl_arb_maint_o        (),
        .wl_arb_maint_first_o  (),
        .wl_arb_rewrite_valid_o(),
        .wl_arb_rewrite_la_o   (),
        .wl_pv_spare_ptr_o     (),
        .wl_scrub_format_o     (),
        .wl_scrub_migrate_o    (),
        .wl_scrub_gap_o        ()
    );
  end

  assign prdata = regs_out[banks-1].prdata;
  assign pready = regs_out[banks-1].pready;
  assign pslverr = regs_out[banks-1].pslverr;
  assign cfg = regs_out[banks-1].cfg;
  assign reg_unit_wr = regs_out[banks-1].reg_unit_wr;
  assign reg_unit_addr = regs_out[banks-1].reg_unit_addr;
  assign reg_tel_read = regs_out[banks-1].reg_tel_read;
  assign reg_tel_write = regs_out[banks-1].reg_tel_write;
  assign reg_tel_addr = regs_out[banks-1].reg_tel_addr;
  assign reg_tel_wdata = regs_out[banks-1].reg_tel_wdata;
  assign reg_tel_wmask = regs_out[banks-1].reg_tel_wmask;
  assign wl_reg_rdata = wl_out[banks-1].rdata;
  assign wl_reg_hit = wl_out[banks-1].hit;
  assign wl_reg_wr_err = wl_out[banks-1].wr_err;
  assign xlate = xlate_out[banks-1];

  // Counters, logs and interrupt causes
  lzf_telemetry u_telemetry (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .reg_tel_read_i          (reg_tel_read),
      .reg_tel_write_i         (reg_tel_write),
      .reg_tel_addr_i          (reg_tel_addr),
      .reg_tel_wdata_i         (reg_tel_wdata),
      .reg_tel_wmask_i         (reg_tel_wmask),
      .tel_reg_rdata_o         (tel_reg_rdata),
      .tel_reg_hit_o           (tel_reg_hit),
      .tel_reg_read_only_o     (tel_reg_read_only),
      .wl_map_change_i         (wl_map_change),
      .rd_tel_event_i          (rd_tel_event),
      .pv_fill_fail_i          (pv_fill_fail),
      .pv_write_fail_i         (pv_write_fail),
      .pv_job_result_i         (pv_job_result),
      .pv_resid_event_i        (pv_resid_event),
      .scrub_tel_uncorr_i      (scrub_tel_uncorr),
      .scrub_tel_migrate_done_i(scrub_tel_migrate_done),
      .arb_tel_lend_i          (lend),
      .irq_o                   (irq)
  );

  // The unit that holds the region counters, shared by both configurations
  lzf_read_ref u_read_ref (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_i           (cfg),
      .arb_ref_region_i('0),
      .arb_ref_step_i  ('0),
      .ref_arb_codes_o (ref_arb_codes),
      .pv_ref_region_i ('0),
      .ref_pv_codes_o  (ref_pv_codes),
      .pv_ref_prog_i   (pv_prog),
      .reg_unit_wr_i   (reg_unit_wr),
      .reg_unit_addr_i (reg_unit_addr),
      .ref_reg_rdata_o (ref_reg_rdata),
      .ref_reg_hit_o   (ref_reg_hit),
      .ref_reg_wr_err_o(ref_reg_wr_err)
  );

  // Registers held by the units: map registers and region counters
  function automatic bit unit_register(input logic [11:0] addr);
    return (addr >= 12'h100 && addr <= ((banks > 1) ? 12'h118 : 12'h10c))
        || (addr >= 12'h180 && addr < 12'h3fc + 12'd4);
  endfunction

  // Checks
  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  task automatic check_equal(input string what, input logic [31:0] actual,
                             input logic [31:0] expected);
    if (actual !== expected) begin
      fail($sformatf("%s: got 0x%08x, expected 0x%08x", what, actual, expected));
    end
  endtask

  // Optional event pulse in the access phase of the next transfer
  logic [3:0] access_events = '0;

  // APB master: setup and access are driven on the falling edge and sampled before the rise
  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                              input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                              output int waits);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = write ? strb : 4'b0000;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    if (access_events != 0) begin
      wl_map_change = access_events[0];
      pv_fill_fail  = access_events[1];
      pv_write_fail = access_events[2];
    end
    #4;
    while (!pready) begin
      @(negedge clk);
      #4;
      waits++;
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    pwdata = 32'($urandom);
    if (access_events != 0) begin
      wl_map_change = 1'b0;
      pv_fill_fail  = 1'b0;
      pv_write_fail = 1'b0;
      access_events = '0;
    end
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hf, input logic expect_err = 1'b0);
    logic [31:0] rdata;
    logic err;
    int waits;
    apb_transfer(1'b1, addr, data, strb, rdata, err, waits);
    if (err !== expect_err) begin
      fail($sformatf("write 0x%03x: PSLVERR %b, expected %b", addr, err, expect_err));
    end
    if (waits != int'(unit_register(addr))) begin
      fail($sformatf("write 0x%03x: %0d wait states", addr, waits));
    end
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data,
                          input logic expect_err = 1'b0);
    logic err;
    int   waits;
    apb_transfer(1'b0, addr, 32'($urandom), 4'h0, data, err, waits);
    if (err !== expect_err) begin
      fail($sformatf("read 0x%03x: PSLVERR %b, expected %b", addr, err, expect_err));
    end
    if (waits != 0) fail($sformatf("read 0x%03x: %0d wait states", addr, waits));
  endtask

  task automatic read_check(input logic [11:0] addr, input logic [31:0] expected,
                            input string what = "");
    logic [31:0] data;
    apb_read(addr, data);
    check_equal($sformatf("read 0x%03x %s", addr, what), data, expected);
  endtask

  task automatic cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Events are held for one rising edge
  task automatic read_event(input logic [20:0] addr, input half_status_e odd,
                            input half_status_e even);
    @(negedge clk);
    rd_tel_event.valid = 1'b1;
    rd_tel_event.addr = addr;
    rd_tel_event.odd_status = odd;
    rd_tel_event.even_status = even;
    rd_tel_event.even_bits = (even == HALF_CORR) ? 3'd2 : 3'd0;
    @(negedge clk);
    rd_tel_event = '0;
  endtask

  task automatic pulse(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  task automatic do_reset(input int length);
    @(negedge clk);
    rst_n = 1'b0;
    cycles(length);
    rst_n = 1'b1;
  endtask

  function automatic void add_row(input string name, input logic [11:0] addr, input access_e access,
                                  input logic [31:0] reset_value, input logic [31:0] mask);
    reg_row_t row;
    row.name = name;
    row.addr = addr;
    row.access = access;
    row.reset_value = reset_value;
    row.mask = mask;
    reg_table.push_back(row);
  endfunction

  function automatic void build_table();
    add_row("ID", 12'h000, ACC_RO, 32'h4c5a_4601, 32'h0);
    add_row("CTRL", 12'h004, ACC_RW, 32'h0000_0004, 32'h0000_001f);
    add_row("STATUS", 12'h008, ACC_RO, 32'h0, 32'h0);
    add_row("IRQ_STATUS", 12'h00c, ACC_W1C, 32'h0, 32'h0000_01ff);
    add_row("IRQ_ENABLE", 12'h010, ACC_RW, 32'h0, 32'h0000_01ff);
    add_row("MAP_SEQ", 12'h014, ACC_RO, 32'h0, 32'h0);
    add_row("MAP_ACK", 12'h018, ACC_RW, 32'h0, 32'h0000_ffff);
    add_row("VERSION", 12'h01c, ACC_RO, 32'h0000_0102, 32'h0);
    add_row("TIMING0", 12'h020, ACC_RW, 32'h0000_1008, 32'h0000_ff0f);
    add_row("TIMING1", 12'h024, ACC_RW, 32'h0008_1804, 32'h00ff_ffff);
    add_row("PV_LIMITS", 12'h028, ACC_RW, 32'h0001_0844, 32'h0007_7fff);
    add_row("CUR_WEIGHT", 12'h02c, ACC_RW, 32'h8001_0204, 32'hffff_ffff);
    add_row("ARB", 12'h030, ACC_RW, 32'h0000_0408, 32'h0000_ffff);
    add_row("WEAR", 12'h034, ACC_RW, 32'h0000_0064, 32'h0000_ffff);
    add_row("SCRUB", 12'h038, ACC_RW, 32'h0332_0400, 32'h0737_ffff);
    add_row("SLEEP", 12'h03c, ACC_RW, 32'h0000_0100, 32'h0000_ffff);
    add_row("EPOCH", 12'h040, ACC_RW, 32'h0000_0014, 32'h0000_001f);
    add_row("AGE_THRESH0", 12'h044, ACC_RW, 32'h0000_0010, 32'h0000_ffff);
    add_row("AGE_THRESH1", 12'h048, ACC_RW, 32'h0000_0100, 32'h0000_ffff);
    add_row("AGE_THRESH2", 12'h04c, ACC_RW, 32'h0000_1000, 32'h0000_ffff);
    add_row("WEAR_THRESH0", 12'h050, ACC_RW, 32'h0000_0400, 32'h00ff_ffff);
    add_row("WEAR_THRESH1", 12'h054, ACC_RW, 32'h0000_4000, 32'h00ff_ffff);
    add_row("WEAR_THRESH2", 12'h058, ACC_RW, 32'h0004_0000, 32'h00ff_ffff);
    add_row("VERIFY_LO", 12'h05c, ACC_RW, 32'h0026_1510, 32'h003f_3f3f);
    add_row("VERIFY_HI", 12'h060, ACC_RW, 32'h002a_1712, 32'h003f_3f3f);
    add_row("LADDER_STEPS", 12'h064, ACC_RW, 32'h0, 32'h0000_000f);
    for (int i = 0; i < 16; i++) begin
      add_row($sformatf("REF_TABLE%0d", i), 12'h080 + 12'(4 * i), ACC_RW, 32'h0028_1611,
              32'h003f_3f3f);
    end
    for (int i = 0; i < 8; i++) begin
      add_row($sformatf("LADDER%0d", i), 12'h0c0 + 12'(4 * i), ACC_RW, 32'h0, 32'h003f_3f3f);
    end
    add_row("CNT_CORR_ODD", 12'h400, ACC_RO, 32'h0, 32'h0);
    add_row("CNT_CORR_EVEN", 12'h404, ACC_RO, 32'h0, 32'h0);
    add_row("CNT_UNCORR_ODD", 12'h408, ACC_RO, 32'h0, 32'h0);
    add_row("CNT_UNCORR_EVEN", 12'h40c, ACC_RO, 32'h0, 32'h0);
    add_row("LOG_STATUS", 12'h410, ACC_RO, 32'h0, 32'h0);
    add_row("LOG_POP", 12'h414, ACC_RO, 32'h0, 32'h0);
    add_row("RESID_STATUS", 12'h418, ACC_RO, 32'h0, 32'h0);
    add_row("RESID_POP", 12'h41c, ACC_RO, 32'h0, 32'h0);
    add_row("RESID_TOTAL_ODD", 12'h420, ACC_RO, 32'h0, 32'h0);
    add_row("RESID_TOTAL_EVEN", 12'h424, ACC_RO, 32'h0, 32'h0);
    add_row("PAUSE_COUNT", 12'h428, ACC_RO, 32'h0, 32'h0);
  endfunction

  // Value a register reads after a full-word write, with the clamps of the legal ranges
  function automatic logic [31:0] written_value(input reg_row_t row, input logic [31:0] data);
    logic [31:0] value;
    value = data & row.mask;
    if (row.name == "TIMING0" && value[3:0] < 2) value[3:0] = 4'd2;
    if (row.name == "TIMING1" || row.name == "CUR_WEIGHT") begin
      for (int k = 0; k < 3; k++) begin
        if (value[8*k+:8] == 0) value[8*k+:8] = 8'd1;
      end
    end
    if (row.name == "LADDER_STEPS" && value > 8) value = 32'd8;
    return value;
  endfunction

  task automatic check_reset_values(input string when);
    logic [31:0] data;
    foreach (reg_table[i]) begin
      logic [31:0] expected;
      expected = reg_table[i].reset_value;
      if ((reg_table[i].name == "VERSION") && (banks > 1)) expected[16] = 1'b1;
      apb_read(reg_table[i].addr, data);
      check_equal($sformatf("%s reset value of %s", when, reg_table[i].name), data, expected);
    end
    read_check(12'h100, 32'h0, "START");
    read_check(12'h104, (banks > 1) ? 32'h0000_4000 : 32'h0000_8000, "GAP");
    if (banks > 1) begin
      read_check(12'h110, 32'h0, "START1");
      read_check(12'h114, 32'h0000_4000, "GAP1");
      read_check(12'h118, 32'h0, "SPARE_PTR1");
    end
    read_check(12'h108, 32'h0, "SPARE_PTR");
    read_check(12'h10c, 32'h0, "REWRITE");
    for (int r = 0; r < 32; r++) begin
      read_check(12'h300 + 12'(4 * r), 32'h0, $sformatf("PCOUNT%0d", r));
      read_check(12'h380 + 12'(4 * r), 32'h0, $sformatf("AGE%0d", r));
    end
    if (irq !== 1'b0) fail({when, ": irq set after reset"});
  endtask

  task automatic check_cfg_reset();
    if (cfg.host_en !== 1'b0 || cfg.map_sync !== 1'b0 || cfg.scrub_pause !== 1'b1 ||
        cfg.sleep_en !== 1'b0 || cfg.pd_en !== 1'b0)
      fail("cfg control fields after reset");
    if (cfg.timing.t_sense !== 4'd8 || cfg.timing.t_pwrup !== 8'd16 || cfg.timing.t_reset !== 8'd4
        || cfg.timing.t_set !== 8'd24 || cfg.timing.t_pset !== 8'd8)
      fail("cfg timing after reset");
    if (cfg.ref_table[15].r0 !== 6'd17 || cfg.ref_table[15].r1 !== 6'd22 ||
        cfg.ref_table[15].r2 !== 6'd40)
      fail("cfg reference table after reset");
    if (cfg.verify_lo.r0 !== 6'd16 || cfg.verify_hi.r2 !== 6'd42) fail("cfg verify after reset");
    if (cfg.current.max_request !== 8'd128 || cfg.current.reset_weight !== 8'd4)
      fail("cfg current after reset");
    if (cfg.migrate_wear !== 2'd3 || cfg.migrate_off !== 1'b0) fail("cfg migration after reset");
  endtask

  // Every RW register takes ones and zeros in its implemented bits only
  task automatic check_rw_bits();
    foreach (reg_table[i]) begin
      if (reg_table[i].access != ACC_RW) continue;
      apb_write(reg_table[i].addr, 32'hffff_ffff);
      read_check(reg_table[i].addr, written_value(reg_table[i], 32'hffff_ffff), {
                 reg_table[i].name, " ones"});
      apb_write(reg_table[i].addr, 32'h0);
      read_check(reg_table[i].addr, written_value(reg_table[i], 32'h0), {reg_table[i].name, " zeros"
                 });
      apb_write(reg_table[i].addr, reg_table[i].reset_value);
      read_check(reg_table[i].addr, reg_table[i].reset_value, {reg_table[i].name, " restored"});
    end
  endtask

  // Read-only registers refuse writes and keep their value
  task automatic check_ro_refused();
    logic [31:0] prior_value;
    logic [31:0] later_value;
    foreach (reg_table[i]) begin
      if (reg_table[i].access != ACC_RO) continue;
      apb_read(reg_table[i].addr, prior_value);
      apb_write(reg_table[i].addr, 32'hffff_ffff, 4'hf, 1'b1);
      apb_read(reg_table[i].addr, later_value);
      check_equal({reg_table[i].name, " after refused write"}, later_value, prior_value);
    end
  endtask

  task automatic check_unmapped();
    logic [11:0] holes[$] = '{
        12'h068,
        12'h07c,
        12'h0e0,
        12'h0fc,
        12'h11c,
        12'h17c,
        12'h42c,
        12'h500,
        12'hffc
    };
    logic [31:0] data;
    // Bank 1's map registers exist only with two banks
    if (banks == 1) begin
      holes.push_back(12'h110);
      holes.push_back(12'h114);
      holes.push_back(12'h118);
    end
    foreach (holes[i]) begin
      apb_read(holes[i], data, 1'b1);
      check_equal($sformatf("unmapped read 0x%03x data", holes[i]), data, 32'h0);
      apb_write(holes[i], 32'hffff_ffff, 4'hf, 1'b1);
    end
  endtask

  task automatic check_strobes();
    apb_write(12'h02c, 32'haabb_ccdd, 4'b0100);
    read_check(12'h02c, 32'h80bb_0204, "CUR_WEIGHT byte 2");
    apb_write(12'h02c, 32'h1122_3344, 4'b1001);
    read_check(12'h02c, 32'h11bb_0244, "CUR_WEIGHT bytes 3 and 0");
    apb_write(12'h02c, 32'h0, 4'b0000);
    read_check(12'h02c, 32'h11bb_0244, "CUR_WEIGHT no strobe");
    apb_write(12'h02c, 32'h8001_0204);
    apb_write(12'h028, 32'hffff_ffff, 4'b0010);
    read_check(12'h028, 32'h0001_7f44, "PV_LIMITS byte 1");
    apb_write(12'h028, 32'h0001_0844);
    apb_write(12'h104, 32'h0000_1200);
    apb_write(12'h104, 32'h0000_8834, 4'b0001);
    read_check(12'h104, 32'h0000_1234, "GAP byte 0 through the unit");
    apb_write(12'h340, 32'h0055_6677);
    apb_write(12'h340, 32'h1122_3344, 4'b0100);
    read_check(12'h340, 32'h0022_6677, "PCOUNT16 byte 2 through the unit");
    apb_write(12'h104, 32'h0000_8000);
    apb_write(12'h340, 32'h0);
  endtask

  // Each register lands in its own cfg field
  task automatic check_cfg_fields();
    apb_write(12'h004, 32'h0000_001b);
    if (cfg.host_en !== 1 || cfg.map_sync !== 1 || cfg.scrub_pause !== 0 || cfg.sleep_en !== 1 ||
        cfg.pd_en !== 1)
      fail("cfg CTRL fields");
    apb_write(12'h004, 32'h0000_0004);
    apb_write(12'h018, 32'h0000_beef);
    if (cfg.map_ack !== 16'hbeef) fail("cfg MAP_ACK");
    apb_write(12'h018, 32'h0);
    apb_write(12'h020, 32'h0000_2a05);
    if (cfg.timing.t_sense !== 4'd5 || cfg.timing.t_pwrup !== 8'h2a) fail("cfg TIMING0");
    apb_write(12'h024, 32'h0033_2211);
    if (cfg.timing.t_reset !== 8'h11 || cfg.timing.t_set !== 8'h22 || cfg.timing.t_pset !== 8'h33)
      fail("cfg TIMING1");
    apb_write(12'h028, 32'h0005_4321);
    if (cfg.pv.set_max !== 4'd1 || cfg.pv.reset_max !== 4'd2 || cfg.pv.pset_max !== 4'd3 ||
        cfg.pv.retire_odd !== 3'd4 || cfg.pv.retire_even !== 3'd5)
      fail("cfg PV_LIMITS");
    apb_write(12'h02c, 32'h4433_2211);
    if (cfg.current.reset_weight !== 8'h11 || cfg.current.set_weight !== 8'h22 ||
        cfg.current.pset_weight !== 8'h33 || cfg.current.max_request !== 8'h44)
      fail("cfg CUR_WEIGHT");
    apb_write(12'h030, 32'h0000_c35a);
    if (cfg.read_run_limit !== 8'h5a || cfg.pause_reads !== 8'hc3) fail("cfg ARB");
    apb_write(12'h034, 32'h0000_1357);
    if (cfg.gap_interval !== 16'h1357) fail("cfg WEAR");
    apb_write(12'h038, 32'h0231_5555);
    if (cfg.scrub_idle !== 16'h5555 || cfg.refresh_bits !== 3'd1 || cfg.refresh_age !== 2'd3 ||
        cfg.migrate_wear !== 2'd2 || cfg.migrate_off !== 1'b0)
      fail("cfg SCRUB");
    // MIGRATE_WEAR 4 to 7 turns hardware migration off and reads back as written
    for (int wear = 4; wear < 8; wear++) begin
      apb_write(12'h038, 32'h0032_0400 | (32'(wear) << 24));
      if (cfg.migrate_off !== 1'b1 || cfg.migrate_wear !== 2'(wear))
        fail($sformatf("cfg SCRUB MIGRATE_WEAR %0d", wear));
      read_check(12'h038, 32'h0032_0400 | (32'(wear) << 24), $sformatf(
                 "SCRUB MIGRATE_WEAR %0d", wear));
    end
    apb_write(12'h038, 32'h0332_0400);
    if (cfg.migrate_off !== 1'b0 || cfg.migrate_wear !== 2'd3) fail("cfg SCRUB MIGRATE_WEAR 3");
    // Byte 3 alone reaches the field
    apb_write(12'h038, 32'h0400_0000, 4'b1000);
    if (cfg.migrate_off !== 1'b1 || cfg.scrub_idle !== 16'h0400) fail("cfg SCRUB byte 3");
    apb_write(12'h038, 32'h0231_5555);
    apb_write(12'h03c, 32'h0000_2468);
    if (cfg.sleep_idle !== 16'h2468) fail("cfg SLEEP");
    apb_write(12'h040, 32'h0000_0007);
    if (cfg.epoch_shift !== 5'd7) fail("cfg EPOCH");
    apb_write(12'h048, 32'h0000_7777);
    if (cfg.age_thresh[1] !== 16'h7777 || cfg.age_thresh[0] !== 16'h0010) fail("cfg AGE_THRESH1");
    apb_write(12'h058, 32'h00ab_cdef);
    if (cfg.wear_thresh[2] !== 24'hab_cdef || cfg.wear_thresh[1] !== 24'h00_4000)
      fail("cfg WEAR_THRESH2");
    apb_write(12'h05c, 32'h0001_0203);
    if (cfg.verify_lo.r0 !== 6'd3 || cfg.verify_lo.r1 !== 6'd2 || cfg.verify_lo.r2 !== 6'd1)
      fail("cfg VERIFY_LO");
    apb_write(12'h060, 32'h0004_0506);
    if (cfg.verify_hi.r0 !== 6'd6 || cfg.verify_hi.r1 !== 6'd5 || cfg.verify_hi.r2 !== 6'd4)
      fail("cfg VERIFY_HI");
    apb_write(12'h064, 32'h0000_0005);
    if (cfg.ladder_steps !== 4'd5) fail("cfg LADDER_STEPS");
    apb_write(12'h064, 32'h0000_0009);
    if (cfg.ladder_steps !== 4'd8) fail("cfg LADDER_STEPS clamp");
    apb_write(12'h094, 32'h000a_0b0c);
    if (cfg.ref_table[5].r2 !== 6'h0a || cfg.ref_table[5].r1 !== 6'h0b ||
        cfg.ref_table[5].r0 !== 6'h0c || cfg.ref_table[4].r0 !== 6'd17 ||
        cfg.ref_table[6].r0 !== 6'd17)
      fail("cfg REF_TABLE5");
    apb_write(12'h0cc, 32'h003f_013e);
    if (cfg.ladder[3].d2 !== -6'sd1 || cfg.ladder[3].d1 !== 6'sd1 || cfg.ladder[3].d0 !== -6'sd2 ||
        cfg.ladder[2] !== '0 || cfg.ladder[4] !== '0)
      fail("cfg LADDER3");
    apb_write(12'h020, 32'h0000_0001);
    if (cfg.timing.t_sense !== 4'd2) fail("cfg T_SENSE clamp");
  endtask

  task automatic check_map_access();
    busy = 1'b0;
    apb_write(12'h100, 32'hffff_9234);
    read_check(12'h100, 32'h0000_1234, "START written while HOST_EN clear");
    apb_write(12'h10c, 32'hffff_ffff);
    read_check(12'h10c, 32'h8000_ffff, "REWRITE");
    apb_write(12'h10c, 32'h0);
    apb_write(12'h1fc, 32'h0000_0003);
    read_check(12'h1fc, 32'h0000_0003, "REGION31");
    apb_write(12'h108, 32'd64);
    apb_write(12'h2fc, 32'hffff_ffff);
    read_check(12'h2fc, 32'h803f_ffff, "RETIRE63");
    busy = 1'b1;
    apb_write(12'h100, 32'h0000_0001, 4'hf, 1'b1);
    read_check(12'h100, 32'h0000_1234, "START kept while busy");
    read_check(12'h008, 32'h0000_0001, "STATUS.BUSY");
    busy = 1'b0;
    paused = 1'b1;
    read_check(12'h008, 32'h0000_0004, "STATUS.PAUSED");
    paused = 1'b0;
    apb_write(12'h004, 32'h0000_0001);
    apb_write(12'h100, 32'h0000_0002, 4'hf, 1'b1);
    read_check(12'h100, 32'h0000_1234, "START kept while HOST_EN set");
    apb_write(12'h018, 32'h0000_0003);
    read_check(12'h018, 32'h0000_0003, "MAP_ACK written while HOST_EN set");
    apb_write(12'h004, 32'h0000_0004);
    apb_write(12'h100, 32'h0);
    apb_write(12'h1fc, 32'h0);
    apb_write(12'h2fc, 32'h0);
    apb_write(12'h108, 32'h0);
  endtask

  // Retirement entries: a valid entry may not repeat the slot or the spare of
  // another valid entry, and invalid entries take part in no compare
  function automatic logic [31:0] retire_word(input bit valid, input int spare, input int slot);
    return {valid, 9'd0, 6'(spare), 16'(slot)};
  endfunction

  task automatic retire_write(input int entry, input logic [31:0] word, input bit refused,
                              input string what, input logic [3:0] strb = 4'hf);
    logic [31:0] prior_word;
    logic [31:0] expected;
    apb_read(12'h200 + 12'(4 * entry), prior_word);
    apb_write(12'h200 + 12'(4 * entry), word, strb, refused);
    expected = prior_word;
    for (int k = 0; k < 4; k++) begin
      if (strb[k]) expected[8*k+:8] = word[8*k+:8];
    end
    expected &= (banks > 1) ? 32'h813f_ffff : 32'h803f_ffff;
    read_check(12'h200 + 12'(4 * entry), refused ? prior_word : expected, what);
  endtask

  task automatic check_retire_duplicates();
    busy = 1'b0;
    apb_write(12'h108, 32'd64);
    retire_write(0, retire_word(1, 1, 100), 0, "first entry");
    retire_write(1, retire_word(1, 2, 200), 0, "second entry");
    retire_write(2, retire_word(1, 3, 100), 1, "duplicate slot refused");
    retire_write(2, retire_word(1, 1, 300), 1, "duplicate spare refused");
    retire_write(2, retire_word(1, 2, 200), 1, "duplicate slot and spare refused");
    retire_write(63, retire_word(1, 63, 200), 1, "duplicate slot refused in the last entry");
    retire_write(0, retire_word(1, 1, 100), 0, "entry rewritten with its own values");
    retire_write(0, retire_word(1, 1, 101), 0, "entry moved to a new slot, own spare");
    retire_write(0, retire_word(1, 4, 101), 0, "entry moved to a new spare, own slot");

    // Merged under the strobes: the low half alone repeats slot 101
    retire_write(1, 32'h0000_0065, 1, "strobed slot duplicate refused", 4'b0011);
    retire_write(1, 32'h0000_00c9, 0, "strobed slot change", 4'b0011);

    // An invalid entry is written without a compare and blocks nothing
    retire_write(3, retire_word(0, 4, 201), 0, "invalid entry with a used spare");
    retire_write(4, retire_word(0, 6, 600), 0, "invalid entry");
    retire_write(5, retire_word(1, 6, 600), 0, "valid entry over an invalid one's values");
    retire_write(4, retire_word(1, 6, 601), 1, "invalid entry made valid on a used spare");
    retire_write(4, retire_word(1, 7, 600), 1, "invalid entry made valid on a used slot");
    retire_write(4, retire_word(1, 7, 601), 0, "invalid entry made valid");

    // A cleared entry frees its slot and spare
    retire_write(0, retire_word(0, 4, 101), 0, "entry cleared");
    retire_write(2, retire_word(1, 4, 101), 0, "slot and spare of a cleared entry");

    // With HOST_EN set or while busy every write is refused, duplicate or not
    apb_write(12'h004, 32'h0000_0001);
    retire_write(6, retire_word(1, 8, 800), 1, "entry refused while HOST_EN is set");
    apb_write(12'h004, 32'h0000_0004);
    busy = 1'b1;
    retire_write(6, retire_word(1, 8, 800), 1, "entry refused while busy");
    busy = 1'b0;

    for (int entry = 0; entry < 64; entry++) apb_write(12'h200 + 12'(4 * entry), 32'h0);
    apb_write(12'h108, 32'h0);
  endtask

  // Spare pointer against the table: a valid entry takes only a spare below
  // SPARE_PTR, and SPARE_PTR never falls to or below the spare of a valid entry
  task automatic spare_ptr_write(input logic [31:0] value, input bit refused, input string what,
                                 input logic [3:0] strb = 4'hf);
    logic [31:0] prior;
    logic [31:0] expected;
    apb_read(12'h108, prior);
    apb_write(12'h108, value, strb, refused);
    expected = prior;
    for (int k = 0; k < 4; k++) begin
      if (strb[k]) expected[8*k+:8] = value[8*k+:8];
    end
    expected &= 32'h7f;
    if (expected > 64) expected = 64;
    read_check(12'h108, refused ? prior : expected, what);
  endtask

  task automatic check_spare_ptr();
    busy = 1'b0;

    // Out of reset no spare is claimed, so no valid entry is accepted
    retire_write(0, retire_word(1, 0, 100), 1, "spare 0 refused with SPARE_PTR 0");
    retire_write(0, retire_word(0, 0, 100), 0, "invalid entry stored without a compare");

    // The example of the specification
    spare_ptr_write(3, 0, "SPARE_PTR 3");
    retire_write(0, retire_word(1, 1, 100), 0, "spare 1 below SPARE_PTR 3");
    retire_write(1, retire_word(1, 2, 100), 1, "duplicate slot refused");
    retire_write(1, retire_word(1, 1, 200), 1, "duplicate spare refused");
    retire_write(1, retire_word(1, 3, 200), 1, "spare at SPARE_PTR refused");
    retire_write(1, retire_word(0, 1, 100), 0, "invalid copy of a valid entry accepted");
    spare_ptr_write(1, 1, "SPARE_PTR at the spare of a valid entry refused");
    spare_ptr_write(0, 1, "SPARE_PTR below the spare of a valid entry refused");
    spare_ptr_write(2, 0, "SPARE_PTR just above the highest spare");
    retire_write(1, retire_word(1, 2, 200), 1, "spare 2 refused with SPARE_PTR 2");
    retire_write(0, retire_word(1, 2, 100), 1, "own entry moved to spare at SPARE_PTR refused");
    retire_write(0, retire_word(1, 1, 100), 0, "own entry rewritten with its values");

    // Spares well above, a pointer at the top and values stored clamped
    spare_ptr_write(32'hff, 0, "SPARE_PTR 0xff stored as 64");
    retire_write(2, retire_word(1, 63, 300), 0, "last spare with SPARE_PTR 64");
    spare_ptr_write(63, 1, "SPARE_PTR at the last spare refused");
    spare_ptr_write(40, 1, "SPARE_PTR below the last spare refused");
    spare_ptr_write(32'h0000_4000, 0, "no strobe on the pointer byte changes nothing", 4'b0010);
    spare_ptr_write(32'h0000_0010, 1, "strobed pointer below a spare refused", 4'b0001);

    // An invalid entry does not hold the pointer up
    retire_write(2, retire_word(0, 63, 300), 0, "last spare's entry cleared");
    spare_ptr_write(2, 0, "SPARE_PTR lowered once the entry is invalid");
    spare_ptr_write(32'h0000_0001, 1, "strobed pointer at the spare of entry 0 refused", 4'b0001);

    // A refused write of any kind leaves the table as it was
    retire_write(5, retire_word(1, 5, 500), 1, "spare above SPARE_PTR refused");
    read_check(12'h214, 32'h0, "RETIRE5 unchanged");

    retire_write(0, retire_word(0, 0, 0), 0, "entry 0 cleared");
    retire_write(1, retire_word(0, 0, 0), 0, "entry 1 cleared");
    spare_ptr_write(0, 0, "SPARE_PTR back to 0");
  endtask

  // Region program counts and ages are restored like map registers and go on
  // counting from the written value
  task automatic program_done(input int region);
    @(negedge clk);
    pv_prog = '{valid: 1'b1, region: region_t'(region)};
    @(negedge clk);
    pv_prog = '0;
  endtask

  task automatic check_region_counters();
    logic [31:0] data;
    int unsigned start_cycle;
    int unsigned low;
    int unsigned high;
    busy = 1'b0;
    apb_write(12'h314, 32'hff12_3456);
    read_check(12'h314, 32'h0012_3456, "PCOUNT5 restored");
    apb_write(12'h39c, 32'hffff_00ab);
    read_check(12'h39c, 32'h0000_00ab, "AGE7 restored");
    apb_write(12'h39c, 32'h0000_12ff, 4'b0010);
    read_check(12'h39c, 32'h0000_12ab, "AGE7 byte 1");
    read_check(12'h310, 32'h0, "PCOUNT4 untouched");
    read_check(12'h398, 32'h0, "AGE6 untouched");

    // Refused with HOST_EN set or while busy
    apb_write(12'h004, 32'h0000_0001);
    apb_write(12'h314, 32'h0000_0001, 4'hf, 1'b1);
    apb_write(12'h39c, 32'h0000_0001, 4'hf, 1'b1);
    apb_write(12'h004, 32'h0000_0004);
    busy = 1'b1;
    apb_write(12'h314, 32'h0000_0002, 4'hf, 1'b1);
    busy = 1'b0;
    read_check(12'h314, 32'h0012_3456, "PCOUNT5 kept after refused writes");
    read_check(12'h39c, 32'h0000_12ab, "AGE7 kept after refused writes");

    // Programs count on from the restored value and saturate
    program_done(5);
    program_done(5);
    read_check(12'h314, 32'h0012_3458, "PCOUNT5 counts on");
    apb_write(12'h314, 32'h00ff_fffe);
    program_done(5);
    read_check(12'h314, 32'h00ff_ffff, "PCOUNT5 at its limit");
    program_done(5);
    read_check(12'h314, 32'h00ff_ffff, "PCOUNT5 saturated");

    // Ages advance from the restored value every 2^4 cycles and saturate
    apb_write(12'h040, 32'h0000_0004);
    apb_write(12'h39c, 32'h0000_fffd);
    apb_write(12'h3a0, 32'h0000_0064);
    start_cycle = watchdog_cycle;
    cycles(100);
    apb_read(12'h3a0, data);
    low  = 100 + (watchdog_cycle - start_cycle) / 16 - 1;
    high = 100 + (watchdog_cycle - start_cycle) / 16 + 1;
    if (data < low || data > high) begin
      fail($sformatf("AGE8 reads %0d after %0d cycles from 100, expected %0d to %0d", data,
                     watchdog_cycle - start_cycle, low, high));
    end
    read_check(12'h39c, 32'h0000_ffff, "AGE7 saturated");
    cycles(40);
    read_check(12'h39c, 32'h0000_ffff, "AGE7 stays saturated");
    apb_write(12'h040, 32'h0000_0014);
    for (int r = 0; r < 32; r++) begin
      apb_write(12'h300 + 12'(4 * r), 32'h0);
      apb_write(12'h380 + 12'(4 * r), 32'h0);
    end
  endtask

  task automatic check_map_hold();
    wl_map_seq = 16'd5;
    read_check(12'h014, 32'h0000_0005, "MAP_SEQ");
    read_check(12'h008, 32'h0, "STATUS without MAP_SYNC");
    apb_write(12'h004, 32'h0000_0002);
    read_check(12'h008, 32'h0000_0002, "STATUS.MAP_HOLD");
    apb_write(12'h018, 32'h0000_0005);
    read_check(12'h008, 32'h0, "STATUS after MAP_ACK");
    wl_map_seq = 16'd6;
    #1;
    read_check(12'h008, 32'h0000_0002, "STATUS.MAP_HOLD after next change");
    apb_write(12'h004, 32'h0000_0004);
    apb_write(12'h018, 32'h0);
    wl_map_seq = 16'd0;
  endtask

  task automatic check_irq();
    pulse(wl_map_change);
    read_check(12'h00c, 32'h0000_0001, "IRQ MAP_CHANGE");
    if (irq !== 1'b0) fail("irq without enable");
    apb_write(12'h010, 32'h0000_0001);
    if (irq !== 1'b1) fail("irq after enable");
    pulse(pv_fill_fail);
    pulse(pv_write_fail);
    read_check(12'h00c, 32'h0000_0015, "IRQ FILL_FAIL and WRITE_FAIL");
    apb_write(12'h00c, 32'h0000_00ff, 4'b0000);
    read_check(12'h00c, 32'h0000_0015, "IRQ W1C without strobe");
    apb_write(12'h00c, 32'h0000_0004);
    read_check(12'h00c, 32'h0000_0011, "IRQ W1C of FILL_FAIL");
    if (irq !== 1'b1) fail("irq dropped while MAP_CHANGE enabled");
    apb_write(12'h00c, 32'h0000_0001);
    if (irq !== 1'b0) fail("irq after clear of the enabled cause");
    apb_write(12'h010, 32'h0000_0010);
    if (irq !== 1'b1) fail("irq after enabling a pending cause");
    // A new event wins over a clear in the same cycle
    access_events = 4'b0001;
    apb_write(12'h00c, 32'h0000_0011);
    read_check(12'h00c, 32'h0000_0001, "IRQ set wins over clear");
    if (irq !== 1'b0) fail("irq with MAP_CHANGE not enabled");
    apb_write(12'h00c, 32'h0000_00ff);
    read_check(12'h00c, 32'h0, "IRQ all clear");
    apb_write(12'h010, 32'h0);
  endtask

  task automatic check_counters_and_log();
    logic [31:0] data;
    logic [20:0] addresses[$];
    int expected[4] = '{0, 0, 0, 0};
    read_event(21'h000040, HALF_CORR, HALF_CLEAN);
    expected[0]++;
    read_event(21'h000080, HALF_CLEAN, HALF_CORR);
    expected[1]++;
    read_event(21'h0000c0, HALF_CORR, HALF_CORR);
    expected[0]++;
    expected[1]++;
    read_event(21'h1fffc0, HALF_UNCORR, HALF_CORR);
    expected[2]++;
    expected[1]++;
    addresses.push_back(21'h1fffc0);
    read_event(21'h012345, HALF_CLEAN, HALF_UNCORR);
    expected[3]++;
    addresses.push_back(21'h012345);
    read_event(21'h0abcde, HALF_UNCORR, HALF_UNCORR);
    expected[2]++;
    expected[3]++;
    addresses.push_back(21'h0abcde);
    read_event(21'h000100, HALF_CLEAN, HALF_CLEAN);
    for (int i = 0; i < 4; i++) begin
      read_check(12'h400 + 12'(4 * i), 32'(expected[i]), $sformatf("counter %0d", i));
    end
    read_check(12'h410, 32'h0000_0003, "LOG_STATUS three entries");
    read_check(12'h00c, 32'h0000_0002, "IRQ UNCORR_READ");
    foreach (addresses[i]) read_check(12'h414, 32'(addresses[i] & 21'h1fffc0), "LOG_POP order");
    read_check(12'h410, 32'h0, "LOG_STATUS empty");
    read_check(12'h414, 32'h0, "LOG_POP empty");
    // Nine failures overflow the log of eight
    addresses.delete();
    for (int i = 0; i < 9; i++) begin
      read_event(21'(32'h1000 * (i + 1) + i), HALF_CLEAN, HALF_UNCORR);
      addresses.push_back(21'(32'h1000 * (i + 1) + i));
    end
    read_check(12'h410, 32'h0000_0108, "LOG_STATUS full with overflow");
    read_check(12'h00c, 32'h0000_0022, "IRQ LOG_OVERFLOW");
    for (int i = 0; i < 7; i++)
      read_check(12'h414, 32'(addresses[i] & 21'h1fffc0), "LOG_POP after overflow");
    read_check(12'h410, 32'h0000_0101, "LOG_STATUS overflow kept");
    read_check(12'h414, 32'(addresses[7] & 21'h1fffc0), "LOG_POP last");
    read_check(12'h410, 32'h0, "LOG_STATUS overflow cleared by drain");
    read_check(12'h40c, 32'(expected[3] + 9), "CNT_UNCORR_EVEN counts dropped entries");
    apb_write(12'h00c, 32'h0000_00ff);
    apb_read(12'h414, data);
  endtask

  // Residual events, job results and patrol reports are held for one rising edge
  task automatic resid_event(input logic [14:0] la, input int odd, input int even,
                             input logic [7:0] flips);
    @(negedge clk);
    pv_resid_event = '{
        valid: 1'b1,
        la: la,
        odd_count: RESID_W'(odd),
        even_count: RESID_W'(even),
        flips: flips
    };
    @(negedge clk);
    pv_resid_event = '0;
  endtask

  function automatic logic [31:0] resid_word(input logic [14:0] la, input int odd, input int even,
                                             input logic [7:0] flips);
    return {4'((even > 15) ? 15 : even), 4'((odd > 15) ? 15 : odd), flips, 1'b0, la};
  endfunction

  task automatic check_residual_log();
    logic [31:0] words[$];
    int total_odd = 0;
    int total_even = 0;
    int odd;
    int even;
    read_check(12'h418, 32'h0, "RESID_STATUS empty");
    read_check(12'h41c, 32'h0, "RESID_POP empty");
    resid_event(15'h7fff, 1, 2, 8'h81);
    words.push_back(resid_word(15'h7fff, 1, 2, 8'h81));
    total_odd += 1;
    total_even += 2;
    // Counts above 15 saturate in the entry, not in the totals
    resid_event(15'h0123, 300, 17, 8'h00);
    words.push_back(resid_word(15'h0123, 300, 17, 8'h00));
    total_odd += 300;
    total_even += 17;
    resid_event(15'h0042, 0, 511, 8'hff);
    words.push_back(resid_word(15'h0042, 0, 511, 8'hff));
    total_even += 511;
    read_check(12'h418, 32'h0000_0003, "RESID_STATUS three entries");
    read_check(12'h00c, 32'h0000_0100, "IRQ RESIDUAL");
    read_check(12'h420, 32'(total_odd), "RESID_TOTAL_ODD");
    read_check(12'h424, 32'(total_even), "RESID_TOTAL_EVEN");
    foreach (words[i]) read_check(12'h41c, words[i], "RESID_POP order and format");
    read_check(12'h418, 32'h0, "RESID_STATUS drained");
    // Nine entries overflow the log of eight; the dropped one still counts in the totals
    words.delete();
    for (int i = 0; i < 9; i++) begin
      odd = $urandom_range(0, 20);
      even = $urandom_range(0, 20);
      resid_event(15'(i * 1000 + 7), odd, even, 8'(i));
      words.push_back(resid_word(15'(i * 1000 + 7), odd, even, 8'(i)));
      total_odd += odd;
      total_even += even;
    end
    read_check(12'h418, 32'h0000_0108, "RESID_STATUS full with overflow");
    read_check(12'h420, 32'(total_odd), "RESID_TOTAL_ODD with a dropped entry");
    read_check(12'h424, 32'(total_even), "RESID_TOTAL_EVEN with a dropped entry");
    for (int i = 0; i < 7; i++) read_check(12'h41c, words[i], "RESID_POP after overflow");
    read_check(12'h418, 32'h0000_0101, "RESID_STATUS overflow kept");
    read_check(12'h41c, words[7], "RESID_POP last");
    read_check(12'h418, 32'h0, "RESID_STATUS overflow cleared by drain");
    apb_write(12'h41c, 32'h0, 4'hf, 1'b1);
    apb_write(12'h420, 32'h0, 4'hf, 1'b1);
    apb_write(12'h00c, 32'h0000_01ff);
  endtask

  // Lent reads count one per cycle of the event and stick at all ones
  task automatic check_pause_count();
    @(negedge clk);
    lend = 1'b1;
    cycles(5);
    lend = 1'b0;
    read_check(12'h428, 32'd5, "PAUSE_COUNT");
    apb_write(12'h428, 32'h0, 4'hf, 1'b1);
    read_check(12'h428, 32'd5, "PAUSE_COUNT after a refused write");
    // The counter is forced near its top, which its checker would see as a jump
    $assertoff(0, u_telemetry.u_lzf_telemetry_chk.a_pause_count);
    @(negedge clk);
    force u_telemetry.u_pause_count.q = 32'hffff_fffe;
    @(negedge clk);
    release u_telemetry.u_pause_count.q;
    @(negedge clk);
    $asserton(0, u_telemetry.u_lzf_telemetry_chk.a_pause_count);
    lend = 1'b1;
    cycles(3);
    lend = 1'b0;
    read_check(12'h428, 32'hffff_ffff, "PAUSE_COUNT saturated");
  endtask

  task automatic check_new_causes();
    logic [31:0] data;
    // RETIRE only for a job that claimed spares
    @(negedge clk);
    pv_job_result = '0;
    pv_job_result.valid = 1'b1;
    pv_job_result.programmed = 1'b1;
    @(negedge clk);
    pv_job_result = '0;
    read_check(12'h00c, 32'h0, "no RETIRE without spares");
    @(negedge clk);
    pv_job_result.valid = 1'b1;
    pv_job_result.spares = 2'd1;
    @(negedge clk);
    pv_job_result = '0;
    read_check(12'h00c, 32'h0000_0008, "IRQ RETIRE");
    pulse(scrub_tel_migrate_done);
    read_check(12'h00c, 32'h0000_0088, "IRQ MIGRATE_DONE");
    // A patrol address meeting a host address is logged after it
    @(negedge clk);
    scrub_tel_uncorr = '{valid: 1'b1, la: 15'h1234};
    rd_tel_event = '{
        valid: 1'b1,
        addr: 21'h00_0a47,
        odd_status: HALF_UNCORR,
        even_status: HALF_CLEAN,
        even_bits: 3'd0
    };
    @(negedge clk);
    scrub_tel_uncorr = '0;
    rd_tel_event = '0;
    read_check(12'h00c, 32'h0000_00ca, "IRQ SCRUB_UNCORR and UNCORR_READ");
    read_check(12'h410, 32'h0000_0002, "LOG_STATUS host and patrol entries");
    read_check(12'h414, 32'h0000_0a40, "LOG_POP host address first");
    read_check(12'h414, 32'({15'h1234, 6'd0}), "LOG_POP patrol address");
    @(negedge clk);
    scrub_tel_uncorr = '{valid: 1'b1, la: 15'h7fff};
    @(negedge clk);
    scrub_tel_uncorr = '0;
    read_check(12'h414, 32'h001f_ffc0, "LOG_POP lone patrol address");
    read_check(12'h410, 32'h0, "LOG_STATUS empty after patrol entries");
    apb_write(12'h010, 32'h0000_0100);
    if (irq !== 1'b0) fail("irq with RESIDUAL enabled and not pending");
    resid_event(15'h0001, 1, 0, 8'h00);
    if (irq !== 1'b1) fail("irq after a residual event with RESIDUAL enabled");
    apb_write(12'h00c, 32'h0000_01ff);
    if (irq !== 1'b0) fail("irq after clearing every cause");
    apb_write(12'h010, 32'h0);
    apb_read(12'h41c, data);
    check_equal("RESID_POP of the last event", data, resid_word(15'h0001, 1, 0, 8'h00));
  endtask

  // An access held in setup across reset completes only once the file is out of reset
  task automatic check_reset_protocol();
    logic [31:0] data;
    logic err;
    int waits;
    apb_write(12'h030, 32'h0000_0033);
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    if (pready !== 1'b0) fail("PREADY high in reset");
    fork
      apb_transfer(1'b1, 12'h030, 32'h0000_0077, 4'hf, data, err, waits);
      begin
        cycles(4);
        if (cfg.read_run_limit !== 8'd8) fail("write took effect in reset");
        rst_n = 1'b1;
      end
    join
    if (waits < 3) fail($sformatf("access in reset completed after %0d wait states", waits));
    if (err !== 1'b0) fail("PSLVERR on an access across reset");
    read_check(12'h030, 32'h0000_0077, "ARB written after reset");
    apb_write(12'h030, 32'h0000_0008);

    // A map write held across reset takes its wait state after the release
    @(negedge clk);
    rst_n = 1'b0;
    fork
      apb_transfer(1'b1, 12'h100, 32'h0000_0055, 4'hf, data, err, waits);
      begin
        cycles(3);
        rst_n = 1'b1;
      end
    join
    if (waits < 2) fail($sformatf("map write in reset completed after %0d wait states", waits));
    if (err !== 1'b0) fail("PSLVERR on a map write across reset");
    read_check(12'h100, 32'h0000_0055, "START written after reset");
    apb_write(12'h100, 32'h0);
  endtask

  // Reset in the access phase of a write and with state everywhere
  task automatic check_reset_mid_traffic();
    logic [31:0] data;
    logic err;
    int waits;
    apb_write(12'h004, 32'h0000_001f);
    apb_write(12'h010, 32'h0000_00ff);
    apb_write(12'h0a0, 32'h0001_0101);
    read_event(21'h000123, HALF_UNCORR, HALF_CORR);
    pulse(wl_map_change);
    if (irq !== 1'b1) fail("irq before reset");
    fork
      apb_transfer(1'b1, 12'h064, 32'h0000_0003, 4'hf, data, err, waits);
      begin
        @(negedge clk);
        @(negedge clk);
        #3;
        rst_n = 1'b0;
        #1;
        if (pready !== 1'b0 || irq !== 1'b0) fail("PREADY or irq high right after reset");
        cycles(3);
        rst_n = 1'b1;
      end
    join
    if (err !== 1'b0) fail("PSLVERR on a write held across reset");
    read_check(12'h064, 32'h0000_0003, "write held across reset lands after it");
    apb_write(12'h064, 32'h0);
    check_cfg_reset();
    check_reset_values("after reset in traffic");
  endtask

  // Map registers of two banks
  function automatic logic [31:0] bank_retire_word(input bit valid, input int bank,
                                                   input int spare, input int slot);
    return {valid, 6'd0, 1'(bank), 2'd0, 6'(spare), 16'(slot)};
  endfunction

  task automatic job_done(input job_kind_e kind, input int bank, input int slot, input int spares);
    @(negedge clk);
    pv_job_result = '{
        valid: 1'b1,
        kind: kind,
        bank: bank_t'(bank),
        la: '0,
        slot: slot_t'(slot),
        programmed: 1'b1,
        spares: RERUN_W'(spares),
        src_uncorr: 1'b0,
        saved: 1'b0,
        write_fail: 1'b0
    };
    @(negedge clk);
    pv_job_result = '0;
  endtask

  task automatic check_two_banks();
    busy = 1'b0;

    // Ranges of one bank
    apb_write(12'h100, 32'hffff_ffff);
    read_check(12'h100, 32'h0000_3fff, "START stored mod 16,384");
    apb_write(12'h110, 32'hffff_ffff);
    read_check(12'h110, 32'h0000_3fff, "START1 stored mod 16,384");
    apb_write(12'h104, 32'h0000_ffff);
    read_check(12'h104, 32'h0000_4000, "GAP above 16,384 stored as 16,384");
    apb_write(12'h114, 32'h0000_4001);
    read_check(12'h114, 32'h0000_4000, "GAP1 above 16,384 stored as 16,384");
    apb_write(12'h114, 32'h0000_0123);
    read_check(12'h114, 32'h0000_0123, "GAP1 written");
    read_check(12'h104, 32'h0000_4000, "GAP kept by a write of GAP1");
    apb_write(12'h108, 32'h0000_007f);
    read_check(12'h108, 32'd32, "SPARE_PTR above 32 stored as 32");
    apb_write(12'h118, 32'h0000_0021);
    read_check(12'h118, 32'd32, "SPARE_PTR1 above 32 stored as 32");
    apb_write(12'h118, 32'h0000_0045);
    read_check(12'h118, 32'd5, "SPARE_PTR1 keeps bits 5:0");

    // REWRITE.BANK and RETIREn.BANK
    apb_write(12'h10c, 32'hffff_ffff);
    read_check(12'h10c, 32'h8001_ffff, "REWRITE with BANK");
    apb_write(12'h10c, 32'h0);
    retire_write(9, 32'hffff_ffff, 1, "spare 63 refused with two banks");
    retire_write(9, bank_retire_word(1, 1, 4, 16384), 0, "bank 1 entry of the last slot");
    retire_write(9, 32'h0, 0, "entry cleared");

    // Map registers of bank 1 refused while HOST_EN is set or while busy
    apb_write(12'h004, 32'h0000_0001);
    apb_write(12'h110, 32'h0000_0005, 4'hf, 1'b1);
    apb_write(12'h118, 32'h0000_0001, 4'hf, 1'b1);
    apb_write(12'h004, 32'h0000_0004);
    read_check(12'h110, 32'h0000_3fff, "START1 kept while HOST_EN set");
    busy = 1'b1;
    apb_write(12'h114, 32'h0000_0007, 4'hf, 1'b1);
    busy = 1'b0;
    read_check(12'h114, 32'h0000_0123, "GAP1 kept while busy");

    // The example of the specification: SPARE_PTR 2, SPARE_PTR1 3 and one valid entry, each write
    // judged against that state
    apb_write(12'h108, 32'd2);
    apb_write(12'h118, 32'd3);
    retire_write(0, bank_retire_word(1, 1, 1, 100), 0, "bank 1 entry");
    retire_write(1, bank_retire_word(1, 0, 1, 100), 0, "bank 0 with the slot and spare of bank 1");
    retire_write(1, 32'h0, 0, "bank 0 entry cleared");
    retire_write(1, bank_retire_word(1, 1, 2, 100), 1, "slot of bank 1 twice refused");
    apb_write(12'h118, 32'd1, 4'hf, 1'b1);
    read_check(12'h118, 32'd3, "SPARE_PTR1 at a spare of bank 1 refused");
    apb_write(12'h108, 32'd1);
    read_check(12'h108, 32'd1, "SPARE_PTR below a spare of bank 1 accepted");
    apb_write(12'h108, 32'd2);

    // Spares against the pointer of their own bank
    retire_write(2, bank_retire_word(1, 1, 3, 300), 1, "spare at SPARE_PTR1 refused");
    retire_write(2, bank_retire_word(1, 0, 2, 300), 1, "spare at SPARE_PTR refused");
    retire_write(2, bank_retire_word(1, 1, 2, 300), 0, "spare below SPARE_PTR1");
    retire_write(3, bank_retire_word(1, 1, 1, 400), 1, "spare of bank 1 twice refused");
    retire_write(3, bank_retire_word(1, 0, 1, 400), 0, "same spare in bank 0");
    retire_write(4, bank_retire_word(1, 0, 0, 400), 1, "slot of bank 0 twice refused");
    retire_write(4, bank_retire_word(1, 1, 0, 400), 0, "same slot in bank 1");
    apb_write(12'h108, 32'd1, 4'hf, 1'b1);
    apb_write(12'h118, 32'd2, 4'hf, 1'b1);
    retire_write(0, bank_retire_word(1, 0, 1, 100), 1, "entry moved to bank 0 onto a used spare");

    // Job completions change only their own bank: a move of bank 1 and a retirement in bank 1
    job_done(JOB_MOVE, 1, 0, 0);
    read_check(12'h114, 32'h0000_0122, "GAP1 after a move of bank 1");
    read_check(12'h104, 32'h0000_4000, "GAP after a move of bank 1");
    job_done(JOB_HOST, 1, 777, 2);
    read_check(12'h118, 32'd5, "SPARE_PTR1 after two spares of bank 1");
    read_check(12'h108, 32'd2, "SPARE_PTR after a retirement in bank 1");
    read_check(12'h204, bank_retire_word(1, 1, 4, 777), "retirement of bank 1 in the first free entry");
    job_done(JOB_HOST, 0, 777, 1);
    read_check(12'h108, 32'd3, "SPARE_PTR after a spare of bank 0");
    read_check(12'h214, bank_retire_word(1, 0, 2, 777), "retirement of bank 0, same slot");
    job_done(JOB_HOST, 1, 777, 1);
    read_check(12'h204, bank_retire_word(1, 1, 5, 777), "bank 1 entry of the slot replaced");
    read_check(12'h214, bank_retire_word(1, 0, 2, 777), "bank 0 entry of the slot kept");
    job_done(JOB_MOVE, 0, 0, 0);
    read_check(12'h104, 32'h0000_3fff, "GAP after a move of bank 0");
    read_check(12'h114, 32'h0000_0122, "GAP1 after a move of bank 0");
    apb_write(12'h110, 32'h0000_3fff);
    apb_write(12'h114, 32'h0);
    job_done(JOB_MOVE, 1, 0, 0);
    read_check(12'h110, 32'h0, "START1 after a wrap move from 16,383");
    read_check(12'h114, 32'h0000_4000, "GAP1 after a wrap move");
    read_check(12'h100, 32'h0000_3fff, "START after a wrap move of bank 1");
    apb_write(12'h114, 32'h0000_0122);
    apb_write(12'h118, 32'd32);
    job_done(JOB_HOST, 1, 888, 1);
    read_check(12'h118, 32'd32, "bank 1 out of spares");
    read_check(12'h218, 32'h0, "no retirement with bank 1 out of spares");

    for (int e = 0; e < 8; e++) begin
      apb_write(12'h200 + 12'(4 * e), 32'h0);
    end
    apb_write(12'h108, 32'h0);
    apb_write(12'h118, 32'h0);
    apb_write(12'h104, 32'h0000_4000);
    apb_write(12'h114, 32'h0000_4000);
    apb_write(12'h100, 32'h0);
    apb_write(12'h110, 32'h0);
    apb_write(12'h00c, 32'h0000_01ff);
  endtask

  // An access started in the first cycle after reset
  task automatic check_first_cycle();
    logic [31:0] data;
    logic err;
    int waits;
    @(negedge clk);
    rst_n = 1'b0;
    cycles(1);
    fork
      apb_transfer(1'b0, 12'h000, 32'h0, 4'h0, data, err, waits);
      begin
        cycles(1);
        rst_n = 1'b1;
      end
    join
    check_equal("ID read in the first cycle after reset", data, 32'h4c5a_4601);
    if (err !== 1'b0 || waits > 1) fail($sformatf("first access: err %b, %0d waits", err, waits));
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    build_table();
    cycles(3);
    rst_n = 1'b1;
    cycles(2);

    check_cfg_reset();
    check_reset_values("initial");
    check_rw_bits();
    check_ro_refused();
    check_unmapped();
    check_strobes();
    check_cfg_fields();
    do_reset(2);
    check_map_access();
    check_retire_duplicates();
    check_spare_ptr();
    check_region_counters();
    check_map_hold();
    check_irq();
    check_counters_and_log();
    check_residual_log();
    check_new_causes();
    check_pause_count();
    check_reset_protocol();
    check_reset_mid_traffic();
    check_first_cycle();
    check_reset_values("final");

    // The same block with two banks
    @(negedge clk);
    banks = 2;
    do_reset(3);
    check_cfg_reset();
    check_reset_values("two banks");
    check_unmapped();
    check_two_banks();
    check_reset_values("two banks, final");

    cycles(5);
    if (errors != 0) begin
      $fatal(1, "FAIL tb_regs: %0d errors", errors);
    end else begin
      $display("PASS tb_regs: %0d cycles", watchdog_cycle);
      $finish;
    end
  end

  initial begin
    #2ms;
    $fatal(1, "FAIL tb_regs: time-out");
  end

endmodule
