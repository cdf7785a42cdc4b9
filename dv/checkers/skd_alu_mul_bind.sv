// Checker binding of skd_alu_mul, for its own unit runs.
bind skd_alu_mul skd_alu_mul_checker u_skd_alu_mul_checker (
    .clk         (clk),
    .rst         (rst),
    .issue       (issue),
    .result_valid(result_valid),
    .result      (result),
    .clamped     (clamped)
);
