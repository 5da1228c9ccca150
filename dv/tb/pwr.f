rtl/lzf_pkg.sv
rtl/lzf_reg.sv
rtl/lzf_pwr_mgr.sv
dv/chk/lzf_act_pkg.sv
dv/chk/lzf_reg_chk.sv
dv/chk/lzf_pwr_mgr_chk.sv
dv/chk/lzf_prim_binds.sv
dv/chk/lzf_pwr_mgr_bind.sv
dv/tb/tb_pwr.sv
