// Bind of the program-and-verify sequencer checker
bind lzf_pv_seq lzf_pv_chk #(
    .BANKS(BANKS)
) u_lzf_pv_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg_i              (cfg_i),
    .arb_pv_job_i       (arb_pv_job_i),
    .pv_arb_done_o      (pv_arb_done_o),
    .lb_pv_line_i       (lb_pv_line_i),
    .pv_lb_fill_o       (pv_lb_fill_o),
    .pv_job_done_o      (pv_job_done_o),
    .pv_enc_req_o       (pv_enc_req_o),
    .enc_pv_res_i       (enc_pv_res_i),
    .pv_mp_sense_o      (pv_mp_sense_o),
    .mp_pv_sense_ready_i(mp_pv_sense_ready_i),
    .mp_sense_i         (mp_sense_i),
    .mp_verify_i        (mp_verify_i),
    .dec_pv_res_i       (dec_pv_res_i),
    .pv_ref_prog_o      (pv_ref_prog_o),
    .pv_cs_phase_o      (pv_cs_phase_o),
    .cs_pv_phase_done_i (cs_pv_phase_done_i),
    .pv_fill_fail_o     (pv_fill_fail_o),
    .pv_write_fail_o    (pv_write_fail_o),
    .pv_idle_o          (pv_idle_o),
    .wl_pv_spare_ptr_i  (wl_pv_spare_ptr_i),
    .pv_job_result_o    (pv_job_result_o),
    .pv_line_event_o    (pv_line_event_o),
    .pv_resid_event_o   (pv_resid_event_o),
    .row_q              (row_q),
    .target_ready       (target_ready),
    .second_q           (second_q),
    .flags_q            (flags_q),
    .cs_pv_pause_i      (cs_pv_pause_i),
    .pv_arb_pause_o     (pv_arb_pause_o)
);

bind lzf_flip_eng lzf_flip_chk u_lzf_flip_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .pv_flip_start_i    (pv_flip_start_i),
    .pv_flip_target_i   (pv_flip_target_i),
    .pv_flip_verify_lo_i(pv_flip_verify_lo_i),
    .pv_flip_verify_hi_i(pv_flip_verify_hi_i),
    .flip_pv_valid_o    (flip_pv_valid_o),
    .flip_pv_flags_o    (flip_pv_flags_o)
);
