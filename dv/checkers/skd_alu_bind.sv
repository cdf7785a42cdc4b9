// Checker bindings of skd_alu.
`ifndef SKD_ALU_RUN_BOUND
`define SKD_ALU_RUN_BOUND 3000
`endif

bind skd_alu skd_alu_checker #(
    .RUN_BOUND(`SKD_ALU_RUN_BOUND)
) u_skd_alu_checker (
    .clk          (clk),
    .rst          (rst),
    .program_start(program_start),
    .run          (run_reg),
    .run_done     (run_done),
    .after_reset  (after_reset_reg),
    .m_ls_rd      (m_ls_rd),
    .m_ls_wr      (m_ls_wr),
    .saturation   (saturation),
    .overrun      (overrun),
    .s_reg_req    (s_reg_req),
    .s_reg_ack    (s_reg_ack),
    .issue_call   (issue && (op == 7'd3)),
    .issue_ret    (issue && (op == 7'd4)),
    .stack_ptr    (stack_ptr_reg),
    .write_a_en   (exec_write_en),
    .write_a_addr (exec_write_addr),
    .write_l_en   (late_write_en),
    .write_l_addr (late_write_addr),
    .e1_a         (e1_a_reg),
    .e1_a_zero    (e1_a_zero_reg)
);
