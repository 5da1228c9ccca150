[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
prove: timeout 3000
cover: mode cover
cover: depth 40
cover: timeout 3000
vcd_sim on

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top lzf_cur_sched_formal lzf_pkg.sv lzf_reg.sv lzf_pv_popcount.sv lzf_cur_sched.sv lzf_cur_sched_formal.sv
prep -top lzf_cur_sched_formal

[files]
../../rtl/lzf_pkg.sv
../../rtl/lzf_reg.sv
../../rtl/lzf_pv_popcount.sv
../../rtl/lzf_cur_sched.sv
lzf_cur_sched_formal.sv
