// Port checker of the controller, bound only where the controller is a netlist
bind lzf_pcmc lzf_port_known_chk u_lzf_port_known_chk (.*);
