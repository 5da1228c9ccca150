rtl/lzf_pkg.sv
rtl/lzf_reg.sv
rtl/lzf_ram.sv
rtl/lzf_fifo.sv
rtl/lzf_rst_sync.sv
rtl/lzf_clk_gate.sv
rtl/lzf_age_order.sv
rtl/lzf_oldest_pick.sv
rtl/lzf_axi_burst.sv
rtl/lzf_axi_beat.sv
rtl/lzf_line_buf.sv
rtl/lzf_axi_rd_pace.sv
rtl/lzf_axi_rd_out.sv
rtl/lzf_axi_rd_park.sv
rtl/lzf_axi_rd.sv
rtl/lzf_axi_wr.sv
dv/chk/lzf_act_pkg.sv
dv/chk/lzf_reg_chk.sv
dv/chk/lzf_ram_chk.sv
dv/chk/lzf_fifo_chk.sv
dv/chk/lzf_rst_sync_chk.sv
dv/chk/lzf_clk_gate_chk.sv
dv/chk/lzf_oldest_pick_chk.sv
dv/chk/lzf_prim_binds.sv
dv/chk/lzf_front_chk.sv
dv/chk/lzf_front_bind.sv
dv/tb/tb_front.sv
