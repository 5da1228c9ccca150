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

bind lzf_oldest_pick lzf_oldest_pick_chk #(
    .ENTRIES(ENTRIES),
    .ID_W   (ID_W),
    .IDX_W  (IDX_W)
) u_lzf_oldest_pick_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid_i     (valid_i),
    .take_i      (take_i),
    .take_next   (take_next),
    .id_i        (id_i),
    .ready_i     (ready_i),
    .older_o     (older_o),
    .blocked_o   (blocked_o),
    .late_valid_i(late_valid_i),
    .late_idx_i  (late_idx_i),
    .enable_i    (enable_i),
    .fire_i      (fire_i),
    .last_i      (last_i),
    .valid_o     (valid_o),
    .idx_o       (idx_o),
    .early_idx_o (early_idx_o),
    .late_pick_o (late_pick_o),
    .hold_active (hold_q.active),
    .hold_idx    (hold_q.idx)
);
