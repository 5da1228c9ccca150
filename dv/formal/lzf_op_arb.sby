[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 50
bmc: timeout 3000
cover: mode cover
cover: depth 30
cover: timeout 3000
vcd_sim on

[engines]
smtbmc yices

[script]
read_slang --top lzf_op_arb_formal lzf_pkg.sv lzf_reg.sv lzf_op_arb_stream.sv lzf_op_arb.sv lzf_op_arb_formal.sv
prep -top lzf_op_arb_formal

[files]
../../rtl/lzf_pkg.sv
../../rtl/lzf_reg.sv
../../rtl/lzf_op_arb_stream.sv
../../rtl/lzf_op_arb.sv
lzf_op_arb_formal.sv
