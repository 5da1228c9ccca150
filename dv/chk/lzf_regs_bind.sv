// Bind of the register file checker
bind lzf_regs lzf_regs_chk u_lzf_regs_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata),
    .pstrb          (pstrb),
    .prdata         (prdata),
    .pready         (pready),
    .pslverr        (pslverr),
    .cfg_o          (cfg_o),
    .reg_unit_wr_o  (reg_unit_wr_o),
    .wl_reg_rdata_i (wl_reg_rdata_i),
    .wl_reg_hit_i   (wl_reg_hit_i),
    .ref_reg_rdata_i(ref_reg_rdata_i),
    .ref_reg_hit_i  (ref_reg_hit_i),
    .tel_reg_hit_i  (tel_reg_hit_i),
    .busy_i         (busy_i)
);
