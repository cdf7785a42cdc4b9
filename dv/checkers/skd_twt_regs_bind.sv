// Checker bindings for the fiber unit's registers.
bind skd_twt_regs skd_twt_regs_checker u_skd_twt_regs_checker (
    .clk        (clk),
    .rst        (rst),
    .s_reg_req  (s_reg_req),
    .s_reg_ack  (s_reg_ack),
    .s_reg_err  (s_reg_err),
    .fiber_event(fiber_event)
);

bind skd_twt_unpaired_counter skd_event_counter_checker #(
    .WIDTH     (WIDTH),
    .STEP_W    (STEP_W),
    .CLEAR_RULE("COUNT_AFTER_CLEAR")
) u_skd_event_counter_checker (
    .clk  (clk),
    .rst  (rst),
    .clear(clear),
    .step (step),
    .count(count)
);
