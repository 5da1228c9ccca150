[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 30
bmc: timeout 3000
prove: mode prove
prove: depth 20
prove: timeout 3000
cover: mode cover
cover: depth 20
cover: timeout 3000
vcd_sim on

[engines]
smtbmc yices

[script]
read_slang --top lzf_op_arb_banks_formal lzf_pkg.sv lzf_reg.sv lzf_op_arb_stream.sv lzf_op_arb.sv lzf_op_arb_banks_formal.sv
prep -top lzf_op_arb_banks_formal

[files]
../../rtl/lzf_pkg.sv
../../rtl/lzf_reg.sv
../../rtl/lzf_op_arb_stream.sv
../../rtl/lzf_op_arb.sv
lzf_op_arb_banks_formal.sv
