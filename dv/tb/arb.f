rtl/lzf_pkg.sv
rtl/lzf_reg.sv
rtl/lzf_fifo.sv
rtl/lzf_ram.sv
rtl/lzf_rst_sync.sv
rtl/lzf_clk_gate.sv
rtl/lzf_op_arb_stream.sv
rtl/lzf_op_arb.sv
rtl/lzf_maint_job.sv
rtl/lzf_map_regs.sv
rtl/lzf_map_xlate.sv
rtl/lzf_map_jobs.sv
rtl/lzf_wear_lvl.sv
rtl/lzf_read_ref.sv
rtl/lzf_macro_port.sv
dv/chk/lzf_act_pkg.sv
dv/chk/lzf_reg_chk.sv
dv/chk/lzf_fifo_chk.sv
dv/chk/lzf_ram_chk.sv
dv/chk/lzf_rst_sync_chk.sv
dv/chk/lzf_clk_gate_chk.sv
dv/chk/lzf_prim_binds.sv
dv/chk/lzf_arb_chk.sv
dv/chk/lzf_wear_lvl_chk.sv
dv/chk/lzf_macro_port_chk.sv
dv/chk/lzf_arb_bind.sv
dv/chk/lzf_wear_lvl_bind.sv
dv/chk/lzf_macro_port_bind.sv
dv/tb/lzf_tb_pwrup_wait.sv
dv/tb/tb_arb.sv
