// Binds the host interface checker.
bind skd_csr skd_csr_checker #(
    .LEVEL_W(STREAM_ADDR_W + 2)
) u_skd_csr_checker (
    .clk                (clk),
    .rst                (rst),
    .s_axil_awvalid     (s_axil_awvalid),
    .s_axil_awready     (s_axil_awready),
    .s_axil_wvalid      (s_axil_wvalid),
    .s_axil_wready      (s_axil_wready),
    .s_axil_arvalid     (s_axil_arvalid),
    .s_axil_arready     (s_axil_arready),
    .s_axil_bvalid      (s_axil_bvalid),
    .s_axil_bready      (s_axil_bready),
    .s_axil_bresp       (s_axil_bresp),
    .s_axil_rvalid      (s_axil_rvalid),
    .s_axil_rready      (s_axil_rready),
    .s_axil_rdata       (s_axil_rdata),
    .s_axil_rresp       (s_axil_rresp),
    .m_axis_tvalid      (m_axis_tvalid),
    .m_axis_tready      (m_axis_tready),
    .m_axis_tdata       (m_axis_tdata),
    .m_reg_req          (m_reg_req),
    .m_reg_ack          (m_reg_ack),
    .stream_read_pending(u_stream.read_pending_reg),
    .stream_out_ready   (u_stream.out_s_ready),
    .stream_push        (u_stream.push),
    .stream_level       (u_stream.level),
    .irq_events         (irq_events),
    .irq_status         (irq_status_reg),
    .irq                (irq)
);
