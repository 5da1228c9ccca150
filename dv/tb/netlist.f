rtl/lzf_pkg.sv
dv/chk/lzf_act_pkg.sv
