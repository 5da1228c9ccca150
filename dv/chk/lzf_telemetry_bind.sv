// Bind of the telemetry checker
bind lzf_telemetry lzf_telemetry_chk u_lzf_telemetry_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .reg_tel_write_i         (reg_tel_write_i),
    .reg_tel_addr_i          (reg_tel_addr_i),
    .reg_tel_wdata_i         (reg_tel_wdata_i),
    .reg_tel_wmask_i         (reg_tel_wmask_i),
    .wl_map_change_i         (wl_map_change_i),
    .rd_tel_event_i          (rd_tel_event_i),
    .pv_fill_fail_i          (pv_fill_fail_i),
    .pv_write_fail_i         (pv_write_fail_i),
    .pv_job_result_i         (pv_job_result_i),
    .pv_resid_event_i        (pv_resid_event_i),
    .scrub_tel_uncorr_i      (scrub_tel_uncorr_i),
    .scrub_tel_migrate_done_i(scrub_tel_migrate_done_i),
    .irq_o                   (irq_o),
    .irq_status_q            (irq_status_q),
    .irq_enable_q            (irq_enable_q),
    .counter_q               (counter_q),
    .total_q                 (total_q),
    .log_drop_s0             (log_drop_s0),
    .patrol_q                (patrol_q)
);
