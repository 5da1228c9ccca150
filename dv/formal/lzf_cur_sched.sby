[tasks]
prove
bmc

[options]
prove: mode prove
prove: timeout 900
bmc: mode bmc
bmc: depth 30

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
read_slang --top lzf_cur_sched_formal lzf_pkg.sv lzf_reg.sv lzf_pv_popcount.sv lzf_cur_sched.sv lzf_cur_sched_formal.sv
prep -top lzf_cur_sched_formal

[files]
../../rtl/lzf_pkg.sv
../../rtl/lzf_reg.sv
../../rtl/lzf_pv_popcount.sv
../../rtl/lzf_cur_sched.sv
lzf_cur_sched_formal.sv
