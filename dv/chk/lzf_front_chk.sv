// Checkers bound to the host front end: lzf_axi_rd, lzf_axi_wr and lzf_line_buf

// Failure count the testbench reads for its verdict
package lzf_front_chk_pkg;

  int unsigned failures = 0;
  int unsigned first_beats = 0;

  function automatic void fail(input string msg);
    failures++;
    $error("%s", msg);
  endfunction

endpackage

// Read channels
module lzf_axi_rd_chk
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic          [  AXI_ID_W-1:0]               s_axi_arid,
    input logic          [           7:0]               s_axi_arlen,
    input logic                                         s_axi_arvalid,
    input logic                                         s_axi_arready,
    input logic          [  AXI_ID_W-1:0]               s_axi_rid,
    input logic          [AXI_DATA_W-1:0]               s_axi_rdata,
    input logic          [           1:0]               s_axi_rresp,
    input logic                                         s_axi_rlast,
    input logic                                         s_axi_rvalid,
    input logic                                         s_axi_rready,
    input rd_sense_req_t                                rd_arb_sense_o,
    input logic          [     BANKS-1:0]               arb_rd_sense_ok_i,
    input logic          [     BANKS-1:0]               arb_rd_park_ok_i,
    input rd_sense_req_t [     BANKS-1:0]               rd_arb_retry_o,
    input logic          [     BANKS-1:0]               arb_rd_retry_ack_i,
    input rd_sense_req_t [     BANKS-1:0]               rd_arb_park_o,
    input logic          [     BANKS-1:0]               arb_rd_park_ack_i,
    input line_event_t                                  arb_rd_hold_i,
    input logic                                         rd_arb_retry_older_o,
    input logic                                         rd_arb_park_older_o,
    input rd_slot_t                                     retry_slot,
    input la_t                                          retry_la,
    input logic                                         park_fire,
    input rd_slot_t                                     park_slot,
    input la_t                                          park_la,
    input logic          [           7:0]               park_len,
    input logic                                         ar_take_park,
    input la_t                                          ar_la,
    input logic          [  RD_SLOTS-1:0]               slot_parked,
    input logic          [  RD_SLOTS-1:0][RD_SLOTS-1:0] slot_older,
    input logic          [  RD_SLOTS-1:0][RD_SLOTS-1:0] slot_same_id_older,
    input logic          [  RD_SLOTS-1:0][AXI_ID_W-1:0] slot_id,
    input logic                                         r_room,
    input logic          [           9:0]               window_now,
    input logic          [     RD_WORK_W-1:0]           park_span,
    input la_t           [  RD_SLOTS-1:0]               slot_la,
    input logic          [  RD_SLOTS-1:0][         7:0] slot_len,
    input logic          [  RD_SLOTS-1:0]               slot_prog,
    input logic          [  RD_SLOTS-1:0]               full_done,
    input logic          [  RD_SLOTS-1:0]               full_src,
    input logic                                         full_copy,
    input logic                                         full_pend,
    input rd_slot_t                                     full_slot,
    input line_t                                        full_data,
    input line_event_t                                  lb_rd_full_i,
    input lb_line_t                                     lb_rd_full_line_i,
    input dec_res_t                                     dec_rd_res_i,
    input logic          [  RD_SLOTS-1:0]               slot_valid,
    input logic          [  RD_SLOTS-1:0]               slot_free,
    input logic          [  RD_SLOTS-1:0]               slot_retry,
    input logic          [  RD_SLOTS-1:0]               slot_sense,
    input logic          [  RD_SLOTS-1:0]               slot_done_state,
    input logic          [  RD_SLOTS-1:0]               slot_pick_open,
    input logic          [  RD_SLOTS-1:0]               slot_pick_done,
    input logic                                         sense_fire,
    input logic                                         retry_fire,
    input logic                                         hit_fire,
    input logic                                         dec_good,
    input logic                                         stage_valid,
    input logic                                         grant_valid,
    input logic                                         grant_hit,
    input logic          [           3:0]               t_sense,
    input logic          [  RD_SLOTS-1:0]               slot_blocked,
    input logic          [  AXI_ID_W-1:0]               dec_id,
    input logic                                         ar_fire_any,
    input logic                                         beat_valid,
    input logic                                         beat_ready,
    input logic                                         out_valid,
    input logic                                         skid_valid,
    input logic          [           1:0]               stage_lasts,
    input logic          [     RD_WORK_W-1:0]           work_count,
    input logic                                         book_lost,
    input logic                                         stall,
    input rd_slot_t                                     stall_slot,
    input line_event_t                                  prog_line,
    input logic                                         store_wr_any,
    input logic          [LINE_BYTES-1:0]               store_wr_en,
    input rd_slot_t                                     store_wr_addr,
    input line_t                                        store_wr_data,
    input rd_slot_t                                     free_idx,
    input lb_line_t                                     acc_line,
    input logic                                         r_held,
    input logic          [           7:0]               r_beat_count
);

  // The first sampled edge can precede any reset edge in a run from a random start
  bit first_edge_seen_q = 1'b0;

  always @(posedge clk) first_edge_seen_q <= 1'b1;

  localparam int unsigned IDS = 1 << AXI_ID_W;

  // Burst lengths per ID in AR order
  logic [7:0] len_fifo[IDS][RD_SLOTS];
  logic [RD_SLOTS-1:0] head_q[IDS];
  logic [RD_SLOTS-1:0] tail_q[IDS];
  int unsigned outstanding_q;
  logic in_burst_q;
  logic [AXI_ID_W-1:0] burst_id_q;
  logic [7:0] burst_len_q;
  logic [7:0] beat_q;
  logic [7:0] expect_len;
  logic expect_last;
  logic ar_fire;
  logic r_fire;

  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign r_fire = s_axi_rvalid && s_axi_rready;
  assign expect_len = in_burst_q ? burst_len_q : len_fifo[s_axi_rid][head_q[s_axi_rid][$clog2(
      RD_SLOTS
  )-1:0]];
  assign expect_last = (beat_q == expect_len);

  // Sensed reads whose first beat must leave exactly tSENSE+5 cycles after the AR.
  // A read loses the promise when, after its AR, a read that needs no sense is
  // taken, a line comes back late, or R or the beat logic stalls. The macro holding
  // a sense back with mac_ready low takes the promise of that read only.
  longint cycle_q;
  longint accept_q[RD_SLOTS];
  logic [RD_SLOTS-1:0] promised_q;
  logic no_sense_take;
  logic disturb;
  logic dec_on_time;
  logic first_due_q;
  logic [AXI_ID_W-1:0] first_id_q;
  longint first_accept_q;

  // A retry that restarted its ladder senses at step 0 again, and its line is late
  logic [RD_SLOTS-1:0] retried_q;

  assign no_sense_take = (ar_fire_any && !sense_fire && !ar_take_park) || (full_done != '0);
  assign disturb = no_sense_take
      || (s_axi_rvalid && !s_axi_rready)
      || (beat_valid && !beat_ready) || (dec_rd_res_i.valid && (dec_rd_res_i.tag.src == SRC_HOST)
      && (dec_rd_res_i.solved || (dec_rd_res_i.tag.step != '0)
      || retried_q[dec_rd_res_i.tag.slot]));
  assign dec_on_time = dec_good && !dec_rd_res_i.solved && (dec_rd_res_i.tag.step == '0)
      && promised_q[dec_rd_res_i.tag.slot] && !slot_blocked[dec_rd_res_i.tag.slot] && !disturb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= 0;
      promised_q <= '0;
      retried_q <= '0;
      first_due_q <= 1'b0;
      first_id_q <= '0;
      first_accept_q <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
      if (disturb) begin
        promised_q <= '0;
      end else if (stall) begin
        promised_q[stall_slot] <= 1'b0;
      end
      if (retry_fire) begin
        promised_q[retry_slot] <= 1'b0;
        retried_q[retry_slot]  <= 1'b1;
      end
      if (sense_fire) begin
        retried_q[rd_arb_sense_o.slot] <= 1'b0;
      end
      if (sense_fire) begin
        accept_q[rd_arb_sense_o.slot]   <= cycle_q;
        promised_q[rd_arb_sense_o.slot] <= 1'b1;
      end

      // The grant of a parked read counts as its handshake. Beats that need no sense
      // taken in that cycle go ahead of its window, as the R pacing books them.
      if (park_fire) begin
        retried_q[park_slot]  <= 1'b0;
        accept_q[park_slot]   <= cycle_q;
        promised_q[park_slot] <= !no_sense_take;
      end
      first_due_q <= dec_on_time;
      first_id_q <= dec_id;
      first_accept_q <= accept_q[dec_rd_res_i.tag.slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        head_q[id] <= '0;
        tail_q[id] <= '0;
      end
      outstanding_q <= 0;
      in_burst_q <= 1'b0;
      burst_id_q <= '0;
      burst_len_q <= '0;
      beat_q <= '0;
    end else begin
      if (ar_fire) begin
        len_fifo[s_axi_arid][tail_q[s_axi_arid][$clog2(RD_SLOTS)-1:0]] <= s_axi_arlen;
        tail_q[s_axi_arid] <= tail_q[s_axi_arid] + 1'b1;
      end
      if (r_fire) begin
        if (!in_burst_q) begin
          head_q[s_axi_rid] <= head_q[s_axi_rid] + 1'b1;
          burst_len_q <= expect_len;
          burst_id_q <= s_axi_rid;
        end
        in_burst_q <= !s_axi_rlast;
        beat_q <= s_axi_rlast ? '0 : beat_q + 1'b1;
      end
      outstanding_q <= outstanding_q + (ar_fire ? 1 : 0) - ((r_fire && s_axi_rlast) ? 1 : 0);
    end
  end

  always @(posedge clk) begin
    if (rst_n && dec_on_time) begin
      lzf_front_chk_pkg::first_beats++;
    end
  end

  // Handshakes
  a_arready_reset :
  assert property (@(posedge clk) first_edge_seen_q && !rst_n |-> !s_axi_arready)
  else lzf_front_chk_pkg::fail("ARREADY high in reset");

  a_rvalid_reset :
  assert property (@(posedge clk) first_edge_seen_q && !rst_n |-> !s_axi_rvalid)
  else lzf_front_chk_pkg::fail("RVALID high in reset");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axi_rvalid && !s_axi_rready) |=> s_axi_rvalid)
  else lzf_front_chk_pkg::fail("RVALID dropped before RREADY");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (s_axi_rvalid && !s_axi_rready) |=> $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ))
  else lzf_front_chk_pkg::fail("R payload changed while stalled");

  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> !$isunknown(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ))
  else lzf_front_chk_pkg::fail("R payload unknown");

  // Bursts, order and counts
  a_r_has_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axi_rvalid && !in_burst_q) |-> (head_q[s_axi_rid] != tail_q[s_axi_rid]))
  else lzf_front_chk_pkg::fail("R burst with no outstanding AR of its ID");

  a_rlast_on_len :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> (s_axi_rlast == expect_last))
  else lzf_front_chk_pkg::fail("RLAST not on beat len of the oldest AR of this ID");

  a_rid_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axi_rvalid && in_burst_q) |-> (s_axi_rid == burst_id_q))
  else lzf_front_chk_pkg::fail("R bursts interleaved");

  // A slot is freed when its last beat enters the output stage
  a_slot_count :
  assert property (@(posedge clk) disable iff (!rst_n) (($countones(
      slot_valid
  ) + stage_lasts) == outstanding_q) && (outstanding_q <= RD_SLOTS))
  else lzf_front_chk_pkg::fail("read slots do not match outstanding reads");

  // Output stage
  a_r_registered :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid == out_valid)
  else lzf_front_chk_pkg::fail("RVALID not from the output register");

  a_skid_behind_out :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> out_valid)
  else lzf_front_chk_pkg::fail("skid register full with the output register empty");

  a_skid_fills_on_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axi_rvalid && !s_axi_rready && beat_valid && beat_ready) |=> skid_valid)
  else lzf_front_chk_pkg::fail("beat lost while R stalled");

  a_r_full_rate :
  assert property (@(posedge clk) disable iff (!rst_n) (s_axi_rvalid && s_axi_rready) |=> beat_ready)
  else lzf_front_chk_pkg::fail("beat logic held back after an R beat was taken");

  // First beat of an undisturbed clean read
  a_first_beat_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_due_q |-> (s_axi_rvalid && !in_burst_q && (s_axi_rid == first_id_q)
      && ((cycle_q - first_accept_q) == (longint'(t_sense) + 5))))
  else
    lzf_front_chk_pkg::fail($sformatf(
                            "clean first beat %0d cycles after its AR, not tSENSE+5 (RVALID %0b, RID %0d, ID %0d)",
                            cycle_q - first_accept_q,
                            s_axi_rvalid,
                            s_axi_rid,
                            first_id_q
                            ));

  a_sense_beat_free :
  assert property (@(posedge clk) disable iff (!rst_n) dec_on_time |-> beat_valid && beat_ready)
  else lzf_front_chk_pkg::fail("clean line found the R beat logic busy");

  // R pacing: every booked window is tracked, and no beat is left in the count
  a_book_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) !book_lost)
  else lzf_front_chk_pkg::fail("sense AR booked with no free window tracker");

  a_work_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_valid == '0) |-> (work_count == '0))
  else lzf_front_chk_pkg::fail($sformatf("R beat count %0d with no read open", work_count));

  a_arready_slot :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_arready |-> (|slot_free))
  else lzf_front_chk_pkg::fail("ARREADY with no free read slot");

  // The R pick reads its own copy of the open and done states
  a_pick_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slot_pick_open == slot_valid) && (slot_pick_done == slot_done_state))
  else lzf_front_chk_pkg::fail("R pick copy of the slot states differs from the states");

  // Arbiter and decoder side
  a_sense_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_arb_sense_o.valid |-> slot_free[rd_arb_sense_o.slot])
  else lzf_front_chk_pkg::fail("sense request names a busy slot");

  for (genvar b = 0; b < BANKS; b++) begin : g_offer
    a_retry_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_arb_retry_o[b].valid |-> (slot_retry[rd_arb_retry_o[b].slot]
        && (la_bank(
        rd_arb_retry_o[b].la, BANKS
    ) == bank_t'(b))))
    else lzf_front_chk_pkg::fail("retry offer names a slot not waiting for retry in its bank");

    a_retry_ack_offered :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_rd_retry_ack_i[b] |-> rd_arb_retry_o[b].valid)
    else lzf_front_chk_pkg::fail("retry acknowledged with no retry offered");

    a_park_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_arb_park_o[b].valid |-> (slot_parked[rd_arb_park_o[b].slot]
        && (rd_arb_park_o[b].la == slot_la[rd_arb_park_o[b].slot]) && (la_bank(
        rd_arb_park_o[b].la, BANKS
    ) == bank_t'(b)) && r_room && !(arb_rd_hold_i.valid && (arb_rd_hold_i.la == rd_arb_park_o[b].la)
        ) && !(prog_line.valid && (prog_line.la == rd_arb_park_o[b].la))))
    else lzf_front_chk_pkg::fail("parked offer names a slot that is not parked, or may not go");

    a_park_ack_offered :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_rd_park_ack_i[b] |-> rd_arb_park_o[b].valid)
    else lzf_front_chk_pkg::fail("parked read acknowledged with no parked read offered");
  end

  if (BANKS > 1) begin : g_older
    a_retry_older :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_arb_retry_older_o == (rd_arb_retry_o[0].valid && rd_arb_retry_o[1].valid
        && slot_older[rd_arb_retry_o[0].slot][rd_arb_retry_o[1].slot]))
    else lzf_front_chk_pkg::fail("retry older bit wrong");

    a_park_older :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_arb_park_older_o == (rd_arb_park_o[0].valid && rd_arb_park_o[1].valid
        && slot_older[rd_arb_park_o[0].slot][rd_arb_park_o[1].slot]))
    else lzf_front_chk_pkg::fail("parked older bit wrong");
  end else begin : g_one_bank
    a_nothing_parked :
    assert property (@(posedge clk) disable iff (!rst_n)
        (slot_parked == '0) && !rd_arb_park_o[0].valid && !full_pend)
    else lzf_front_chk_pkg::fail("read parked with one bank");
  end

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {sense_fire, retry_fire, park_fire}
  ))
  else lzf_front_chk_pkg::fail("two reads granted in one cycle");

  // The same-ID rows of the R pick name exactly the older open slots of a slot's ID
  function automatic logic same_id_fault();
    for (int i = 0; i < RD_SLOTS; i++) begin
      for (int j = 0; j < RD_SLOTS; j++) begin
        if (slot_valid[i] && slot_valid[j]
            && (slot_same_id_older[i][j] != (slot_older[i][j] && (slot_id[i] == slot_id[j])))) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  a_same_id_rows :
  assert property (@(posedge clk) disable iff (!rst_n) !same_id_fault())
  else lzf_front_chk_pkg::fail("same-ID age rows disagree with the age order and the IDs");

  // Parked reads
  a_park_limit :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(slot_parked) <= PARK_LIMIT)
  else lzf_front_chk_pkg::fail("more than PARK_LIMIT reads parked");

  a_park_bank_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ar_fire_any && ar_take_park) |-> arb_rd_park_ok_i[la_bank(
      ar_la, BANKS
  )])
  else lzf_front_chk_pkg::fail("read parked in a bank that no job holds");

  a_park_not_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ar_fire_any && ar_take_park) |-> !sense_fire)
  else lzf_front_chk_pkg::fail("parked read also granted at its handshake");

  // The grant books the parked read's R window as a handshake would
  a_park_booked :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_fire |=> (window_now >= (10'(t_sense) + 10'd4 + 10'($past(
      park_len
  )))))
  else lzf_front_chk_pkg::fail("parked read granted without its R window booked");

  // The span booked at a grant, registered with the offer a cycle ahead, is the parked read's
  // beats and those of the open reads of its ID behind it as they are now
  logic [RD_WORK_W-1:0] park_span_now;

  always_comb begin
    park_span_now = RD_WORK_W'(slot_len[park_slot]);
    for (int i = 0; i < RD_SLOTS; i++) begin
      if (slot_valid[i] && !slot_parked[i] && slot_same_id_older[i][park_slot]) begin
        park_span_now += RD_WORK_W'(slot_len[i]) + RD_WORK_W'(1);
      end
    end
  end

  a_park_span :
  assert property (@(posedge clk) disable iff (!rst_n) park_fire |-> (park_span == park_span_now))
  else lzf_front_chk_pkg::fail("parked read granted with a stale span of reads behind it");

  // Each offer is the oldest retry or parked read of its bank that may go, among those that
  // could go in the last cycle as well. A read that began to wait in the last cycle may wait
  // one more.
  logic [RD_SLOTS-1:0] retry_may_go;
  logic [RD_SLOTS-1:0] retry_may_go_q;
  logic [RD_SLOTS-1:0] park_may_go;
  logic [RD_SLOTS-1:0] park_may_go_q;

  always_comb begin
    for (int i = 0; i < RD_SLOTS; i++) begin
      park_may_go[i] = slot_parked[i] && !slot_prog[i]
          && !(prog_line.valid && (prog_line.la == slot_la[i]))
          && !(arb_rd_hold_i.valid && (arb_rd_hold_i.la == slot_la[i]));
      retry_may_go[i] = slot_retry[i] && !slot_prog[i]
          && !(prog_line.valid && (prog_line.la == slot_la[i]))
          && !(arb_rd_hold_i.valid && (arb_rd_hold_i.la == slot_la[i]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_may_go_q <= '0;
      park_may_go_q  <= '0;
    end else begin
      retry_may_go_q <= retry_may_go;
      park_may_go_q  <= park_may_go;
    end
  end

  if (BANKS > 1) begin : g_offer_order
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic [RD_SLOTS-1:0] older_retry;
      logic [RD_SLOTS-1:0] older_parked;

      always_comb begin
        for (int i = 0; i < RD_SLOTS; i++) begin
          older_retry[i] = retry_may_go[i] && retry_may_go_q[i]
              && (la_bank(slot_la[i], BANKS) == bank_t'(b)) && slot_older[rd_arb_retry_o[b].slot][i];
          older_parked[i] = park_may_go[i] && park_may_go_q[i]
              && (la_bank(slot_la[i], BANKS) == bank_t'(b)) && slot_older[rd_arb_park_o[b].slot][i];
        end
      end

      a_retry_oldest :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_arb_retry_o[b].valid |-> (older_retry == '0))
      else lzf_front_chk_pkg::fail("retry offer passes an older retry of its bank that may go");

      a_park_oldest :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_arb_park_o[b].valid |-> (older_parked == '0))
      else lzf_front_chk_pkg::fail("parked offer passes an older parked read of its bank that may go");
    end
  end

  a_no_park_under_program :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_fire |-> !(prog_line.valid && (prog_line.la == park_la)))
  else lzf_front_chk_pkg::fail("parked read of the running program's line granted");

  // Completion from the job's entry
  // Every parked read of the line is done in the cycle after the entry is full, as a line
  // buffer hit taken in that cycle would be. R reads the captured line until the copy has
  // written it whole into the slot.
  for (genvar i = 0; i < RD_SLOTS; i++) begin : g_full
    a_full_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
        (lb_rd_full_i.valid && slot_parked[i] && (slot_la[i] == lb_rd_full_i.la))
        |=> slot_done_state[i])
    else lzf_front_chk_pkg::fail("parked read of the program's line not done after the entry filled");

    a_full_src_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        (full_src[i] && slot_valid[i]) |-> slot_done_state[i])
    else lzf_front_chk_pkg::fail("slot read from the captured line is not done");
  end

  a_full_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      (full_done != '0) |=> (full_data == $past(lb_rd_full_line_i.data)))
  else lzf_front_chk_pkg::fail("captured line differs from the job's entry in its full cycle");

  a_full_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      full_copy |-> (store_wr_any && (store_wr_en == '1) && (store_wr_addr == full_slot)
      && (store_wr_data == full_data) && full_src[full_slot] && slot_done_state[full_slot]))
  else lzf_front_chk_pkg::fail("captured line not written whole into the slot it completed");

  // Neither a sense AR nor a parked read is taken beside reads that complete from the
  // entry, whose beats would go ahead of its window
  a_full_no_sense :
  assert property (@(posedge clk) disable iff (!rst_n) (full_done != '0) |-> !sense_fire)
  else lzf_front_chk_pkg::fail("sense AR taken in the cycle reads completed from the job's entry");

  a_full_no_park :
  assert property (@(posedge clk) disable iff (!rst_n) (full_done != '0) |-> !park_fire)
  else lzf_front_chk_pkg::fail("parked read granted in the cycle reads completed from the job's entry");

  a_full_single :
  assert property (@(posedge clk) disable iff (!rst_n) lb_rd_full_i.valid |-> !full_pend)
  else lzf_front_chk_pkg::fail("job's entry full again while the last captured line is still being copied");

  // The R data path takes the start offset for every burst that is not held
  a_r_unheld_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !r_held |-> (r_beat_count == '0))
  else lzf_front_chk_pkg::fail("R beat count moved while no burst is held");

  a_dec_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dec_rd_res_i.valid && (dec_rd_res_i.tag.src == SRC_HOST)) |-> slot_sense[dec_rd_res_i.tag.slot])
  else lzf_front_chk_pkg::fail("host decode result for a slot that is not sensing");

  a_stage_single :
  assert property (@(posedge clk) disable iff (!rst_n) (grant_valid && grant_hit) |-> !stage_valid)
  else lzf_front_chk_pkg::fail("grant copy while another copy waits");

  a_store_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      hit_fire |-> (!dec_good && !stage_valid && !full_pend))
  else lzf_front_chk_pkg::fail("line buffer hit copied while the store port is taken");

  // Reads of the line of a running host program
  // The line buffer serves them at acceptance, and a retry waits for the job, so
  // neither a new sense nor a retry of that line reaches the macro.
  a_no_sense_under_program :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_arb_sense_o.valid |-> !(prog_line.valid && (prog_line.la == rd_arb_sense_o.la)))
  else lzf_front_chk_pkg::fail("sense requested for the line of a running program");

  a_no_retry_under_program :
  assert property (@(posedge clk) disable iff (!rst_n)
      retry_fire |-> !(prog_line.valid && (prog_line.la == retry_la)))
  else lzf_front_chk_pkg::fail("retry granted for the line of a running program");

  // A hit writes the line buffer's view whole into the slot it takes
  a_hit_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      hit_fire |-> (store_wr_any && (store_wr_en == '1) && (store_wr_addr == free_idx)
      && (store_wr_data == acc_line.data)))
  else lzf_front_chk_pkg::fail("line buffer hit not written whole into its slot");

endmodule

// Write channels
module lzf_axi_wr_chk
  import lzf_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [ AXI_ID_W-1:0] s_axi_awid,
    input logic [          7:0] s_axi_awlen,
    input logic                 s_axi_awvalid,
    input logic                 s_axi_awready,
    input logic                 s_axi_wlast,
    input logic                 s_axi_wvalid,
    input logic                 s_axi_wready,
    input logic [ AXI_ID_W-1:0] s_axi_bid,
    input logic [          1:0] s_axi_bresp,
    input logic                 s_axi_bvalid,
    input logic                 s_axi_bready,
    input logic                 wr_lb_open_valid_o,
    input la_t                  wr_lb_open_la_o,
    input logic                 lb_wr_open_ready_i,
    input logic [ WR_SLOTS-1:0] slot_valid,
    input logic [WR_SLOT_W-1:0] free_idx,
    input logic [WR_SLOT_W-1:0] b_idx,
    input logic                 aw_ok
);

  // The first sampled edge can precede any reset edge in a run from a random start
  bit first_edge_seen_q = 1'b0;

  always @(posedge clk) first_edge_seen_q <= 1'b1;

  localparam int unsigned IDS = 1 << AXI_ID_W;

  // Slots per ID in AW order, and burst lengths in AW order for W
  logic [WR_SLOT_W-1:0] slot_fifo[IDS][WR_SLOTS];
  logic [WR_SLOT_W:0] head_q[IDS];
  logic [WR_SLOT_W:0] tail_q[IDS];
  logic [7:0] len_fifo[WR_SLOTS];
  logic [WR_SLOT_W:0] len_head_q;
  logic [WR_SLOT_W:0] len_tail_q;
  logic [7:0] w_beat_q;
  int unsigned outstanding_q;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign w_fire  = s_axi_wvalid && s_axi_wready;
  assign b_fire  = s_axi_bvalid && s_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        head_q[id] <= '0;
        tail_q[id] <= '0;
      end
      len_head_q <= '0;
      len_tail_q <= '0;
      w_beat_q <= '0;
      outstanding_q <= 0;
    end else begin
      if (aw_fire) begin
        slot_fifo[s_axi_awid][tail_q[s_axi_awid][WR_SLOT_W-1:0]] <= free_idx;
        tail_q[s_axi_awid] <= tail_q[s_axi_awid] + 1'b1;
        len_fifo[len_tail_q[WR_SLOT_W-1:0]] <= s_axi_awlen;
        len_tail_q <= len_tail_q + 1'b1;
      end
      if (w_fire) begin
        w_beat_q <= s_axi_wlast ? '0 : w_beat_q + 1'b1;
        if (s_axi_wlast) begin
          len_head_q <= len_head_q + 1'b1;
        end
      end
      if (b_fire) begin
        head_q[s_axi_bid] <= head_q[s_axi_bid] + 1'b1;
      end
      outstanding_q <= outstanding_q + (aw_fire ? 1 : 0) - (b_fire ? 1 : 0);
    end
  end

  // Handshakes
  a_awready_reset :
  assert property (@(posedge clk) first_edge_seen_q && !rst_n |-> !s_axi_awready)
  else lzf_front_chk_pkg::fail("AWREADY high in reset");

  a_wready_reset :
  assert property (@(posedge clk) first_edge_seen_q && !rst_n |-> !s_axi_wready)
  else lzf_front_chk_pkg::fail("WREADY high in reset");

  a_bvalid_reset :
  assert property (@(posedge clk) first_edge_seen_q && !rst_n |-> !s_axi_bvalid)
  else lzf_front_chk_pkg::fail("BVALID high in reset");

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axi_bvalid && !s_axi_bready) |=> (s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  )))
  else lzf_front_chk_pkg::fail("B changed or dropped while stalled");

  // W beats only for accepted AWs, WLAST on beat len
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> (len_head_q != len_tail_q))
  else lzf_front_chk_pkg::fail("W beat taken with no accepted AW waiting for data");

  a_wlast_on_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire |-> (s_axi_wlast == (w_beat_q == len_fifo[len_head_q[WR_SLOT_W-1:0]])))
  else lzf_front_chk_pkg::fail("WLAST not on beat len of its AW");

  // B in AW order per ID
  a_b_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid |-> ((head_q[s_axi_bid] != tail_q[s_axi_bid])
      && (b_idx == slot_fifo[s_axi_bid][head_q[s_axi_bid][WR_SLOT_W-1:0]])))
  else lzf_front_chk_pkg::fail("B out of AW order for its ID");

  a_slot_count :
  assert property (@(posedge clk) disable iff (!rst_n) ($countones(
      slot_valid
  ) == outstanding_q) && (outstanding_q <= WR_SLOTS))
  else lzf_front_chk_pkg::fail("write slots do not match outstanding writes");

  // Line buffer open follows its AW handshake by at least one cycle, one AW at a time
  int unsigned opens_owed_q;
  logic open_fire;

  assign open_fire = wr_lb_open_valid_o && lb_wr_open_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opens_owed_q <= 0;
    end else begin
      opens_owed_q <= opens_owed_q + ((aw_fire && aw_ok) ? 1 : 0) - (open_fire ? 1 : 0);
    end
  end

  a_open_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_lb_open_valid_o == (opens_owed_q == 1)) && (opens_owed_q <= 1))
  else lzf_front_chk_pkg::fail("line buffer open without its own earlier AW handshake");

  a_open_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_lb_open_valid_o && !lb_wr_open_ready_i) |=> (wr_lb_open_valid_o && $stable(
      wr_lb_open_la_o
  )))
  else lzf_front_chk_pkg::fail("line buffer open changed or dropped while waiting");

  a_aw_behind_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aw_fire && wr_lb_open_valid_o) |-> lb_wr_open_ready_i)
  else lzf_front_chk_pkg::fail("AW taken while the one before it still waits for an entry");

endmodule

// Line buffer
module lzf_line_buf_chk
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic        [LB_ENTRIES-1:0]                 valid,
    input logic        [LB_ENTRIES-1:0]                 started,
    input logic        [LB_ENTRIES-1:0]                 idle,
    input logic        [LB_ENTRIES-1:0]                 ready,
    input logic        [LB_ENTRIES-1:0]                 open_merge,
    input la_t                                          entry_la            [LB_ENTRIES],
    input logic                                         lb_wr_open_ready_o,
    input logic                                         wr_lb_beat_valid_i,
    input lb_idx_t                                      wr_lb_beat_entry_i,
    input lb_job_t                                      lb_arb_job_o,
    input la_t         [     BANKS-1:0]                 wl_lb_start_i,
    input la_t                                          lb_wl_job_sum_o,
    input logic                                         arb_lb_start_valid_i,
    input lb_idx_t                                      arb_lb_start_entry_i,
    input lb_fill_t                                     pv_lb_fill_i,
    input job_done_t                                    job_done_i,
    input logic        [LB_ENTRIES-1:0]                 held,
    input byte_mask_t                                   entry_mask          [LB_ENTRIES],
    input logic        [AXI_DATA_W-1:0]                 entry_words         [LB_ENTRIES][BEATS],
    input logic        [LB_ENTRIES-1:0][LB_ENTRIES-1:0] entry_older,
    input logic        [LB_ENTRIES-1:0]                 la_same             [LB_ENTRIES],
    input la_t                                          rd_lb_acc_la_i,
    input logic                                         lb_rd_acc_hit_o,
    input lb_line_t                                     lb_rd_acc_line_o,
    input la_t                                          rd_lb_grant_la_i,
    input logic                                         lb_rd_grant_hit_o,
    input lb_line_t                                     lb_rd_grant_line_o,
    input logic                                         lb_rd_acc_prog_o,
    input line_event_t                                  lb_rd_prog_line_o,
    input line_event_t                                  lb_rd_full_o,
    input lb_line_t                                     lb_rd_full_line_o
);

  // The first sampled edge can precede any reset edge in a run from a random start
  bit first_edge_seen_q = 1'b0;

  always @(posedge clk) first_edge_seen_q <= 1'b1;

  function automatic logic la_same_stale(logic [LB_ENTRIES-1:0] valid_v);
    for (int i = 0; i < LB_ENTRIES; i++) begin
      for (int j = 0; j < LB_ENTRIES; j++) begin
        if ((i != j) && valid_v[i] && valid_v[j]
            && (la_same[i][j] != (entry_la[i] == entry_la[j]))) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic logic two_open_for_one_line(logic [LB_ENTRIES-1:0] valid_v,
                                                 logic [LB_ENTRIES-1:0] started_v);
    for (int i = 0; i < LB_ENTRIES; i++) begin
      for (int j = i + 1; j < LB_ENTRIES; j++) begin
        if (valid_v[i] && valid_v[j] && !started_v[i] && !started_v[j]
            && (entry_la[i] == entry_la[j])) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  a_la_same :
  assert property (@(posedge clk) disable iff (!rst_n) !la_same_stale(valid))
  else lzf_front_chk_pkg::fail("same-line bit of two open entries disagrees with their LAs");

  a_open_ready_reset :
  assert property (@(posedge clk) first_edge_seen_q && !rst_n |-> !lb_wr_open_ready_o)
  else lzf_front_chk_pkg::fail("line buffer open ready high in reset");

  a_beat_open_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_lb_beat_valid_i |-> (valid[wr_lb_beat_entry_i] && !started[wr_lb_beat_entry_i]
      && !idle[wr_lb_beat_entry_i]))
  else lzf_front_chk_pkg::fail("beat merged into a started, free or complete entry");

  a_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_lb_start_valid_i |-> (valid[arb_lb_start_entry_i] && !started[arb_lb_start_entry_i]
      && idle[arb_lb_start_entry_i] && !open_merge[arb_lb_start_entry_i]))
  else lzf_front_chk_pkg::fail("job started on an entry still owed WLAST");

  a_fill_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_lb_fill_i.valid |-> (valid[pv_lb_fill_i.entry] && started[pv_lb_fill_i.entry]))
  else lzf_front_chk_pkg::fail("fill written into an entry without a running job");

  a_done_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_done_i.valid |-> (valid[job_done_i.entry] && started[job_done_i.entry]
      && idle[job_done_i.entry]))
  else lzf_front_chk_pkg::fail("entry freed while not started or still owed WLAST");

  a_job_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_arb_job_o.valid |-> ready[lb_arb_job_o.entry])
  else lzf_front_chk_pkg::fail("job offered for an entry that is not ready");

  a_job_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_arb_job_o.valid |-> (lb_arb_job_o.la == entry_la[lb_arb_job_o.entry]))
  else lzf_front_chk_pkg::fail("job offered with the line of another entry");

  a_job_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_arb_job_o.valid |-> (lb_wl_job_sum_o == la_plus_start(
      lb_arb_job_o.la, wl_lb_start_i[la_bank(lb_arb_job_o.la, BANKS)], BANKS
  )))
  else lzf_front_chk_pkg::fail("job offered with a sum other than its line plus START");

  // A held entry keeps its line readable and takes no job or write until released
  a_held_entry :
  assert property (@(posedge clk) disable iff (!rst_n) (held & ~(valid & started)) == '0)
  else lzf_front_chk_pkg::fail("held entry not valid and started");

  a_done_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) job_done_i.valid |-> !held[job_done_i.entry])
  else lzf_front_chk_pkg::fail("job done for an entry that is held");

  a_hold_on_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      (job_done_i.valid && job_done_i.map_hold) |=> held[$past(
      job_done_i.entry
  )])
  else lzf_front_chk_pkg::fail("entry of a job with map_hold not held");

  a_one_open_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !two_open_for_one_line(valid, started))
  else lzf_front_chk_pkg::fail("two unstarted entries for one line");

  // Entry data as whole lines
  line_t entry_line[LB_ENTRIES];

  always_comb begin
    for (int i = 0; i < LB_ENTRIES; i++) begin
      for (int w = 0; w < BEATS; w++) entry_line[i][AXI_DATA_W*w+:AXI_DATA_W] = entry_words[i][w];
    end
  end

  // Reference view of a line: its entries ranked by age, youngest first
  typedef struct packed {
    logic       hit;
    logic       any;
    byte_mask_t mask;
    line_t      data;
  } view_t;

  function automatic view_t line_view(input la_t la);
    view_t view;
    int rank[LB_ENTRIES];
    int top;
    int below;
    view  = '0;
    top   = -1;
    below = -1;
    for (int i = 0; i < LB_ENTRIES; i++) begin
      rank[i] = 0;
      for (int j = 0; j < LB_ENTRIES; j++) begin
        if (j != i && valid[j] && (entry_la[j] == la) && entry_older[j][i]) rank[i]++;
      end
      if (valid[i] && (entry_la[i] == la)) begin
        view.any  = 1'b1;
        view.mask = view.mask | entry_mask[i];
        if (rank[i] == 0) top = i;
        if (rank[i] == 1) below = i;
      end
    end
    if (top >= 0) begin
      view.hit = (entry_mask[top] == '1) || ((below >= 0) && (entry_mask[below] == '1));
    end

    // Each byte from the youngest entry that holds it
    for (int b = 0; b < LINE_BYTES; b++) begin
      int best;
      best = -1;
      for (int i = 0; i < LB_ENTRIES; i++) begin
        if (valid[i] && (entry_la[i] == la) && entry_mask[i][b]
            && ((best < 0) || (rank[i] < rank[best]))) begin
          best = i;
        end
      end
      if (best >= 0) view.data[8*b+:8] = entry_line[best][8*b+:8];
    end
    return view;
  endfunction

  // Running job: started and not held, one at most
  function automatic int running_entry();
    for (int i = 0; i < LB_ENTRIES; i++) begin
      if (valid[i] && started[i] && !held[i]) return i;
    end
    return -1;
  endfunction

  view_t acc_view;
  view_t grant_view;
  int running;
  logic acc_under_program;
  logic grant_data_ok;

  always_comb begin
    acc_view = line_view(rd_lb_acc_la_i);
    grant_view = line_view(rd_lb_grant_la_i);
    running = running_entry();
    acc_under_program = (running >= 0) && (entry_la[running] == rd_lb_acc_la_i)
        && (entry_mask[running] == '1);
    grant_data_ok = 1'b1;
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (grant_view.mask[b] && (grant_view.data[8*b+:8] != lb_rd_grant_line_o.data[8*b+:8])) begin
        grant_data_ok = 1'b0;
      end
    end
  end

  a_one_running :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(valid & started & ~held) <= 1)
  else lzf_front_chk_pkg::fail("two entries in a running job");

  a_prog_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_rd_prog_line_o == ((running >= 0) ? {1'b1, entry_la[running]} : '0))
  else lzf_front_chk_pkg::fail("running job's line shown wrongly to the read slots");

  // The AR address is only looked at while it is known
  logic acc_known;

  assign acc_known = !$isunknown(rd_lb_acc_la_i);

  a_acc_prog :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_known |-> (lb_rd_acc_prog_o == ((running >= 0) && (entry_la[running] == rd_lb_acc_la_i))))
  else lzf_front_chk_pkg::fail("acceptance lookup misses the running job's line");

  a_acc_hit_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_known |-> (lb_rd_acc_hit_o == acc_view.hit))
  else lzf_front_chk_pkg::fail("acceptance hit differs from the view of the entries");

  a_acc_under_program :
  assert property (@(posedge clk) disable iff (!rst_n)
      (acc_known && acc_under_program) |-> lb_rd_acc_hit_o)
  else lzf_front_chk_pkg::fail("read of a line under program would need a sense");

  a_acc_overlay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (acc_known && lb_rd_acc_hit_o) |-> (lb_rd_acc_line_o.data == acc_view.data))
  else lzf_front_chk_pkg::fail("acceptance data is not the youngest entry over the one below");

  // The running program's entry full, shown once with the view of its line
  view_t full_view;
  logic  running_full;
  logic  running_full_q;

  always_comb begin
    full_view = (running >= 0) ? line_view(entry_la[running]) : '0;
    running_full = (running >= 0) && (entry_mask[running] == '1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_full_q <= 1'b0;
    end else begin
      running_full_q <= running_full;
    end
  end

  if (BANKS > 1) begin : g_full
    a_full_event :
    assert property (@(posedge clk) disable iff (!rst_n)
        lb_rd_full_o.valid == (running_full && !running_full_q))
    else lzf_front_chk_pkg::fail("job's entry full not shown in exactly its first full cycle");

    a_full_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        lb_rd_full_o.valid |-> ((lb_rd_full_o.la == entry_la[running])
        && (lb_rd_full_line_o.mask == '1) && (lb_rd_full_line_o.data == full_view.data)))
    else lzf_front_chk_pkg::fail("job's full line is not the view of its line");
  end else begin : g_one_bank
    a_no_full_event :
    assert property (@(posedge clk) disable iff (!rst_n) !lb_rd_full_o.valid)
    else lzf_front_chk_pkg::fail("job's entry full shown with one bank");
  end

  a_grant_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lb_rd_grant_hit_o == grant_view.any) && (lb_rd_grant_line_o.mask == grant_view.mask)
      && grant_data_ok)
  else
    lzf_front_chk_pkg::fail(
        $sformatf("grant copy for line 0x%0h is not the entries' view", rd_lb_grant_la_i));

endmodule

// Age matrix of the slot pools
module lzf_age_order_chk #(
    parameter int unsigned ENTRIES = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [ENTRIES-1:0]              valid_i,
    input logic [ENTRIES-1:0]              next_i,
    input logic                            take_i,
    input logic [ENTRIES-1:0][ENTRIES-1:0] older_o
);

  // Every pair of valid slots is ordered one way, never both and never neither
  function automatic logic pair_fault();
    for (int i = 0; i < ENTRIES; i++) begin
      if (valid_i[i] && older_o[i][i]) return 1'b1;
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (valid_i[i] && valid_i[j] && (older_o[i][j] == older_o[j][i])) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic chain_fault();
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = 0; j < ENTRIES; j++) begin
        for (int k = 0; k < ENTRIES; k++) begin
          if (valid_i[i] && valid_i[j] && valid_i[k] && older_o[i][j] && older_o[j][k]
              && !older_o[i][k]) begin
            return 1'b1;
          end
        end
      end
    end
    return 1'b0;
  endfunction

  a_take_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) take_i |-> $onehot(next_i))
  else lzf_front_chk_pkg::fail("a take names no slot or two slots");

  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) take_i |-> ((next_i & valid_i) == '0))
  else lzf_front_chk_pkg::fail("slot taken while still valid");

  // The slot taken last cycle counts exactly the slots valid then as older
  logic taken_q;
  int unsigned taken_idx_q;
  logic [ENTRIES-1:0] taken_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
      taken_idx_q <= 0;
      taken_valid_q <= '0;
    end else begin
      taken_q <= take_i;
      taken_valid_q <= valid_i;
      for (int i = 0; i < ENTRIES; i++) begin
        if (take_i && next_i[i]) taken_idx_q <= i;
      end
    end
  end

  a_take_youngest :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken_q |-> (older_o[taken_idx_q] == (taken_valid_q & ~(ENTRIES'(1) << taken_idx_q))))
  else lzf_front_chk_pkg::fail("taken slot not younger than every slot valid before it");

  a_antisymmetric :
  assert property (@(posedge clk) disable iff (!rst_n) !pair_fault())
  else lzf_front_chk_pkg::fail("two valid slots not ordered exactly one way");

  a_transitive :
  assert property (@(posedge clk) disable iff (!rst_n) !chain_fault())
  else lzf_front_chk_pkg::fail("age order of valid slots is not transitive");

endmodule
