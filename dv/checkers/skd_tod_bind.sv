// Checker binding for skd_tod.
bind skd_tod skd_tod_checker #(
    .N_OUT(N_OUT),
    .N_FIB(N_FIB)
) u_skd_tod_checker (
    .clk             (clk),
    .rst             (rst),
    .tod_time        (tod_time),
    .coarse_count    (coarse_count),
    .epoch_tick      (epoch_tick),
    .interval_us     (interval_us),
    .interval_next_us(interval_next_us),
    .interval_changed(interval_changed),
    .inc_selected    (u_counter.inc_reg),
    .inc_base        (u_inc.inc_base),
    .bound           (bound_active_reg),
    .s_reg_req       (s_reg_req),
    .s_reg_ack       (s_reg_ack),
    .s_reg_err       (s_reg_err),
    .s_ls_rd         (s_ls_rd),
    .s_ls_rdata      (s_ls_rdata),
    .pps_pulse       (pps_pulse),
    .step_done       (step_done),
    .tod_generation  (tod_generation),
    .slew_edge       (u_counter.slew_edge_reg),
    .fib_mark_pulse  (fib_mark_pulse),
    .mark_valid      (mark_valid),
    .mark_tag        (mark_tag)
);
