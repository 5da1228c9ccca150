// Oldest-ready pick over a pool of slots, with order kept per ID. A ready slot may go
// when no older valid slot has its ID, and the oldest such slot wins. Once offered,
// the choice holds on its slot until its last transfer fires. A late candidate (the
// line leaving the decoder, for R) joins only at the final select, so the early
// choice, and any read address taken from it, never waits for it. Slots are taken
// lowest free first, so the age rows of a take are formed from valid_i alone and
// take_i only enables their write. take_i may also be raised for a take that is
// only offered, because the rows it writes concern a free slot until the take.
module lzf_oldest_pick #(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned ID_W    = 4,
    parameter int unsigned IDX_W   = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // Slot pool
    input  logic [ENTRIES-1:0]              valid_i,
    input  logic [ENTRIES-1:0]              take_i,
    input  logic [   ID_W-1:0]              take_id_i,
    input  logic [ENTRIES-1:0][   ID_W-1:0] id_i,
    input  logic [ENTRIES-1:0]              ready_i,
    output logic [ENTRIES-1:0][ENTRIES-1:0] older_o,
    output logic [ENTRIES-1:0][ENTRIES-1:0] same_id_older_o,
    output logic [ENTRIES-1:0]              blocked_o,

    // Late candidate
    input logic             late_valid_i,
    input logic [IDX_W-1:0] late_idx_i,

    // Offer and handshake
    input  logic             enable_i,
    input  logic             fire_i,
    input  logic             last_i,
    output logic             valid_o,
    output logic [IDX_W-1:0] idx_o,
    output logic [IDX_W-1:0] early_idx_o,
    output logic             late_ok_o,
    output logic             late_pick_o,
    output logic             held_o,
    output logic [IDX_W-1:0] held_idx_o
);

  typedef logic [ENTRIES-1:0] entry_vec_t;
  typedef logic [IDX_W-1:0] entry_idx_t;

  typedef struct packed {
    logic       active;
    entry_idx_t idx;
  } hold_t;

  hold_t hold_q;
  hold_t hold_d;
  entry_vec_t take_next;
  logic take_any;
  entry_vec_t take_match;
  logic [ENTRIES-1:0][ENTRIES-1:0] older_same_id;
  entry_vec_t eligible;
  entry_vec_t pick;
  entry_idx_t pick_idx;
  logic late_free;

  // Slot of the next take
  always_comb begin
    take_next = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (!valid_i[i]) begin
        take_next = entry_vec_t'(1) << i;
      end
    end
  end

  assign take_any = |take_i;

  // Age order
  lzf_age_order #(
      .ENTRIES(ENTRIES)
  ) u_age (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(valid_i),
      .next_i (take_next),
      .take_i (take_any),
      .older_o(older_o)
  );

  // Per-ID order
  // A second age matrix keeps only the older slots that had the taken slot's ID at
  // take, so the blocking test needs no ID compare. A slot's ID does not change while
  // it is open, and its stale bits are masked by valid_i like those of the age order.
  always_comb begin
    for (int j = 0; j < ENTRIES; j++) begin
      take_match[j] = valid_i[j] && (id_i[j] == take_id_i);
    end
  end

  lzf_age_order #(
      .ENTRIES(ENTRIES)
  ) u_same_id (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(take_match),
      .next_i (take_next),
      .take_i (take_any),
      .older_o(older_same_id)
  );

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      blocked_o[i] = |(older_same_id[i] & valid_i);
    end
  end

  assign same_id_older_o = older_same_id;

  // Oldest early candidate
  assign eligible = ready_i & ~blocked_o;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      pick[i] = eligible[i] && !(|(eligible & older_o[i]));
    end
    pick_idx = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (pick[i]) begin
        pick_idx = entry_idx_t'(i);
      end
    end
  end

  assign early_idx_o = hold_q.active ? hold_q.idx : pick_idx;
  assign held_o = hold_q.active;
  assign held_idx_o = hold_q.idx;

  // Late candidate
  // Whether it would win is known early, and its own valid only selects.
  assign late_free = !blocked_o[late_idx_i];
  assign late_ok_o = !hold_q.active && late_free && !(|(eligible & older_o[late_idx_i]));
  assign late_pick_o = late_valid_i && late_ok_o;

  assign idx_o = late_pick_o ? late_idx_i : early_idx_o;
  assign valid_o = enable_i && (hold_q.active || (|eligible) || (late_valid_i && late_free));

  // Hold until the last transfer
  always_comb begin
    hold_d = hold_q;
    if (fire_i && last_i) begin
      hold_d.active = 1'b0;
    end else begin
      hold_d.active = 1'b1;
      hold_d.idx    = idx_o;
    end
  end

  lzf_reg #(
      .T(hold_t)
  ) u_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (valid_o),
      .d    (hold_d),
      .q    (hold_q)
  );

endmodule
