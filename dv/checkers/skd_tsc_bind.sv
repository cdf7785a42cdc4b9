// Checker bindings for skd_tsc.
bind skd_tsc skd_tsc_checker #(
    .N_CH(N_IN + 2)
) u_skd_tsc_checker (
    .clk            (clk),
    .rst            (rst),
    .coarse_count   (coarse_count),
    .accepted       (u_capture.accepted),
    .code_valid     (u_capture.code_valid),
    .code_pop       (code_pop),
    .group_overflow (group_overflow),
    .flight_overflow(flight_overflow),
    .emit_valid     (emit_valid),
    .hist_rd_en     (hist_rd_en),
    .hist_coarse    (u_merge.head_coarse_reg),
    .stamp_valid    (m_stamp_valid),
    .stamp_channel  (m_stamp_channel),
    .stamp_coarse   (m_stamp_coarse),
    .watermark      (watermark),
    .route_valid    (u_route.cmp_valid_reg),
    .route_sample   (u_route.cmp_sample_reg),
    .route_decision (u_route.cmp_decision_reg),
    .to_rec         (u_route.to_rec),
    .to_hit         (u_route.to_hit),
    .to_gnss        (u_route.to_gnss),
    .to_bedge       (u_route.to_bedge),
    .to_discard     (u_route.to_discard),
    .bedge_valid    (m_bedge_valid),
    .epoch_tick     (epoch_tick),
    .reg_req        (s_reg_req),
    .reg_settled    (u_regs.settled_reg),
    .reg_ack        (s_reg_ack),
    .reg_err        (s_reg_err),
    .reg_rdata      (s_reg_rdata)
);

bind skd_tsc_reorder skd_tsc_reorder_checker #(
    .DEPTH   (DEPTH),
    .KEY_W   (KEY_W),
    .CELL_W  (CELL_W),
    .LEVEL_W (LEVEL_W),
    .GATE_BIT(GATE_BIT)
) u_skd_tsc_reorder_checker (
    .clk          (clk),
    .rst          (rst),
    .s_valid      (s_valid),
    .s_key        (s_key),
    .watermark    (watermark),
    .valid_reg    (valid_reg),
    .cells        (cells),
    .level_reg    (level_reg),
    .tag_count_reg(tag_count_reg),
    .pop          (pop),
    .forced_pop   (forced_pop),
    .head_gate    (head_gate),
    .decide       (decide),
    .done_reg     (done_reg),
    .gate_active  (gate_active),
    .m_valid      (m_valid),
    .m_key        (m_key),
    .m_sample     (m_sample)
);
