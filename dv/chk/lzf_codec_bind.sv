// Binds of the line codec checkers
bind lzf_line_dec lzf_codec_chk #(
    .COUNT_W(COUNT_W)
) u_lzf_codec_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .mp_sense_i     (mp_sense_i),
    .dec_arb_ready_o(dec_arb_ready_o),
    .dec_res_o      (dec_res_o),
    .dec_idle_o     (dec_idle_o),
    .front_res      (front_res),
    .front_solve    (front_solve),
    .ctx_push_ready (ctx_push_ready),
    .syn_push_ready (syn_push_ready),
    .syn_bypass     (syn_bypass),
    .stage_valid_q  (stage_valid_q),
    .syn_push_valid (syn_push_valid),
    .ctx_valid      (ctx_valid),
    .ctx_head_seq   (ctx_head_seq),
    .ctx_count      (ctx_count),
    .syn_count      (syn_count),
    .bm_early       (bm_early),
    .bm_valid       (bm_valid),
    .bm_ready       (bm_ready),
    .bm_t4          (bm_syn.t4),
    .loc_valid      (loc_valid),
    .loc_take       (loc_take),
    .loc_t4         (loc.t4),
    .chien_free     (chien_free),
    .chien_load     (chien_load),
    .chien_soon     (chien_soon),
    .chien_done     ({chien_fix[1].valid, chien_fix[0].valid}),
    .fix_valid      (fix.valid),
    .fix_seq        (fix_seq),
    .solve_valid    (solve_res.valid),
    .hold_valid_q   (hold_valid_q)
);

bind lzf_line_enc lzf_line_enc_chk u_lzf_line_enc_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .enc_req_i(enc_req_i),
    .enc_res_o(enc_res_o)
);
