// R channel of the read front end: slot choice, beat data and the output registers.
//
// Finished slots are served oldest first, and a slot never passes an older open
// slot of its ID. The first beat of a line leaving the decoder bypasses the data
// store. Every R output comes from the output register, with a skid register
// behind it, so RREADY reaches only those two registers.
module lzf_axi_rd_out
  import lzf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic alive_i,

    // Slots
    input logic [RD_SLOTS-1:0]                    slot_valid_i,
    input logic [RD_SLOTS-1:0]                    slot_done_i,
    input logic [RD_SLOTS-1:0]                    slot_err_i,
    input logic [RD_SLOTS-1:0]                    slot_offer_i,
    input logic [AXI_ID_W-1:0]                    take_id_i,
    input logic [RD_SLOTS-1:0][     AXI_ID_W-1:0] slot_id_i,
    input logic [RD_SLOTS-1:0][LINE_OFFSET_W-1:0] slot_offset_i,
    input logic [RD_SLOTS-1:0][              7:0] slot_len_i,
    input logic [RD_SLOTS-1:0][              1:0] slot_size_i,
    input logic [RD_SLOTS-1:0][              1:0] slot_burst_i,

    // Line leaving the decoder, its grant copy and the data store
    input  logic       dec_good_i,
    input  logic       dec_fail_i,
    input  rd_slot_t   dec_slot_i,
    input  byte_mask_t dec_mask_i,
    input  logic       dec_stage_hit_i,
    input  line_t      dec_data_i,
    input  line_t      stage_data_i,
    output rd_slot_t   store_rd_addr_o,
    input  line_t      store_rd_data_i,
    input  line_t      store_dec_data_i,

    // Beat fired toward the output registers
    output logic                                  r_valid_o,
    output logic                                  r_stage_ready_o,
    output logic                                  r_fire_o,
    output logic                                  r_last_o,
    output rd_slot_t                              r_slot_o,
    output logic     [RD_SLOTS-1:0]               slot_blocked_o,
    output logic     [RD_SLOTS-1:0][RD_SLOTS-1:0] slot_older_o,
    output logic     [RD_SLOTS-1:0][RD_SLOTS-1:0] slot_same_id_older_o,
    output logic                                  out_valid_o,
    output logic                                  skid_valid_o,
    output logic                                  skid_next_o,
    output logic     [         1:0]               stage_lasts_o,

    // AXI read data
    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef logic [RD_SLOTS-1:0] slot_vec_t;
  typedef logic [AXI_DATA_W-1:0] word_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    word_t               data;
    logic [1:0]          resp;
    logic                last;
  } r_beat_t;

  logic [7:0] r_beat_q;
  logic [RD_SLOTS-1:0][RD_SLOTS-1:0] slot_older;
  slot_vec_t slot_last;
  rd_slot_t r_idx;
  rd_slot_t r_early_idx;
  logic r_held;
  rd_slot_t r_held_idx;
  logic dec_finish;
  logic dec_ok;
  logic dec_pick;

  logic r_fire;
  logic r_last;
  logic r_err;
  logic r_valid;
  logic [LINE_OFFSET_W-1:0] r_offset;
  logic [LINE_OFFSET_W-1:0] r_dec_offset;
  word_t r_store_word;
  word_t r_copy_word;
  word_t r_dec_word;
  word_t r_bypass_word;
  logic [BEAT_BYTES-1:0] r_bypass_mask;
  r_beat_t r_beat;

  logic out_valid_q;
  r_beat_t out_q;
  logic skid_valid_q;
  r_beat_t skid_q;
  logic out_take;
  logic out_load;
  logic skid_load;
  logic r_stage_ready;

  // Slot choice
  // The line leaving the decoder is the late candidate, because whether it finishes
  // is known only after the retry decision. The store has a read port at the early
  // choice and one at the decoded slot, so no read address waits for the late pick,
  // which only selects between finished words. A failed line sends zeros.
  assign dec_finish = dec_good_i || dec_fail_i;

  lzf_oldest_pick #(
      .ENTRIES(RD_SLOTS),
      .ID_W   (AXI_ID_W)
  ) u_pick (
      .clk            (clk),
      .rst_n          (rst_n),
      .valid_i        (slot_valid_i),
      .take_i         (slot_offer_i),
      .take_id_i      (take_id_i),
      .id_i           (slot_id_i),
      .ready_i        (slot_done_i),
      .older_o        (slot_older),
      .same_id_older_o(slot_same_id_older_o),
      .blocked_o      (slot_blocked_o),
      .late_valid_i   (dec_finish),
      .late_idx_i     (dec_slot_i),
      .enable_i       (alive_i),
      .fire_i         (r_fire),
      .last_i         (r_last),
      .valid_o        (r_valid),
      .idx_o          (r_idx),
      .early_idx_o    (r_early_idx),
      .late_ok_o      (dec_ok),
      .late_pick_o    (dec_pick),
      .held_o         (r_held),
      .held_idx_o     (r_held_idx)
  );

  assign store_rd_addr_o = r_early_idx;

  // Beat
  // Every slot works out its beat offset and last flag from the shared beat count,
  // and the slot choice only selects, because the choice settles late after a decode.
  logic [LINE_OFFSET_W-1:0] slot_offset[RD_SLOTS];
  logic [BEAT_BYTES-1:0] slot_lanes[RD_SLOTS];

  for (genvar i = 0; i < RD_SLOTS; i++) begin : g_beat
    lzf_axi_beat u_r_beat (
        .start_i (slot_offset_i[i]),
        .len_i   (slot_len_i[i][LINE_OFFSET_W-1:0]),
        .size_i  (slot_size_i[i]),
        .burst_i (slot_burst_i[i]),
        .beat_i  (r_beat_q[LINE_OFFSET_W-1:0]),
        .offset_o(slot_offset[i]),
        .lanes_o (slot_lanes[i])
    );

    // R carries whole beats, so the byte lanes of a read are not used
    logic unused_lanes;
    assign unused_lanes = ^slot_lanes[i];

    assign slot_last[i] = (r_beat_q == slot_len_i[i]);
  end

  // Each data path follows its own read address. A burst that is not held has not
  // fired a beat, so its offset is the start offset and needs no beat arithmetic behind
  // the pick. A held burst is read at the held slot, and the late pick never takes a
  // beat while a burst is held.
  assign r_offset = r_held ? slot_offset[r_held_idx] : slot_offset_i[r_early_idx];
  assign r_dec_offset = slot_offset_i[dec_slot_i];

  assign r_err = dec_pick ? (slot_err_i[dec_slot_i] || dec_fail_i) : slot_err_i[r_early_idx];
  assign r_store_word = store_rd_data_i[AXI_DATA_W*r_offset[LINE_OFFSET_W-1:BEAT_W]+:AXI_DATA_W];
  assign r_copy_word = dec_stage_hit_i
      ? stage_data_i[AXI_DATA_W*r_dec_offset[LINE_OFFSET_W-1:BEAT_W]+:AXI_DATA_W]
      : store_dec_data_i[AXI_DATA_W*r_dec_offset[LINE_OFFSET_W-1:BEAT_W]+:AXI_DATA_W];
  assign r_dec_word = dec_data_i[AXI_DATA_W*r_dec_offset[LINE_OFFSET_W-1:BEAT_W]+:AXI_DATA_W];
  assign r_bypass_mask = dec_mask_i[BEAT_BYTES*r_dec_offset[LINE_OFFSET_W-1:BEAT_W]+:BEAT_BYTES];

  always_comb begin
    for (int b = 0; b < BEAT_BYTES; b++) begin
      r_bypass_word[8*b+:8] = r_bypass_mask[b] ? r_copy_word[8*b+:8] : r_dec_word[8*b+:8];
    end
  end

  assign r_last = dec_pick ? slot_last[dec_slot_i] : slot_last[r_early_idx];
  assign r_beat = '{
          id: dec_pick ? slot_id_i[dec_slot_i] : slot_id_i[r_early_idx],
          data: r_err ? '0 : (dec_pick ? r_bypass_word : r_store_word),
          resp: r_err ? RESP_SLVERR : RESP_OKAY,
          last: r_last
      };
  assign r_fire = r_valid && r_stage_ready;

  assign r_valid_o = r_valid;
  assign r_stage_ready_o = r_stage_ready;
  assign r_fire_o = r_fire;
  assign r_last_o = r_last;
  assign r_slot_o = r_idx;

  lzf_reg #(
      .T(logic [7:0])
  ) u_r_beat_count (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (r_fire),
      .d    (r_last ? 8'd0 : r_beat_q + 8'd1),
      .q    (r_beat_q)
  );

  // Output register and skid register
  // The beat logic sees the registered skid state as its ready, so a stall reaches
  // it one cycle late and the beat it fires in that cycle parks in the skid register.
  assign out_take = out_valid_q && s_axi_rready;
  assign r_stage_ready = !skid_valid_q;
  assign out_load = (!out_valid_q || out_take) && (skid_valid_q || r_fire);
  assign skid_load = out_valid_q && !out_take && r_fire;

  lzf_reg #(
      .T(logic)
  ) u_out_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (r_fire || out_take),
      .d    (skid_valid_q || r_fire || (out_valid_q && !out_take)),
      .q    (out_valid_q)
  );

  lzf_reg #(
      .T(r_beat_t)
  ) u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (out_load),
      .d    (skid_valid_q ? skid_q : r_beat),
      .q    (out_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_skid_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (skid_load || out_take),
      .d    (skid_load),
      .q    (skid_valid_q)
  );

  lzf_reg #(
      .T(r_beat_t)
  ) u_skid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (skid_load),
      .d    (r_beat),
      .q    (skid_q)
  );

  assign s_axi_rvalid = out_valid_q;
  assign s_axi_rid = out_q.id;
  assign s_axi_rdata = out_q.data;
  assign s_axi_rresp = out_q.resp;
  assign s_axi_rlast = out_q.last;

  assign out_valid_o = out_valid_q;
  assign skid_valid_o = skid_valid_q;
  assign skid_next_o = skid_load || (skid_valid_q && !out_take);

  // A slot is freed when its last beat enters the output stage, but the master
  // counts the read as open until RLAST, so those beats keep their slots booked.
  assign stage_lasts_o = 2'(out_valid_q && out_q.last) + 2'(skid_valid_q && skid_q.last);

  logic unused_out;
  assign unused_out   = ^{r_offset[BEAT_W-1:0], r_dec_offset[BEAT_W-1:0], dec_ok};
  assign slot_older_o = slot_older;

endmodule
