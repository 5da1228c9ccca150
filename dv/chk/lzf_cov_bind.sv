// Binds of the cover points
bind lzf_wear_lvl lzf_job_cov u_lzf_job_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .pv_job_result_i(pv_job_result_i),
    .gap_q          (gap_bank[0]),
    .start_q        (start_bank[0]),
    .spare_ptr_q    (spare_ptr_bank[0])
);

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
