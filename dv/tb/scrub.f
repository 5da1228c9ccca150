rtl/lzf_pkg.sv
rtl/lzf_reg.sv
rtl/lzf_fifo.sv
rtl/lzf_ram.sv
rtl/lzf_rst_sync.sv
rtl/lzf_clk_gate.sv
rtl/lzf_read_ref.sv
rtl/lzf_scrub.sv
dv/chk/lzf_act_pkg.sv
dv/chk/lzf_reg_chk.sv
dv/chk/lzf_fifo_chk.sv
dv/chk/lzf_ram_chk.sv
dv/chk/lzf_rst_sync_chk.sv
dv/chk/lzf_clk_gate_chk.sv
dv/chk/lzf_prim_binds.sv
dv/chk/lzf_scrub_chk.sv
dv/chk/lzf_scrub_bind.sv
dv/tb/tb_scrub.sv
