rtl/lzf_pkg.sv
rtl/lzf_codec_tables_pkg.sv
rtl/lzf_bch_pkg.sv
rtl/lzf_reg.sv
rtl/lzf_ram.sv
rtl/lzf_fifo.sv
rtl/lzf_rst_sync.sv
rtl/lzf_clk_gate.sv
rtl/lzf_regs_cfg.sv
rtl/lzf_regs.sv
rtl/lzf_telemetry.sv
rtl/lzf_pwr_mgr.sv
rtl/lzf_age_order.sv
rtl/lzf_oldest_pick.sv
rtl/lzf_axi_burst.sv
rtl/lzf_axi_beat.sv
rtl/lzf_axi_rd_pace.sv
rtl/lzf_axi_rd_out.sv
rtl/lzf_axi_rd_park.sv
rtl/lzf_axi_rd.sv
rtl/lzf_axi_wr.sv
rtl/lzf_line_buf.sv
rtl/lzf_op_arb_stream.sv
rtl/lzf_op_arb.sv
rtl/lzf_maint_job.sv
rtl/lzf_map_regs.sv
rtl/lzf_map_xlate.sv
rtl/lzf_map_jobs.sv
rtl/lzf_wear_lvl.sv
rtl/lzf_read_ref.sv
rtl/lzf_scrub.sv
rtl/lzf_macro_port.sv
rtl/lzf_line_enc.sv
rtl/lzf_dec_front.sv
rtl/lzf_bch_bm.sv
rtl/lzf_bch_chien.sv
rtl/lzf_line_dec.sv
rtl/lzf_pv_popcount.sv
rtl/lzf_pv_ladder.sv
rtl/lzf_flip_eng.sv
rtl/lzf_pv_job.sv
rtl/lzf_pv_seq.sv
rtl/lzf_cur_sched.sv
rtl/lzf_pcmc.sv
