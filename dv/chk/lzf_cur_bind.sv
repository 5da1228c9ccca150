// Bind of the current scheduler checker
bind lzf_cur_sched lzf_cur_chk u_lzf_cur_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg_i              (cfg_i),
    .pv_cs_phase_i      (pv_cs_phase_i),
    .cs_pv_phase_done_o (cs_pv_phase_done_o),
    .cs_mp_pulse_o      (cs_mp_pulse_o),
    .mp_cs_pulse_ready_i(mp_cs_pulse_ready_i),
    .mp_cs_pulse_done_i (mp_cs_pulse_done_i),
    .cur_req_units      (cur_req_units),
    .cur_req_min        (cur_req_min),
    .cur_grant_units    (cur_grant_units),
    .cs_idle_o          (cs_idle_o)
);
