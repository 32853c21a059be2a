bind gd_fifo gd_fifo_sva #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .LEVEL_W(LEVEL_W)
) u_gd_fifo_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .level  (level)
);

bind gd_recip_seq gd_recip_seq_sva u_gd_recip_seq_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_value(s_value),
    .m_valid(m_valid)
);

bind gd_ram_1r1w gd_ram_1r1w_sva #(
    .DEPTH      (DEPTH),
    .ADDR_W     (ADDR_W),
    .BLOCK_DEPTH(BLOCK_DEPTH)
) u_gd_ram_1r1w_sva (
    .clk      (clk),
    .s_wr_en  (s_wr_en),
    .s_wr_addr(s_wr_addr),
    .s_rd_en  (s_rd_en),
    .s_rd_addr(s_rd_addr)
);

bind gd_ram_1rw gd_ram_1rw_sva #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_gd_ram_1rw_sva (
    .clk   (clk),
    .s_en  (s_en),
    .s_addr(s_addr)
);
