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
    .ag_busy      (u_ref.r1_valid_reg || u_ref.r2_valid_reg || u_ref.r3_valid_reg || (u_ref.ag_pipe_reg != 0)),
    .ab_busy      (u_bedge.b1_valid_reg || u_bedge.b2_valid_reg || u_bedge.b3_valid_reg || u_bedge.b4_valid_reg || u_bedge.b5_valid_reg || u_bedge.b6_valid_reg || u_bedge.b7_valid_reg || u_bedge.b8_valid_reg || u_bedge.b9_valid_reg || u_bedge.b10_valid_reg || u_bedge.b11_valid_reg || (u_bedge.b12_valid_reg != 0)),
    .residue(u_bedge.residue_reg),
    .m_reading_valid(m_reading_valid)
);
