dv/chk/lzf_act_pkg.sv
dv/chk/lzf_arb_chk.sv
dv/chk/lzf_clk_gate_chk.sv
dv/chk/lzf_codec_chk.sv
dv/chk/lzf_cur_chk.sv
dv/chk/lzf_fifo_chk.sv
dv/chk/lzf_oldest_pick_chk.sv
dv/chk/lzf_formal_props_chk.sv
dv/chk/lzf_front_chk.sv
dv/chk/lzf_line_enc_chk.sv
dv/chk/lzf_macro_port_chk.sv
dv/chk/lzf_pv_chk.sv
dv/chk/lzf_flip_chk.sv
dv/chk/lzf_ram_chk.sv
dv/chk/lzf_reg_chk.sv
dv/chk/lzf_regs_chk.sv
dv/chk/lzf_regs_cfg_chk.sv
dv/chk/lzf_telemetry_chk.sv
dv/chk/lzf_pwr_mgr_chk.sv
dv/chk/lzf_rst_sync_chk.sv
dv/chk/lzf_wear_lvl_chk.sv
dv/chk/lzf_scrub_chk.sv
dv/chk/lzf_pause_chk.sv
dv/chk/lzf_arb_bind.sv
dv/chk/lzf_codec_bind.sv
dv/chk/lzf_cur_bind.sv
dv/chk/lzf_front_bind.sv
dv/chk/lzf_formal_props_bind.sv
dv/chk/lzf_macro_port_bind.sv
dv/chk/lzf_prim_binds.sv
dv/chk/lzf_pv_bind.sv
dv/chk/lzf_regs_bind.sv
dv/chk/lzf_telemetry_bind.sv
dv/chk/lzf_pwr_mgr_bind.sv
dv/chk/lzf_wear_lvl_bind.sv
dv/chk/lzf_scrub_bind.sv
dv/chk/lzf_pause_bind.sv
