// Formal harness of the translation: two logical lines never share a row of one bank
//
// Two copies of the wear leveler take the same register writes and the same job completions, so
// they hold the same map, and each translates its own symbolic line in the same cycles, offered
// on all of its LA inputs. Software writes and job completions are free, and with two banks so
// is the bank of each completion.
module lzf_wear_lvl_formal
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1,
    parameter int unsigned RETIRE_INDEX_W = 6,
    // 1: prove that the table never repeats a slot or a spare. 0: assume that and prove the map.
    parameter bit TABLE_PROOF = 1'b0
) (
    input logic                           clk,
    input logic                           host_en_free,
    input map_wr_t                        wr_free,
    input logic                           pre_valid_free,
    input logic                           pre_host_free,
    input logic                           pre_retry_free,
    input logic    [          2*LA_W-1:0] lines_free,
    input logic    [      APB_ADDR_W-1:2] rd_addr_free,
    input logic    [2*RETIRE_INDEX_W-1:0] pair_free,
    input job_result_t                    result_free,
    input region_cmd_t                    region_free,
    input patrol_req_t                    patrol_free,
    input logic                           maint_start_free
);

  localparam int unsigned RETIRE_VALID_BIT = 31;
  localparam int unsigned RETIRE_SPARE_LSB = 16;
  localparam int unsigned BANK_LINES = bank_lines(BANKS);
  localparam int unsigned BANK_SPARES = bank_spares(BANKS);
  localparam row_t LAST_ROW = row_t'(BANK_LINES + BANK_SPARES);
  localparam row_t SPARE_ROW_BASE = row_t'(BANK_LINES + 1);
  localparam slot_t LAST_SLOT = slot_t'(BANK_LINES);
  localparam la_t LINE_MASK = la_t'(BANK_LINES - 1);

  function automatic int unsigned bank_index(bank_t bank);
    return (BANKS > 1) ? int'(bank) : 0;
  endfunction

  // Reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // Two distinct logical lines, free in the first cycle and constant after it
  la_t line_a;
  la_t line_b;
  logic [2*LA_W-1:0] lines_q;

  assign line_a = lines_free[LA_W-1:0];
  assign line_b = lines_free[2*LA_W-1:LA_W];

  always @(posedge clk) lines_q <= lines_free;

  always_comb begin
    assume (line_a != line_b);
    if (started_q) begin
      assume (lines_free == lines_q);
    end
  end

  // Configuration: only HOST_EN and the gap interval matter here
  cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.host_en = host_en_free;
    cfg.gap_interval = 16'd1;
  end

  // A job completion never meets a decision (the arbiter decides nothing while a job holds the
  // macro) or a map register write (which the register file refuses while a job keeps BUSY set)
  always_comb begin
    assume (result_free.spares <= RERUN_W'(RERUNS_MAX));
    if (result_free.valid) begin
      assume (!pre_valid_free);
      assume (!wr_free.write);
    end
  end

  // Two translators on one write stream. The first one reads GAP back on its register port.
  xlate_t xlate_a;
  xlate_t xlate_b;
  logic [APB_DATA_W-1:0] rdata_a;
  logic [APB_DATA_W-1:0] rdata_b;
  logic hit_a;
  logic hit_b;
  logic wr_err_a;
  logic wr_err_b;
  logic [MAP_SEQ_W-1:0] map_seq_a;
  logic [MAP_SEQ_W-1:0] map_seq_b;
  logic map_change_a;
  logic map_change_b;
  la_t [BANKS-1:0] start_a;
  la_t [BANKS-1:0] start_b;
  la_t job_sum_a;
  la_t job_sum_b;
  bank_t bank_a;
  bank_t bank_b;

  // A job's line comes with its bank's START added, as the line buffer offers it
  assign bank_a = la_bank(line_a, BANKS);
  assign bank_b = la_bank(line_b, BANKS);
  assign job_sum_a = la_plus_start(line_a, start_a[bank_index(bank_a)], BANKS);
  assign job_sum_b = la_plus_start(line_b, start_b[bank_index(bank_b)], BANKS);

  lzf_wear_lvl #(
      .BANKS(BANKS)
  ) u_dut_a (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_i             (cfg),
      .arb_wl_pre_valid_i(pre_valid_free),
      .arb_wl_pre_load_i (pre_valid_free),
      .arb_wl_pre_host_i (pre_host_free),
      .arb_wl_pre_retry_i(pre_retry_free),
      .rd_wl_host_la_i   (line_a),
      .rd_wl_retry_la_i  ({BANKS{line_a}}),
      .rd_wl_park_la_i   ({BANKS{line_a}}),
      .arb_wl_slot_pick_i('0),
      .lb_wl_job_sum_i   (job_sum_a),
      .wl_lb_start_o     (start_a),
      .wl_xlate_o        (xlate_a),
      .reg_unit_wr_i     (wr_free),
      .reg_unit_addr_i   (RA_GAP),
      .wl_reg_rdata_o    (rdata_a),
      .wl_reg_hit_o      (hit_a),
      .wl_reg_wr_err_o   (wr_err_a),
      .wl_map_seq_o      (map_seq_a),
      .wl_map_change_o   (map_change_a),
      .pv_job_result_i   (result_free),
      .scrub_wl_region_i (region_free),
      .scrub_arb_patrol_i(patrol_free),
      .arb_wl_maint_start_i(maint_start_free),
      .wl_arb_maint_o    (),
      .wl_arb_maint_first_o(),
      .wl_arb_rewrite_valid_o(),
      .wl_arb_rewrite_la_o(),
      .wl_pv_spare_ptr_o (),
      .wl_scrub_format_o (),
      .wl_scrub_migrate_o(),
      .wl_scrub_gap_o    ()
  );

  lzf_wear_lvl #(
      .BANKS(BANKS)
  ) u_dut_b (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_i             (cfg),
      .arb_wl_pre_valid_i(pre_valid_free),
      .arb_wl_pre_load_i (pre_valid_free),
      .arb_wl_pre_host_i (pre_host_free),
      .arb_wl_pre_retry_i(pre_retry_free),
      .rd_wl_host_la_i   (line_b),
      .rd_wl_retry_la_i  ({BANKS{line_b}}),
      .rd_wl_park_la_i   ({BANKS{line_b}}),
      .arb_wl_slot_pick_i('0),
      .lb_wl_job_sum_i   (job_sum_b),
      .wl_lb_start_o     (start_b),
      .wl_xlate_o        (xlate_b),
      .reg_unit_wr_i     (wr_free),
      .reg_unit_addr_i   (rd_addr_free),
      .wl_reg_rdata_o    (rdata_b),
      .wl_reg_hit_o      (hit_b),
      .wl_reg_wr_err_o   (wr_err_b),
      .wl_map_seq_o      (map_seq_b),
      .wl_map_change_o   (map_change_b),
      .pv_job_result_i   (result_free),
      .scrub_wl_region_i (region_free),
      .scrub_arb_patrol_i(patrol_free),
      .arb_wl_maint_start_i(maint_start_free),
      .wl_arb_maint_o    (),
      .wl_arb_maint_first_o(),
      .wl_arb_rewrite_valid_o(),
      .wl_arb_rewrite_la_o(),
      .wl_pv_spare_ptr_o (),
      .wl_scrub_format_o (),
      .wl_scrub_migrate_o(),
      .wl_scrub_gap_o    ()
  );


  // Grant cycle follows a pre-translate
  logic grant_q = 1'b0;

  always @(posedge clk) grant_q <= rst_n && pre_valid_free;

  // Properties
  slot_t gap;
  slot_t gap_of_a;
  slot_t gap_of_b;

  assign gap = rdata_a[SLOT_W-1:0];
  assign gap_of_a = u_dut_a.gap_bank[bank_index(xlate_a.bank)];
  assign gap_of_b = u_dut_a.gap_bank[bank_index(xlate_b.bank)];

  function automatic region_t region_rule(bank_t bank, slot_t slot);
    if (BANKS > 1) begin
      return (slot == LAST_SLOT) ? region_t'({bank, 4'hf})
          : region_t'({bank, slot[REGION_SHIFT+:REGION_W-1]});
    end
    return slot[SLOT_W-1] ? region_t'(REGIONS - 1) : slot[REGION_SHIFT+:REGION_W];
  endfunction

  always @(posedge clk) begin
    if (!TABLE_PROOF && rst_n && grant_q) begin
      // injective: two lines never share a row of one bank
      assert ((xlate_a.row != xlate_b.row) || (xlate_a.bank != xlate_b.bank));

      // each line in its own bank
      assert (xlate_a.bank == bank_a);
      assert (xlate_b.bank == bank_b);

      // rows inside the bank, never the gap slot
      assert (xlate_a.row <= LAST_ROW);
      assert (xlate_b.row <= LAST_ROW);
      assert (xlate_a.slot <= LAST_SLOT && xlate_a.slot != gap_of_a);
      assert (xlate_b.slot <= LAST_SLOT && xlate_b.slot != gap_of_b);
      assert (xlate_a.row != row_t'(gap_of_a));
      assert (xlate_b.row != row_t'(gap_of_b));

      // a retired slot goes to a spare row, any other slot to its own row
      assert (xlate_a.retired ? xlate_a.row >= SPARE_ROW_BASE : xlate_a.row == row_t'(xlate_a.slot));
      assert (xlate_b.retired ? xlate_b.row >= SPARE_ROW_BASE : xlate_b.row == row_t'(xlate_b.slot));

      // region of the slot, the bank's last slot in the bank's last region
      assert (xlate_a.region == region_rule(xlate_a.bank, xlate_a.slot));
    end
  end

  // Table invariant, per bank. The table proof watches one symbolic pair of entries, which is
  // inductive on its own, so it holds for every pair.
  logic [RETIRE_INDEX_W-1:0] pair_q;
  logic [RETIRE_INDEX_W-1:0] entry_e;
  logic [RETIRE_INDEX_W-1:0] entry_f;

  assign entry_e = pair_free[RETIRE_INDEX_W-1:0];
  assign entry_f = pair_free[2*RETIRE_INDEX_W-1:RETIRE_INDEX_W];

  always @(posedge clk) pair_q <= pair_free;

  always_comb begin
    assume (entry_e != entry_f);
    if (started_q) begin
      assume (pair_free == pair_q);
    end
  end

  if (TABLE_PROOF) begin : g_table
    bank_t bank_e;
    bank_t bank_f;

    assign bank_e = u_dut_a.retire_bank[entry_e];
    assign bank_f = u_dut_a.retire_bank[entry_f];

    always @(posedge clk) begin
      if (rst_n && u_dut_a.retire_valid[entry_e] && u_dut_a.retire_valid[entry_f]
          && (bank_e == bank_f)) begin
        assert (u_dut_a.retire_slot[entry_e] != u_dut_a.retire_slot[entry_f]);
        assert (u_dut_a.retire_spare[entry_e] != u_dut_a.retire_spare[entry_f]);
      end
      if (rst_n && u_dut_a.retire_valid[entry_e]) begin
        assert ((SPARE_W + 1)'(u_dut_a.retire_spare[entry_e])
            < u_dut_a.spare_ptr_bank[bank_index(bank_e)]);
      end
      if (rst_n && u_dut_a.retire_valid[entry_f]) begin
        assert ((SPARE_W + 1)'(u_dut_a.retire_spare[entry_f])
            < u_dut_a.spare_ptr_bank[bank_index(bank_f)]);
      end
      if (rst_n) begin
        for (int b = 0; b < BANKS; b++) begin
          assert (u_dut_a.spare_ptr_bank[b] <= (SPARE_W + 1)'(BANK_SPARES));
        end
      end
    end
  end else begin : g_map
    // Instances of the table invariant for the two slots being translated: each slot hits at most
    // one entry, its spare is one of its bank's, and the entries hit for the two lines of one bank
    // hold different spares. This keeps the map proof linear in the table size.
    logic [SPARES-1:0] hits_a;
    logic [SPARES-1:0] hits_b;
    logic [RETIRE_INDEX_W-1:0] index_a;
    logic [RETIRE_INDEX_W-1:0] index_b;

    assign hits_a = u_dut_a.u_map_xlate.retire_hit_grant;
    assign hits_b = u_dut_b.u_map_xlate.retire_hit_grant;

    always_comb begin
      index_a = '0;
      index_b = '0;
      for (int e = 0; e < SPARES; e++) begin
        if (hits_a[e]) begin
          index_a = RETIRE_INDEX_W'(e);
        end
        if (hits_b[e]) begin
          index_b = RETIRE_INDEX_W'(e);
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        assume ((hits_a & (hits_a - 1'b1)) == '0);
        assume ((hits_b & (hits_b - 1'b1)) == '0);
        if (hits_a != '0) begin
          assume ((SPARE_W + 1)'(u_dut_a.retire_spare[index_a]) < (SPARE_W + 1)'(BANK_SPARES));
        end
        if (hits_b != '0) begin
          assume ((SPARE_W + 1)'(u_dut_a.retire_spare[index_b]) < (SPARE_W + 1)'(BANK_SPARES));
        end
        if (hits_a != '0 && hits_b != '0 && index_a != index_b
            && (u_dut_a.retire_bank[index_a] == u_dut_a.retire_bank[index_b])) begin
          assume (u_dut_a.retire_spare[index_a] != u_dut_a.retire_spare[index_b]);
        end
      end
    end
  end

  // Slot of a line by the start-gap rule of its bank, from the map registers
  function automatic slot_t slot_rule(la_t la, la_t start, slot_t gap);
    la_t base;
    base = (la + start) & LINE_MASK;
    return {1'b0, base} + slot_t'({1'b0, base} >= gap);
  endfunction

  // The translated slot follows the rule when START and GAP held still from the decision to the
  // grant, and a gap move carries the line of its source slot to the old gap slot while every
  // other line keeps its slot. A move of the other bank leaves the line where it was.
  la_t start_prev_q;
  slot_t gap_prev_q;
  logic move_prev_q = 1'b0;
  la_t start_now;
  slot_t gap_now;

  assign start_now = u_dut_a.start_bank[bank_index(bank_a)];
  assign gap_now = u_dut_a.gap_bank[bank_index(bank_a)];

  always @(posedge clk) begin
    start_prev_q <= start_now;
    gap_prev_q <= gap_now;
    move_prev_q <= rst_n && result_free.valid && (result_free.kind == JOB_MOVE)
        && !(wr_free.write && !wr_err_a);
  end

  always @(posedge clk) begin
    if (!TABLE_PROOF && rst_n && grant_q && (start_prev_q == start_now)
        && (gap_prev_q == gap_now)) begin
      assert (xlate_a.slot == slot_rule(line_a, start_now, gap_now));
    end
    if (!TABLE_PROOF && rst_n && move_prev_q) begin
      if (slot_rule(line_a, start_prev_q, gap_prev_q)
          == ((gap_prev_q == '0) ? LAST_SLOT : gap_prev_q - 1'b1)) begin
        assert ((slot_rule(line_a, start_now, gap_now) == gap_prev_q)
            || ((start_now == start_prev_q) && (gap_now == gap_prev_q)));
      end else begin
        assert (slot_rule(line_a, start_now, gap_now)
            == slot_rule(line_a, start_prev_q, gap_prev_q));
      end
    end
  end

  // Lemmas for induction: GAP and START in range, the two sums apart by the line distance within
  // their bank, and both copies hold one map
  always @(posedge clk) begin
    if (!TABLE_PROOF && rst_n) begin
      assert (gap <= LAST_SLOT);
      for (int b = 0; b < BANKS; b++) begin
        assert (u_dut_a.gap_bank[b] <= LAST_SLOT);
        assert ((u_dut_a.start_bank[b] & ~LINE_MASK) == '0);
      end
      if (grant_q) begin
        assert (u_dut_a.u_map_xlate.pre_host_q == u_dut_b.u_map_xlate.pre_host_q);
        assert (la_bank(u_dut_a.u_map_xlate.pre_sum_q.host_sum, BANKS) == bank_a);
        assert (la_bank(u_dut_b.u_map_xlate.pre_sum_q.host_sum, BANKS) == bank_b);
        assert (la_bank(u_dut_a.u_map_xlate.pre_sum_q.other_sum, BANKS) == bank_a);
        assert (la_bank(u_dut_b.u_map_xlate.pre_sum_q.other_sum, BANKS) == bank_b);
        if (bank_a == bank_b) begin
          assert ((la_t'(u_dut_a.u_map_xlate.pre_sum_q.host_sum
              - u_dut_b.u_map_xlate.pre_sum_q.host_sum) & LINE_MASK)
              == (la_t'(line_a - line_b) & LINE_MASK));
          assert ((la_t'(u_dut_a.u_map_xlate.pre_sum_q.other_sum
              - u_dut_b.u_map_xlate.pre_sum_q.other_sum) & LINE_MASK)
              == (la_t'(line_a - line_b) & LINE_MASK));
        end
      end
      for (int b = 0; b < BANKS; b++) begin
        assert (u_dut_a.start_bank[b] == u_dut_b.start_bank[b]);
        assert (u_dut_a.gap_bank[b] == u_dut_b.gap_bank[b]);
        assert (u_dut_a.spare_ptr_bank[b] == u_dut_b.spare_ptr_bank[b]);
      end
      for (int e = 0; e < SPARES; e++) begin
        assert (u_dut_a.retire_valid[e] == u_dut_b.retire_valid[e]);
        assert (u_dut_a.retire_slot[e] == u_dut_b.retire_slot[e]);
        assert (u_dut_a.retire_spare[e] == u_dut_b.retire_spare[e]);
        assert (u_dut_a.retire_bank[e] == u_dut_b.retire_bank[e]);
      end
    end
  end

endmodule
