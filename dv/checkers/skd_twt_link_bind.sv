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
    .outlier_event (outlier_event)
);
