// Checker bindings for the link state of a fiber port.
bind skd_twt_link skd_twt_link_checker u_skd_twt_link_checker (
    .clk           (clk),
    .rst           (rst),
    .enable        (enable),
    .accept        (accept),
    .tag           (s_result_tag),
    .link_up       (link_up),
    .up_event      (up_event),
    .down_event    (down_event),
    .accepted_event(accepted_event),
    .outlier_event (outlier_event),
    .result_tag        (result_tag),
    .result_flags      (result_flags),
    .result_theta      (result_theta),
    .result_d_ms       (result_d_ms),
    .result_rtt        (result_rtt),
    .result_asymmetry  (result_asymmetry),
    .s_result_theta    (s_result_theta),
    .s_result_d_ms     (s_result_d_ms),
    .s_result_rtt      (s_result_rtt),
    .s_result_asymmetry(s_result_asymmetry)
);
