// Checker bindings for phase measurement.
bind skd_pm skd_pm_checker u_skd_pm_checker (
    .clk(clk),
    .rst(rst),
    .active(active),
    .s_reg_req(s_reg_req),
    .s_reg_ack(s_reg_ack),
    .s_ls_rd(s_ls_rd),
    .s_ls_rdata(s_ls_rdata),
    .program_start(program_start),
    .ag_busy(r1_valid_reg || r2_valid_reg || r3_valid_reg || (ag_pipe_reg != 0)),
    .ab_busy      (b1_valid_reg || b2_valid_reg || b3_valid_reg || b4_valid_reg || b5_valid_reg || b6_valid_reg || b7_valid_reg || b8_valid_reg || b9_valid_reg || b10_valid_reg || b11_valid_reg || (b12_valid_reg != 0)),
    .residue(residue_reg)
);
