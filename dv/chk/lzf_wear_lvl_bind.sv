// Bind of the translation checker
bind lzf_wear_lvl lzf_wear_lvl_chk #(
    .BANKS(BANKS)
) u_lzf_wear_lvl_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_i               (cfg_i),
    .arb_wl_pre_valid_i  (arb_wl_pre_valid_i),
    .arb_wl_pre_host_i   (arb_wl_pre_host_i),
    .arb_wl_pre_retry_i  (arb_wl_pre_retry_i),
    .rd_wl_host_la_i     (rd_wl_host_la_i),
    .rd_wl_retry_la_i    (rd_wl_retry_la_i),
    .rd_wl_park_la_i     (rd_wl_park_la_i),
    .arb_wl_slot_pick_i  (arb_wl_slot_pick_i),
    .lb_wl_job_sum_i     (lb_wl_job_sum_i),
    .wl_xlate_o          (wl_xlate_o),
    .reg_unit_wr_i       (reg_unit_wr_i),
    .wl_reg_wr_err_o     (wl_reg_wr_err_o),
    .wl_map_seq_o        (wl_map_seq_o),
    .pv_job_result_i     (pv_job_result_i),
    .scrub_wl_region_i   (scrub_wl_region_i),
    .arb_wl_maint_start_i(arb_wl_maint_start_i),
    .wl_arb_maint_o      (wl_arb_maint_o),
    .wl_pv_spare_ptr_o   (wl_pv_spare_ptr_o),
    .start_dut           (start_bank),
    .gap_dut             (gap_bank),
    .rewrite_valid_dut   (rewrite_valid),
    .rewrite_bank_dut    (rewrite_bank),
    .rewrite_slot_dut    (rewrite_slot),
    .retire_valid        (retire_valid),
    .retire_bank         (retire_bank),
    .retire_slot         (retire_slot),
    .retire_spare        (retire_spare)
);
