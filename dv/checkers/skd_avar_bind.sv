// Checker binding for the Allan estimator.
bind skd_avar skd_avar_checker #(
    .N_TAU(N_TAU)
) u_skd_avar_checker (
    .clk(clk),
    .rst(rst),
    .live(live_reg),
    .pending(u_sched.pending_reg),
    .s_reg_req(s_reg_req),
    .s_reg_ack(s_reg_ack),
    .s_ls_rd(s_ls_rd),
    .s_ls_rdata(s_ls_rdata),
    .due(due),
    .committed(committed),
    .sum_write(sum_write),
    .ls_pair_ok(ls_pair_ok),
    .sample_write(sample_write),
    .ls_level_due(ls_level_due)
);
