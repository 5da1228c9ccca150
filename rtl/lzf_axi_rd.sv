// AXI read channels: eight read slots, line buffer lookups and R beat generation.
//
// An AR is taken when the arbiter will grant its sense in the next cycle and its
// line will find R free, at once when a full line buffer entry covers its line,
// or at once as an error burst. At grant we copy whatever the line buffer holds
// for the line, and the decoded line fills the bytes the copy does not cover.
// R serves finished slots oldest first without letting a slot pass an older one
// of the same ID, and the first beat of a freshly decoded line bypasses the data
// store into the R output register.
module lzf_axi_rd
  import lzf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t cfg_i,

    // AXI read address
    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arlock,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,

    // AXI read data
    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,

    // Arbiter
    output rd_sense_req_t rd_arb_sense_o,
    input  logic          arb_rd_sense_ok_i,
    output rd_sense_req_t rd_arb_retry_o,
    input  logic          arb_rd_retry_ack_i,

    // Line buffer lookups
    output la_t      rd_lb_acc_la_o,
    input  logic     lb_rd_acc_hit_i,
    input  lb_line_t lb_rd_acc_line_i,
    output la_t      rd_lb_grant_la_o,
    input  logic     lb_rd_grant_hit_i,
    input  lb_line_t lb_rd_grant_line_i,

    // Decoded lines
    input dec_res_t dec_rd_res_i,

    output rd_event_t rd_tel_event_o,
    output logic      rd_idle_o
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam int unsigned WORK_W = 12;
  localparam int unsigned WINDOW_W = 10;
  localparam int unsigned BOOKINGS = 2;
  localparam int unsigned BOOK_DELAY_W = 5;

  typedef logic [RD_SLOTS-1:0] slot_vec_t;
  typedef logic [AXI_DATA_W-1:0] word_t;
  typedef logic [WORK_W-1:0] work_t;
  typedef logic [WINDOW_W-1:0] window_t;
  typedef logic [BOOK_DELAY_W-1:0] book_delay_t;

  typedef enum logic [1:0] {
    RS_FREE  = 2'd0,
    RS_SENSE = 2'd1,
    RS_RETRY = 2'd2,
    RS_DONE  = 2'd3
  } rd_state_e;

  typedef struct packed {
    rd_state_e                state;
    logic [AXI_ID_W-1:0]      id;
    la_t                      la;
    logic [LINE_OFFSET_W-1:0] offset;
    logic [7:0]               len;
    logic [1:0]               size;
    logic [1:0]               burst;
    logic                     err;
    ladder_step_t             step;
  } rd_slot_ctl_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]      id;
    la_t                      la;
    logic [LINE_OFFSET_W-1:0] offset;
    logic [7:0]               len;
    logic [1:0]               size;
    logic [1:0]               burst;
  } rd_slot_ar_t;

  typedef struct packed {
    rd_state_e    state;
    logic         err;
    ladder_step_t step;
  } rd_slot_status_t;

  typedef struct packed {
    logic     valid;
    rd_slot_t slot;
    la_t      la;
  } grant_t;

  typedef struct packed {
    logic     valid;
    rd_slot_t slot;
  } stage_ctl_t;

  typedef struct packed {
    logic        valid;
    book_delay_t delay;
    rd_slot_t    slot;
  } book_t;

  typedef struct packed {
    logic     active;
    rd_slot_t slot;
  } r_lock_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    word_t               data;
    logic [1:0]          resp;
    logic                last;
  } r_beat_t;

  rd_slot_ctl_t slot_q[RD_SLOTS];
  rd_slot_status_t slot_status_q[RD_SLOTS];
  rd_slot_status_t slot_d[RD_SLOTS];
  rd_slot_ar_t slot_ar_q[RD_SLOTS];
  rd_slot_ar_t slot_ar_d;
  logic slot_en[RD_SLOTS];
  logic [RD_SLOTS-1:0][RD_SLOTS-1:0] slot_older_q;
  slot_vec_t slot_take;
  byte_mask_t slot_mask_q[RD_SLOTS];
  slot_vec_t slot_covered_q;
  logic slot_mask_en[RD_SLOTS];
  grant_t grant_q;
  grant_t grant_d;
  stage_ctl_t stage_q;
  stage_ctl_t stage_d;
  lb_line_t stage_line_q;
  r_lock_t r_lock_q;
  r_lock_t r_lock_d;
  logic [7:0] r_beat_q;
  rd_event_t event_q;
  rd_event_t event_d;
  logic alive_q;

  slot_vec_t slot_valid;
  slot_vec_t slot_free;
  slot_vec_t slot_retry;
  slot_vec_t slot_blocked;
  slot_vec_t slot_finish;
  slot_vec_t r_ready;
  slot_vec_t r_pick;
  rd_slot_t free_idx;
  rd_slot_t retry_idx;
  rd_slot_t r_pick_idx;
  rd_slot_t r_idx;

  logic ar_legal;
  logic ar_ok;
  logic ar_take_err;
  logic ar_take_hit;
  logic ar_take_sense;
  logic ar_fire;
  logic sense_fire;
  logic hit_fire;
  logic retry_fire;
  logic port_busy;

  logic dec_host;
  logic dec_uncorr;
  logic dec_covered;
  logic dec_retry;
  logic dec_fail;
  logic dec_good;
  rd_slot_t dec_slot;
  byte_mask_t dec_mask;
  logic dec_stage_hit;
  line_t dec_merged;

  logic store_wr_any;
  logic [LINE_BYTES-1:0] store_wr_en;
  rd_slot_t store_wr_addr;
  line_t store_wr_data;
  line_t store_rd_data;

  logic r_fire;
  logic r_last;
  logic r_bypass;
  logic r_err;
  logic [LINE_OFFSET_W-1:0] r_offset;
  logic [BEAT_BYTES-1:0] r_lanes;
  word_t r_store_word;
  word_t r_copy_word;
  word_t r_dec_word;
  word_t r_bypass_word;
  logic [BEAT_BYTES-1:0] r_bypass_mask;
  logic r_valid;
  r_beat_t r_beat;

  logic out_valid_q;
  r_beat_t out_q;
  logic skid_valid_q;
  r_beat_t skid_q;
  logic out_take;
  logic out_load;
  logic skid_load;
  logic r_stage_ready;

  logic dec_finish;
  logic dec_late;
  logic r_room;
  logic slot_room;
  logic [1:0] stage_lasts;
  work_t r_work_q;
  work_t work_base;
  work_t work_next[2];
  work_t ar_beats;
  work_t late_beats;
  work_t drop_beats;
  window_t r_window_q;
  window_t window_start;
  book_t book_q[BOOKINGS];
  book_t book_d[BOOKINGS];
  logic [BOOKINGS-1:0] book_push;
  logic [BOOKINGS-1:0] book_due;
  logic [BOOKINGS-1:0] book_hit;
  logic [BOOKINGS-1:0] book_end;
  logic [BOOKINGS-1:0] book_drop;

  // Out of reset
  lzf_reg #(
      .T(logic)
  ) u_alive (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (!alive_q),
      .d    (1'b1),
      .q    (alive_q)
  );

  // Slot status
  always_comb begin
    for (int i = 0; i < RD_SLOTS; i++) begin
      slot_valid[i] = slot_q[i].state != RS_FREE;
      slot_free[i]  = slot_q[i].state == RS_FREE;
      slot_retry[i] = slot_q[i].state == RS_RETRY;
    end
    free_idx  = '0;
    retry_idx = '0;
    for (int i = RD_SLOTS - 1; i >= 0; i--) begin
      if (slot_free[i]) begin
        free_idx = rd_slot_t'(i);
      end
      if (slot_retry[i]) begin
        retry_idx = rd_slot_t'(i);
      end
    end
  end

  // Decoded line for a host slot
  // A copy that covers the whole line makes the decode status irrelevant, so such a
  // read completes cleanly even when the sense was uncorrectable.
  assign dec_host = dec_rd_res_i.valid && (dec_rd_res_i.tag.src == SRC_HOST);
  assign dec_slot = dec_rd_res_i.tag.slot;
  assign dec_mask = slot_mask_q[dec_slot];
  assign dec_uncorr = (dec_rd_res_i.odd_status == HALF_UNCORR)
      || (dec_rd_res_i.even_status == HALF_UNCORR);
  assign dec_covered = slot_covered_q[dec_slot];
  assign dec_retry = dec_host && dec_uncorr && !dec_covered
      && (dec_rd_res_i.tag.step < cfg_i.ladder_steps);
  assign dec_fail = dec_host && dec_uncorr && !dec_covered && !dec_retry;
  assign dec_good = dec_host && (!dec_uncorr || dec_covered);
  assign dec_stage_hit = stage_q.valid && (stage_q.slot == dec_slot);

  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      dec_merged[8*b+:8] = dec_mask[b] ? stage_line_q.data[8*b+:8] : dec_rd_res_i.data[8*b+:8];
    end
  end

  // AR acceptance
  // A slot is freed when its last beat enters the R output stage, but the master
  // counts the read as open until RLAST, so those beats keep their slots booked.
  assign stage_lasts = 2'(out_valid_q && out_q.last) + 2'(skid_valid_q && skid_q.last);
  assign slot_room   = ($countones(slot_free) > stage_lasts);

  lzf_axi_burst u_ar_burst (
      .offset_i(s_axi_araddr[LINE_OFFSET_W-1:0]),
      .len_i   (s_axi_arlen),
      .size_i  (s_axi_arsize),
      .burst_i (s_axi_arburst),
      .legal_o (ar_legal)
  );

  assign ar_ok = ar_legal && cfg_i.host_en;
  assign rd_lb_acc_la_o = s_axi_araddr[AXI_ADDR_W-1:LINE_OFFSET_W];
  assign port_busy = dec_good || stage_q.valid;

  assign rd_arb_sense_o.valid = alive_q && s_axi_arvalid && ar_ok && !lb_rd_acc_hit_i
      && slot_room && !stage_q.valid && r_room;
  assign rd_arb_sense_o.slot = free_idx;
  assign rd_arb_sense_o.la = rd_lb_acc_la_o;
  assign rd_arb_sense_o.step = '0;

  assign ar_take_err = !ar_ok;
  assign ar_take_hit = ar_ok && lb_rd_acc_hit_i && !port_busy;
  assign ar_take_sense = ar_ok && !lb_rd_acc_hit_i && !stage_q.valid && r_room && arb_rd_sense_ok_i;
  assign s_axi_arready = alive_q && slot_room && (ar_take_err || ar_take_hit || ar_take_sense);
  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign sense_fire = ar_fire && ar_take_sense;
  assign hit_fire = ar_fire && ar_take_hit;

  // Retry offer
  assign rd_arb_retry_o.valid = alive_q && (|slot_retry) && !stage_q.valid;
  assign rd_arb_retry_o.slot = retry_idx;
  assign rd_arb_retry_o.la = slot_q[retry_idx].la;
  assign rd_arb_retry_o.step = slot_q[retry_idx].step;
  assign retry_fire = rd_arb_retry_o.valid && arb_rd_retry_ack_i;

  // Grant cycle follows the sense handshake or the retry acknowledge
  always_comb begin
    grant_d = '0;
    if (sense_fire) begin
      grant_d.valid = 1'b1;
      grant_d.slot = free_idx;
      grant_d.la = rd_lb_acc_la_o;
    end else if (retry_fire) begin
      grant_d.valid = 1'b1;
      grant_d.slot = retry_idx;
      grant_d.la = slot_q[retry_idx].la;
    end else begin
      grant_d.slot = grant_q.slot;
      grant_d.la   = grant_q.la;
    end
  end

  lzf_reg #(
      .T(grant_t)
  ) u_grant (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (grant_q.valid || sense_fire || retry_fire),
      .d    (grant_d),
      .q    (grant_q)
  );

  assign rd_lb_grant_la_o = grant_q.la;

  // Grant copy
  // The copy waits one cycle in the stage because a decoded line may own the store
  // write port in the grant cycle. No new grant is asked for while it waits.
  always_comb begin
    stage_d = stage_q;
    if (grant_q.valid && lb_rd_grant_hit_i) begin
      stage_d.valid = 1'b1;
      stage_d.slot  = grant_q.slot;
    end else if (!dec_good || dec_stage_hit) begin
      stage_d.valid = 1'b0;
    end
  end

  lzf_reg #(
      .T(stage_ctl_t)
  ) u_stage (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (stage_q.valid || grant_q.valid),
      .d    (stage_d),
      .q    (stage_q)
  );

  lzf_reg #(
      .T(lb_line_t)
  ) u_stage_line (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (grant_q.valid && lb_rd_grant_hit_i),
      .d    (lb_rd_grant_line_i),
      .q    (stage_line_q)
  );

  // Read data store, one line per slot
  always_comb begin
    store_wr_any  = 1'b1;
    store_wr_en   = '1;
    store_wr_addr = free_idx;
    store_wr_data = lb_rd_acc_line_i.data;
    if (dec_good) begin
      store_wr_addr = dec_slot;
      store_wr_data = dec_merged;
      store_wr_en   = dec_stage_hit ? '1 : ~dec_mask;
    end else if (stage_q.valid) begin
      store_wr_addr = stage_q.slot;
      store_wr_data = stage_line_q.data;
      store_wr_en   = stage_line_q.mask;
    end else if (!hit_fire) begin
      store_wr_any = 1'b0;
    end
  end

  lzf_ram #(
      .DEPTH(RD_SLOTS),
      .WIDTH(LINE_BITS),
      .LANES(LINE_BYTES)
  ) u_store (
      .clk    (clk),
      .wr_en  (store_wr_en & {LINE_BYTES{store_wr_any}}),
      .wr_addr(store_wr_addr),
      .wr_data(store_wr_data),
      .rd_addr(r_idx),
      .rd_data(store_rd_data)
  );

  // R slot choice
  always_comb begin
    for (int i = 0; i < RD_SLOTS; i++) begin
      slot_finish[i]  = (dec_good || dec_fail) && (dec_slot == rd_slot_t'(i));
      slot_blocked[i] = 1'b0;
      for (int j = 0; j < RD_SLOTS; j++) begin
        if (slot_valid[j] && slot_older_q[i][j] && (slot_q[j].id == slot_q[i].id)) begin
          slot_blocked[i] = 1'b1;
        end
      end
      r_ready[i] = ((slot_q[i].state == RS_DONE) || slot_finish[i]) && !slot_blocked[i];
    end
    for (int i = 0; i < RD_SLOTS; i++) begin
      r_pick[i] = r_ready[i] && !(|(r_ready & slot_older_q[i]));
    end
    r_pick_idx = '0;
    for (int i = 0; i < RD_SLOTS; i++) begin
      if (r_pick[i]) begin
        r_pick_idx = rd_slot_t'(i);
      end
    end
  end

  assign r_idx = r_lock_q.active ? r_lock_q.slot : r_pick_idx;

  // R beat
  // Every slot works out its beat offset from the shared beat count, and the slot
  // choice only selects, because the choice settles late after a decode.
  logic [LINE_OFFSET_W-1:0] slot_offset[RD_SLOTS];
  logic [BEAT_BYTES-1:0] slot_lanes[RD_SLOTS];

  for (genvar i = 0; i < RD_SLOTS; i++) begin : g_beat
    lzf_axi_beat u_r_beat (
        .start_i (slot_q[i].offset),
        .len_i   (slot_q[i].len[LINE_OFFSET_W-1:0]),
        .size_i  (slot_q[i].size),
        .burst_i (slot_q[i].burst),
        .beat_i  (r_beat_q[LINE_OFFSET_W-1:0]),
        .offset_o(slot_offset[i]),
        .lanes_o (slot_lanes[i])
    );
  end

  assign r_offset = slot_offset[r_idx];
  assign r_lanes = slot_lanes[r_idx];

  assign r_bypass = slot_finish[r_idx];
  assign r_err = slot_q[r_idx].err || (dec_fail && (dec_slot == r_idx));
  assign r_store_word = store_rd_data[AXI_DATA_W*r_offset[LINE_OFFSET_W-1:BEAT_W]+:AXI_DATA_W];
  assign r_copy_word = dec_stage_hit
      ? stage_line_q.data[AXI_DATA_W*r_offset[LINE_OFFSET_W-1:BEAT_W]+:AXI_DATA_W]
      : r_store_word;
  assign r_dec_word = dec_rd_res_i.data[AXI_DATA_W*r_offset[LINE_OFFSET_W-1:BEAT_W]+:AXI_DATA_W];
  assign r_bypass_mask = dec_mask[BEAT_BYTES*r_offset[LINE_OFFSET_W-1:BEAT_W]+:BEAT_BYTES];

  always_comb begin
    for (int b = 0; b < BEAT_BYTES; b++) begin
      r_bypass_word[8*b+:8] = r_bypass_mask[b] ? r_copy_word[8*b+:8] : r_dec_word[8*b+:8];
    end
  end

  assign r_valid = alive_q && (r_lock_q.active || (|r_ready));
  assign r_last = (r_beat_q == slot_q[r_idx].len);
  assign r_beat = '{
          id: slot_q[r_idx].id,
          data: r_err ? '0 : (r_bypass ? r_bypass_word : r_store_word),
          resp: r_err ? RESP_SLVERR : RESP_OKAY,
          last: r_last
      };
  assign r_fire = r_valid && r_stage_ready;

  // A started burst stays on its slot until its last beat fires
  always_comb begin
    r_lock_d = r_lock_q;
    if (r_fire && r_last) begin
      r_lock_d.active = 1'b0;
    end else if (r_valid) begin
      r_lock_d.active = 1'b1;
      r_lock_d.slot   = r_idx;
    end
  end

  lzf_reg #(
      .T(r_lock_t)
  ) u_r_lock (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (r_valid),
      .d    (r_lock_d),
      .q    (r_lock_q)
  );

  lzf_reg #(
      .T(logic [7:0])
  ) u_r_beat_count (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (r_fire),
      .d    (r_last ? 8'd0 : r_beat_q + 8'd1),
      .q    (r_beat_q)
  );

  // R output register and skid register
  // RREADY steers only these two registers. The beat logic sees the registered
  // skid state as its ready, so a stall reaches it one cycle late and the beat
  // it fires in that cycle parks in the skid register.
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

  // R room for sense ARs
  // work_now counts the beats the beat logic still owes, including those of sensed
  // lines booked and not yet due. window_now counts the cycles to the end of the
  // last booked window. A sense AR books cycles tSENSE+4 to tSENSE+3+beats, and is
  // taken only when both counts end before them, which holds for any order of
  // service while the beat logic never idles with work ready. Reads that need no
  // sense add their beats at once, and while a window is booked they also extend it,
  // because they may wait for its line behind an older read of their ID. A line that
  // misses its window (through the solver, or on a retry) has its booked beats dropped
  // when the window comes due and adds them again when it finishes, so a corrected
  // line is charged once.
  // Beats held by an R stall stay in the count, so it also holds under R backpressure.
  assign dec_finish = dec_good || dec_fail;
  assign dec_late = dec_finish && !(|book_hit);
  assign ar_beats = work_t'(s_axi_arlen) + work_t'(1);
  assign late_beats = dec_late ? work_t'(slot_q[dec_slot].len) + work_t'(1) : '0;

  // Booked windows on their way, each due in the cycle its line would be decoded
  always_comb begin
    book_push = '0;
    for (int k = BOOKINGS - 1; k >= 0; k--) begin
      book_due[k] = book_q[k].valid && (book_q[k].delay == '0);
      book_hit[k] = book_q[k].valid && dec_finish && (book_q[k].slot == dec_slot);
      book_end[k] = book_due[k] || book_hit[k];
      if (!book_q[k].valid || book_end[k]) begin
        book_push = '0;
        book_push[k] = sense_fire;
      end
    end
  end

  always_comb begin
    drop_beats = '0;
    for (int k = 0; k < BOOKINGS; k++) begin
      book_drop[k] = book_due[k] && !book_hit[k];
      if (book_drop[k]) begin
        drop_beats += work_t'(slot_q[book_q[k].slot].len) + work_t'(1);
      end
      book_d[k] = book_q[k];
      if (book_push[k]) begin
        book_d[k].valid = 1'b1;
        book_d[k].delay = book_delay_t'(cfg_i.timing.t_sense) + book_delay_t'(3);
        book_d[k].slot  = free_idx;
      end else if (book_end[k]) begin
        book_d[k].valid = 1'b0;
      end else begin
        book_d[k].delay = book_q[k].delay - book_delay_t'(1);
      end
    end
  end

  for (genvar k = 0; k < BOOKINGS; k++) begin : g_book
    lzf_reg #(
        .T(book_t)
    ) u_book (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (book_q[k].valid || book_push[k]),
        .d    (book_d[k]),
        .q    (book_q[k])
    );
  end

  // The AR handshake settles late in the cycle, after the burst checks, so the
  // beats and the window of an accepted AR are registered as they are and enter
  // the counts in the next cycle. The counts seen by acceptance (work_now and
  // window_now) are therefore those of the cycle, and the handshake itself only
  // drives flop enables.
  typedef struct packed {
    logic    taken;
    logic    sense;
    work_t   beats;
    window_t window;
  } ar_late_t;

  ar_late_t ar_late_q;
  work_t work_now;
  window_t window_now;

  assign window_start = window_t'(cfg_i.timing.t_sense) + window_t'(4);

  lzf_reg #(
      .T(ar_late_t)
  ) u_ar_late (
      .clk(clk),
      .rst_n(rst_n),
      .en(ar_fire || ar_late_q.taken),
      .d(
      '{
          taken: ar_fire,
          sense: sense_fire,
          beats: ar_beats,
          window: window_start + window_t'(s_axi_arlen)
      }
      ),
      .q(ar_late_q)
  );

  assign work_now = ar_late_q.taken ? r_work_q + ar_late_q.beats : r_work_q;
  always_comb begin
    if (ar_late_q.sense) begin
      window_now = ar_late_q.window;
    end else if (ar_late_q.taken && (r_window_q != '0)) begin
      window_now = r_window_q + window_t'(ar_late_q.beats);
    end else begin
      window_now = r_window_q;
    end
  end

  // The beat fire settles late as well, so both sums are formed beforehand
  assign work_base = work_now + late_beats - drop_beats;
  assign work_next[0] = work_base;
  assign work_next[1] = work_base - work_t'(1);

  lzf_reg #(
      .T(work_t)
  ) u_r_work (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ar_late_q.taken || r_fire || (late_beats != '0) || (|book_drop)),
      .d    (r_fire ? work_next[1] : work_next[0]),
      .q    (r_work_q)
  );

  lzf_reg #(
      .T(window_t)
  ) u_r_window (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (window_now != '0),
      .d    (window_now - window_t'(1)),
      .q    (r_window_q)
  );

  // A full skid register may stall the beat logic now, which costs a cycle. A late
  // line finishing now is not in the count yet, so no sense AR is taken with it.
  assign r_room = !dec_late && (window_now <= window_start)
      && ((work_now + work_t'(skid_valid_q)) <= work_t'(window_start));

  // Slot updates
  // The request fields of every free slot follow the AR on the bus, so they need
  // no enable from the late handshake. A slot's fields are read only while it is
  // taken, and the slot that takes the AR holds them from then on.
  assign slot_ar_d = '{
          id: s_axi_arid,
          la: rd_lb_acc_la_o,
          offset: s_axi_araddr[LINE_OFFSET_W-1:0],
          len: s_axi_arlen,
          size: s_axi_arsize[1:0],
          burst: s_axi_arburst
      };

  always_comb begin
    for (int i = 0; i < RD_SLOTS; i++) begin
      slot_d[i]  = slot_status_q[i];
      slot_en[i] = 1'b0;
      if (ar_fire && (free_idx == rd_slot_t'(i))) begin
        slot_d[i].state = sense_fire ? RS_SENSE : RS_DONE;
        slot_d[i].err = !ar_ok;
        slot_d[i].step = '0;
        slot_en[i] = 1'b1;
      end
      if (retry_fire && (retry_idx == rd_slot_t'(i))) begin
        slot_d[i].state = RS_SENSE;
        slot_en[i] = 1'b1;
      end
      if (dec_host && (dec_slot == rd_slot_t'(i))) begin
        if (dec_retry) begin
          slot_d[i].state = RS_RETRY;
          slot_d[i].step  = dec_rd_res_i.tag.step + 1'b1;
        end else begin
          slot_d[i].state = RS_DONE;
          slot_d[i].err   = dec_fail;
        end
        slot_en[i] = 1'b1;
      end
      if (r_fire && r_last && (r_idx == rd_slot_t'(i))) begin
        slot_d[i].state = RS_FREE;
        slot_en[i] = 1'b1;
      end
    end
  end

  // Age order: bit j of slot_older_q[i] means slot j was taken before slot i
  assign slot_take = slot_vec_t'(ar_fire) << free_idx;

  lzf_age_order #(
      .ENTRIES(RD_SLOTS)
  ) u_age (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(slot_valid),
      .take_i (slot_take),
      .older_o(slot_older_q)
  );

  for (genvar i = 0; i < RD_SLOTS; i++) begin : g_slot
    assign slot_mask_en[i] = grant_q.valid && (grant_q.slot == rd_slot_t'(i));

    lzf_reg #(
        .T(rd_slot_status_t)
    ) u_slot (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (slot_en[i]),
        .d    (slot_d[i]),
        .q    (slot_status_q[i])
    );

    lzf_reg #(
        .T(rd_slot_ar_t)
    ) u_slot_ar (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (slot_free[i] && s_axi_arvalid),
        .d    (slot_ar_d),
        .q    (slot_ar_q[i])
    );

    assign slot_q[i] = '{
            state: slot_status_q[i].state,
            id: slot_ar_q[i].id,
            la: slot_ar_q[i].la,
            offset: slot_ar_q[i].offset,
            len: slot_ar_q[i].len,
            size: slot_ar_q[i].size,
            burst: slot_ar_q[i].burst,
            err: slot_status_q[i].err,
            step: slot_status_q[i].step
        };

    lzf_reg #(
        .T(byte_mask_t)
    ) u_mask (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (slot_mask_en[i]),
        .d    (lb_rd_grant_hit_i ? lb_rd_grant_line_i.mask : '0),
        .q    (slot_mask_q[i])
    );

    // A copy of the whole line, noted at grant to keep the mask reduction off the
    // decode-to-R path
    lzf_reg #(
        .T(logic)
    ) u_covered (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (slot_mask_en[i]),
        .d    (lb_rd_grant_hit_i && (&lb_rd_grant_line_i.mask)),
        .q    (slot_covered_q[i])
    );
  end

  // Telemetry, one event per finished sensed read
  always_comb begin
    event_d = '0;
    event_d.valid = dec_good || dec_fail;
    event_d.addr = {slot_q[dec_slot].la, slot_q[dec_slot].offset};
    event_d.odd_status = dec_rd_res_i.odd_status;
    event_d.even_status = dec_rd_res_i.even_status;
    event_d.even_bits = dec_rd_res_i.even_bits;
  end

  lzf_reg #(
      .T(rd_event_t)
  ) u_event (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (event_q.valid || event_d.valid),
      .d    (event_d),
      .q    (event_q)
  );

  assign rd_tel_event_o = event_q;
  assign rd_idle_o = !(|slot_valid) && !stage_q.valid && !grant_q.valid && !out_valid_q
      && !skid_valid_q;

  // Exclusive access is served as a normal read and answered OKAY
  logic unused_rd;
  assign unused_rd = ^{s_axi_arlock, s_axi_arsize[2], r_lanes, r_offset[BEAT_W-1:0],
      dec_rd_res_i.tag.fmt, dec_rd_res_i.fmt, dec_rd_res_i.flags, dec_rd_res_i.solved,
      lb_rd_acc_line_i.mask,
      cfg_i};

endmodule
