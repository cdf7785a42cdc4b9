// Checker binding for the loopback unit.
bind skd_lbk skd_lbk_checker #(
    .N_IN(N_IN),
    .N_CH(N_CH)
) u_skd_lbk_checker (
    .clk             (clk),
    .rst             (rst),
    .accept          (accept),
    .open            (open),
    .s_fine_valid    (s_fine_valid),
    .m_corr_valid    (m_corr_valid),
    .m_corr_gate     (m_corr_gate),
    .m_corr_cal      (m_corr_cal),
    .m_corr_channel  (m_corr_channel),
    .m_corr_time     (m_corr_time),
    .m_corr_latency  (m_corr_latency),
    .m_corr_lat_range(m_corr_lat_range),
    .lat_max         (lat_max),
    .gate_active     (gate_active),
    .gate_end_time   (gate_end_time),
    .s_decision_valid(s_decision_valid),
    .lbk_pulse       (lbk_pulse),
    .lbk_fine        (lbk_fine),
    .lbk_sel         (lbk_sel),
    .guard           (guard),
    .s_reg_req       (s_reg_req),
    .s_reg_ack       (s_reg_ack),
    .s_reg_err       (s_reg_err),
    .s_reg_rdata     (s_reg_rdata)
);
