// Checker bindings for the shared library blocks.
bind skd_fifo skd_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_skd_fifo_checker (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data(s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data),
    .level(level),
    .wr_ptr(wr_ptr_reg),
    .rd_ptr(rd_ptr_reg)
);

bind skd_ram_1rw skd_ram_1rw_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_skd_ram_1rw_checker (
    .clk(clk),
    .en(en),
    .write(write),
    .addr(addr)
);

bind skd_ram_1r1w skd_ram_1r1w_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_skd_ram_1r1w_checker (
    .clk(clk),
    .wr_en(wr_en),
    .wr_addr(wr_addr),
    .rd_en(rd_en),
    .rd_addr(rd_addr)
);
