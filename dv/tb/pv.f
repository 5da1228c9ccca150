rtl/lzf_pkg.sv
rtl/lzf_reg.sv
rtl/lzf_fifo.sv
rtl/lzf_ram.sv
rtl/lzf_rst_sync.sv
rtl/lzf_clk_gate.sv
rtl/lzf_codec_tables_pkg.sv
rtl/lzf_bch_pkg.sv
rtl/lzf_line_enc.sv
rtl/lzf_dec_front.sv
rtl/lzf_bch_bm.sv
rtl/lzf_bch_chien.sv
rtl/lzf_line_dec.sv
rtl/lzf_macro_port.sv
rtl/lzf_pv_popcount.sv
rtl/lzf_pv_ladder.sv
rtl/lzf_flip_eng.sv
rtl/lzf_pv_job.sv
rtl/lzf_pv_seq.sv
rtl/lzf_cur_sched.sv
dv/model/lzf_ref_codec_pkg.sv
dv/model/lzf_codec.c
dv/model/lzf_codec_dpi.c
dv/model/lzf_macro_model.sv
dv/model/lzf_macro.c
dv/model/lzf_macro_dpi.c
dv/model/lzf_budget_model.sv
dv/chk/lzf_act_pkg.sv
dv/chk/lzf_reg_chk.sv
dv/chk/lzf_fifo_chk.sv
dv/chk/lzf_ram_chk.sv
dv/chk/lzf_rst_sync_chk.sv
dv/chk/lzf_clk_gate_chk.sv
dv/chk/lzf_prim_binds.sv
dv/chk/lzf_pv_chk.sv
dv/chk/lzf_flip_chk.sv
dv/chk/lzf_pv_bind.sv
dv/chk/lzf_cur_chk.sv
dv/chk/lzf_cur_bind.sv
dv/tb/tb_pv_port.sv
dv/tb/tb_pv_budget.sv
dv/tb/lzf_tb_pwrup_wait.sv
dv/tb/tb_pv_real.sv
dv/tb/tb_pv_dual.sv
dv/tb/tb_pv.sv
