// Bind of the simulation copies of the formal properties
bind lzf_cur_sched lzf_formal_props_chk u_lzf_formal_props_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .phase_valid_i      (pv_cs_phase_i.valid),
    .phase_mask_i       (pv_cs_phase_i.mask),
    .cs_pv_phase_done_o (cs_pv_phase_done_o),
    .pulse_valid_i      (cs_mp_pulse_o.valid),
    .mp_cs_pulse_ready_i(mp_cs_pulse_ready_i),
    .mp_cs_pulse_done_i (mp_cs_pulse_done_i),
    .cur_grant_units    (cur_grant_units)
);
