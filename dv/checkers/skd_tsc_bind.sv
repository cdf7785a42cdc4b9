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
    .accept_code    (u_capture.in_code_reg),
    .accept_cal     (u_capture.in_cal_reg),
    .accept_coarse  (u_capture.in_coarse_reg),
    .group_overflow (group_overflow),
    .group_tail_full(u_capture.u_group_fifo.tail_refused),
    .group_level    (8'(u_capture.group_level)),
    .flight_overflow(flight_overflow),
    .emit_valid     (emit_valid),
    .hist_rd_en     (hist_rd_en),
    .hist_coarse    (u_merge.head_coarse_reg),
    .stamp_valid    (m_stamp_valid),
    .stamp_channel  (m_stamp_channel),
    .stamp_code     (m_stamp_code),
    .stamp_cal      (m_stamp_cal),
    .stamp_coarse   (m_stamp_coarse),
    .watermark      (watermark),
    .arrive         (arrive_reg),
    .arrive_key     (arrive_key_reg),
    .place          (place_reg),
    .place_key      (place_key_reg),
    .late           (late_reg),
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
    .GEN_W   (GEN_W),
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
    .m_sample     (m_sample),
    .head_due_reg (head_due_reg)
);

bind skd_tsc_buffer skd_tsc_slots_checker #(
    .SLOTS  (SLOTS),
    .SLOT_W (SLOT_W),
    .LEVEL_W($clog2(DEPTH + 1))
) u_skd_tsc_slots_checker (
    .clk          (clk),
    .rst          (rst),
    .alloc        (write),
    .alloc_slot   (alloc_slot),
    .free         (read),
    .free_slot    (release_slot),
    .fresh_left   (u_slots.fresh_left),
    .list_valid   (u_slots.list_valid),
    .list_ready   (u_slots.list_ready),
    .level        (level),
    .release_valid(release_valid)
);
