// Checker binding for the ensemble. Error-injection tests compile with
// SKD_ENS_WEIGHT_INJECT, which keeps every check except the exact-sum one.
bind skd_ens skd_ens_checker #(
    .N_MEMBERS (N_MEMBERS),
    .WEIGHT_W  (WEIGHT_W),
`ifdef SKD_ENS_WEIGHT_INJECT
    .SUM_ASSERT(0)
`else
    .SUM_ASSERT(1)
`endif
) u_skd_ens_checker (
    .clk(clk),
    .rst(rst),
    .live(live_reg),
    .s_reg_req(s_reg_req),
    .s_reg_ack(s_reg_ack),
    .s_ls_rd(s_ls_rd),
    .s_ls_rdata(s_ls_rdata),
    .check_start(check_start),
    .check_done(check_done),
    .check_error(check_error),
    .weights(weights),
    .inactive(dropped | unavailable),
    .new_drop(new_drop),
    .member_drop(member_drop)
);
