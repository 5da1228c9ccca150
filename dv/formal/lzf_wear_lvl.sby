[tasks]
table
map
table_banks
map_banks

[options]
table: mode prove
table: depth 2
table: timeout 3000
map: mode prove
map: depth 2
map: timeout 3000
table_banks: mode prove
table_banks: depth 2
table_banks: timeout 3000
map_banks: mode prove
map_banks: depth 2
map_banks: timeout 3000

[engines]
table: smtbmc yices
map: smtbmc bitwuzla
table_banks: smtbmc yices
map_banks: smtbmc bitwuzla

[script]
table: read_slang --top lzf_wear_lvl_formal -G TABLE_PROOF=1 lzf_pkg.sv lzf_reg.sv lzf_maint_job.sv lzf_map_regs.sv lzf_map_xlate.sv lzf_map_jobs.sv lzf_wear_lvl.sv lzf_wear_lvl_formal.sv
map: read_slang --top lzf_wear_lvl_formal -G TABLE_PROOF=0 lzf_pkg.sv lzf_reg.sv lzf_maint_job.sv lzf_map_regs.sv lzf_map_xlate.sv lzf_map_jobs.sv lzf_wear_lvl.sv lzf_wear_lvl_formal.sv
table_banks: read_slang --top lzf_wear_lvl_formal -G TABLE_PROOF=1 -G BANKS=2 lzf_pkg.sv lzf_reg.sv lzf_maint_job.sv lzf_map_regs.sv lzf_map_xlate.sv lzf_map_jobs.sv lzf_wear_lvl.sv lzf_wear_lvl_formal.sv
map_banks: read_slang --top lzf_wear_lvl_formal -G TABLE_PROOF=0 -G BANKS=2 lzf_pkg.sv lzf_reg.sv lzf_maint_job.sv lzf_map_regs.sv lzf_map_xlate.sv lzf_map_jobs.sv lzf_wear_lvl.sv lzf_wear_lvl_formal.sv
prep -top lzf_wear_lvl_formal

[files]
../../rtl/lzf_pkg.sv
../../rtl/lzf_reg.sv
../../rtl/lzf_maint_job.sv
../../rtl/lzf_map_regs.sv
../../rtl/lzf_map_xlate.sv
../../rtl/lzf_map_jobs.sv
../../rtl/lzf_wear_lvl.sv
lzf_wear_lvl_formal.sv
