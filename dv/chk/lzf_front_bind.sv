// Binds of the host front end checkers
bind lzf_axi_rd lzf_axi_rd_chk u_lzf_axi_rd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axi_arid(s_axi_arid),
    .s_axi_arlen(s_axi_arlen),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rid(s_axi_rid),
    .s_axi_rdata(s_axi_rdata),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_rlast(s_axi_rlast),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .rd_arb_sense_o(rd_arb_sense_o),
    .arb_rd_sense_ok_i(arb_rd_sense_ok_i),
    .rd_arb_retry_o(rd_arb_retry_o),
    .arb_rd_retry_ack_i(arb_rd_retry_ack_i),
    .dec_rd_res_i(dec_rd_res_i),
    .slot_valid(slot_valid),
    .slot_free(slot_free),
    .slot_retry(slot_retry),
    .slot_sense({
      slot_q[7].state == RS_SENSE,
      slot_q[6].state == RS_SENSE,
      slot_q[5].state == RS_SENSE,
      slot_q[4].state == RS_SENSE,
      slot_q[3].state == RS_SENSE,
      slot_q[2].state == RS_SENSE,
      slot_q[1].state == RS_SENSE,
      slot_q[0].state == RS_SENSE
    }),
    .slot_done_state({
      slot_q[7].state == RS_DONE,
      slot_q[6].state == RS_DONE,
      slot_q[5].state == RS_DONE,
      slot_q[4].state == RS_DONE,
      slot_q[3].state == RS_DONE,
      slot_q[2].state == RS_DONE,
      slot_q[1].state == RS_DONE,
      slot_q[0].state == RS_DONE
    }),
    .slot_pick_open(slot_open),
    .slot_pick_done(slot_done),
    .sense_fire(sense_fire),
    .retry_fire(retry_fire),
    .hit_fire(hit_fire),
    .dec_good(dec_good),
    .stage_valid(stage_q.valid),
    .grant_valid(grant_q.valid),
    .grant_hit(lb_rd_grant_hit_i),
    .t_sense(cfg_i.timing.t_sense),
    .slot_blocked(slot_blocked),
    .dec_id(slot_q[dec_slot].id),
    .ar_fire_any(ar_fire),
    .beat_valid(r_valid),
    .beat_ready(r_stage_ready),
    .out_valid(out_valid_q),
    .skid_valid(skid_valid_q),
    .stage_lasts(stage_lasts),
    .work_count(work_now),
    .book_lost(book_lost),
    .stall(mp_rd_stall_i),
    .stall_slot(mp_rd_stall_slot_i)
);

bind lzf_axi_wr lzf_axi_wr_chk u_lzf_axi_wr_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axi_awid        (s_axi_awid),
    .s_axi_awlen       (s_axi_awlen),
    .s_axi_awvalid     (s_axi_awvalid),
    .s_axi_awready     (s_axi_awready),
    .s_axi_wlast       (s_axi_wlast),
    .s_axi_wvalid      (s_axi_wvalid),
    .s_axi_wready      (s_axi_wready),
    .s_axi_bid         (s_axi_bid),
    .s_axi_bresp       (s_axi_bresp),
    .s_axi_bvalid      (s_axi_bvalid),
    .s_axi_bready      (s_axi_bready),
    .wr_lb_open_valid_o(wr_lb_open_valid_o),
    .wr_lb_open_la_o   (wr_lb_open_la_o),
    .lb_wr_open_ready_i(lb_wr_open_ready_i),
    .slot_valid        (slot_valid),
    .free_idx          (free_idx),
    .b_idx             (b_idx),
    .aw_ok             (aw_ok)
);

bind lzf_line_buf lzf_line_buf_chk u_lzf_line_buf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid(valid),
    .started({
      entry_ctl_q[3].started, entry_ctl_q[2].started, entry_ctl_q[1].started, entry_ctl_q[0].started
    }),
    .idle({
      entry_ctl_q[3].pending == '0,
      entry_ctl_q[2].pending == '0,
      entry_ctl_q[1].pending == '0,
      entry_ctl_q[0].pending == '0
    }),
    .ready(ready),
    .open_merge(open_merge),
    .entry_la('{entry_ctl_q[0].la, entry_ctl_q[1].la, entry_ctl_q[2].la, entry_ctl_q[3].la}),
    .lb_wr_open_ready_o(lb_wr_open_ready_o),
    .wr_lb_beat_valid_i(wr_lb_beat_valid_i),
    .wr_lb_beat_entry_i(wr_lb_beat_entry_i),
    .lb_arb_job_o(lb_arb_job_o),
    .wl_lb_start_i(wl_lb_start_i),
    .lb_wl_job_sum_o(lb_wl_job_sum_o),
    .arb_lb_start_valid_i(arb_lb_start_valid_i),
    .arb_lb_start_entry_i(arb_lb_start_entry_i),
    .pv_lb_fill_i(pv_lb_fill_i),
    .job_done_i(job_done_i),
    .held({
      entry_ctl_q[3].held, entry_ctl_q[2].held, entry_ctl_q[1].held, entry_ctl_q[0].held
    })
);

bind lzf_age_order lzf_age_order_chk #(
    .ENTRIES(ENTRIES)
) u_lzf_age_order_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(valid_i),
    .take_i (take_i),
    .older_o(older_o)
);
