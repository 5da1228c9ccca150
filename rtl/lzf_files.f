lzf_pkg.sv
lzf_codec_tables_pkg.sv
lzf_bch_pkg.sv
lzf_reg.sv
lzf_ram.sv
lzf_fifo.sv
lzf_rst_sync.sv
lzf_clk_gate.sv
lzf_regs.sv
lzf_axi_burst.sv
lzf_axi_beat.sv
lzf_axi_rd.sv
lzf_axi_wr.sv
lzf_line_buf.sv
lzf_op_arb.sv
lzf_wear_lvl.sv
lzf_read_ref.sv
lzf_macro_port.sv
lzf_line_enc.sv
lzf_dec_front.sv
lzf_bch_bm.sv
lzf_bch_chien.sv
lzf_line_dec.sv
lzf_pv_popcount.sv
lzf_pv_seq.sv
lzf_cur_sched.sv
lzf_pcmc.sv
