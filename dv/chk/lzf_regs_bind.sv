// Bind of the register file checker
bind lzf_regs lzf_regs_chk #(
    .BANKS(BANKS)
) u_lzf_regs_chk (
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

bind lzf_regs_cfg lzf_regs_cfg_chk #(
    .HITS(18)
) u_lzf_regs_cfg_chk (
    .clk(clk),
    .rst_n(rst_n),
    .access_addr_i(access_addr_i),
    .hits({
      hit_ctrl,
      hit_map_ack,
      hit_timing0,
      hit_timing1,
      hit_pv_limits,
      hit_cur_weight,
      hit_arb,
      hit_wear,
      hit_scrub,
      hit_sleep,
      hit_epoch,
      hit_age_thresh,
      hit_wear_thresh,
      hit_verify_lo,
      hit_verify_hi,
      hit_ladder_steps,
      hit_ref_table,
      hit_ladder
    }),
    .hit_o(hit_o)
);
