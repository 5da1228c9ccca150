// Next maintenance job and its two translations, ahead of the arbiter's decision.
//
// We pick the job that would go next (a ready restore, then a ready gap move,
// then a patrol visit) and register its bank and its source and destination
// slots. In the cycle after a change of the pick or of the map, both slots go
// through the retirement CAM and the logical line is worked out from its slot,
// into the grant register. The grant is offered only while nothing has changed
// since it was built, so the arbiter never sees a stale translation. We also
// count the completed host programs of each bank towards its next gap move,
// and keep the line of the REWRITE slot, which host programs must not reach
// before its restore.
module lzf_maint_job
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     host_en_i,
    input  logic                                     map_sync_i,
    input  logic        [MAP_SEQ_W-1:0]              map_ack_i,
    input  logic        [         15:0]              gap_interval_i,
    input  logic        [MAP_SEQ_W-1:0]              map_seq_i,
    input  logic                                     map_write_i,
    input  job_result_t                              result_i,
    input  la_t         [    BANKS-1:0]              start_i,
    input  slot_t       [    BANKS-1:0]              gap_i,
    input  logic                                     rewrite_valid_i,
    input  bank_t                                    rewrite_bank_i,
    input  slot_t                                    rewrite_slot_i,
    input  logic                                     rewrite_write_i,
    input  logic                                     save_done_i,
    input  la_t                                      save_la_i,
    input  patrol_req_t                              patrol_i,
    input  logic                                     map_update_i,
    input  logic        [   SPARES-1:0]              retire_valid_i,
    input  bank_t       [   SPARES-1:0]              retire_bank_i,
    input  slot_t       [   SPARES-1:0]              retire_slot_i,
    input  logic        [   SPARES-1:0][SPARE_W-1:0] retire_spare_i,
    input  logic        [  REGIONS-1:0]              region_format_i,
    output logic                                     maint_first_o,
    output la_t                                      rewrite_la_o,
    output job_grant_t                               maint_job_o
);

  localparam int unsigned BANK_LINES = bank_lines(BANKS);
  localparam row_t SPARE_ROW_BASE = row_t'(BANK_LINES + 1);
  localparam slot_t LAST_SLOT = slot_t'(BANK_LINES);

  // Bank as an index of the per-bank inputs, constant with one bank
  function automatic int unsigned bank_index(bank_t bank);
    return (BANKS > 1) ? int'(bank) : 0;
  endfunction

  typedef struct packed {
    logic      valid;
    job_kind_e kind;
    bank_t     bank;
    slot_t     src;
    slot_t     dst;
    logic      rewrite_all;
    logic      migrating;
  } candidate_t;

  // Gap-move count of completed host programs, one per bank. With GAP_INTERVAL
  // at 0 the count holds and no move starts.
  typedef logic [15:0] move_count_t;

  logic [BANKS-1:0] move_due_q;
  logic [BANKS-1:0] move_due_set;
  logic any_move_due;
  logic move_ready;
  bank_t result_bank;
  bank_t move_bank;

  assign result_bank = (BANKS > 1) ? result_i.bank : '0;

  for (genvar b = 0; b < BANKS; b++) begin : g_move
    move_count_t move_count_q;
    logic host_programmed;
    logic move_done;
    logic move_count_en;
    logic move_count_reach;

    assign host_programmed = result_i.valid && (result_i.kind == JOB_HOST) && result_i.programmed
        && (result_bank == bank_t'(b));
    assign move_done = result_i.valid && (result_i.kind == JOB_MOVE) && (result_bank == bank_t'(b));
    assign move_count_en = host_programmed && (gap_interval_i != '0);
    assign move_count_reach = ({1'b0, move_count_q} + 17'd1) >= {1'b0, gap_interval_i};
    assign move_due_set[b] = move_count_en && move_count_reach;

    lzf_reg #(
        .T(move_count_t)
    ) u_move_count (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (move_count_en),
        .d    (move_count_reach ? '0 : move_count_q + 1'b1),
        .q    (move_count_q)
    );

    lzf_reg #(
        .T(logic)
    ) u_move_due (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (move_due_set[b] || move_done),
        .d    (!move_done),
        .q    (move_due_q[b])
    );
  end

  // Moves due in both banks go in the order they became due. Moves become due
  // only at host program completions, one at a time, so the older one is the
  // bank whose move became due while the other had none.
  if (BANKS > 1) begin : g_move_order
    bank_t older_q;
    logic  older_set;

    assign older_set = (move_due_set[0] && !move_due_q[1]) || (move_due_set[1] && !move_due_q[0]);

    lzf_reg #(
        .T(bank_t)
    ) u_older (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (older_set),
        .d    (bank_t'(move_due_set[1])),
        .q    (older_q)
    );

    assign move_bank = (&move_due_q) ? older_q : bank_t'(move_due_q[1]);
  end else begin : g_move_one
    assign move_bank = '0;
  end

  // Number of the change that set REWRITE. A record written over APB counts as
  // saved already.
  typedef logic [MAP_SEQ_W-1:0] map_seq_t;

  map_seq_t save_seq_q;

  lzf_reg #(
      .T(map_seq_t)
  ) u_save_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (save_done_i || rewrite_write_i),
      .d    (save_done_i ? map_seq_i + 1'b1 : map_seq_i),
      .q    (save_seq_q)
  );

  // With MAP_SYNC a move waits for MAP_ACK like a host program, and a restore
  // until MAP_ACK covers the change of its save. A ready restore or move stops
  // host programs at once, while its offer is still being built.
  logic map_hold;
  logic save_covered;
  logic restore_ready;
  map_seq_t ack_distance;

  assign map_hold = map_sync_i && (map_seq_i != map_ack_i);
  assign ack_distance = map_ack_i - save_seq_q;
  assign save_covered = !ack_distance[MAP_SEQ_W-1];
  assign restore_ready = rewrite_valid_i && host_en_i && (!map_sync_i || save_covered);
  assign any_move_due = |move_due_q;
  assign move_ready = any_move_due && host_en_i && !rewrite_valid_i && (gap_interval_i != '0)
      && !map_hold;
  assign maint_first_o = restore_ready || move_ready;

  // Pick
  // A patrol request for the gap slot waits, because its destination would be
  // its own row. The scrub unit skips the gap, but a move can bring the gap
  // onto a slot that it already asked for.
  bank_t patrol_bank;
  slot_t move_gap;
  slot_t gap_prev;
  logic patrol_ok;
  candidate_t candidate_next;

  assign patrol_bank = (BANKS > 1) ? patrol_i.bank : '0;
  assign move_gap = gap_i[bank_index(move_bank)];
  assign gap_prev = (move_gap == '0) ? LAST_SLOT : move_gap - 1'b1;
  assign patrol_ok = patrol_i.valid && host_en_i && !rewrite_valid_i && !any_move_due && !map_hold
      && (patrol_i.slot != gap_i[bank_index(
      patrol_bank
  )]) && (patrol_i.slot <= LAST_SLOT);

  always_comb begin
    candidate_next = '0;
    if (restore_ready) begin
      candidate_next = '{
          valid: 1'b1,
          kind: JOB_RESTORE,
          bank: (BANKS > 1) ? rewrite_bank_i : '0,
          src: gap_i[bank_index(rewrite_bank_i)],
          dst: rewrite_slot_i,
          rewrite_all: 1'b0,
          migrating: 1'b0
      };
    end else if (move_ready) begin
      candidate_next = '{
          valid: 1'b1,
          kind: JOB_MOVE,
          bank: move_bank,
          src: gap_prev,
          dst: move_gap,
          rewrite_all: 1'b0,
          migrating: 1'b0
      };
    end else if (patrol_ok) begin
      candidate_next = '{
          valid: 1'b1,
          kind: JOB_PATROL,
          bank: patrol_bank,
          src: patrol_i.slot,
          dst: gap_i[bank_index(patrol_bank)],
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

  // Translation of the two slots, both in the candidate's bank
  function automatic xlate_t xlate_of(bank_t bank, slot_t slot, logic [SPARES-1:0] valid,
                                      bank_t [SPARES-1:0] banks, slot_t [SPARES-1:0] slots,
                                      logic [SPARES-1:0][SPARE_W-1:0] spares,
                                      logic [REGIONS-1:0] formats);
    logic hit;
    logic [SPARE_W-1:0] spare;
    region_t region;

    hit   = 1'b0;
    spare = '0;
    for (int i = 0; i < SPARES; i++) begin
      if (valid[i] && (slots[i] == slot) && (banks[i] == bank)) begin
        hit = 1'b1;
        spare |= spares[i];
      end
    end
    region = slot_region(slot);
    if (BANKS > 1) begin
      region = bank_slot_region(bank, slot, BANKS);
    end
    return
    '{
        bank: bank,
        slot: slot,
        row: hit ? SPARE_ROW_BASE + row_t'(spare) : row_t'(slot),
        region: region,
        fmt: fmt_e'(formats[region]),
        retired: hit
    }
    ;
  endfunction

  // The line held in a slot: one less past the gap, rotated back by START. With
  // two banks the line stays in the bank's half of the LAs.
  function automatic la_t line_of(bank_t bank, slot_t slot, slot_t gap, la_t start);
    la_t base;
    la_t line;

    base = slot[LA_W-1:0] - la_t'(slot > gap);
    line = base - start;
    if (BANKS > 1) begin
      line[BANK_LA_BIT] = bank;
    end
    return line;
  endfunction

  xlate_t src_xlate;
  xlate_t dst_xlate;
  slot_t line_slot;
  job_grant_t grant_next;
  job_grant_t grant_q;

  assign src_xlate = xlate_of(
      candidate_q.bank,
      candidate_q.src,
      retire_valid_i,
      retire_bank_i,
      retire_slot_i,
      retire_spare_i,
      region_format_i
  );
  assign dst_xlate = xlate_of(
      candidate_q.bank,
      candidate_q.dst,
      retire_valid_i,
      retire_bank_i,
      retire_slot_i,
      retire_spare_i,
      region_format_i
  );
  assign line_slot = (candidate_q.kind == JOB_RESTORE) ? candidate_q.dst : candidate_q.src;

  // A patrol save is written in the format of the visited slot's region, every
  // other job in the format of its destination
  always_comb begin
    grant_next = '{
        valid: candidate_q.valid,
        kind: candidate_q.kind,
        entry: '0,
        la:
        line_of
        (
          candidate_q.bank,
          line_slot,
          gap_i[bank_index(candidate_q.bank)],
          start_i[bank_index(candidate_q.bank)]
        ),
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

  // Line of the REWRITE slot. A save hands it over from the patrol grant, and
  // after software has written the map it is worked out from the slot in the
  // next cycle, which is before HOST_EN can be set again.
  logic map_write_q;
  la_t  rewrite_la_q;
  la_t  rewrite_la_apb;

  assign rewrite_la_apb = line_of(
      rewrite_bank_i,
      rewrite_slot_i,
      gap_i[bank_index(
          rewrite_bank_i
      )],
      start_i[bank_index(
          rewrite_bank_i)]
  );

  lzf_reg #(
      .T(logic)
  ) u_apb_update (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (map_write_i || map_write_q),
      .d    (map_write_i),
      .q    (map_write_q)
  );

  lzf_reg #(
      .T(la_t)
  ) u_rewrite_la (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (save_done_i || map_write_q),
      .d    (save_done_i ? save_la_i : rewrite_la_apb),
      .q    (rewrite_la_q)
  );

  assign rewrite_la_o = rewrite_la_q;

  // Result fields of other units
  logic unused_result;

  assign unused_result = ^{
      result_i.la,
      result_i.slot,
      result_i.spares,
      result_i.src_uncorr,
      result_i.saved,
      result_i.write_fail
  };

endmodule
