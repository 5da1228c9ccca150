// Configuration registers of the APB register file
module lzf_regs_cfg
  import lzf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Access phase from the bus decode
    input  logic                  access_write_i,
    input  logic [APB_ADDR_W-1:2] access_addr_i,
    input  logic [APB_DATA_W-1:0] wdata_i,
    input  logic [           3:0] strb_i,
    output logic [APB_DATA_W-1:0] rdata_o,
    output logic                  hit_o,

    output cfg_t cfg_o
);

  localparam int unsigned AGE_THRESHOLDS = 3;
  localparam int unsigned WEAR_THRESHOLDS = 3;

  // Legal ranges of timing and ladder fields
  localparam logic [3:0] T_SENSE_MIN = 4'd2;
  localparam logic [7:0] T_PULSE_MIN = 8'd1;
  localparam logic [LADDER_W-1:0] LADDER_STEPS_LIMIT = LADDER_W'(LADDER_STEPS_MAX);

  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [APB_ADDR_W-1:2] word_addr_t;

  // Register images with their fields in bit order, most significant first
  typedef struct packed {
    logic pd_en;
    logic sleep_en;
    logic scrub_pause;
    logic map_sync;
    logic host_en;
  } ctrl_reg_t;

  typedef struct packed {
    logic [7:0] t_pwrup;
    logic [3:0] t_sense;
  } timing0_reg_t;

  typedef struct packed {
    logic [7:0] t_pset;
    logic [7:0] t_set;
    logic [7:0] t_reset;
  } timing1_reg_t;

  typedef struct packed {
    logic [15:0] scrub_idle;
    logic [2:0]  refresh_bits;
    logic [1:0]  refresh_age;
    logic [2:0]  migrate_wear;
  } scrub_reg_t;

  typedef struct packed {
    logic [7:0] pause_reads;
    logic [7:0] read_run_limit;
  } arb_reg_t;

  // Reset values
  localparam ctrl_reg_t CTRL_RESET = '{
      pd_en: 1'b0,
      sleep_en: 1'b0,
      scrub_pause: 1'b1,
      map_sync: 1'b0,
      host_en: 1'b0
  };
  localparam timing0_reg_t TIMING0_RESET = '{t_pwrup: 8'd16, t_sense: 4'd8};
  localparam timing1_reg_t TIMING1_RESET = '{t_pset: 8'd8, t_set: 8'd24, t_reset: 8'd4};
  localparam cfg_pv_t PV_RESET = '{
      set_max: 4'd4,
      reset_max: 4'd4,
      pset_max: 4'd8,
      retire_odd: 3'd0,
      retire_even: 3'd1
  };
  localparam cfg_current_t CURRENT_RESET = '{
      reset_weight: 8'd4,
      set_weight: 8'd2,
      pset_weight: 8'd1,
      max_request: 8'd128
  };
  localparam arb_reg_t ARB_RESET = '{pause_reads: 8'd4, read_run_limit: 8'd8};
  localparam logic [15:0] WEAR_RESET = 16'd100;
  localparam scrub_reg_t SCRUB_RESET = '{
      scrub_idle: 16'd1024,
      refresh_bits: 3'd2,
      refresh_age: 2'd3,
      migrate_wear: 3'd3
  };
  localparam logic [15:0] SLEEP_RESET = 16'd256;
  localparam logic [4:0] EPOCH_RESET = 5'd20;
  localparam logic [AGE_W-1:0] AGE_THRESH_RESET[AGE_THRESHOLDS] = '{16'h0010, 16'h0100, 16'h1000};
  localparam logic [PCOUNT_W-1:0] WEAR_THRESH_RESET[WEAR_THRESHOLDS] = '{
      24'h00_0400,
      24'h00_4000,
      24'h04_0000
  };
  localparam ref_set_t REF_READ_RESET = '{r2: 6'd40, r1: 6'd22, r0: 6'd17};
  localparam ref_set_t VERIFY_LO_RESET = '{r2: 6'd38, r1: 6'd21, r0: 6'd16};
  localparam ref_set_t VERIFY_HI_RESET = '{r2: 6'd42, r1: 6'd23, r0: 6'd18};

  // Register layouts on the bus. Reserved bits of a written word are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic word_t ref_to_word(ref_set_t refs);
    return {10'd0, refs.r2, 2'd0, refs.r1, 2'd0, refs.r0};
  endfunction

  function automatic ref_set_t word_to_ref(word_t word);
    return '{r2: word[21:16], r1: word[13:8], r0: word[5:0]};
  endfunction

  function automatic word_t pv_to_word(cfg_pv_t pv);
    return {13'd0, pv.retire_even, 1'b0, pv.retire_odd, pv.pset_max, pv.reset_max, pv.set_max};
  endfunction

  function automatic cfg_pv_t word_to_pv(word_t word);
    return
    '{
        set_max: word[3:0],
        reset_max: word[7:4],
        pset_max: word[11:8],
        retire_odd: word[14:12],
        retire_even: word[18:16]
    }
    ;
  endfunction

  function automatic word_t current_to_word(cfg_current_t current);
    return {current.max_request, current.pset_weight, current.set_weight, current.reset_weight};
  endfunction

  // A weight of 0 is stored as 1, the smallest legal weight
  function automatic logic [7:0] legal_weight(logic [7:0] weight);
    return (weight == 8'd0) ? 8'd1 : weight;
  endfunction

  function automatic cfg_current_t word_to_current(word_t word);
    return
    '{
        reset_weight: legal_weight(word[7:0]),
        set_weight: legal_weight(word[15:8]),
        pset_weight: legal_weight(word[23:16]),
        max_request: word[31:24]
    }
    ;
  endfunction

  function automatic word_t timing0_to_word(timing0_reg_t timing);
    return {16'd0, timing.t_pwrup, 4'd0, timing.t_sense};
  endfunction

  // Out-of-range timings are raised to the smallest legal value when written
  function automatic timing0_reg_t word_to_timing0(word_t word);
    return '{t_pwrup: word[15:8], t_sense: (word[3:0] < T_SENSE_MIN) ? T_SENSE_MIN : word[3:0]};
  endfunction

  function automatic logic [7:0] pulse_width(logic [7:0] width);
    return (width < T_PULSE_MIN) ? T_PULSE_MIN : width;
  endfunction

  function automatic timing1_reg_t word_to_timing1(word_t word);
    return
    '{
        t_pset: pulse_width(word[23:16]),
        t_set: pulse_width(word[15:8]),
        t_reset: pulse_width(word[7:0])
    }
    ;
  endfunction

  function automatic word_t scrub_to_word(scrub_reg_t scrub);
    return {
      5'd0, scrub.migrate_wear, 2'd0, scrub.refresh_age, 1'b0, scrub.refresh_bits, scrub.scrub_idle
    };
  endfunction

  function automatic scrub_reg_t word_to_scrub(word_t word);
    return
    '{
        scrub_idle: word[15:0],
        refresh_bits: word[18:16],
        refresh_age: word[21:20],
        migrate_wear: word[26:24]
    }
    ;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Address decode
  word_addr_t access_addr_s0;
  word_t strobe_mask_s0;
  logic hit_ctrl;
  logic hit_map_ack;
  logic hit_timing0;
  logic hit_timing1;
  logic hit_pv_limits;
  logic hit_cur_weight;
  logic hit_arb;
  logic hit_wear;
  logic hit_scrub;
  logic hit_sleep;
  logic hit_epoch;
  logic hit_age_thresh;
  logic hit_wear_thresh;
  logic hit_verify_lo;
  logic hit_verify_hi;
  logic hit_ladder_steps;
  logic hit_ref_table;
  logic hit_ladder;
  logic [1:0] age_thresh_index;
  logic [1:0] wear_thresh_index;
  logic [3:0] ref_table_index;
  logic [2:0] ladder_index;

  assign access_addr_s0 = access_addr_i;

  for (genvar byte_index = 0; byte_index < 4; byte_index++) begin : g_strobe
    assign strobe_mask_s0[8*byte_index+:8] = {8{strb_i[byte_index]}};
  end

  assign hit_ctrl = (access_addr_s0 == RA_CTRL);
  assign hit_map_ack = (access_addr_s0 == RA_MAP_ACK);
  assign hit_timing0 = (access_addr_s0 == RA_TIMING0);
  assign hit_timing1 = (access_addr_s0 == RA_TIMING1);
  assign hit_pv_limits = (access_addr_s0 == RA_PV_LIMITS);
  assign hit_cur_weight = (access_addr_s0 == RA_CUR_WEIGHT);
  assign hit_arb = (access_addr_s0 == RA_ARB);
  assign hit_wear = (access_addr_s0 == RA_WEAR);
  assign hit_scrub = (access_addr_s0 == RA_SCRUB);
  assign hit_sleep = (access_addr_s0 == RA_SLEEP);
  assign hit_epoch = (access_addr_s0 == RA_EPOCH);
  assign hit_age_thresh = (access_addr_s0 >= RA_AGE_THRESH0) &&
      (access_addr_s0 < RA_AGE_THRESH0 + word_addr_t'(AGE_THRESHOLDS));
  assign hit_wear_thresh = (access_addr_s0 >= RA_WEAR_THRESH0) &&
      (access_addr_s0 < RA_WEAR_THRESH0 + word_addr_t'(WEAR_THRESHOLDS));
  assign hit_verify_lo = (access_addr_s0 == RA_VERIFY_LO);
  assign hit_verify_hi = (access_addr_s0 == RA_VERIFY_HI);
  assign hit_ladder_steps = (access_addr_s0 == RA_LADDER_STEPS);
  assign hit_ref_table = (access_addr_s0 >= RA_REF_TABLE0) &&
      (access_addr_s0 < RA_REF_TABLE0 + word_addr_t'(REF_TABLE_ENTRIES));
  assign hit_ladder = (access_addr_s0 >= RA_LADDER0) &&
      (access_addr_s0 < RA_LADDER0 + word_addr_t'(LADDER_STEPS_MAX));

  assign age_thresh_index = 2'(access_addr_s0 - RA_AGE_THRESH0);
  assign wear_thresh_index = 2'(access_addr_s0 - RA_WEAR_THRESH0);

  // These two bases are aligned to their sizes, so low address bits index them
  assign ref_table_index = access_addr_s0[5:2];
  assign ladder_index = access_addr_s0[4:2];

  assign hit_o = hit_ctrl | hit_map_ack | hit_timing0 | hit_timing1 | hit_pv_limits |
      hit_cur_weight | hit_arb | hit_wear | hit_scrub | hit_sleep | hit_epoch | hit_age_thresh |
      hit_wear_thresh | hit_verify_lo | hit_verify_hi | hit_ladder_steps | hit_ref_table |
      hit_ladder;

  // Storage
  ctrl_reg_t ctrl_q;
  logic [MAP_SEQ_W-1:0] map_ack_q;
  timing0_reg_t timing0_q;
  timing1_reg_t timing1_q;
  cfg_pv_t pv_q;
  cfg_current_t current_q;
  arb_reg_t arb_q;
  logic [15:0] wear_q;
  scrub_reg_t scrub_q;
  logic [15:0] sleep_q;
  logic [4:0] epoch_q;
  logic [AGE_THRESHOLDS-1:0][AGE_W-1:0] age_thresh_q;
  logic [WEAR_THRESHOLDS-1:0][PCOUNT_W-1:0] wear_thresh_q;
  ref_set_t verify_lo_q;
  ref_set_t verify_hi_q;
  logic [LADDER_W-1:0] ladder_steps_q;
  ref_set_t [REF_TABLE_ENTRIES-1:0] ref_table_q;
  ref_offset_t [LADDER_STEPS_MAX-1:0] ladder_q;

  // Three-entry tables: index 3 is outside the hit and reads as zero
  logic [AGE_W-1:0] age_thresh_word;
  logic [PCOUNT_W-1:0] wear_thresh_word;

  assign age_thresh_word = (age_thresh_index < 2'(AGE_THRESHOLDS)) ?
      age_thresh_q[age_thresh_index] : '0;
  assign wear_thresh_word = (wear_thresh_index < 2'(WEAR_THRESHOLDS)) ?
      wear_thresh_q[wear_thresh_index] : '0;

  // Read-back
  // The hits are one-hot, so the read mux is a plain AND-OR of the selected words. A unique
  // case here drew false multiple-match reports from a two-state simulator, which checks it
  // on every pass through the block instead of once the decode has settled.
  word_t local_rdata_s0;

  always_comb begin
    local_rdata_s0 = '0;
    local_rdata_s0 |= {APB_DATA_W{hit_ctrl}} & word_t'(ctrl_q);
    local_rdata_s0 |= {APB_DATA_W{hit_map_ack}} & word_t'(map_ack_q);
    local_rdata_s0 |= {APB_DATA_W{hit_timing0}} & timing0_to_word(timing0_q);
    local_rdata_s0 |= {APB_DATA_W{hit_timing1}} & word_t'(timing1_q);
    local_rdata_s0 |= {APB_DATA_W{hit_pv_limits}} & pv_to_word(pv_q);
    local_rdata_s0 |= {APB_DATA_W{hit_cur_weight}} & current_to_word(current_q);
    local_rdata_s0 |= {APB_DATA_W{hit_arb}} & word_t'(arb_q);
    local_rdata_s0 |= {APB_DATA_W{hit_wear}} & word_t'(wear_q);
    local_rdata_s0 |= {APB_DATA_W{hit_scrub}} & scrub_to_word(scrub_q);
    local_rdata_s0 |= {APB_DATA_W{hit_sleep}} & word_t'(sleep_q);
    local_rdata_s0 |= {APB_DATA_W{hit_epoch}} & word_t'(epoch_q);
    local_rdata_s0 |= {APB_DATA_W{hit_age_thresh}} & word_t'(age_thresh_word);
    local_rdata_s0 |= {APB_DATA_W{hit_wear_thresh}} & word_t'(wear_thresh_word);
    local_rdata_s0 |= {APB_DATA_W{hit_verify_lo}} & ref_to_word(verify_lo_q);
    local_rdata_s0 |= {APB_DATA_W{hit_verify_hi}} & ref_to_word(verify_hi_q);
    local_rdata_s0 |= {APB_DATA_W{hit_ladder_steps}} & word_t'(ladder_steps_q);
    local_rdata_s0 |= {APB_DATA_W{hit_ref_table}} & ref_to_word(ref_table_q[ref_table_index]);
    local_rdata_s0 |= {APB_DATA_W{hit_ladder}} & ref_to_word(ladder_q[ladder_index]);
  end

  assign rdata_o = local_rdata_s0;

  // Write data merged under PSTRB with the current value
  word_t local_wdata_s0;
  logic  local_write_s0;

  assign local_wdata_s0 = (wdata_i & strobe_mask_s0) | (local_rdata_s0 & ~strobe_mask_s0);
  assign local_write_s0 = access_write_i & hit_o;

  // Control and configuration
  lzf_reg #(
      .T(ctrl_reg_t),
      .RESET_VALUE(CTRL_RESET)
  ) u_ctrl (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (local_write_s0 & hit_ctrl),
      .d    (ctrl_reg_t'(local_wdata_s0[$bits(ctrl_reg_t)-1:0])),
      .q    (ctrl_q)
  );

  lzf_reg #(
      .T(logic [MAP_SEQ_W-1:0])
  ) u_map_ack (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (local_write_s0 & hit_map_ack),
      .d    (local_wdata_s0[MAP_SEQ_W-1:0]),
      .q    (map_ack_q)
  );

  lzf_reg #(
      .T(timing0_reg_t),
      .RESET_VALUE(TIMING0_RESET)
  ) u_timing0 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (local_write_s0 & hit_timing0),
      .d    (word_to_timing0(local_wdata_s0)),
      .q    (timing0_q)
  );

  lzf_reg #(
      .T(timing1_reg_t),
      .RESET_VALUE(TIMING1_RESET)
  ) u_timing1 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (local_write_s0 & hit_timing1),
      .d    (word_to_timing1(local_wdata_s0)),
      .q    (timing1_q)
  );

  lzf_reg #(
      .T(cfg_pv_t),
      .RESET_VALUE(PV_RESET)
  ) u_pv_limits (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (local_write_s0 & hit_pv_limits),
      .d    (word_to_pv(local_wdata_s0)),
      .q    (pv_q)
  );

  lzf_reg #(
      .T(cfg_current_t),
      .RESET_VALUE(CURRENT_RESET)
  ) u_cur_weight (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (local_write_s0 & hit_cur_weight),
      .d    (word_to_current(local_wdata_s0)),
      .q    (current_q)
  );

  lzf_reg #(
      .T(arb_reg_t),
      .RESET_VALUE(ARB_RESET)
  ) u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (local_write_s0 & hit_arb),
      .d    (arb_reg_t'(local_wdata_s0[$bits(arb_reg_t)-1:0])),
      .q    (arb_q)
  );

  lzf_reg #(
      .T(logic [15:0]),
      .RESET_VALUE(WEAR_RESET)
  ) u_wear (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (local_write_s0 & hit_wear),
      .d    (local_wdata_s0[15:0]),
      .q    (wear_q)
  );

  lzf_reg #(
      .T(scrub_reg_t),
      .RESET_VALUE(SCRUB_RESET)
  ) u_scrub (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (local_write_s0 & hit_scrub),
      .d    (word_to_scrub(local_wdata_s0)),
      .q    (scrub_q)
  );

  lzf_reg #(
      .T(logic [15:0]),
      .RESET_VALUE(SLEEP_RESET)
  ) u_sleep (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (local_write_s0 & hit_sleep),
      .d    (local_wdata_s0[15:0]),
      .q    (sleep_q)
  );

  lzf_reg #(
      .T(logic [4:0]),
      .RESET_VALUE(EPOCH_RESET)
  ) u_epoch (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (local_write_s0 & hit_epoch),
      .d    (local_wdata_s0[4:0]),
      .q    (epoch_q)
  );

  for (genvar index = 0; index < AGE_THRESHOLDS; index++) begin : g_age_thresh
    lzf_reg #(
        .T(logic [AGE_W-1:0]),
        .RESET_VALUE(AGE_THRESH_RESET[index])
    ) u_age_thresh (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (local_write_s0 & hit_age_thresh & (age_thresh_index == 2'(index))),
        .d    (local_wdata_s0[AGE_W-1:0]),
        .q    (age_thresh_q[index])
    );
  end

  for (genvar index = 0; index < WEAR_THRESHOLDS; index++) begin : g_wear_thresh
    lzf_reg #(
        .T(logic [PCOUNT_W-1:0]),
        .RESET_VALUE(WEAR_THRESH_RESET[index])
    ) u_wear_thresh (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (local_write_s0 & hit_wear_thresh & (wear_thresh_index == 2'(index))),
        .d    (local_wdata_s0[PCOUNT_W-1:0]),
        .q    (wear_thresh_q[index])
    );
  end

  lzf_reg #(
      .T(ref_set_t),
      .RESET_VALUE(VERIFY_LO_RESET)
  ) u_verify_lo (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (local_write_s0 & hit_verify_lo),
      .d    (word_to_ref(local_wdata_s0)),
      .q    (verify_lo_q)
  );

  lzf_reg #(
      .T(ref_set_t),
      .RESET_VALUE(VERIFY_HI_RESET)
  ) u_verify_hi (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (local_write_s0 & hit_verify_hi),
      .d    (word_to_ref(local_wdata_s0)),
      .q    (verify_hi_q)
  );

  // More steps than the ladder has entries are cut to the last entry
  logic [LADDER_W-1:0] ladder_steps_d;

  assign ladder_steps_d = (local_wdata_s0[LADDER_W-1:0] > LADDER_STEPS_LIMIT) ?
      LADDER_STEPS_LIMIT : local_wdata_s0[LADDER_W-1:0];

  lzf_reg #(
      .T(logic [LADDER_W-1:0])
  ) u_ladder_steps (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (local_write_s0 & hit_ladder_steps),
      .d    (ladder_steps_d),
      .q    (ladder_steps_q)
  );

  for (genvar index = 0; index < REF_TABLE_ENTRIES; index++) begin : g_ref_table
    lzf_reg #(
        .T(ref_set_t),
        .RESET_VALUE(REF_READ_RESET)
    ) u_ref_table (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (local_write_s0 & hit_ref_table & (ref_table_index == 4'(index))),
        .d    (word_to_ref(local_wdata_s0)),
        .q    (ref_table_q[index])
    );
  end

  for (genvar index = 0; index < LADDER_STEPS_MAX; index++) begin : g_ladder
    lzf_reg #(
        .T(ref_offset_t)
    ) u_ladder (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (local_write_s0 & hit_ladder & (ladder_index == 3'(index))),
        .d    (ref_offset_t'(word_to_ref(local_wdata_s0))),
        .q    (ladder_q[index])
    );
  end

  // Configuration out
  always_comb begin
    cfg_o = '0;
    cfg_o.host_en = ctrl_q.host_en;
    cfg_o.map_sync = ctrl_q.map_sync;
    cfg_o.scrub_pause = ctrl_q.scrub_pause;
    cfg_o.sleep_en = ctrl_q.sleep_en;
    cfg_o.pd_en = ctrl_q.pd_en;
    cfg_o.map_ack = map_ack_q;
    cfg_o.timing.t_sense = timing0_q.t_sense;
    cfg_o.timing.t_pwrup = timing0_q.t_pwrup;
    cfg_o.timing.t_reset = timing1_q.t_reset;
    cfg_o.timing.t_set = timing1_q.t_set;
    cfg_o.timing.t_pset = timing1_q.t_pset;
    cfg_o.pv = pv_q;
    cfg_o.current = current_q;
    cfg_o.read_run_limit = arb_q.read_run_limit;
    cfg_o.pause_reads = arb_q.pause_reads;
    cfg_o.gap_interval = wear_q;
    cfg_o.scrub_idle = scrub_q.scrub_idle;
    cfg_o.refresh_bits = scrub_q.refresh_bits;
    cfg_o.refresh_age = scrub_q.refresh_age;
    // MIGRATE_WEAR above the last wear bucket: no hardware migration
    cfg_o.migrate_wear = scrub_q.migrate_wear[1:0];
    cfg_o.migrate_off = scrub_q.migrate_wear[2];
    cfg_o.sleep_idle = sleep_q;
    cfg_o.epoch_shift = epoch_q;
    cfg_o.age_thresh = age_thresh_q;
    cfg_o.wear_thresh = wear_thresh_q;
    cfg_o.ref_table = ref_table_q;
    cfg_o.verify_lo = verify_lo_q;
    cfg_o.verify_hi = verify_hi_q;
    cfg_o.ladder_steps = ladder_steps_q;
    cfg_o.ladder = ladder_q;
  end

endmodule
