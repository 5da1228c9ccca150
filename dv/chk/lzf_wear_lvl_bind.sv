// Bind of the translation checker
bind lzf_wear_lvl lzf_wear_lvl_chk u_lzf_wear_lvl_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg_i             (cfg_i),
    .arb_wl_pre_valid_i(arb_wl_pre_valid_i),
    .arb_wl_pre_la_i   (arb_wl_pre_la_i),
    .arb_wl_pre_host_i (arb_wl_pre_host_i),
    .rd_wl_host_la_i   (rd_wl_host_la_i),
    .wl_xlate_o        (wl_xlate_o),
    .reg_unit_wr_i     (reg_unit_wr_i),
    .wl_reg_wr_err_o   (wl_reg_wr_err_o)
);
