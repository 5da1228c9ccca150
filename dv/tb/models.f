rtl/lzf_pkg.sv
dv/model/lzf_macro_model.sv
dv/model/lzf_budget_model.sv
dv/tb/tb_models.sv
dv/model/lzf_macro.c
dv/model/lzf_macro_dpi.c
