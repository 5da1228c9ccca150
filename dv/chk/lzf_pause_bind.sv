// Bind of the pause checker at the top, where the job, the arbiter and the port meet
bind lzf_pcmc lzf_pause_chk #(
    .BANKS(BANKS)
) u_lzf_pause_chk (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .cfg_i            (cfg),
    .arb_pv_job       (arb_pv_job),
    .pv_arb_done      (pv_arb_done),
    .pv_arb_pause     (pv_arb_pause),
    .arb_paused       (arb_paused),
    .arb_mp_sense     (arb_mp_sense),
    .pv_mp_sense      (pv_mp_sense),
    .mp_pv_sense_ready(mp_pv_sense_ready),
    .cs_mp_pulse      (cs_mp_pulse),
    .mp_cs_pulse_ready(mp_cs_pulse_ready),
    .mp_sense         (mp_sense),
    .mp_verify        (mp_verify),
    .arb_mp_hold      (arb_mp_hold),
    .cur_req_units    (cur_req_units),
    .cur_grant_units  (cur_grant_units),
    .mac_cmd_valid_all(mac_cmd_valid),
    .mac_cmd_op_all   (mac_cmd_op),
    .mac_cmd_kind_all (mac_cmd_kind),
    .mac_cmd_mask_all (mac_cmd_mask),
    .mac_pulse_en_all (mac_pulse_en),
    .mac_ready_all    (mac_ready),
    .pwr_job_clk_en   (pwr_job_clk_en),
    .pwr_host_open    (pwr_host_open),
    .pwr_mp_usable    (pwr_mp_usable)
);
