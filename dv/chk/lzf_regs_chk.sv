// Checker bound to lzf_regs: APB protocol, reset values and unit side doors
module lzf_regs_chk
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             psel,
    input logic                             penable,
    input logic                             pwrite,
    input logic      [APB_ADDR_W-1:0]       paddr,
    input logic      [APB_DATA_W-1:0]       pwdata,
    input logic      [           3:0]       pstrb,
    input logic      [APB_DATA_W-1:0]       prdata,
    input logic                             pready,
    input logic                             pslverr,
    input cfg_t                             cfg_o,
    input map_wr_t                          reg_unit_wr_o,
    input logic      [APB_DATA_W-1:0]       wl_reg_rdata_i,
    input logic                             wl_reg_hit_i,
    input logic      [APB_DATA_W-1:0]       ref_reg_rdata_i,
    input logic                             ref_reg_hit_i,
    input logic                             tel_reg_hit_i,
    input logic                             busy_i
);

  // The first sampled edge can precede any reset edge in a run from a random start
  bit first_edge_seen_q = 1'b0;

  always @(posedge clk) first_edge_seen_q <= 1'b1;


  // Reset configuration, from the register table
  function automatic cfg_t cfg_reset();
    cfg_t cfg;
    cfg = '0;
    cfg.scrub_pause = 1'b1;
    cfg.timing = '{t_sense: 4'd8, t_reset: 8'd4, t_set: 8'd24, t_pset: 8'd8, t_pwrup: 8'd16};
    cfg.pv = '{
        set_max: 4'd4,
        reset_max: 4'd4,
        pset_max: 4'd8,
        retire_odd: 3'd0,
        retire_even: 3'd1
    };
    cfg.current = '{
        reset_weight: 8'd4,
        set_weight: 8'd2,
        pset_weight: 8'd1,
        max_request: 8'd128
    };
    cfg.read_run_limit = 8'd8;
    cfg.pause_reads = 8'd4;
    cfg.gap_interval = 16'd100;
    cfg.scrub_idle = 16'd1024;
    cfg.refresh_bits = 3'd2;
    cfg.refresh_age = 2'd3;
    cfg.migrate_wear = 2'd3;
    cfg.sleep_idle = 16'd256;
    cfg.epoch_shift = 5'd20;
    cfg.age_thresh[0] = 16'h0010;
    cfg.age_thresh[1] = 16'h0100;
    cfg.age_thresh[2] = 16'h1000;
    cfg.wear_thresh[0] = 24'h00_0400;
    cfg.wear_thresh[1] = 24'h00_4000;
    cfg.wear_thresh[2] = 24'h04_0000;
    for (int i = 0; i < REF_TABLE_ENTRIES; i++) begin
      cfg.ref_table[i] = '{r2: 6'd40, r1: 6'd22, r0: 6'd17};
    end
    cfg.verify_lo = '{r2: 6'd38, r1: 6'd21, r0: 6'd16};
    cfg.verify_hi = '{r2: 6'd42, r1: 6'd23, r0: 6'd18};
    return cfg;
  endfunction

  logic access;

  assign access = psel && penable && pready;

  // APB sequencing, as seen from the master
  a_penable_with_psel :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("PENABLE without PSEL");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && !penable) |=> (psel && penable))
  else $error("APB setup phase not followed by an access phase");

  a_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && penable) |-> $stable(
      {paddr, pwrite, pwdata, pstrb}
  ))
  else $error("APB address, direction, data or strobes changed during the access phase");

  // Writes to unit registers wait one cycle, every other access none
  logic unit_hit;

  assign unit_hit = wl_reg_hit_i || ref_reg_hit_i;

  a_unit_write_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      (psel && !penable && pwrite && unit_hit) |=> !pready ##1 pready)
  else $error("unit register write without exactly one wait state");

  a_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      (psel && !penable && !(pwrite && unit_hit)) |=> pready)
  else $error("wait state on an access that needs none");

  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) access |=> !penable)
  else $error("PENABLE held after a completed access");

  // Slave response
  a_pready_low_in_reset :
  assert property (@(posedge clk) first_edge_seen_q && !rst_n |-> !pready)
  else $error("PREADY high in reset");

  a_pslverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> access)
  else $error("PSLVERR outside an access phase");

  a_prdata_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !(access && !pwrite) |-> (prdata == '0))
  else $error("PRDATA driven outside a read access");

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pready, pslverr}
  ) && (!(access && !pwrite) || !$isunknown(
      prdata
  )))
  else $error("APB response unknown");

  // Reset values
  a_cfg_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> (cfg_o == cfg_reset()))
  else $error("configuration differs from its reset values");

  // Side doors toward the units
  logic [APB_ADDR_W-1:2] word_addr;
  logic map_range;
  logic ref_range;

  assign word_addr = paddr[APB_ADDR_W-1:2];
  // With two banks the map registers of bank 1 follow REWRITE
  localparam logic [APB_ADDR_W-1:2] MAP_LAST = (BANKS > 1) ? RA_SPARE_PTR1 : RA_REWRITE;

  assign map_range = (word_addr inside {[RA_START : MAP_LAST]}) ||
      (word_addr inside {[RA_REGION0 : RA_REGION0 + 10'd31]}) ||
      (word_addr inside {[RA_RETIRE0 : RA_RETIRE0 + 10'd63]});
  assign ref_range = word_addr inside {[RA_PCOUNT0 : RA_AGE0 + 10'd31]};

  // Identification and status words
  a_id_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (access && !pwrite && (word_addr == RA_ID)) |-> (prdata == LZF_ID_VALUE) && !pslverr)
  else $error("ID read differs from its constant");

  a_version_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (access && !pwrite && (word_addr == RA_VERSION)) |->
      (prdata == {15'd0, (BANKS > 1), LZF_VERSION_MAJOR, LZF_VERSION_MINOR}) && !pslverr)
  else $error("VERSION read differs from its constant");

  // With one bank the addresses of bank 1's map registers are unmapped: PSLVERR, read 0 and no
  // wait state
  a_bank1_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((BANKS == 1) && access && (word_addr inside {RA_START1, RA_GAP1, RA_SPARE_PTR1}))
      |-> pslverr && (prdata == '0))
  else $error("bank 1 map register answered with one bank");

  a_bank1_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((BANKS == 1) && psel && !penable
       && (paddr[APB_ADDR_W-1:2] inside {RA_START1, RA_GAP1, RA_SPARE_PTR1}))
      |=> pready)
  else $error("bank 1 map register took a wait state with one bank");

  a_read_only_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      (access && pwrite && (word_addr inside {RA_ID, RA_VERSION, RA_STATUS, RA_MAP_SEQ})) |-> pslverr)
  else $error("write to a read-only register without PSLVERR");

  a_unit_hits_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({wl_reg_hit_i, ref_reg_hit_i, tel_reg_hit_i}))
  else $error("two units claim one register address");

  a_map_hit_range :
  assert property (@(posedge clk) disable iff (!rst_n) wl_reg_hit_i |-> map_range)
  else $error("map unit claims an address outside the map registers");

  a_ref_hit_range :
  assert property (@(posedge clk) disable iff (!rst_n) ref_reg_hit_i |-> ref_range)
  else $error("reference unit claims an address outside the region counters");

  a_unit_write_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_unit_wr_o.write |-> (access && pwrite && (reg_unit_wr_o.addr == word_addr)))
  else $error("unit write outside a write access");

  a_map_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reg_unit_wr_o.write && unit_hit) |-> (!busy_i && !cfg_o.host_en) || pslverr)
  else $error("map register write accepted while the block is busy or HOST_EN is set");

  // The unit sees the word merged in the wait state
  logic [APB_DATA_W-1:0] strobe_mask;
  logic [APB_DATA_W-1:0] prior_word;
  logic [APB_DATA_W-1:0] unit_word_q;

  assign prior_word = wl_reg_hit_i ? wl_reg_rdata_i : ref_reg_rdata_i;

  always_comb begin
    for (int i = 0; i < APB_DATA_W; i++) strobe_mask[i] = pstrb[i/8];
  end

  always_ff @(posedge clk) begin
    if (psel && penable && !pready && pwrite && unit_hit) begin
      unit_word_q <= (pwdata & strobe_mask) | (prior_word & ~strobe_mask);
    end
  end

  a_unit_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_unit_wr_o.write |-> (reg_unit_wr_o.wdata == unit_word_q))
  else $error("unit write word differs from the word merged in the wait state");

endmodule
