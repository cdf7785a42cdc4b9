// Checker bindings for the fiber unit's engine.
bind skd_twt_engine skd_twt_engine_checker #(
    .N_FIB(N_FIB)
) u_skd_twt_engine_checker (
    .clk             (clk),
    .rst             (rst),
    .s_exchange_valid(s_exchange_valid),
    .s_exchange_ready(s_exchange_ready),
    .s_sample_valid  (s_sample_valid),
    .s_sample_ready  (s_sample_ready),
    .exchange_issue  (exchange_issue_reg),
    .sample_issue    (sample_issue_reg),
    .m_exchange_valid(m_exchange_valid),
    .m_exchange_port (m_exchange_port)
);
