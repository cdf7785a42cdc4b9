// Bound checks of the host interface and the stream.
`include "skd_defines.vh"

module skd_csr_checker #(
    parameter LEVEL_W = 8
) (
    input logic        clk,
    input logic        rst,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [1:0]  s_axil_bresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [1:0]  s_axil_rresp,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic [127:0] m_axis_tdata,
    input logic [`SKD_NUM_UNIT_WIN-1:0] m_reg_req,
    input logic [`SKD_NUM_UNIT_WIN-1:0] m_reg_ack,
    input logic        stream_read_pending,
    input logic        stream_out_ready,
    input logic        stream_push,
    input logic [LEVEL_W-1:0] stream_level,
    input logic [`SKD_IRQ_W-1:0] irq_events,
    input logic [`SKD_IRQ_W-1:0] irq_status,
    input logic        irq
);

  // RESET
  property p_closed_after_reset;
    @(posedge clk) $past(rst) |-> !s_axil_awready && !s_axil_wready && !s_axil_arready;
  endproperty
  a_closed_after_reset : assert property (p_closed_after_reset);

  a_no_response_in_reset : assert property (
    @(posedge clk) rst |=> !s_axil_bvalid && !s_axil_rvalid && !m_axis_tvalid);

  // RESPONSE CHANNELS HOLD UNTIL TAKEN
  a_b_hold : assert property (
    @(posedge clk) disable iff (rst)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));

  a_r_hold : assert property (
    @(posedge clk) disable iff (rst)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp));

  a_stream_hold : assert property (
    @(posedge clk) disable iff (rst)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata));

  // UNIT WINDOWS
  a_req_onehot : assert property (
    @(posedge clk) disable iff (rst) $onehot0(m_reg_req));

  a_req_single_cycle : assert property (
    @(posedge clk) disable iff (rst) |m_reg_req |=> m_reg_req == '0);

  // STREAM OUTPUT STAGE NEVER REFUSES A READ WORD
  a_out_room : assert property (
    @(posedge clk) disable iff (rst) stream_read_pending |-> stream_out_ready);

  // STREAM LEVEL IS EVERY RECORD PUSHED AND NOT YET TRANSFERRED
  logic [LEVEL_W-1:0] stream_waiting;

  always_ff @(posedge clk) begin
    if (rst) begin
      stream_waiting <= '0;
    end else begin
      stream_waiting <= stream_waiting + LEVEL_W'(stream_push) - LEVEL_W'(m_axis_tvalid && m_axis_tready);
    end
  end

  a_stream_level : assert property (
    @(posedge clk) disable iff (rst) stream_level == stream_waiting);

  // INTERRUPT LINE IS LOW IN RESET
  a_irq_reset : assert property (@(posedge clk) rst |=> !irq);

  // INTERRUPT STATUS IS STICKY
  a_irq_set : assert property (
    @(posedge clk) disable iff (rst) |irq_events |=> (irq_status & $past(irq_events)) == $past(irq_events));

endmodule
