// Checker bindings for skd_dnl.
bind skd_dnl skd_dnl_checker #(
    .N_CH        (N_CH),
    .CODE_W      (CODE_W),
    .TABLE_ADDR_W(TABLE_ADDR_W)
) u_skd_dnl_checker (
    .clk            (clk),
    .rst            (rst),
    .run            (run),
    .s_stamp_valid  (s_stamp_valid),
    .s_stamp_channel(s_stamp_channel),
    .m_fine_valid   (m_fine_valid),
    .m_fine_code    (m_fine_code),
    .m_fine_fine    (m_fine_fine),
    .m_fine_uncal   (m_fine_uncal),
    .fe_cal_sel     (fe_cal_sel),
    .cal_active     (cal_active),
    .building       (building),
    .bank           (bank),
    .cal_done       (cal_done),
    .cal_error      (cal_error),
    .swap_valid     (swap_valid),
    .sweep_start    (sweep_start),
    .sweep_end      (sweep_end),
    .sweep_build    (sweep_build),
    .table_write    (build_table_valid && build_table_grant),
    .table_addr     (build_table_addr),
    .table_wdata    (build_table_wdata),
    .write_push     (u_build.write_push),
    .write_room     (u_build.u_write_queue.s_ready),
    .s_reg_req      (s_reg_req),
    .s_reg_ack      (s_reg_ack)
);
