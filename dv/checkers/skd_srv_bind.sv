// Checker bindings of skd_srv.
bind skd_srv skd_srv_checker u_skd_srv_checker (
    .clk            (clk),
    .rst            (rst),
    .epoch_tick     (epoch_tick),
    .s_ls_rd        (s_ls_rd),
    .s_ls_addr      (s_ls_addr),
    .s_ls_rdata     (s_ls_rdata),
    .loop_step_valid(loop_step_valid),
    .loop_slew_valid(loop_slew_valid),
    .dac_sclk       (dac_sclk),
    .dac_cs_n       (dac_cs_n),
    .dac_limit      (dac_limit),
    .spi_start      (spi_start),
    .s_reg_req      (s_reg_req),
    .s_reg_ack      (s_reg_ack)
);
