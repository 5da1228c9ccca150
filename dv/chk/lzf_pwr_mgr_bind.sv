// Bind of the power manager checker
bind lzf_pwr_mgr lzf_pwr_mgr_chk #(
    .BANKS(BANKS)
) u_lzf_pwr_mgr_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_i               (cfg_i),
    .s_axi_arvalid_i     (s_axi_arvalid_i),
    .s_axi_awvalid_i     (s_axi_awvalid_i),
    .quiet_s0            (quiet_s0),
    .scrub_pwr_due_i     (scrub_pwr_due_i),
    .pwr_host_open_o     (pwr_host_open_o),
    .pwr_mp_usable_o     (pwr_mp_usable_o),
    .mac_ready_i         (mac_ready_i),
    .mac_power_down      (mac_power_down),
    .arb_mp_sense_valid_i(arb_mp_sense_valid_i),
    .pv_mp_sense_valid_i (pv_mp_sense_valid_i),
    .cs_mp_pulse_valid_i (cs_mp_pulse_valid_i),
    .arb_pv_job_valid_i  (arb_pv_job_valid_i),
    .mp_sense_valid_i    (mp_sense_valid_i),
    .pwr_port_clk_en_o   (pwr_port_clk_en_o),
    .pwr_dec_clk_en_o    (pwr_dec_clk_en_o),
    .pwr_job_clk_en_o    (pwr_job_clk_en_o)
);
