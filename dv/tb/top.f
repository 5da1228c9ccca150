dv/model/lzf_ref_codec_pkg.sv
dv/model/lzf_txn_model_pkg.sv
dv/model/lzf_macro_model.sv
dv/model/lzf_budget_model.sv
dv/tb/tb_top_pkg.sv
dv/tb/lzf_axi_bfm.sv
dv/tb/lzf_apb_bfm.sv
+incdir+dv/tb
dv/tb/tb_top.sv
