// Checker bindings for the GNSS reference.
bind skd_gref skd_gref_checker u_skd_gref_checker (
    .clk           (clk),
    .rst           (rst),
    .active        (active),
    .s_reg_req     (s_reg_req),
    .s_reg_ack     (s_reg_ack),
    .s_ls_rd       (s_ls_rd),
    .s_ls_rdata    (s_ls_rdata),
    .m_ref_valid   (m_ref_valid),
    .program_start (program_start),
    .lock_event    (lock_event),
    .holdover_event(holdover_event),
    .in_push       (in_push),
    .in_ready      (in_ready),
    .busy          (busy_reg),
    .decide_busy   (u_decide.busy_reg),
    .mode          (mode),
    .close_now     (close_now),
    .epoch_tick    (epoch_tick),
    .s_gnss_valid  (s_gnss_valid),
    .lost_event    (lost_event)
);
