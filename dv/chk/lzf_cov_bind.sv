// Binds of the cover points
// With two banks the job cover points take the map registers of the job's bank, the pause cover
// points are left out (they follow one macro port) and the bank cover points come in
`ifdef LZF_BANKS
bind lzf_wear_lvl lzf_job_cov #(
    .BANKS(BANKS)
) u_lzf_job_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .pv_job_result_i(pv_job_result_i),
    .gap_q          (gap_bank[pv_job_result_i.bank]),
    .start_q        (start_bank[pv_job_result_i.bank]),
    .spare_ptr_q    (spare_ptr_bank[pv_job_result_i.bank])
);
`else
bind lzf_wear_lvl lzf_job_cov u_lzf_job_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .pv_job_result_i(pv_job_result_i),
    .gap_q          (gap_bank[0]),
    .start_q        (start_bank[0]),
    .spare_ptr_q    (spare_ptr_bank[0])
);
`endif

bind lzf_line_dec lzf_dec_cov u_lzf_dec_cov (
    .clk      (clk),
    .rst_n    (rst_n),
    .dec_res_o(dec_res_o)
);

bind lzf_pwr_mgr lzf_pwr_cov u_lzf_pwr_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_i          (cfg_i),
    .state_q        (state_q),
    .state_d        (state_d),
    .s_axi_arvalid_i(s_axi_arvalid_i),
    .s_axi_awvalid_i(s_axi_awvalid_i),
    .scrub_pwr_due_i(scrub_pwr_due_i)
);

bind lzf_flip_eng lzf_flip_cov u_lzf_flip_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .flip_pv_valid_o(flip_pv_valid_o),
    .flip_pv_flags_o(flip_pv_flags_o)
);

`ifndef LZF_BANKS
bind lzf_pcmc lzf_pause_cov u_lzf_pause_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .mac_cmd_valid(mac_cmd_valid),
    .mac_cmd_op   (mac_cmd_op),
    .mac_cmd_row  (mac_cmd_row),
    .mac_cmd_refs (mac_cmd_refs),
    .mac_cmd_kind (mac_cmd_kind),
    .mac_ready    (mac_ready),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_bvalid (s_axi_bvalid),
    .s_axi_bready (s_axi_bready),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .pv_arb_pause (pv_arb_pause),
    .arb_tel_lend (arb_tel_lend)
);
`else
bind lzf_pcmc lzf_bank_cov u_lzf_bank_cov (
    .clk              (clk),
    .rst_n            (rst_n),
    .arb_pv_job       (arb_pv_job),
    .pv_arb_done      (pv_arb_done),
    .pv_mp_sense      (pv_mp_sense),
    .mp_pv_sense_ready(mp_pv_sense_ready),
    .cs_mp_pulse      (cs_mp_pulse),
    .mp_cs_pulse_ready(mp_cs_pulse_ready),
    .arb_mp_sense     (arb_mp_sense),
    .arb_tel_lend     (arb_tel_lend),
    .rd_arb_park      (rd_arb_park),
    .arb_rd_park_ack  (arb_rd_park_ack)
);
`endif

bind lzf_axi_rd_park lzf_park_cov u_lzf_park_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .slot_parked_i(slot_parked_i),
    .slot_la_i    (slot_la_i),
    .arb_rd_hold_i(arb_rd_hold_i),
    .full_fire_o  (full_fire_o)
);
