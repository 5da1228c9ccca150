rtl/lzf_pkg.sv
rtl/lzf_reg.sv
rtl/lzf_fifo.sv
rtl/lzf_ram.sv
rtl/lzf_rst_sync.sv
rtl/lzf_clk_gate.sv
rtl/lzf_regs_cfg.sv
rtl/lzf_regs.sv
rtl/lzf_telemetry.sv
rtl/lzf_maint_job.sv
rtl/lzf_map_regs.sv
rtl/lzf_map_xlate.sv
rtl/lzf_map_jobs.sv
rtl/lzf_wear_lvl.sv
rtl/lzf_read_ref.sv
dv/chk/lzf_act_pkg.sv
dv/chk/lzf_reg_chk.sv
dv/chk/lzf_fifo_chk.sv
dv/chk/lzf_ram_chk.sv
dv/chk/lzf_rst_sync_chk.sv
dv/chk/lzf_clk_gate_chk.sv
dv/chk/lzf_prim_binds.sv
dv/chk/lzf_regs_chk.sv
dv/chk/lzf_regs_cfg_chk.sv
dv/chk/lzf_telemetry_chk.sv
dv/chk/lzf_regs_bind.sv
dv/chk/lzf_telemetry_bind.sv
dv/chk/lzf_wear_lvl_chk.sv
dv/chk/lzf_wear_lvl_bind.sv
dv/tb/tb_regs.sv
