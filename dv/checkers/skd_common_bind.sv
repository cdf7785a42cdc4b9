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
    .level(level)
);
