// Start-gap translation and retirement remap of host and line-job accesses.
//
// We register LA + START in the decision cycle and finish the translation in
// the grant cycle: GAP compare and +1 give the slot, the slot picks its region,
// and a 64-entry CAM on the slot swaps a retired slot for its spare row.
module lzf_map_xlate
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  arb_wl_pre_valid_i,
    input  logic                                  arb_wl_pre_load_i,
    input  logic                                  arb_wl_pre_host_i,
    input  logic                                  arb_wl_pre_retry_i,
    input  la_t                                   rd_wl_host_la_i,
    input  la_t        [  BANKS-1:0]              rd_wl_retry_la_i,
    input  la_t        [  BANKS-1:0]              rd_wl_park_la_i,
    input  slot_pick_t                            arb_wl_slot_pick_i,
    input  la_t                                   lb_wl_job_sum_i,
    output xlate_t                                wl_xlate_o,
    input  la_t        [  BANKS-1:0]              start_i,
    input  slot_t      [  BANKS-1:0]              gap_i,
    input  logic       [ SPARES-1:0]              retire_valid_i,
    input  bank_t      [ SPARES-1:0]              retire_bank_i,
    input  slot_t      [ SPARES-1:0]              retire_slot_i,
    input  logic       [ SPARES-1:0][SPARE_W-1:0] retire_spare_i,
    input  logic       [REGIONS-1:0]              region_format_i
);

  localparam region_t LAST_REGION = region_t'(REGIONS - 1);

  // Map sizes of one bank
  localparam int unsigned BANK_LINES = bank_lines(BANKS);
  localparam row_t SPARE_ROW_BASE = row_t'(BANK_LINES + 1);

  typedef logic [SPARE_W-1:0] spare_t;

  // Bank as an index of the per-bank registers, constant with one bank
  function automatic int unsigned bank_index(bank_t bank);
    return (BANKS > 1) ? int'(bank) : 0;
  endfunction

  // Decision cycle: rotate by START
  // The arbiter picks the read late in the cycle, after the burst checks and the job's line, so
  // LA + START is formed beside the AXI read and beside every retry and parked offer, and the
  // pick only selects a finished sum. The job's sum comes from the line buffer. The sums are
  // registered whenever something is offered, because the decision itself settles too late to
  // enable every bit of them, and only the translation of the grant cycle is used. The choice
  // between the AXI read and the other sum is registered with the decision.
  typedef struct packed {
    la_t host_sum;
    la_t other_sum;
  } pre_sum_t;

  pre_sum_t pre_sum_q;
  logic pre_host_q;
  la_t sum_grant;

  function automatic la_t offer_sum(la_t la, la_t [BANKS-1:0] start);
    return la_plus_start(la, start[bank_index(la_bank(la, BANKS))], BANKS);
  endfunction

  la_t [BANKS-1:0] host_sum_bank;
  la_t host_sum;
  la_t [BANKS-1:0] retry_sum;
  la_t slot_sum;

  // With two banks the AR's bank bit only picks one of two finished sums
  for (genvar b = 0; b < BANKS; b++) begin : g_host_sum
    assign host_sum_bank[b] = la_plus_start(rd_wl_host_la_i, start_i[b], BANKS);
  end

  assign host_sum = host_sum_bank[bank_index(la_bank(rd_wl_host_la_i, BANKS))];

  for (genvar b = 0; b < BANKS; b++) begin : g_retry_sum
    assign retry_sum[b] = offer_sum(rd_wl_retry_la_i[b], start_i);
  end

  if (BANKS > 1) begin : g_park_sum
    la_t [BANKS-1:0] park_sum;

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      assign park_sum[b] = offer_sum(rd_wl_park_la_i[b], start_i);
    end

    assign slot_sum = arb_wl_slot_pick_i.park ? park_sum[arb_wl_slot_pick_i.bank]
        : retry_sum[arb_wl_slot_pick_i.bank];
  end else begin : g_retry_only
    logic unused_park;

    assign unused_park = ^{rd_wl_park_la_i, arb_wl_slot_pick_i};
    assign slot_sum = retry_sum[0];
  end

  lzf_reg #(
      .T(pre_sum_t)
  ) u_sum (
      .clk(clk),
      .rst_n(rst_n),
      .en(arb_wl_pre_load_i),
      .d('{host_sum: host_sum, other_sum: arb_wl_pre_retry_i ? slot_sum : lb_wl_job_sum_i}),
      .q(pre_sum_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_pre_host (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (arb_wl_pre_valid_i),
      .d    (arb_wl_pre_host_i),
      .q    (pre_host_q)
  );

  assign sum_grant = pre_host_q ? pre_sum_q.host_sum : pre_sum_q.other_sum;

  // Grant cycle: skip the gap
  // Both registered sums are compared with their bank's GAP, in halves, and give
  // their region for both outcomes before the pick, so the pick and the compare
  // only select on the way to the reference lookup.
  localparam int unsigned GAP_SPLIT = 8;

  // Base slot of a sum within its bank
  function automatic la_t base_of(la_t sum);
    la_t base;

    base = sum;
    if (BANKS > 1) begin
      base[BANK_LA_BIT] = 1'b0;
    end
    return base;
  endfunction

  function automatic logic is_past_gap(la_t sum, slot_t gap);
    logic high_gt;
    logic high_eq;
    logic low_ge;

    high_gt = sum[LA_W-1:GAP_SPLIT] > gap[LA_W-1:GAP_SPLIT];
    high_eq = sum[LA_W-1:GAP_SPLIT] == gap[LA_W-1:GAP_SPLIT];
    low_ge  = sum[GAP_SPLIT-1:0] >= gap[GAP_SPLIT-1:0];
    return !gap[SLOT_W-1] && (high_gt || (high_eq && low_ge));
  endfunction

  // The slot past the last line belongs to the bank's last region, so the
  // region of slot + 1 is a saturating increment
  function automatic region_t region_of(la_t sum, logic past_gap);
    region_t region;
    logic    last;

    region = sum[REGION_SHIFT+:REGION_W];
    last   = (region == LAST_REGION);
    if (BANKS > 1) begin
      region = {sum[BANK_LA_BIT], sum[REGION_SHIFT+:REGION_W-1]};
      last   = &sum[REGION_SHIFT+:REGION_W-1];
    end
    if (past_gap && (&sum[REGION_SHIFT-1:0]) && !last) begin
      region = region + 1'b1;
    end
    return region;
  endfunction

  logic past_host;
  logic past_other;
  logic past_gap;
  bank_t bank_grant;
  slot_t slot_plain;
  slot_t slot_inc;
  slot_t slot_grant;
  region_t region_grant;
  logic [SPARES-1:0] retire_hit_grant;
  spare_t spare_grant;
  logic retired_grant;

  assign past_host = is_past_gap(
      base_of(pre_sum_q.host_sum), gap_i[bank_index(la_bank(pre_sum_q.host_sum, BANKS))]
  );
  assign past_other = is_past_gap(
      base_of(pre_sum_q.other_sum), gap_i[bank_index(la_bank(pre_sum_q.other_sum, BANKS))]
  );
  assign past_gap = pre_host_q ? past_host : past_other;
  assign region_grant = pre_host_q ? region_of(
      pre_sum_q.host_sum, past_host
  ) : region_of(
      pre_sum_q.other_sum, past_other
  );

  assign bank_grant = la_bank(sum_grant, BANKS);
  assign slot_plain = {1'b0, base_of(sum_grant)};
  assign slot_inc = slot_plain + slot_t'(1);
  assign slot_grant = ({SLOT_W{past_gap}} & slot_inc) | ({SLOT_W{!past_gap}} & slot_plain);

  // Retirement CAM, on the bank and the slot
  always_comb begin
    spare_grant = '0;
    for (int i = 0; i < SPARES; i++) begin
      retire_hit_grant[i] = retire_valid_i[i] && (retire_slot_i[i] == slot_grant);
      retire_hit_grant[i] = retire_hit_grant[i] && (retire_bank_i[i] == bank_grant);
      spare_grant |= retire_hit_grant[i] ? retire_spare_i[i] : '0;
    end
  end

  assign retired_grant = |retire_hit_grant;

  assign wl_xlate_o = '{
          bank: bank_grant,
          slot: slot_grant,
          row: retired_grant ? SPARE_ROW_BASE + row_t'(spare_grant) : slot_grant,
          region: region_grant,
          fmt: fmt_e'(region_format_i[region_grant]),
          retired: retired_grant
      };

endmodule
