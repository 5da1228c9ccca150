// Binds of the primitive checkers
bind lzf_reg lzf_reg_chk #(
    .BITS($bits(T))
) u_lzf_reg_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .en   (en)
);

bind lzf_fifo lzf_fifo_chk #(
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_lzf_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .count     (count)
);

bind lzf_ram lzf_ram_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W),
    .LANES (LANES)
) u_lzf_ram_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);

bind lzf_rst_sync lzf_rst_sync_chk u_lzf_rst_sync_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
);

bind lzf_clk_gate lzf_clk_gate_chk u_lzf_clk_gate_chk (
    .clk    (clk),
    .en     (en),
    .test_en(test_en)
);
