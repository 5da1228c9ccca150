// Bind of the patrol checker
bind lzf_scrub lzf_scrub_chk #(
    .BANKS(BANKS)
) u_lzf_scrub_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .cfg_i                   (cfg_i),
    .wl_scrub_gap_i          (wl_scrub_gap_i),
    .scrub_arb_patrol_o      (scrub_arb_patrol_o),
    .arb_scrub_patrol_ack_i  (arb_scrub_patrol_ack_i),
    .pv_job_result_i         (pv_job_result_i),
    .scrub_wl_region_o       (scrub_wl_region_o),
    .scrub_ref_age_o         (scrub_ref_age_o),
    .scrub_tel_uncorr_o      (scrub_tel_uncorr_o),
    .scrub_tel_migrate_done_o(scrub_tel_migrate_done_o),
    .scrub_pwr_due_o         (scrub_pwr_due_o),
    .scrub_pwr_idle_o        (scrub_pwr_idle_o)
);
