// Checker bound to lzf_wear_lvl: translation against a shadow map, and the map invariants
module lzf_wear_lvl_chk
  import lzf_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input cfg_t    cfg_i,
    input logic    arb_wl_pre_valid_i,
    input la_t     arb_wl_pre_la_i,
    input logic    arb_wl_pre_host_i,
    input la_t     rd_wl_host_la_i,
    input xlate_t  wl_xlate_o,
    input map_wr_t reg_unit_wr_i,
    input logic    wl_reg_wr_err_o
);

  localparam int unsigned VERSION_W = 32;

  // Shadow of the map, built from the accepted register writes
  la_t start_q;
  slot_t gap_q;
  logic [REGIONS-1:0] format_q;
  logic [SPARES-1:0] retire_valid_q;
  slot_t retire_slot_q[SPARES];
  logic [SPARE_W-1:0] retire_spare_q[SPARES];
  logic [VERSION_W-1:0] version_q;

  logic map_write;
  logic retire_write;
  int unsigned retire_index;
  logic new_valid;
  slot_t new_slot;
  logic [SPARE_W-1:0] new_spare;
  logic duplicate;

  int unsigned word;
  logic region_addr;
  logic retire_addr;

  assign word = int'(reg_unit_wr_i.addr);
  assign region_addr = (word >= int'(RA_REGION0)) && (word < int'(RA_REGION0) + REGIONS);
  assign retire_addr = (word >= int'(RA_RETIRE0)) && (word < int'(RA_RETIRE0) + SPARES);
  assign map_write = reg_unit_wr_i.write && !wl_reg_wr_err_o
      && ((reg_unit_wr_i.addr == RA_START) || (reg_unit_wr_i.addr == RA_GAP) || region_addr
          || retire_addr);
  assign retire_write = map_write && retire_addr;
  assign retire_index = word - int'(RA_RETIRE0);
  assign new_valid = reg_unit_wr_i.wdata[31];
  assign new_slot = reg_unit_wr_i.wdata[SLOT_W-1:0];
  assign new_spare = reg_unit_wr_i.wdata[16+:SPARE_W];

  always_comb begin
    duplicate = 1'b0;
    for (int i = 0; i < SPARES; i++) begin
      if (retire_valid_q[i] && (i != retire_index)
          && ((retire_slot_q[i] == new_slot) || (retire_spare_q[i] == new_spare))) begin
        duplicate = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '0;
      gap_q <= slot_t'(GAP_RESET);
      format_q <= '0;
      retire_valid_q <= '0;
      version_q <= '0;
      for (int i = 0; i < SPARES; i++) begin
        retire_slot_q[i]  <= '0;
        retire_spare_q[i] <= '0;
      end
    end else if (map_write) begin
      version_q <= version_q + 1'b1;
      if (reg_unit_wr_i.addr == RA_START) begin
        start_q <= reg_unit_wr_i.wdata[LA_W-1:0];
      end else if (reg_unit_wr_i.addr == RA_GAP) begin
        gap_q <= (reg_unit_wr_i.wdata[SLOT_W-1:0] > slot_t'(LINES)) ? slot_t'(LINES)
            : reg_unit_wr_i.wdata[SLOT_W-1:0];
      end else if (retire_write) begin
        retire_valid_q[retire_index] <= new_valid;
        retire_slot_q[retire_index]  <= new_slot;
        retire_spare_q[retire_index] <= new_spare;
      end else begin
        format_q[word-int'(RA_REGION0)] <= reg_unit_wr_i.wdata[0];
      end
    end
  end

  // Map writes only with host access off, and the CAM stays one-to-one
  a_write_host_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reg_unit_wr_i.write && cfg_i.host_en) |-> !map_write)
  else $error("map register written while host access is on");

  a_cam_unique :
  assert property (@(posedge clk) disable iff (!rst_n) (retire_write && new_valid) |-> !duplicate)
  else $error("retirement table written with a slot or a spare it already holds");

  a_duplicate_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reg_unit_wr_i.write && retire_addr && new_valid && duplicate) |-> wl_reg_wr_err_o)
  else $error("duplicate retirement entry not refused");

  // Sampled translations
  logic sample_q;
  la_t sample_la_q;
  logic write_seen_q;
  logic pair_q;
  la_t pair_la_q;
  row_t pair_row_q;
  logic [VERSION_W-1:0] pair_version_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q <= 1'b0;
      sample_la_q <= '0;
      write_seen_q <= 1'b0;
      pair_q <= 1'b0;
      pair_la_q <= '0;
      pair_row_q <= '0;
      pair_version_q <= '0;
    end else begin
      sample_q <= arb_wl_pre_valid_i;
      write_seen_q <= map_write;
      if (arb_wl_pre_valid_i) begin
        sample_la_q <= arb_wl_pre_host_i ? rd_wl_host_la_i : arb_wl_pre_la_i;
      end
      if (sample_q && !write_seen_q) begin
        pair_q <= 1'b1;
        pair_la_q <= sample_la_q;
        pair_row_q <= wl_xlate_o.row;
        pair_version_q <= version_q;
      end
    end
  end

  slot_t model_slot;
  region_t model_region;
  logic model_retired;
  row_t model_row;
  la_t inverse_la;
  logic check;

  always_comb begin
    la_t sum;
    sum = sample_la_q + start_q;
    model_slot = slot_t'(sum) + slot_t'(slot_t'(sum) >= gap_q);
    model_region = model_slot[SLOT_W-1] ? region_t'(REGIONS - 1) : model_slot[REGION_SHIFT+:REGION_W];
    model_retired = 1'b0;
    model_row = model_slot;
    for (int i = 0; i < SPARES; i++) begin
      if (retire_valid_q[i] && (retire_slot_q[i] == model_slot)) begin
        model_retired = 1'b1;
        model_row = row_t'(SPARE_BASE + int'(retire_spare_q[i]));
      end
    end
    inverse_la = la_t'(wl_xlate_o.slot - slot_t'(wl_xlate_o.slot > gap_q) - slot_t'(start_q));
  end

  assign check = sample_q && !write_seen_q;

  a_xlate_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      check |-> (wl_xlate_o.slot == model_slot) && (wl_xlate_o.row == model_row)
                && (wl_xlate_o.region == model_region) && (wl_xlate_o.retired == model_retired)
                && (wl_xlate_o.fmt == fmt_e'(format_q[model_region])))
  else $error("translation of line %0d differs from the start-gap model", sample_la_q);

  a_xlate_inverse :
  assert property (@(posedge clk) disable iff (!rst_n)
      (check && (gap_q <= slot_t'(LINES))) |-> (inverse_la == sample_la_q)
                                              && (wl_xlate_o.slot != gap_q))
  else $error("slot of line %0d does not map back to it", sample_la_q);

  a_xlate_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
      (check && pair_q && (pair_version_q == version_q) && (gap_q <= slot_t'(LINES)))
      |-> ((pair_la_q == sample_la_q) == (pair_row_q == wl_xlate_o.row)))
  else $error("lines %0d and %0d break the one-to-one map", pair_la_q, sample_la_q);

  a_row_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (check && (gap_q <= slot_t'(LINES))) |-> (wl_xlate_o.row < row_t'(ROWS)))
  else $error("translated row out of range");

endmodule
