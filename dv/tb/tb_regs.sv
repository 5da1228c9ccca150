// Unit test of the APB register file against the register table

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
  logic [15:0] wl_map_seq = '0;
  logic wl_map_change = 1'b0;
  rd_event_t rd_tel_event = '0;
  logic pv_fill_fail = 1'b0;
  logic pv_write_fail = 1'b0;
  logic busy = 1'b0;
  logic irq;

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

  lzf_regs dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .cfg_o          (cfg),
      .reg_unit_wr_o  (reg_unit_wr),
      .reg_unit_addr_o(reg_unit_addr),
      .wl_reg_rdata_i (wl_reg_rdata),
      .wl_reg_hit_i   (wl_reg_hit),
      .wl_reg_wr_err_i(wl_reg_wr_err),
      .ref_reg_rdata_i(ref_reg_rdata),
      .ref_reg_hit_i  (ref_reg_hit),
      .wl_map_seq_i   (wl_map_seq),
      .wl_map_change_i(wl_map_change),
      .rd_tel_event_i (rd_tel_event),
      .pv_fill_fail_i (pv_fill_fail),
      .pv_write_fail_i(pv_write_fail),
      .busy_i         (busy),
      .irq_o          (irq)
  );

  // Stand-in for the map registers of the wear leveler
  logic [14:0] map_start;
  logic [15:0] map_gap;
  logic [6:0] map_spare_ptr;
  logic [31:0] map_rewrite;
  logic [1:0] map_region[32];
  logic [31:0] map_retire[64];
  int unsigned map_index;

  always_comb begin
    wl_reg_hit = 1'b0;
    wl_reg_rdata = '0;
    map_index = 0;
    if (reg_unit_addr == 10'h040) begin
      wl_reg_hit   = 1'b1;
      wl_reg_rdata = 32'(map_start);
    end else if (reg_unit_addr == 10'h041) begin
      wl_reg_hit   = 1'b1;
      wl_reg_rdata = 32'(map_gap);
    end else if (reg_unit_addr == 10'h042) begin
      wl_reg_hit   = 1'b1;
      wl_reg_rdata = 32'(map_spare_ptr);
    end else if (reg_unit_addr == 10'h043) begin
      wl_reg_hit   = 1'b1;
      wl_reg_rdata = map_rewrite;
    end else if (reg_unit_addr >= 10'h060 && reg_unit_addr < 10'h080) begin
      wl_reg_hit = 1'b1;
      map_index = int'(reg_unit_addr - 10'h060);
      wl_reg_rdata = 32'(map_region[map_index]);
    end else if (reg_unit_addr >= 10'h080 && reg_unit_addr < 10'h0c0) begin
      wl_reg_hit = 1'b1;
      map_index = int'(reg_unit_addr - 10'h080);
      wl_reg_rdata = map_retire[map_index];
    end
  end

  assign wl_reg_wr_err = wl_reg_hit & cfg.host_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_start <= '0;
      map_gap <= 16'd32768;
      map_spare_ptr <= '0;
      map_rewrite <= '0;
      for (int i = 0; i < 32; i++) map_region[i] <= '0;
      for (int i = 0; i < 64; i++) map_retire[i] <= '0;
    end else if (reg_unit_wr.write && wl_reg_hit && !cfg.host_en) begin
      if (reg_unit_wr.addr == 10'h040) map_start <= reg_unit_wr.wdata[14:0];
      else if (reg_unit_wr.addr == 10'h041) map_gap <= reg_unit_wr.wdata[15:0];
      else if (reg_unit_wr.addr == 10'h042) map_spare_ptr <= reg_unit_wr.wdata[6:0];
      else if (reg_unit_wr.addr == 10'h043) map_rewrite <= reg_unit_wr.wdata & 32'h8000_ffff;
      else if (reg_unit_wr.addr < 10'h080) map_region[map_index] <= reg_unit_wr.wdata[1:0];
      else map_retire[map_index] <= reg_unit_wr.wdata & 32'h803f_ffff;
    end
  end

  // Stand-in for the region counters: a pattern made from the address
  assign ref_reg_hit   = (reg_unit_addr >= 10'h0c0) && (reg_unit_addr < 10'h100);
  assign ref_reg_rdata = ref_reg_hit ? {16'h00a5, 6'd0, reg_unit_addr} : '0;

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
    if (waits != 0) fail($sformatf("write 0x%03x: %0d wait states", addr, waits));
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
    add_row("IRQ_STATUS", 12'h00c, ACC_W1C, 32'h0, 32'h0000_00ff);
    add_row("IRQ_ENABLE", 12'h010, ACC_RW, 32'h0, 32'h0000_00ff);
    add_row("MAP_SEQ", 12'h014, ACC_RO, 32'h0, 32'h0);
    add_row("MAP_ACK", 12'h018, ACC_RW, 32'h0, 32'h0000_ffff);
    add_row("TIMING0", 12'h020, ACC_RW, 32'h0000_1008, 32'h0000_ff0f);
    add_row("TIMING1", 12'h024, ACC_RW, 32'h0008_1804, 32'h00ff_ffff);
    add_row("PV_LIMITS", 12'h028, ACC_RW, 32'h0001_0844, 32'h0007_7fff);
    add_row("CUR_WEIGHT", 12'h02c, ACC_RW, 32'h8001_0204, 32'hffff_ffff);
    add_row("ARB", 12'h030, ACC_RW, 32'h0000_0008, 32'h0000_00ff);
    add_row("WEAR", 12'h034, ACC_RW, 32'h0000_0064, 32'h0000_ffff);
    add_row("SCRUB", 12'h038, ACC_RW, 32'h0332_0400, 32'h0337_ffff);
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
  endfunction

  // Value a register reads after a full-word write, with the clamps of the legal ranges
  function automatic logic [31:0] written_value(input reg_row_t row, input logic [31:0] data);
    logic [31:0] value;
    value = data & row.mask;
    if (row.name == "TIMING0" && value[3:0] < 2) value[3:0] = 4'd2;
    if (row.name == "TIMING1") begin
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
      apb_read(reg_table[i].addr, data);
      check_equal($sformatf("%s reset value of %s", when, reg_table[i].name), data,
                  reg_table[i].reset_value);
    end
    read_check(12'h100, 32'h0, "START");
    read_check(12'h104, 32'h0000_8000, "GAP");
    read_check(12'h108, 32'h0, "SPARE_PTR");
    read_check(12'h10c, 32'h0, "REWRITE");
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
    apb_write(12'h300, 32'h1, 4'hf, 1'b1);
    apb_write(12'h3fc, 32'h1, 4'hf, 1'b1);
    read_check(12'h304, 32'h00a5_00c1, "PCOUNT1 stand-in");
    read_check(12'h3fc, 32'h00a5_00ff, "AGE31 stand-in");
  endtask

  task automatic check_unmapped();
    logic [11:0] holes[] = '{
        12'h01c,
        12'h068,
        12'h07c,
        12'h0e0,
        12'h0fc,
        12'h110,
        12'h17c,
        12'h418,
        12'h500,
        12'hffc
    };
    logic [31:0] data;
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
    apb_write(12'h104, 32'h0000_1234, 4'b0001);
    read_check(12'h104, 32'h0000_8034, "GAP byte 0 through the unit");
    apb_write(12'h104, 32'h0000_8000);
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
    apb_write(12'h030, 32'h0000_005a);
    if (cfg.read_run_limit !== 8'h5a) fail("cfg ARB");
    apb_write(12'h034, 32'h0000_1357);
    if (cfg.gap_interval !== 16'h1357) fail("cfg WEAR");
    apb_write(12'h038, 32'h0231_5555);
    if (cfg.scrub_idle !== 16'h5555 || cfg.refresh_bits !== 3'd1 || cfg.refresh_age !== 2'd3 ||
        cfg.migrate_wear !== 2'd2)
      fail("cfg SCRUB");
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
    apb_write(12'h2fc, 32'hffff_ffff);
    read_check(12'h2fc, 32'h803f_ffff, "RETIRE63");
    busy = 1'b1;
    apb_write(12'h100, 32'h0000_0001, 4'hf, 1'b1);
    read_check(12'h100, 32'h0000_1234, "START kept while busy");
    read_check(12'h008, 32'h0000_0001, "STATUS.BUSY");
    busy = 1'b0;
    apb_write(12'h004, 32'h0000_0001);
    apb_write(12'h100, 32'h0000_0002, 4'hf, 1'b1);
    read_check(12'h100, 32'h0000_1234, "START kept while HOST_EN set");
    apb_write(12'h018, 32'h0000_0003);
    read_check(12'h018, 32'h0000_0003, "MAP_ACK written while HOST_EN set");
    apb_write(12'h004, 32'h0000_0004);
    apb_write(12'h100, 32'h0);
    apb_write(12'h1fc, 32'h0);
    apb_write(12'h2fc, 32'h0);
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
    check_map_hold();
    check_irq();
    check_counters_and_log();
    check_reset_protocol();
    check_reset_mid_traffic();
    check_first_cycle();
    check_reset_values("final");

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
