// Bind of the macro port checker
bind lzf_macro_port lzf_macro_port_chk #(
    .BANKS(BANKS)
) u_lzf_macro_port_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg_i              (cfg_i),
    .pwr_mp_usable_i    (pwr_mp_usable_i),
    .arb_mp_sense_i     (arb_mp_sense_i),
    .mp_arb_issue_ok_o  (mp_arb_issue_ok_o),
    .mp_arb_stream_ok_o (mp_arb_stream_ok_o),
    .arb_mp_hold_i      (arb_mp_hold_i),
    .pv_mp_sense_i      (pv_mp_sense_i),
    .mp_pv_sense_ready_o(mp_pv_sense_ready_o),
    .cs_mp_pulse_i      (cs_mp_pulse_i),
    .mp_cs_pulse_ready_o(mp_cs_pulse_ready_o),
    .mp_cs_pulse_done_o (mp_cs_pulse_done_o),
    .mp_sense_o         (mp_sense_o),
    .mp_verify_o        (mp_verify_o),
    .mac_cmd_valid      (mac_cmd_valid),
    .mac_cmd_op         (mac_cmd_op),
    .mac_cmd_row        (mac_cmd_row),
    .mac_cmd_refs       (mac_cmd_refs),
    .mac_cmd_kind       (mac_cmd_kind),
    .mac_cmd_mask       (mac_cmd_mask),
    .mac_pulse_en       (mac_pulse_en),
    .mac_ready          (mac_ready),
    .mp_rd_stall_o      (mp_rd_stall_o),
    .mp_rd_stall_slot_o (mp_rd_stall_slot_o)
);
