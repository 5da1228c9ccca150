rtl/lzf_pkg.sv
dv/model/lzf_ref_codec_pkg.sv
dv/model/lzf_macro_model.sv
dv/model/lzf_budget_model.sv
dv/tb/tb_models.sv
dv/model/lzf_macro.c
dv/model/lzf_macro_dpi.c
dv/model/lzf_codec.c
dv/model/lzf_codec_dpi.c
