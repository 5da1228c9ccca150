// Next maintenance job and its two translations, ahead of the arbiter's decision.
//
// We pick the job that would go next (a ready restore, then a ready gap move,
// then a patrol visit) and register its source and destination slots. In the
// cycle after a change of the pick or of the map, both slots go through the
// retirement CAM and the logical line is worked out from its slot, into the
// grant register. The grant is offered only while nothing has changed since it
// was built, so the arbiter never sees a stale translation.
module lzf_maint_job
  import lzf_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   host_en_i,
    input  la_t                                    start_i,
    input  slot_t                                  gap_i,
    input  logic                                   rewrite_valid_i,
    input  slot_t                                  rewrite_slot_i,
    input  logic                                   restore_ready_i,
    input  logic                                   move_due_i,
    input  logic                                   move_ready_i,
    input  patrol_req_t                            patrol_i,
    input  logic                                   map_update_i,
    input  logic        [ SPARES-1:0]              retire_valid_i,
    input  slot_t       [ SPARES-1:0]              retire_slot_i,
    input  logic        [ SPARES-1:0][SPARE_W-1:0] retire_spare_i,
    input  logic        [REGIONS-1:0]              region_format_i,
    output job_grant_t                             maint_job_o
);

  localparam row_t SPARE_ROW_BASE = row_t'(SPARE_BASE);
  localparam slot_t LAST_SLOT = slot_t'(LINES);

  typedef struct packed {
    logic      valid;
    job_kind_e kind;
    slot_t     src;
    slot_t     dst;
    logic      rewrite_all;
    logic      migrating;
  } candidate_t;

  // Pick
  // A patrol request for the gap slot waits, because its destination would be
  // its own row. The scrub unit skips the gap, but a move can bring the gap
  // onto a slot that it already asked for.
  slot_t gap_prev;
  logic patrol_ok;
  candidate_t candidate_next;

  assign gap_prev = (gap_i == '0) ? LAST_SLOT : gap_i - 1'b1;
  assign patrol_ok = patrol_i.valid && host_en_i && !rewrite_valid_i && !move_due_i
      && (patrol_i.slot != gap_i) && (patrol_i.slot <= LAST_SLOT);

  always_comb begin
    candidate_next = '0;
    if (restore_ready_i) begin
      candidate_next = '{
          valid: 1'b1,
          kind: JOB_RESTORE,
          src: gap_i,
          dst: rewrite_slot_i,
          rewrite_all: 1'b0,
          migrating: 1'b0
      };
    end else if (move_ready_i) begin
      candidate_next = '{
          valid: 1'b1,
          kind: JOB_MOVE,
          src: gap_prev,
          dst: gap_i,
          rewrite_all: 1'b0,
          migrating: 1'b0
      };
    end else if (patrol_ok) begin
      candidate_next = '{
          valid: 1'b1,
          kind: JOB_PATROL,
          src: patrol_i.slot,
          dst: gap_i,
          rewrite_all: patrol_i.rewrite_all,
          migrating: patrol_i.migrating
      };
    end
  end

  // Change detection
  candidate_t candidate_q;
  logic change;
  logic change_q;
  logic ready_q;
  logic ready_next;

  assign change = map_update_i || (candidate_next != candidate_q);

  lzf_reg #(
      .T(candidate_t)
  ) u_candidate (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (change),
      .d    (candidate_next),
      .q    (candidate_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_change (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (change || change_q),
      .d    (change),
      .q    (change_q)
  );

  // Ready once the grant register was built from the pick and the map as they
  // still are: no change in this cycle, and the build followed the last change
  assign ready_next = !change && !change_q && candidate_q.valid;

  lzf_reg #(
      .T(logic)
  ) u_ready (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ready_next != ready_q),
      .d    (ready_next),
      .q    (ready_q)
  );

  // Translation of the two slots
  function automatic xlate_t xlate_of(
      slot_t slot, logic [SPARES-1:0] valid, slot_t [SPARES-1:0] slots,
      logic [SPARES-1:0][SPARE_W-1:0] spares, logic [REGIONS-1:0] formats);
    logic hit;
    logic [SPARE_W-1:0] spare;
    region_t region;

    hit   = 1'b0;
    spare = '0;
    for (int i = 0; i < SPARES; i++) begin
      if (valid[i] && (slots[i] == slot)) begin
        hit = 1'b1;
        spare |= spares[i];
      end
    end
    region = slot_region(slot);
    return
    '{
        bank: '0,
        slot: slot,
        row: hit ? SPARE_ROW_BASE + row_t'(spare) : row_t'(slot),
        region: region,
        fmt: fmt_e'(formats[region]),
        retired: hit
    }
    ;
  endfunction

  // The line held in a slot: one less past the gap, rotated back by START
  function automatic la_t line_of(slot_t slot, slot_t gap, la_t start);
    la_t base;

    base = slot[LA_W-1:0] - la_t'(slot > gap);
    return base - start;
  endfunction

  xlate_t src_xlate;
  xlate_t dst_xlate;
  slot_t line_slot;
  job_grant_t grant_next;
  job_grant_t grant_q;

  assign src_xlate = xlate_of(
      candidate_q.src, retire_valid_i, retire_slot_i, retire_spare_i, region_format_i
  );
  assign dst_xlate = xlate_of(
      candidate_q.dst, retire_valid_i, retire_slot_i, retire_spare_i, region_format_i
  );
  assign line_slot = (candidate_q.kind == JOB_RESTORE) ? candidate_q.dst : candidate_q.src;

  // A patrol save is written in the format of the visited slot's region, every
  // other job in the format of its destination
  always_comb begin
    grant_next = '{
        valid: candidate_q.valid,
        kind: candidate_q.kind,
        entry: '0,
        la: line_of(line_slot, gap_i, start_i),
        xl: dst_xlate,
        src: src_xlate,
        rewrite_all: candidate_q.rewrite_all,
        migrating: candidate_q.migrating
    };
    if (candidate_q.kind == JOB_PATROL) begin
      grant_next.xl.fmt = src_xlate.fmt;
    end
  end

  lzf_reg #(
      .T(job_grant_t)
  ) u_grant (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (change_q),
      .d    (grant_next),
      .q    (grant_q)
  );

  always_comb begin
    maint_job_o = grant_q;
    maint_job_o.valid = ready_q;
  end

endmodule
