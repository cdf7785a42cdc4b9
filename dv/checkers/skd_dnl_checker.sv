// Bound checker for skd_dnl: record latency, table invariants and host port.
module skd_dnl_checker #(
    parameter N_CH         = 18,
    parameter CODE_W       = 8,
    parameter TABLE_ADDR_W = 13
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    run,
    input logic                    s_stamp_valid,
    input logic [             4:0] s_stamp_channel,
    input logic                    m_fine_valid,
    input logic [      CODE_W-1:0] m_fine_code,
    input logic [            17:0] m_fine_fine,
    input logic                    m_fine_uncal,
    input logic [        N_CH-1:0] fe_cal_sel,
    input logic [        N_CH-1:0] cal_active,
    input logic [        N_CH-1:0] building,
    input logic [        N_CH-1:0] bank,
    input logic                    cal_done,
    input logic                    cal_error,
    input logic                    swap_valid,
    input logic                    sweep_start,
    input logic                    sweep_end,
    input logic                    sweep_build,
    input logic                    table_write,
    input logic [TABLE_ADDR_W-1:0] table_addr,
    input logic [            17:0] table_wdata,
    input logic                    write_push,
    input logic                    write_room,
    input logic                    s_reg_req,
    input logic                    s_reg_ack
);

  localparam logic [17:0] PERIOD_FINE = 18'd136533;
  localparam int LATENCY = 6;
  localparam int ACK_MAX = 16;
  localparam int CODES = 1 << CODE_W;

  // BUILD SHADOW
  logic              in_build;
  logic [17:0]       last_value;
  logic [CODE_W:0]   written;
  logic              request_open;
  logic [4:0]        request_age;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_build     <= 1'b0;
      last_value   <= '0;
      written      <= '0;
      request_open <= 1'b0;
      request_age  <= '0;
    end else begin
      if (sweep_start && sweep_build) begin
        in_build   <= 1'b1;
        last_value <= '0;
        written    <= '0;
      end else if (table_write) begin
        last_value <= table_wdata;
        written    <= written + 1'b1;
      end
      if (sweep_end) begin
        in_build <= 1'b0;
      end
      if (s_reg_req) begin
        request_open <= 1'b1;
        request_age  <= '0;
      end else if (s_reg_ack) begin
        request_open <= 1'b0;
      end else if (request_open) begin
        request_age <= request_age + 1'b1;
      end
    end
  end

  // RECORD PATH
  a_fixed_latency: assert property (
      @(posedge clk) disable iff (rst) s_stamp_valid && run |-> ##LATENCY m_fine_valid);
  a_no_spurious_record: assert property (
      @(posedge clk) disable iff (rst) m_fine_valid |-> $past(s_stamp_valid && run, LATENCY));
  a_stamp_channel: assert property (
      @(posedge clk) disable iff (rst) s_stamp_valid |-> s_stamp_channel < N_CH);
  a_fine_in_period: assert property (
      @(posedge clk) disable iff (rst) m_fine_valid |-> m_fine_fine <= PERIOD_FINE);
  a_uncal_linear: assert property (
      @(posedge clk) disable iff (rst)
      m_fine_valid && m_fine_uncal |-> m_fine_fine == (26'(m_fine_code) * PERIOD_FINE) >> CODE_W);
  a_quiet_in_reset: assert property (
      @(posedge clk) rst |-> !m_fine_valid && !s_reg_ack && !cal_done && !cal_error
      && fe_cal_sel == '0);
  a_quiet_after_reset: assert property (
      @(posedge clk) rst |=> !m_fine_valid && !s_reg_ack && !cal_done && !cal_error
      && fe_cal_sel == '0);

  // CALIBRATION CONTROL
  a_select_while_active: assert property (
      @(posedge clk) disable iff (rst) (fe_cal_sel & ~cal_active) == '0);
  a_select_dropped_for_build: assert property (
      @(posedge clk) disable iff (rst) (fe_cal_sel & building) == '0);
  a_one_build: assert property (@(posedge clk) disable iff (rst) $onehot0(building));
  a_events_exclusive: assert property (@(posedge clk) disable iff (rst) !(cal_done && cal_error));
  // After a one-cycle reset, $past(bank) at e_1 is the bank from before it.
  a_bank_changes_at_end_or_swap: assert property (
      @(posedge clk) disable iff (rst)
      bank != $past(bank) && !$past(rst) |-> $past(sweep_end || swap_valid));

  // BUILT TABLE
  a_table_write_in_build: assert property (
      @(posedge clk) disable iff (rst) table_write |-> in_build);
  a_table_code_order: assert property (
      @(posedge clk) disable iff (rst) table_write |-> table_addr[CODE_W-1:0] == written[CODE_W-1:0]);
  a_table_monotonic: assert property (
      @(posedge clk) disable iff (rst) table_write |-> table_wdata >= last_value);
  a_table_in_period: assert property (
      @(posedge clk) disable iff (rst) table_write |-> table_wdata <= PERIOD_FINE);
  a_table_complete: assert property (
      @(posedge clk) disable iff (rst) sweep_end && in_build |-> written == CODES);
  a_write_queue_room: assert property (
      @(posedge clk) disable iff (rst) write_push |-> write_room);

  // HOST PORT
  a_ack_only_when_open: assert property (
      @(posedge clk) disable iff (rst) s_reg_ack |-> request_open);
  a_no_request_while_open: assert property (
      @(posedge clk) disable iff (rst) s_reg_req |-> !request_open);
  a_ack_deadline: assert property (
      @(posedge clk) disable iff (rst) request_open |-> request_age < ACK_MAX);

endmodule
