// AXI write channels: four write slots feeding the line buffer.
//
// An AW takes a free slot and is registered, and in the next cycle it opens or
// merges into a line buffer entry, or it is marked as an error burst when it is
// illegal or host access is off. W beats go to the oldest slot still owed data
// and merge into its entry, and B waits for the completion of that entry's job,
// in AW order per ID. A job that changed the map under MAP_SYNC holds its B
// responses until the line buffer releases the entry.
module lzf_axi_wr
  import lzf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t cfg_i,

    // AXI write address
    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [           7:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awlock,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,

    // AXI write data
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,

    // AXI write response
    output logic [AXI_ID_W-1:0] s_axi_bid,
    output logic [         1:0] s_axi_bresp,
    output logic                s_axi_bvalid,
    input  logic                s_axi_bready,

    // Line buffer
    output logic                     wr_lb_open_valid_o,
    output la_t                      wr_lb_open_la_o,
    input  logic                     lb_wr_open_ready_i,
    input  lb_idx_t                  lb_wr_open_entry_i,
    output logic                     wr_lb_beat_valid_o,
    output lb_idx_t                  wr_lb_beat_entry_o,
    output logic    [    BEAT_W-1:0] wr_lb_beat_index_o,
    output logic    [AXI_DATA_W-1:0] wr_lb_beat_data_o,
    output logic    [AXI_STRB_W-1:0] wr_lb_beat_strb_o,
    output logic                     wr_lb_beat_last_o,

    input job_done_t                  job_done_i,
    input logic      [LB_ENTRIES-1:0] lb_wr_held_i,

    output logic wr_idle_o,

    // Power manager
    input logic pwr_wr_host_open_i
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef logic [WR_SLOTS-1:0] slot_vec_t;
  typedef logic [WR_SLOT_W-1:0] wr_slot_t;

  typedef enum logic [2:0] {
    WS_FREE = 3'd0,
    WS_OPEN = 3'd1,
    WS_DATA = 3'd2,
    WS_JOB  = 3'd3,
    WS_RESP = 3'd4,
    WS_HOLD = 3'd5
  } wr_state_e;

  typedef struct packed {
    wr_state_e                state;
    logic [AXI_ID_W-1:0]      id;
    logic [LINE_OFFSET_W-1:0] offset;
    logic [7:0]               len;
    logic [1:0]               size;
    logic [1:0]               burst;
    logic                     err;
    logic                     slverr;
    lb_idx_t                  entry;
  } wr_slot_ctl_t;

  typedef struct packed {
    logic     valid;
    wr_slot_t slot;
    la_t      la;
  } open_t;

  wr_slot_ctl_t slot_q[WR_SLOTS];
  wr_slot_ctl_t slot_d[WR_SLOTS];
  logic slot_en[WR_SLOTS];
  logic [WR_SLOTS-1:0][WR_SLOTS-1:0] slot_older_q;
  logic [WR_SLOTS-1:0][WR_SLOTS-1:0] slot_same_id_older;
  logic [WR_SLOTS-1:0][AXI_ID_W-1:0] slot_id;
  logic [7:0] w_beat_q;
  open_t open_q;
  open_t open_d;
  logic alive_q;

  slot_vec_t slot_valid;
  slot_vec_t slot_free;
  slot_vec_t slot_data;
  slot_vec_t slot_resp;
  slot_vec_t slot_alloc;
  slot_vec_t data_next;
  slot_vec_t w_pick_next;
  slot_vec_t slot_blocked;
  slot_vec_t job_hit;
  slot_vec_t hold_end;
  wr_slot_t free_idx;
  wr_slot_t w_idx;
  wr_slot_t w_idx_next;
  wr_slot_t b_idx;
  wr_slot_t b_early_idx;
  logic b_late_ok;
  logic b_late_pick;
  logic b_held;
  wr_slot_t b_held_idx;
  logic aw_legal;
  logic aw_ok;
  logic aw_fire;
  logic open_fire;
  logic w_fire;
  logic w_last;
  logic b_fire;
  logic [LINE_OFFSET_W-1:0] w_offset;
  logic [BEAT_BYTES-1:0] w_lanes;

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
    for (int i = 0; i < WR_SLOTS; i++) begin
      slot_valid[i] = slot_q[i].state != WS_FREE;
      slot_free[i] = slot_q[i].state == WS_FREE;
      slot_data[i] = slot_q[i].state == WS_DATA;
      slot_resp[i] = slot_q[i].state == WS_RESP;
      job_hit[i] = job_done_i.valid && (slot_q[i].state == WS_JOB)
          && (slot_q[i].entry == job_done_i.entry);
      hold_end[i] = (slot_q[i].state == WS_HOLD) && !lb_wr_held_i[slot_q[i].entry];
    end
  end

  always_comb begin
    free_idx = '0;
    for (int i = WR_SLOTS - 1; i >= 0; i--) begin
      if (slot_free[i]) begin
        free_idx = wr_slot_t'(i);
      end
    end
  end

  // AW acceptance
  lzf_axi_burst u_aw_burst (
      .offset_i(s_axi_awaddr[LINE_OFFSET_W-1:0]),
      .len_i   (s_axi_awlen),
      .size_i  (s_axi_awsize),
      .burst_i (s_axi_awburst),
      .legal_o (aw_legal)
  );

  // The line buffer sees the AW one cycle after its handshake, so neither AWREADY nor
  // the buffer's job offer, and through it the read acceptance, waits on AW inputs.
  // A second AW is taken only while the one before it finds its entry.
  assign aw_ok = aw_legal && cfg_i.host_en;
  assign open_fire = open_q.valid && lb_wr_open_ready_i;
  assign s_axi_awready = pwr_wr_host_open_i && alive_q && (|slot_free) && (!open_q.valid || open_fire);
  assign aw_fire = s_axi_awvalid && s_axi_awready;

  always_comb begin
    open_d = open_q;
    if (aw_fire) begin
      open_d.valid = aw_ok;
      open_d.slot  = free_idx;
      open_d.la    = s_axi_awaddr[AXI_ADDR_W-1:LINE_OFFSET_W];
    end else if (open_fire) begin
      open_d.valid = 1'b0;
    end
  end

  lzf_reg #(
      .T(open_t)
  ) u_open (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (aw_fire || open_fire),
      .d    (open_d),
      .q    (open_q)
  );

  assign wr_lb_open_valid_o = open_q.valid;
  assign wr_lb_open_la_o = open_q.la;

  always_comb begin
    for (int i = 0; i < WR_SLOTS; i++) begin
      slot_alloc[i] = aw_fire && (free_idx == wr_slot_t'(i));
    end
  end

  // W goes to the oldest slot still owed data
  // The pick is made for the next cycle from the slots' next states and
  // registered, so the beat decode and the line buffer's strobe merge start at
  // a flop. A slot allocated in this cycle is younger than every other, and its
  // row of the age matrix is not written yet.
  always_comb begin
    for (int i = 0; i < WR_SLOTS; i++) begin
      data_next[i] = (slot_d[i].state == WS_DATA);
    end
    for (int i = 0; i < WR_SLOTS; i++) begin
      if (slot_alloc[i]) begin
        w_pick_next[i] = data_next[i] && !(|(data_next & ~slot_alloc));
      end else begin
        w_pick_next[i] = data_next[i] && !(|(data_next & ~slot_alloc & slot_older_q[i]));
      end
    end
    w_idx_next = '0;
    for (int i = 0; i < WR_SLOTS; i++) begin
      if (w_pick_next[i]) begin
        w_idx_next = wr_slot_t'(i);
      end
    end
  end

  lzf_reg #(
      .T(wr_slot_t)
  ) u_w_slot (
      .clk  (clk),
      .rst_n(rst_n),
      .en   ((w_fire && w_last) || aw_fire || open_fire),
      .d    (w_idx_next),
      .q    (w_idx)
  );

  assign s_axi_wready = alive_q && (|slot_data);
  assign w_fire = s_axi_wvalid && s_axi_wready;
  assign w_last = (w_beat_q == slot_q[w_idx].len);

  lzf_axi_beat u_w_beat (
      .start_i (slot_q[w_idx].offset),
      .len_i   (slot_q[w_idx].len[LINE_OFFSET_W-1:0]),
      .size_i  (slot_q[w_idx].size),
      .burst_i (slot_q[w_idx].burst),
      .beat_i  (w_beat_q[LINE_OFFSET_W-1:0]),
      .offset_o(w_offset),
      .lanes_o (w_lanes)
  );

  assign wr_lb_beat_valid_o = w_fire && !slot_q[w_idx].err;
  assign wr_lb_beat_entry_o = slot_q[w_idx].entry;
  assign wr_lb_beat_index_o = w_offset[LINE_OFFSET_W-1:BEAT_W];
  assign wr_lb_beat_data_o  = s_axi_wdata;
  assign wr_lb_beat_strb_o  = s_axi_wstrb & w_lanes;
  assign wr_lb_beat_last_o  = w_last;

  // The beat count, not WLAST, closes a burst
  lzf_reg #(
      .T(logic [7:0])
  ) u_w_beat_count (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (w_fire),
      .d    (w_last ? 8'd0 : w_beat_q + 8'd1),
      .q    (w_beat_q)
  );

  // B in AW order per ID
  // A stalled response is held on the same slot until it is taken. The age matrix of
  // this pick also orders W above.
  always_comb begin
    for (int i = 0; i < WR_SLOTS; i++) begin
      slot_id[i] = slot_q[i].id;
    end
  end

  lzf_oldest_pick #(
      .ENTRIES(WR_SLOTS),
      .ID_W   (AXI_ID_W)
  ) u_b_pick (
      .clk            (clk),
      .rst_n          (rst_n),
      .valid_i        (slot_valid),
      .take_i         (slot_alloc),
      .take_id_i      (s_axi_awid),
      .id_i           (slot_id),
      .ready_i        (slot_resp),
      .older_o        (slot_older_q),
      .same_id_older_o(slot_same_id_older),
      .blocked_o      (slot_blocked),
      .late_valid_i   (1'b0),
      .late_idx_i     ('0),
      .enable_i       (alive_q),
      .fire_i         (b_fire),
      .last_i         (1'b1),
      .valid_o        (s_axi_bvalid),
      .idx_o          (b_idx),
      .early_idx_o    (b_early_idx),
      .late_ok_o      (b_late_ok),
      .late_pick_o    (b_late_pick),
      .held_o         (b_held),
      .held_idx_o     (b_held_idx)
  );

  assign s_axi_bid = slot_q[b_idx].id;
  assign s_axi_bresp = slot_q[b_idx].slverr ? RESP_SLVERR : RESP_OKAY;
  assign b_fire = s_axi_bvalid && s_axi_bready;

  // Slot updates
  always_comb begin
    for (int i = 0; i < WR_SLOTS; i++) begin
      slot_d[i] = slot_q[i];
      if (slot_alloc[i]) begin
        slot_d[i].state = aw_ok ? WS_OPEN : WS_DATA;
        slot_d[i].id = s_axi_awid;
        slot_d[i].offset = s_axi_awaddr[LINE_OFFSET_W-1:0];
        slot_d[i].len = s_axi_awlen;
        slot_d[i].size = s_axi_awsize[1:0];
        slot_d[i].burst = s_axi_awburst;
        slot_d[i].err = !aw_ok;
        slot_d[i].slverr = !aw_ok;
      end
      if (open_fire && (open_q.slot == wr_slot_t'(i))) begin
        slot_d[i].state = WS_DATA;
        slot_d[i].entry = lb_wr_open_entry_i;
      end
      if (w_fire && w_last && (w_idx == wr_slot_t'(i))) begin
        slot_d[i].state = slot_q[i].err ? WS_RESP : WS_JOB;
      end
      if (job_hit[i]) begin
        slot_d[i].state  = job_done_i.map_hold ? WS_HOLD : WS_RESP;
        slot_d[i].slverr = job_done_i.slverr;
      end
      if (hold_end[i]) begin
        slot_d[i].state = WS_RESP;
      end
      if (b_fire && (b_idx == wr_slot_t'(i))) begin
        slot_d[i].state = WS_FREE;
      end
      slot_en[i] = slot_alloc[i] || (open_fire && (open_q.slot == wr_slot_t'(i)))
          || (w_fire && w_last && (w_idx == wr_slot_t'(i))) || job_hit[i] || hold_end[i]
          || (b_fire && (b_idx == wr_slot_t'(i)));
    end
  end

  for (genvar i = 0; i < WR_SLOTS; i++) begin : g_slot
    lzf_reg #(
        .T(wr_slot_ctl_t)
    ) u_slot (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (slot_en[i]),
        .d    (slot_d[i]),
        .q    (slot_q[i])
    );
  end

  assign wr_idle_o = !(|slot_valid);

  // B has no late candidate
  logic unused_b;
  assign unused_b = ^{slot_blocked, slot_same_id_older, b_early_idx, b_late_ok, b_late_pick, b_held, b_held_idx};

  // Exclusive access is served as a normal write and answered OKAY
  logic unused_aw;
  assign unused_aw = ^{s_axi_awlock, s_axi_wlast, s_axi_awsize[2], w_offset[BEAT_W-1:0], cfg_i};

endmodule
