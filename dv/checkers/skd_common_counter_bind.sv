// Checker binding for the shared event counter.
bind skd_event_counter skd_event_counter_checker #(
    .WIDTH     (WIDTH),
    .STEP_W    (STEP_W),
    .CLEAR_RULE(CLEAR_RULE)
) u_skd_event_counter_checker (
    .clk  (clk),
    .rst  (rst),
    .clear(clear),
    .step (step),
    .count(count)
);
