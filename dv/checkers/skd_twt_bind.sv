// Checker bindings for the fiber unit.
bind skd_twt skd_twt_checker #(
    .N_FIB(N_FIB)
) u_skd_twt_checker (
    .clk              (clk),
    .rst              (rst),
    .mark_valid       (mark_valid),
    .mark_tag         (mark_tag),
    .mark_time        (mark_time),
    .tx_delay         (tx_delay),
    .decision_exchange(exchange_valid),
    .decision_tag     (exchange_tag),
    .decision_t1      (exchange_t1),
    .m_fib_tx_valid   (m_fib_tx_valid),
    .s_reg_ack        (s_reg_ack),
    .fiber_event      (fiber_event)
);
