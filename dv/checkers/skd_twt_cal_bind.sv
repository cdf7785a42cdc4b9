// Checker bindings for the calibration of a fiber port.
bind skd_twt_cal skd_twt_cal_checker u_skd_twt_cal_checker (
    .clk           (clk),
    .rst           (rst),
    .part_overflow (part_overflow),
    .m_sample_valid(m_sample_valid),
    .m_sample_ready(m_sample_ready),
    .s_sample_valid(s_sample_valid),
    .state         (state_reg),
    .done_event    (done_event),
    .restart_event (restart_event),
    .calibrated    (calibrated),
    .sum_phase     (sum_phase)
);

bind skd_twt_cal_parts skd_twt_cal_parts_checker #(
    .PART_W(PART_W)
) u_skd_twt_cal_parts_checker (
    .clk  (clk),
    .rst  (rst),
    .level(level_reg),
    .head (head_reg),
    .entry(queue_reg[read_ptr_reg])
);
