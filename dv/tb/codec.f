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
dv/model/lzf_ref_codec_pkg.sv
dv/chk/lzf_act_pkg.sv
dv/chk/lzf_reg_chk.sv
dv/chk/lzf_fifo_chk.sv
dv/chk/lzf_ram_chk.sv
dv/chk/lzf_rst_sync_chk.sv
dv/chk/lzf_clk_gate_chk.sv
dv/chk/lzf_prim_binds.sv
dv/chk/lzf_codec_chk.sv
dv/chk/lzf_line_enc_chk.sv
dv/chk/lzf_codec_bind.sv
dv/tb/tb_codec.sv
