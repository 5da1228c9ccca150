// AXI read channels: eight read slots, line buffer lookups, retries and the data store.
//
// An AR is taken when the arbiter will grant its sense in the next cycle and its
// line will find R free (lzf_axi_rd_pace), at once when the line buffer's view of
// its line is full, or at once as an error burst. At grant we copy whatever the line
// buffer holds for the line, and the decoded line fills the bytes the copy does not
// cover. The line of a running host program is never sensed, because its row is
// half written: a new read of it waits until the job's entry is full, and a retry
// until the job completes. With two banks an AR of the bank a job holds is parked in
// a slot instead of waiting, and lzf_axi_rd_park offers it to the arbiter later.
// lzf_axi_rd_out turns finished slots into R beats.
module lzf_axi_rd
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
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
    output rd_sense_req_t             rd_arb_sense_o,
    input  logic          [BANKS-1:0] arb_rd_sense_ok_i,
    input  logic          [BANKS-1:0] arb_rd_park_ok_i,
    output rd_sense_req_t [BANKS-1:0] rd_arb_retry_o,
    output logic                      rd_arb_retry_older_o,
    input  logic          [BANKS-1:0] arb_rd_retry_ack_i,
    output rd_sense_req_t [BANKS-1:0] rd_arb_park_o,
    output logic                      rd_arb_park_older_o,
    output logic          [BANKS-1:0] rd_arb_park_wait_o,
    input  logic          [BANKS-1:0] arb_rd_park_ack_i,
    input  line_event_t               arb_rd_hold_i,

    // Line buffer lookups
    output la_t         rd_lb_acc_la_o,
    input  logic        lb_rd_acc_hit_i,
    input  lb_line_t    lb_rd_acc_line_i,
    output la_t         rd_lb_grant_la_o,
    input  logic        lb_rd_grant_hit_i,
    input  lb_line_t    lb_rd_grant_line_i,
    input  logic        lb_rd_acc_prog_i,
    input  line_event_t lb_rd_prog_line_i,
    input  line_event_t lb_rd_full_i,
    input  lb_line_t    lb_rd_full_line_i,

    // Decoded lines, sense stalls and line changes
    input dec_res_t    dec_rd_res_i,
    input logic        mp_rd_stall_i,
    input rd_slot_t    mp_rd_stall_slot_i,
    input line_event_t pv_rd_line_event_i,

    output rd_event_t rd_tel_event_o,
    output logic      rd_idle_o,

    // Power manager
    input logic pwr_rd_host_open_i
);

  // Data store reads: the early R pick, and the slot of the line leaving the decoder
  localparam int unsigned STORE_READS = 2;

  typedef logic [RD_SLOTS-1:0] slot_vec_t;

  typedef enum logic [2:0] {
    RS_FREE  = 3'd0,
    RS_SENSE = 3'd1,
    RS_RETRY = 3'd2,
    RS_DONE  = 3'd3,
    RS_PARK  = 3'd4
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
    logic                     restart;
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
    logic         restart;
  } rd_slot_status_t;

  typedef struct packed {
    logic open;
    logic done;
  } rd_slot_pick_t;

  typedef struct packed {
    logic     valid;
    rd_slot_t slot;
    la_t      la;
  } grant_t;

  typedef struct packed {
    logic     valid;
    rd_slot_t slot;
  } stage_ctl_t;

  rd_slot_ctl_t slot_q[RD_SLOTS];
  rd_slot_status_t slot_status_q[RD_SLOTS];
  rd_slot_status_t slot_d[RD_SLOTS];
  rd_slot_status_t slot_upd[RD_SLOTS];
  rd_slot_status_t ar_status;
  rd_slot_pick_t slot_pick_q[RD_SLOTS];
  rd_slot_ar_t slot_ar_q[RD_SLOTS];
  rd_slot_ar_t slot_ar_d;
  logic slot_en[RD_SLOTS];
  slot_vec_t slot_change;
  slot_vec_t free_onehot;
  slot_vec_t slot_take;
  slot_vec_t slot_offer;
  byte_mask_t slot_mask_q[RD_SLOTS];
  slot_vec_t slot_covered_q;
  logic slot_mask_en[RD_SLOTS];
  grant_t grant_q;
  grant_t grant_d;
  stage_ctl_t stage_q;
  stage_ctl_t stage_d;
  lb_line_t stage_line_q;
  rd_event_t event_q;
  rd_event_t event_d;
  logic alive_q;

  slot_vec_t slot_valid;
  slot_vec_t slot_free;
  slot_vec_t slot_retry;
  slot_vec_t slot_prog_q;
  slot_vec_t slot_prog_d;
  slot_vec_t retry_open;
  slot_vec_t slot_blocked;
  slot_vec_t slot_event;
  slot_vec_t slot_parked;
  slot_vec_t slot_open;
  slot_vec_t slot_done;
  slot_vec_t slot_err;
  logic [RD_SLOTS-1:0][AXI_ID_W-1:0] slot_id;
  logic [RD_SLOTS-1:0][LINE_OFFSET_W-1:0] slot_offset;
  logic [RD_SLOTS-1:0][7:0] slot_len;
  logic [RD_SLOTS-1:0][1:0] slot_size;
  logic [RD_SLOTS-1:0][1:0] slot_burst;
  rd_slot_t free_idx;
  rd_slot_t retry_idx;
  rd_slot_t park_idx;
  rd_slot_t full_idx;
  rd_slot_t r_idx;
  rd_slot_t store_rd_addr;

  logic ar_valid;
  logic ar_legal;
  logic ar_ok;
  logic ar_take_err;
  logic ar_take_hit;
  logic ar_take_sense;
  logic ar_take_park;
  logic ar_sense_ok;
  logic ar_park_ok;
  logic ar_count_fire;
  logic park_room;
  logic park_fire;
  la_t park_la;
  logic [RD_WORK_W-1:0] park_beats;
  logic [RD_WORK_W-1:0] park_span;
  slot_vec_t grant_slots;
  slot_vec_t slot_granted;
  logic park_r_room;
  slot_vec_t full_done;
  logic full_any;
  slot_vec_t full_src;
  logic [RD_WORK_W-1:0] full_beats;
  logic full_pend;
  logic full_copy;
  line_t full_data;
  logic [RD_WORK_W-1:0] deferred_beats;
  la_t [RD_SLOTS-1:0] slot_la;
  ladder_step_t [RD_SLOTS-1:0] slot_step;
  logic [RD_SLOTS-1:0][RD_SLOTS-1:0] slot_older;
  logic [RD_SLOTS-1:0][RD_SLOTS-1:0] slot_same_id_older;
  logic ar_fire;
  logic sense_fire;
  logic hit_fire;
  logic retry_fire;
  logic port_busy;

  logic dec_host;
  logic dec_uncorr;
  logic dec_covered;
  logic dec_restart;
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
  line_t store_dec_data;

  logic r_fire;
  logic r_last;
  logic r_valid;
  logic r_stage_ready;
  logic out_valid_q;
  logic skid_valid_q;
  logic skid_next;
  logic [1:0] stage_lasts;
  logic r_room;
  logic slot_room;
  logic [RD_WORK_W-1:0] work_now;
  logic book_lost;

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
      slot_free[i] = slot_q[i].state == RS_FREE;
      slot_retry[i] = slot_q[i].state == RS_RETRY;
      retry_open[i] = slot_retry[i] && !slot_prog_q[i];
      slot_parked[i] = slot_q[i].state == RS_PARK;
      slot_event[i] = pv_rd_line_event_i.valid && slot_valid[i]
          && (slot_q[i].la == pv_rd_line_event_i.la);
      slot_la[i] = slot_q[i].la;
      slot_step[i] = slot_event[i] ? '0 : slot_q[i].step;
    end
    free_idx = '0;
    for (int i = RD_SLOTS - 1; i >= 0; i--) begin
      if (slot_free[i]) begin
        free_idx = rd_slot_t'(i);
      end
    end
  end

  // Decoded line for a host slot
  // A copy that holds every word of the burst makes the decode status irrelevant, so
  // such a read completes cleanly even when the sense was uncorrectable.
  assign dec_host = dec_rd_res_i.valid && (dec_rd_res_i.tag.src == SRC_HOST);
  assign dec_slot = dec_rd_res_i.tag.slot;
  assign dec_mask = slot_mask_q[dec_slot];
  assign dec_uncorr = (dec_rd_res_i.odd_status == HALF_UNCORR)
      || (dec_rd_res_i.even_status == HALF_UNCORR);
  assign dec_covered = slot_covered_q[dec_slot];
  assign dec_restart = slot_q[dec_slot].restart || slot_event[dec_slot];
  assign dec_retry = dec_host && dec_uncorr && !dec_covered
      && (dec_restart ? (cfg_i.ladder_steps != '0) : (dec_rd_res_i.tag.step < cfg_i.ladder_steps));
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
  assign slot_room = ($countones(slot_free) > stage_lasts);

  lzf_axi_burst u_ar_burst (
      .offset_i(s_axi_araddr[LINE_OFFSET_W-1:0]),
      .len_i   (s_axi_arlen),
      .size_i  (s_axi_arsize),
      .burst_i (s_axi_arburst),
      .legal_o (ar_legal)
  );

  // No AR is seen while the block sleeps
  assign ar_valid = s_axi_arvalid && pwr_rd_host_open_i;
  assign ar_ok = ar_legal && cfg_i.host_en;
  assign rd_lb_acc_la_o = s_axi_araddr[AXI_ADDR_W-1:LINE_OFFSET_W];
  assign port_busy = dec_good || stage_q.valid || full_pend;

  // Reads that complete from the job's entry take their cycle as a hit taken then
  // would, so no sense AR is taken beside them and its first beat keeps its time
  assign full_any = |full_done;

  assign rd_arb_sense_o.valid = alive_q && ar_valid && ar_ok && !lb_rd_acc_hit_i
      && !lb_rd_acc_prog_i && slot_room && !stage_q.valid && r_room && !full_any;
  assign rd_arb_sense_o.slot = free_idx;
  assign rd_arb_sense_o.la = rd_lb_acc_la_o;
  assign rd_arb_sense_o.step = '0;

  assign ar_take_err = !ar_ok;
  assign ar_take_hit = ar_ok && lb_rd_acc_hit_i && !port_busy;
  // The arbiter's bits are selected by the AR's bank, address bit 20, so ARREADY still
  // waits only on flops and the AR itself
  assign ar_sense_ok = arb_rd_sense_ok_i[la_bank(rd_lb_acc_la_o, BANKS)];
  assign ar_park_ok = arb_rd_park_ok_i[la_bank(rd_lb_acc_la_o, BANKS)];

  assign ar_take_sense = ar_ok && !lb_rd_acc_hit_i && !lb_rd_acc_prog_i && !stage_q.valid && r_room
      && !full_any && ar_sense_ok;

  // Parking, two banks only
  // An AR of the bank a job holds that needs a sense and is not granted next cycle
  // takes a slot without a grant. The line of a running program whose entry is
  // still partial is parked the same way, to complete from the entry.
  assign ar_take_park = (BANKS > 1) && ar_ok && !lb_rd_acc_hit_i && ar_park_ok && park_room
      && !ar_take_sense;

  assign s_axi_arready = pwr_rd_host_open_i && alive_q && slot_room
      && (ar_take_err || ar_take_hit || ar_take_sense || ar_take_park);
  assign ar_fire = ar_valid && s_axi_arready;
  assign sense_fire = ar_fire && ar_take_sense;
  assign hit_fire = ar_fire && ar_take_hit;
  assign ar_count_fire = ar_fire && !ar_take_park;

  // Retry and parked offers
  lzf_axi_rd_park #(
      .BANKS(BANKS)
  ) u_park (
      .clk                 (clk),
      .rst_n               (rst_n),
      .offer_ok_i          (alive_q && !stage_q.valid),
      .slot_retry_i        (retry_open),
      .slot_parked_i       (slot_parked),
      .slot_open_i         (slot_open),
      .slot_prog_i         (slot_prog_q),
      .prog_line_i         (lb_rd_prog_line_i),
      .slot_done_i         (slot_done),
      .slot_la_i           (slot_la),
      .slot_step_i         (slot_step),
      .slot_len_i          (slot_len),
      .slot_older_i        (slot_older),
      .slot_same_id_older_i(slot_same_id_older),
      .park_r_room_i       (park_r_room),
      .rd_arb_retry_o      (rd_arb_retry_o),
      .rd_arb_retry_older_o(rd_arb_retry_older_o),
      .arb_rd_retry_ack_i  (arb_rd_retry_ack_i),
      .rd_arb_park_o       (rd_arb_park_o),
      .rd_arb_park_older_o (rd_arb_park_older_o),
      .rd_arb_park_wait_o  (rd_arb_park_wait_o),
      .arb_rd_park_ack_i   (arb_rd_park_ack_i),
      .arb_rd_hold_i       (arb_rd_hold_i),
      .retry_fire_o        (retry_fire),
      .retry_slot_o        (retry_idx),
      .park_fire_o         (park_fire),
      .park_slot_o         (park_idx),
      .park_la_o           (park_la),
      .park_beats_o        (park_beats),
      .park_span_o         (park_span),
      .park_room_o         (park_room),
      .grant_slots_o       (grant_slots),
      .lb_rd_full_i        (lb_rd_full_i),
      .lb_rd_full_line_i   (lb_rd_full_line_i),
      .full_write_ok_i     (!dec_good && !stage_q.valid),
      .full_done_o         (full_done),
      .full_beats_o        (full_beats),
      .full_src_o          (full_src),
      .full_pend_o         (full_pend),
      .full_copy_o         (full_copy),
      .full_slot_o         (full_idx),
      .full_data_o         (full_data),
      .deferred_beats_o    (deferred_beats)
  );

  // Retries held behind a host program of their line
  // The compare is registered to keep it off the offer. It lags the job's start
  // by a cycle, which is safe because a job lends the macro only from its pre-read.
  always_comb begin
    for (int i = 0; i < RD_SLOTS; i++) begin
      slot_prog_d[i] = lb_rd_prog_line_i.valid && (slot_q[i].la == lb_rd_prog_line_i.la);
    end
  end

  lzf_reg #(
      .T(slot_vec_t)
  ) u_slot_prog (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (lb_rd_prog_line_i.valid || (|slot_prog_q)),
      .d    (slot_prog_d),
      .q    (slot_prog_q)
  );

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
    end else if (park_fire) begin
      grant_d.valid = 1'b1;
      grant_d.slot = park_idx;
      grant_d.la = park_la;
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
      .en   (grant_q.valid || sense_fire || retry_fire || park_fire),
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
  // A line buffer hit is written to the free slot whenever the port is idle and an
  // AR is offered, whether or not it is taken, so the write enable does not wait
  // for the burst checks. A free slot is never read, and the slot that takes a
  // sense AR has its whole line written again by the copy and the decode. A read
  // completed from the job's entry is read from the captured line until its copy.
  // The early R pick and the line leaving the decoder each read the store on a port
  // of their own.
  logic store_free_any;
  line_t [STORE_READS-1:0] store_slot_data;

  assign store_free_any = |slot_free;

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
    end else if (full_pend) begin
      store_wr_addr = full_idx;
      store_wr_data = full_data;
    end else if (!(ar_valid && store_free_any)) begin
      store_wr_any = 1'b0;
    end
  end

  lzf_ram #(
      .DEPTH(RD_SLOTS),
      .WIDTH(LINE_BITS),
      .LANES(LINE_BYTES),
      .READS(STORE_READS)
  ) u_store (
      .clk    (clk),
      .wr_en  (store_wr_en & {LINE_BYTES{store_wr_any}}),
      .wr_addr(store_wr_addr),
      .wr_data(store_wr_data),
      .rd_addr({dec_slot, store_rd_addr}),
      .rd_data(store_slot_data)
  );

  if (BANKS > 1) begin : g_store_full
    assign store_rd_data  = full_src[store_rd_addr] ? full_data : store_slot_data[0];
    assign store_dec_data = full_src[dec_slot] ? full_data : store_slot_data[1];
  end else begin : g_store_one
    assign store_rd_data  = store_slot_data[0];
    assign store_dec_data = store_slot_data[1];

    logic unused_store_full;
    assign unused_store_full = ^{full_src, full_data};
  end

  // R beats
  always_comb begin
    for (int i = 0; i < RD_SLOTS; i++) begin
      slot_open[i] = slot_pick_q[i].open;
      slot_done[i] = slot_pick_q[i].done;
      slot_err[i] = slot_q[i].err;
      slot_id[i] = slot_q[i].id;
      slot_offset[i] = slot_q[i].offset;
      slot_len[i] = slot_q[i].len;
      slot_size[i] = slot_q[i].size;
      slot_burst[i] = slot_q[i].burst;
    end
  end

  lzf_axi_rd_out u_out (
      .clk                 (clk),
      .rst_n               (rst_n),
      .alive_i             (alive_q),
      .slot_valid_i        (slot_open),
      .slot_done_i         (slot_done),
      .slot_err_i          (slot_err),
      .slot_offer_i        (slot_offer),
      .take_id_i           (s_axi_arid),
      .slot_id_i           (slot_id),
      .slot_offset_i       (slot_offset),
      .slot_len_i          (slot_len),
      .slot_size_i         (slot_size),
      .slot_burst_i        (slot_burst),
      .dec_good_i          (dec_good),
      .dec_fail_i          (dec_fail),
      .dec_slot_i          (dec_slot),
      .dec_mask_i          (dec_mask),
      .dec_stage_hit_i     (dec_stage_hit),
      .dec_data_i          (dec_rd_res_i.data),
      .stage_data_i        (stage_line_q.data),
      .store_rd_addr_o     (store_rd_addr),
      .store_rd_data_i     (store_rd_data),
      .store_dec_data_i    (store_dec_data),
      .r_valid_o           (r_valid),
      .r_stage_ready_o     (r_stage_ready),
      .r_fire_o            (r_fire),
      .r_last_o            (r_last),
      .r_slot_o            (r_idx),
      .slot_blocked_o      (slot_blocked),
      .slot_older_o        (slot_older),
      .slot_same_id_older_o(slot_same_id_older),
      .out_valid_o         (out_valid_q),
      .skid_valid_o        (skid_valid_q),
      .skid_next_o         (skid_next),
      .stage_lasts_o       (stage_lasts),
      .s_axi_rid           (s_axi_rid),
      .s_axi_rdata         (s_axi_rdata),
      .s_axi_rresp         (s_axi_rresp),
      .s_axi_rlast         (s_axi_rlast),
      .s_axi_rvalid        (s_axi_rvalid),
      .s_axi_rready        (s_axi_rready)
  );

  // R room for sense ARs
  lzf_axi_rd_pace #(
      .BANKS(BANKS)
  ) u_pace (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_i             (cfg_i),
      .ar_valid_i        (ar_valid),
      .ar_fire_i         (ar_count_fire),
      .sense_fire_i      (sense_fire),
      .ar_len_i          (s_axi_arlen),
      .ar_slot_i         (free_idx),
      .park_fire_i       (park_fire),
      .park_slot_i       (park_idx),
      .park_beats_i      (park_beats),
      .park_span_i       (park_span),
      .full_done_i       (|full_done),
      .full_beats_i      (full_beats),
      .deferred_beats_i  (deferred_beats),
      .dec_host_i        (dec_host),
      .dec_finish_i      (dec_good || dec_fail),
      .dec_slot_i        (dec_slot),
      .slot_len_i        (slot_len),
      .r_fire_i          (r_fire),
      .skid_valid_i      (skid_valid_q),
      .skid_next_i       (skid_next),
      .mp_rd_stall_i     (mp_rd_stall_i),
      .mp_rd_stall_slot_i(mp_rd_stall_slot_i),
      .r_room_o          (r_room),
      .park_r_room_o     (park_r_room),
      .work_count_o      (work_now),
      .book_lost_o       (book_lost)
  );

  // Granted retries and parked reads
  // With two banks the offer registers name the granted slot, so the late acknowledge
  // only selects a decoded slot
  if (BANKS > 1) begin : g_granted_two
    assign slot_granted = grant_slots;
  end else begin : g_granted_one
    for (genvar i = 0; i < RD_SLOTS; i++) begin : g_slot
      assign slot_granted[i] = (retry_fire && (retry_idx == rd_slot_t'(i)))
          || (park_fire && (park_idx == rd_slot_t'(i)));
    end

    logic unused_grant_slots;
    assign unused_grant_slots = ^grant_slots;
  end

  // Slot updates
  // The request fields of every free slot follow the AR on the bus, so they need
  // no enable from the late handshake. A slot's fields are read only while it is
  // taken, and the slot that takes the AR holds them from then on. The slot taken
  // by the AR is decoded from flops, and the handshake gates it last.
  assign free_onehot = slot_vec_t'(1) << free_idx;
  assign slot_take = free_onehot & {RD_SLOTS{ar_fire}};

  // The age rows of the R pick are written for the lowest free slot whenever an AR is
  // offered, taken or not. Every reader masks the rows and columns of a free slot, and
  // the cycle of the take writes them once more, so they need no handshake at all.
  assign slot_offer = free_onehot & slot_free & {RD_SLOTS{ar_valid}};

  assign slot_ar_d = '{
          id: s_axi_arid,
          la: rd_lb_acc_la_o,
          offset: s_axi_araddr[LINE_OFFSET_W-1:0],
          len: s_axi_arlen,
          size: s_axi_arsize[1:0],
          burst: s_axi_arburst
      };

  // The status that an AR leaves in its slot is formed without the handshake. An
  // accepted AR that is legal and misses the line buffer is exactly a sense AR.
  assign ar_status = '{
          state: (ar_ok && !lb_rd_acc_hit_i) ? (ar_take_park ? RS_PARK : RS_SENSE) : RS_DONE,
          err: !ar_ok,
          step: '0,
          restart: 1'b0
      };

  // A free slot takes only the AR's status, and none of the updates below applies to it, so the
  // free slot's choice is made last. That keeps the arbiter's late answer, which picks between a
  // sense and a parked status, one multiplexer from the slot register.
  always_comb begin
    for (int i = 0; i < RD_SLOTS; i++) begin
      slot_upd[i] = slot_status_q[i];
      slot_change[i] = 1'b0;

      // A line changed by a job restarts the ladder of every read of it whose
      // last attempt was granted before, including one still in the decoder
      if (slot_event[i] && (slot_q[i].state == RS_RETRY)) begin
        slot_upd[i].step = '0;
        slot_change[i] = 1'b1;
      end
      if (slot_event[i] && (slot_q[i].state == RS_SENSE)) begin
        slot_upd[i].restart = 1'b1;
        slot_change[i] = 1'b1;
      end
      if (slot_granted[i]) begin
        slot_upd[i].state = RS_SENSE;
        slot_change[i]  = 1'b1;
      end

      // Completed from the job's entry, like a hit
      if (full_done[i]) begin
        slot_upd[i].state = RS_DONE;
        slot_change[i]  = 1'b1;
      end
      if (dec_host && (dec_slot == rd_slot_t'(i))) begin
        if (dec_retry) begin
          slot_upd[i].state = RS_RETRY;
          slot_upd[i].step  = dec_restart ? '0 : dec_rd_res_i.tag.step + 1'b1;
        end else begin
          slot_upd[i].state = RS_DONE;
          slot_upd[i].err   = dec_fail;
        end
        slot_upd[i].restart = 1'b0;
        slot_change[i] = 1'b1;
      end
      if (r_fire && r_last && (r_idx == rd_slot_t'(i))) begin
        slot_upd[i].state = RS_FREE;
        slot_change[i]  = 1'b1;
      end
      slot_d[i] = slot_free[i] ? ar_status : slot_upd[i];
      slot_en[i] = slot_change[i] || slot_take[i];
    end
  end

  // Words of the line buffer's copy that hold all their bytes
  line_words_t grant_words_full;

  always_comb begin
    for (int w = 0; w < BEATS; w++) begin
      grant_words_full[w] = &lb_rd_grant_line_i.mask[BEAT_BYTES*w+:BEAT_BYTES];
    end
  end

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
        .en   (slot_free[i] && ar_valid),
        .d    (slot_ar_d),
        .q    (slot_ar_q[i])
    );

    // A copy of the open and done states for the R pick, which keeps the state decode
    // and its fanout off the path to the store address
    lzf_reg #(
        .T(rd_slot_pick_t)
    ) u_slot_pick (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (slot_en[i]),
        .d    ('{open: slot_d[i].state != RS_FREE, done: slot_d[i].state == RS_DONE}),
        .q    (slot_pick_q[i])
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
            step: slot_status_q[i].step,
            restart: slot_status_q[i].restart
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

    // A copy that holds every word the burst reads, noted at grant to keep the mask
    // reduction off the decode-to-R path
    line_words_t slot_words;

    assign slot_words = burst_words(
        slot_ar_q[i].offset, slot_ar_q[i].len[LINE_OFFSET_W-1:0], slot_ar_q[i].size, slot_ar_q[i].burst
    );

    lzf_reg #(
        .T(logic)
    ) u_covered (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (slot_mask_en[i]),
        .d    (lb_rd_grant_hit_i && (&(grant_words_full | ~slot_words))),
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

  // Seen only by the bound checker
  logic unused_observed;
  assign unused_observed = ^{arb_rd_park_ok_i, arb_rd_park_ack_i, arb_rd_hold_i, lb_rd_full_i,
      lb_rd_full_line_i, arb_rd_sense_ok_i, arb_rd_retry_ack_i, slot_blocked, r_valid, r_stage_ready, work_now, book_lost, hit_fire,
      full_copy};

  // Exclusive access is served as a normal read and answered OKAY
  logic unused_rd;
  assign unused_rd = ^{s_axi_arlock, s_axi_arsize[2], dec_rd_res_i.tag.fmt, dec_rd_res_i.fmt, dec_rd_res_i.flags, dec_rd_res_i.solved,
      lb_rd_acc_line_i.mask,
      cfg_i};

endmodule
