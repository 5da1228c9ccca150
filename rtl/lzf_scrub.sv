// Patrol, refresh passes and t=2 to t=4 migration.
//
// We walk the slots in increasing order, skipping the gap, and request one
// patrol visit from the arbiter each time the block has been idle for
// SCRUB_IDLE cycles. A region pass that starts at its first visited slot with
// an old enough age is a rewrite-all pass and rewrites the region's age when it
// ends, and a pass that starts with MIGRATE set ends the region's migration.
// Regions worn past MIGRATE_WEAR are handed to the wear leveler for migration,
// unless software has turned that off.
module lzf_scrub
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  cfg_t                                           cfg_i,
    input  logic                                           busy_i,
    input  logic                                           s_axi_arvalid_i,
    input  logic                                           s_axi_awvalid_i,
    input  slot_t                                [BANKS-1:0] wl_scrub_gap_i,
    input  logic        [REGIONS-1:0]                      wl_scrub_format_i,
    input  logic        [REGIONS-1:0]                      wl_scrub_migrate_i,
    input  logic        [REGIONS-1:0][$clog2(BUCKETS)-1:0] ref_scrub_age_bucket_i,
    input  logic        [REGIONS-1:0][$clog2(BUCKETS)-1:0] ref_scrub_wear_bucket_i,
    input  logic                                           ref_scrub_epoch_i,
    output patrol_req_t                                    scrub_arb_patrol_o,
    input  logic                                           arb_scrub_patrol_ack_i,
    input  job_result_t                                    pv_job_result_i,
    output region_cmd_t                                    scrub_wl_region_o,
    output age_set_t                                       scrub_ref_age_o,
    output line_event_t                                    scrub_tel_uncorr_o,
    output logic                                           scrub_tel_migrate_done_o,
    output logic                                           scrub_pwr_due_o,
    output logic                                           scrub_pwr_idle_o
);

  localparam int unsigned IDLE_W = 16;
  localparam slot_t LAST_SLOT = slot_t'(LINES);
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  typedef logic [IDLE_W-1:0] idle_t;
  typedef logic [AGE_W-1:0] age_t;
  typedef logic [$clog2(BUCKETS)-1:0] bucket_t;

  typedef enum logic [1:0] {
    PATROL_WAIT = 2'd0,
    PATROL_REQ  = 2'd1,
    PATROL_RUN  = 2'd2
  } patrol_state_e;

  // Fields of the visit on offer, kept while it waits for the arbiter
  typedef struct packed {
    logic rewrite_all;
    logic migrating;
  } visit_t;

  // Pass over the region of the current slot
  typedef struct packed {
    logic active;
    logic fresh;
    logic rewrite_all;
    logic migrating;
    age_t epochs;
  } pass_t;

  typedef struct packed {
    logic    valid;
    region_t region;
  } done_req_t;

  // Out of reset the patrol stands at slot 0, the first slot of region 0
  localparam pass_t PASS_RESET = '{
      active: 1'b0,
      fresh: 1'b1,
      rewrite_all: 1'b0,
      migrating: 1'b0,
      epochs: '0
  };

  patrol_state_e state_q;
  slot_t slot_q;
  idle_t idle_q;
  visit_t visit_q;
  pass_t pass_q;
  done_req_t done_req_q;
  region_cmd_t cmd_q;
  region_cmd_t cmd_wait_q;
  age_set_t age_q;
  line_event_t uncorr_q;

  // Patrol enable and idle count
  logic patrol_enabled;
  logic host_idle;
  logic patrol_due;
  logic visit_start;
  idle_t idle_next;
  logic idle_en;

  assign patrol_enabled = cfg_i.host_en && !cfg_i.scrub_pause;
  assign host_idle = !busy_i && !s_axi_arvalid_i && !s_axi_awvalid_i;
  assign patrol_due = patrol_enabled && (idle_q >= cfg_i.scrub_idle);

  // The count saturates at SCRUB_IDLE and rests at zero while the patrol is
  // off, so a paused patrol leaves these flops quiet
  always_comb begin
    idle_next = idle_q;
    if (visit_start || !patrol_enabled || !host_idle) begin
      idle_next = '0;
    end else if (idle_q < cfg_i.scrub_idle) begin
      idle_next = idle_q + 1'b1;
    end
  end

  assign idle_en = (idle_next != idle_q);

  lzf_reg #(
      .T(idle_t)
  ) u_idle (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (idle_en),
      .d    (idle_next),
      .q    (idle_q)
  );

  // Current slot and its region
  region_t slot_region_now;
  logic slot_is_gap;
  slot_t slot_after;
  logic region_ends;

  assign slot_region_now = slot_region(slot_q);
  assign slot_is_gap = (slot_q == wl_scrub_gap_i[0]);
  assign slot_after = (slot_q == LAST_SLOT) ? '0 : slot_q + 1'b1;
  assign region_ends = (slot_region(slot_after) != slot_region_now);

  // Patrol steps
  logic visit_result;
  logic raise;
  logic withdraw;
  logic skip;
  logic advance;
  patrol_state_e state_next;

  assign visit_result = (state_q == PATROL_RUN) && pv_job_result_i.valid
      && (pv_job_result_i.kind == JOB_PATROL);

  // A visit starts on the arbiter's ack. The arbiter may have picked the visit
  // just before it was withdrawn, so an ack is also taken after a withdrawal.
  assign visit_start = (state_q != PATROL_RUN) && arb_scrub_patrol_ack_i;

  assign raise = (state_q == PATROL_WAIT) && !visit_start && patrol_due && !slot_is_gap;
  assign withdraw = (state_q == PATROL_REQ) && !visit_start && (!patrol_enabled || slot_is_gap);
  assign skip = (state_q != PATROL_RUN) && !visit_start && patrol_enabled && slot_is_gap;
  assign advance = visit_result || skip;

  always_comb begin
    state_next = state_q;
    if (visit_start) begin
      state_next = PATROL_RUN;
    end else if (visit_result || withdraw) begin
      state_next = PATROL_WAIT;
    end else if (raise) begin
      state_next = PATROL_REQ;
    end
  end

  lzf_reg #(
      .T(patrol_state_e),
      .RESET_VALUE(PATROL_WAIT)
  ) u_state (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (state_next != state_q),
      .d    (state_next),
      .q    (state_q)
  );

  lzf_reg #(
      .T(slot_t)
  ) u_slot (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (advance),
      .d    (slot_after),
      .q    (slot_q)
  );

  // Visit fields, taken when the visit is offered. The first visit of a region
  // decides from the region's age bucket whether the pass rewrites every line.
  visit_t  visit_next;
  bucket_t age_bucket_now;
  logic    rewrite_all_next;

  assign age_bucket_now = ref_scrub_age_bucket_i[slot_region_now];
  assign rewrite_all_next = pass_q.fresh ? (age_bucket_now >= cfg_i.refresh_age)
      : (pass_q.active && pass_q.rewrite_all);
  assign visit_next = '{
          rewrite_all: rewrite_all_next,
          migrating: wl_scrub_migrate_i[slot_region_now]
      };

  lzf_reg #(
      .T(visit_t)
  ) u_visit (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (raise),
      .d    (visit_next),
      .q    (visit_q)
  );

  assign scrub_arb_patrol_o = '{
          valid: (state_q == PATROL_REQ) && patrol_enabled && !slot_is_gap,
          bank: '0,
          slot: slot_q,
          rewrite_all: visit_q.rewrite_all,
          migrating: visit_q.migrating
      };

  // Region pass. It counts only when it starts at the region's first visited
  // slot, and clearing HOST_EN spoils it, because software may rewrite the map.
  pass_t pass_next;
  logic  pass_ends;
  logic  pass_tick;

  assign pass_ends = advance && region_ends && pass_q.active;
  assign pass_tick = ref_scrub_epoch_i && pass_q.active && pass_q.rewrite_all
      && (pass_q.epochs != AGE_MAX);

  always_comb begin
    pass_next = pass_q;
    if (visit_start && pass_q.fresh) begin
      pass_next.active = 1'b1;
      pass_next.fresh = 1'b0;
      pass_next.rewrite_all = visit_q.rewrite_all;
      pass_next.migrating = visit_q.migrating;
      pass_next.epochs = '0;
    end else if (advance && region_ends) begin
      pass_next.active = 1'b0;
      pass_next.fresh  = 1'b1;
    end else if (pass_tick) begin
      pass_next.epochs = pass_q.epochs + 1'b1;
    end
    if (!cfg_i.host_en) begin
      pass_next.active = 1'b0;
    end
  end

  lzf_reg #(
      .T(pass_t),
      .RESET_VALUE(PASS_RESET)
  ) u_pass (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pass_next != pass_q),
      .d    (pass_next),
      .q    (pass_q)
  );

  // Age of a rewrite-all pass: the epochs since its first visit started. A step
  // in this cycle counts, and the read references add one in the landing cycle.
  age_t age_value;

  assign age_value = (ref_scrub_epoch_i && (pass_q.epochs != AGE_MAX)) ? pass_q.epochs + 1'b1
      : pass_q.epochs;

  lzf_reg #(
      .T(age_set_t)
  ) u_age (
      .clk  (clk),
      .rst_n(rst_n),
      .en   ((pass_ends && pass_q.rewrite_all) || age_q.valid),
      .d    ('{valid: pass_ends && pass_q.rewrite_all, region: slot_region_now, age: age_value}),
      .q    (age_q)
  );

  assign scrub_ref_age_o = age_q;

  // Uncorrectable visits toward the error log
  lzf_reg #(
      .T(line_event_t)
  ) u_uncorr (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (visit_result || uncorr_q.valid),
      .d    ('{valid: visit_result && pv_job_result_i.src_uncorr, la: pv_job_result_i.la}),
      .q    (uncorr_q)
  );

  assign scrub_tel_uncorr_o = uncorr_q;

  // Migration done, waiting for the region command port
  logic done_due;
  logic done_issue;

  assign done_due = pass_ends && pass_q.migrating && wl_scrub_migrate_i[slot_region_now];

  lzf_reg #(
      .T(done_req_t)
  ) u_done_req (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (done_due || done_issue || (done_req_q.valid && !cfg_i.host_en)),
      .d    ('{valid: done_due && cfg_i.host_en, region: slot_region_now}),
      .q    (done_req_q)
  );

  // Migration start: the lowest t=2 region worn to MIGRATE_WEAR
  logic [REGIONS-1:0] start_candidate;
  logic start_any;
  region_t start_region;

  for (genvar r = 0; r < REGIONS; r++) begin : g_candidate
    assign start_candidate[r] = (ref_scrub_wear_bucket_i[r] >= cfg_i.migrate_wear)
        && !cfg_i.migrate_off && (wl_scrub_format_i[r] == FMT_T2) && !wl_scrub_migrate_i[r];
  end

  assign start_any = |start_candidate;

  always_comb begin
    start_region = '0;
    for (int r = REGIONS - 1; r >= 0; r--) begin
      if (start_candidate[r]) begin
        start_region = region_t'(r);
      end
    end
  end

  // Region commands, one at a time. The next waits until the wear leveler's
  // region bits show the last one, so a region is never started twice.
  logic cmd_free;
  logic cmd_seen;
  logic start_issue;
  region_cmd_t cmd_next;

  assign cmd_seen = cmd_wait_q.valid && ((cmd_wait_q.op == REGION_MIGRATE_START)
      ? (wl_scrub_format_i[cmd_wait_q.region] && wl_scrub_migrate_i[cmd_wait_q.region])
      : !wl_scrub_migrate_i[cmd_wait_q.region]);
  assign cmd_free = cfg_i.host_en && !cmd_wait_q.valid;
  assign done_issue = cmd_free && done_req_q.valid;
  assign start_issue = cmd_free && !done_req_q.valid && start_any;

  always_comb begin
    cmd_next = '0;
    if (done_issue) begin
      cmd_next = '{valid: 1'b1, region: done_req_q.region, op: REGION_MIGRATE_DONE};
    end else if (start_issue) begin
      cmd_next = '{valid: 1'b1, region: start_region, op: REGION_MIGRATE_START};
    end
  end

  lzf_reg #(
      .T(region_cmd_t)
  ) u_cmd (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (cmd_next.valid || cmd_q.valid),
      .d    (cmd_next),
      .q    (cmd_q)
  );

  lzf_reg #(
      .T(region_cmd_t)
  ) u_cmd_wait (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (cmd_next.valid || cmd_seen || (cmd_wait_q.valid && !cfg_i.host_en)),
      .d    (cmd_next),
      .q    (cmd_wait_q)
  );

  assign scrub_wl_region_o = cmd_q;
  assign scrub_tel_migrate_done_o = cmd_q.valid && (cmd_q.op == REGION_MIGRATE_DONE);

  // Power manager
  assign scrub_pwr_due_o = patrol_due;
  assign scrub_pwr_idle_o = (state_q == PATROL_WAIT);

  // Result fields of other job kinds
  logic unused_result;

  assign unused_result = ^{
      pv_job_result_i.slot,
      pv_job_result_i.programmed,
      pv_job_result_i.spares,
      pv_job_result_i.saved,
      pv_job_result_i.write_fail
  };

endmodule
