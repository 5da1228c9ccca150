// Per-region read references: age and program counters, buckets and codes.
//
// Every region has a saturating age counter, advanced together once per epoch,
// and a saturating program count, and software can restore both over APB
// while host access is off. A sweep visits one region a cycle, buckets
// its counters against the thresholds and stores the REF_TABLE entry as the
// region's codes, so a grant only adds the ladder offset of its step.
module lzf_read_ref
  import lzf_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  cfg_t                                                cfg_i,
    input  region_t                                             arb_ref_region_i,
    input  ladder_step_t                                        arb_ref_step_i,
    output ref_set_t                                            ref_arb_codes_o,
    input  region_t                                             pv_ref_region_i,
    output ref_set_t                                            ref_pv_codes_o,
    input  region_event_t                                       pv_ref_prog_i,
    input  age_set_t                                            scrub_ref_age_i = '0,
    output logic          [   REGIONS-1:0][$clog2(BUCKETS)-1:0] ref_scrub_age_bucket_o,
    output logic          [   REGIONS-1:0][$clog2(BUCKETS)-1:0] ref_scrub_wear_bucket_o,
    output logic                                                ref_scrub_epoch_o,
    input  map_wr_t                                             reg_unit_wr_i,
    input  logic          [APB_ADDR_W-1:2]                      reg_unit_addr_i,
    output logic          [APB_DATA_W-1:0]                      ref_reg_rdata_o,
    output logic                                                ref_reg_hit_o,
    output logic                                                ref_reg_wr_err_o
);

  localparam int unsigned EPOCH_W = 32;
  localparam int unsigned BUCKET_W = $clog2(BUCKETS);
  localparam int unsigned THRESHOLDS = 3;
  localparam int unsigned REGION_INDEX_W = 5;
  localparam int unsigned COUNTER_SEL_BIT = 5;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam logic [PCOUNT_W-1:0] PCOUNT_MAX = '1;

  // Codes held until the first sweep has passed: the REF_TABLE reset entry
  localparam ref_set_t REF_RESET = '{r2: 6'd40, r1: 6'd22, r0: 6'd17};

  typedef logic [AGE_W-1:0] age_t;
  typedef logic [PCOUNT_W-1:0] pcount_t;
  typedef logic [BUCKET_W-1:0] bucket_t;
  typedef logic [EPOCH_W-1:0] epoch_t;

  typedef struct packed {
    region_t region;
    bucket_t age_bucket;
    bucket_t wear_bucket;
  } sweep_t;

  epoch_t epoch_q;
  age_t age_q[REGIONS];
  pcount_t pcount_q[REGIONS];
  region_t sweep_region_q;
  sweep_t sweep_q;
  ref_set_t codes_q[REGIONS];

  // Epoch
  // The count ends an epoch at 2^EPOCH_SHIFT - 1 or above, that is when it has a
  // bit set at or above the shift or every bit below it set. The mask of the
  // bits below the shift is a plain decode of the field, so the tick, which
  // fans out to every age counter, waits on no shifter or wide compare.
  epoch_t epoch_low_mask;
  logic epoch_tick;

  always_comb begin
    for (int i = 0; i < EPOCH_W; i++) begin
      epoch_low_mask[i] = (i < int'(cfg_i.epoch_shift));
    end
  end

  assign epoch_tick = (|(epoch_q & ~epoch_low_mask)) || (&(epoch_q | ~epoch_low_mask));

  assign ref_scrub_epoch_o = epoch_tick;

  lzf_reg #(
      .T(epoch_t)
  ) u_epoch (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    (epoch_tick ? '0 : epoch_q + 1'b1),
      .q    (epoch_q)
  );

  // Counter writes, refused while host access is on
  localparam int unsigned COUNTER_BLOCK_LSB = 2 + COUNTER_SEL_BIT + 1;

  typedef logic [APB_ADDR_W-1:COUNTER_BLOCK_LSB] counter_block_t;

  function automatic logic is_counter(counter_block_t block);
    return block == RA_PCOUNT0[APB_ADDR_W-1:COUNTER_BLOCK_LSB];
  endfunction

  typedef struct packed {
    logic                      valid;
    logic                      age_sel;
    logic [REGION_INDEX_W-1:0] region;
    pcount_t                   data;
  } counter_wr_t;

  logic wr_hit;
  logic wr_allowed;
  counter_wr_t counter_wr_q;
  logic [REGIONS-1:0] age_write;
  logic [REGIONS-1:0] pcount_write;

  assign wr_hit = reg_unit_wr_i.write && is_counter(
      reg_unit_wr_i.addr[APB_ADDR_W-1:COUNTER_BLOCK_LSB]
  );
  assign ref_reg_wr_err_o = wr_hit && cfg_i.host_en;
  assign wr_allowed = wr_hit && !cfg_i.host_en;

  // The write strobe is decoded from PADDR late in the cycle, so an accepted
  // write is registered here and lands one cycle later. The next APB access
  // is at least two cycles away, so software never sees the old value. A count
  // in the landing cycle is added to the written value, as it would have been
  // added to the counter had the write landed at once.
  lzf_reg #(
      .T(counter_wr_t)
  ) u_counter_wr (
      .clk(clk),
      .rst_n(rst_n),
      .en(wr_allowed || counter_wr_q.valid),
      .d(
      '{
          valid: wr_allowed,
          age_sel: reg_unit_wr_i.addr[2+COUNTER_SEL_BIT],
          region: reg_unit_wr_i.addr[2+:REGION_INDEX_W],
          data: reg_unit_wr_i.wdata[PCOUNT_W-1:0]
      }
      ),
      .q(counter_wr_q)
  );

  age_t age_restore;
  age_t age_restore_next;
  pcount_t pcount_restore;
  pcount_t pcount_restore_next;

  assign age_restore = counter_wr_q.data[AGE_W-1:0];
  assign age_restore_next = (age_restore == AGE_MAX) ? AGE_MAX : age_restore + 1'b1;
  assign pcount_restore = counter_wr_q.data;
  assign pcount_restore_next = (pcount_restore == PCOUNT_MAX) ? PCOUNT_MAX : pcount_restore + 1'b1;

  // Age written by the patrol at the end of a rewrite-all pass. A step in the
  // landing cycle is added, as for a restore.
  age_t scrub_age_next;

  assign scrub_age_next = (epoch_tick && (scrub_ref_age_i.age != AGE_MAX))
      ? scrub_ref_age_i.age + 1'b1 : scrub_ref_age_i.age;

  // Region counters; a restore wins over a patrol write and a count in the
  // cycle it lands
  for (genvar r = 0; r < REGIONS; r++) begin : g_region
    logic prog_hit;
    logic scrub_hit;
    age_t age_next;

    assign prog_hit = pv_ref_prog_i.valid && (pv_ref_prog_i.region == region_t'(r));
    assign scrub_hit = scrub_ref_age_i.valid && (scrub_ref_age_i.region == region_t'(r));
    assign age_write[r] = counter_wr_q.valid && counter_wr_q.age_sel
        && (counter_wr_q.region == REGION_INDEX_W'(r));
    assign pcount_write[r] = counter_wr_q.valid && !counter_wr_q.age_sel
        && (counter_wr_q.region == REGION_INDEX_W'(r));

    always_comb begin
      if (age_write[r]) begin
        age_next = epoch_tick ? age_restore_next : age_restore;
      end else if (scrub_hit) begin
        age_next = scrub_age_next;
      end else begin
        age_next = age_q[r] + 1'b1;
      end
    end

    lzf_reg #(
        .T(age_t)
    ) u_age (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (age_write[r] || scrub_hit || (epoch_tick && (age_q[r] != AGE_MAX))),
        .d    (age_next),
        .q    (age_q[r])
    );

    lzf_reg #(
        .T(pcount_t)
    ) u_pcount (
        .clk(clk),
        .rst_n(rst_n),
        .en(pcount_write[r] || (prog_hit && (pcount_q[r] != PCOUNT_MAX))),
        .d(pcount_write[r] ? (prog_hit ? pcount_restore_next : pcount_restore)
            : pcount_q[r] + 1'b1),
        .q(pcount_q[r])
    );
  end

  // Sweep, first stage: buckets of one region. A region's codes follow a
  // change of its counters or of the thresholds within REGIONS + 2 cycles.
  function automatic bucket_t age_bucket(age_t age, logic [THRESHOLDS-1:0][AGE_W-1:0] thresh);
    bucket_t count;
    count = '0;
    for (int i = 0; i < THRESHOLDS; i++) begin
      count += bucket_t'(thresh[i] <= age);
    end
    return count;
  endfunction

  function automatic bucket_t wear_bucket(pcount_t pcount,
                                          logic [THRESHOLDS-1:0][PCOUNT_W-1:0] thresh);
    bucket_t count;
    count = '0;
    for (int i = 0; i < THRESHOLDS; i++) begin
      count += bucket_t'(thresh[i] <= pcount);
    end
    return count;
  endfunction

  lzf_reg #(
      .T(region_t)
  ) u_sweep_region (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    (sweep_region_q + 1'b1),
      .q    (sweep_region_q)
  );

  // A registered restore that has not landed yet is read in its place, so the
  // codes follow a write as soon as if it had landed at once
  age_t sweep_age;
  pcount_t sweep_pcount;
  logic sweep_restore;

  assign sweep_restore = counter_wr_q.valid && (counter_wr_q.region == sweep_region_q);
  assign sweep_age = (sweep_restore && counter_wr_q.age_sel) ? age_restore : age_q[sweep_region_q];
  assign sweep_pcount = (sweep_restore && !counter_wr_q.age_sel) ? pcount_restore
      : pcount_q[sweep_region_q];

  lzf_reg #(
      .T(sweep_t)
  ) u_sweep (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(
      '{
          region: sweep_region_q,
          age_bucket: age_bucket(sweep_age, cfg_i.age_thresh),
          wear_bucket: wear_bucket(sweep_pcount, cfg_i.wear_thresh)
      }
      ),
      .q(sweep_q)
  );

  // Buckets of every region for the patrol
  for (genvar r = 0; r < REGIONS; r++) begin : g_buckets
    logic bucket_en;

    assign bucket_en = (sweep_q.region == region_t'(r))
        && ((ref_scrub_age_bucket_o[r] != sweep_q.age_bucket)
            || (ref_scrub_wear_bucket_o[r] != sweep_q.wear_bucket));

    lzf_reg #(
        .T(bucket_t)
    ) u_age_bucket (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (bucket_en),
        .d    (sweep_q.age_bucket),
        .q    (ref_scrub_age_bucket_o[r])
    );

    lzf_reg #(
        .T(bucket_t)
    ) u_wear_bucket (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (bucket_en),
        .d    (sweep_q.wear_bucket),
        .q    (ref_scrub_wear_bucket_o[r])
    );
  end

  // Sweep, second stage: table entry into the region's codes
  ref_set_t sweep_codes;

  assign sweep_codes = cfg_i.ref_table[{sweep_q.age_bucket, sweep_q.wear_bucket}];

  for (genvar r = 0; r < REGIONS; r++) begin : g_codes
    lzf_reg #(
        .T          (ref_set_t),
        .RESET_VALUE(REF_RESET)
    ) u_codes (
        .clk  (clk),
        .rst_n(rst_n),
        .en   ((sweep_q.region == region_t'(r)) && (codes_q[r] != sweep_codes)),
        .d    (sweep_codes),
        .q    (codes_q[r])
    );
  end

  // Ladder offset of the granted step
  ref_set_t arb_base;
  ref_offset_t arb_offset;
  logic [$clog2(LADDER_STEPS_MAX)-1:0] arb_ladder_index;

  assign arb_base = codes_q[arb_ref_region_i];
  assign arb_ladder_index = arb_ref_step_i[$clog2(LADDER_STEPS_MAX)-1:0] - 1'b1;
  assign arb_offset = (arb_ref_step_i == '0) ? '0 : cfg_i.ladder[arb_ladder_index];

  assign ref_arb_codes_o = ladder_refs(arb_base, arb_offset);

  assign ref_pv_codes_o = codes_q[pv_ref_region_i];

  // Register readback
  logic [REGION_INDEX_W-1:0] rd_region;

  assign rd_region = reg_unit_addr_i[2+:REGION_INDEX_W];
  assign ref_reg_hit_o = is_counter(reg_unit_addr_i[APB_ADDR_W-1:COUNTER_BLOCK_LSB]);

  always_comb begin
    ref_reg_rdata_o = '0;
    if (reg_unit_addr_i[2+COUNTER_SEL_BIT]) begin
      ref_reg_rdata_o[AGE_W-1:0] = age_q[rd_region];
    end else begin
      ref_reg_rdata_o[PCOUNT_W-1:0] = pcount_q[rd_region];
    end
  end

  // Configuration fields for other units, and word bits above the counters
  logic unused_cfg;
  logic unused_wdata;

  assign unused_cfg   = ^cfg_i;
  assign unused_wdata = ^reg_unit_wr_i.wdata[APB_DATA_W-1:PCOUNT_W];

endmodule
