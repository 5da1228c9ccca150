rtl/lzf_pkg.sv
dv/chk/lzf_act_pkg.sv
dv/tb/lzf_port_known_chk.sv
dv/tb/lzf_port_known_bind.sv
+define+LZF_NETLIST
