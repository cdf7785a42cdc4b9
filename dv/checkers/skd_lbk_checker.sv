// Bound checker for skd_lbk: injection, gate, record path and register handshake.
module skd_lbk_checker #(
    parameter N_IN = 16,
    parameter N_CH = 18
) (
    input logic            clk,
    input logic            rst,
    input logic            accept,
    input logic            open,
    input logic            s_fine_valid,
    input logic            m_corr_valid,
    input logic            m_corr_gate,
    input logic            m_corr_cal,
    input logic [     4:0] m_corr_channel,
    input logic [    93:0] m_corr_time,
    input logic [    23:0] m_corr_latency,
    input logic            m_corr_lat_range,
    input logic [    23:0] lat_max,
    input logic            gate_active,
    input logic [    93:0] gate_end_time,
    input logic            s_decision_valid,
    input logic            lbk_pulse,
    input logic [     7:0] lbk_fine,
    input logic [N_CH-1:0] lbk_sel,
    input logic [    15:0] guard,
    input logic            s_reg_req,
    input logic            s_reg_ack,
    input logic            s_reg_err,
    input logic [    31:0] s_reg_rdata
);

  localparam logic [23:0] LAT_SPAN = 24'd2184528;
  localparam logic [24:0] RISE_SLACK = 25'd546132;
  localparam int RISE_HOLD = 4 * N_CH + 50;
  localparam int CH_B = N_IN + 1;

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !m_corr_valid && !s_reg_ack);

  // The pulse outputs are registers, so a pulse decided just before reset
  // still shows in its first cycle.
  a_pulse_quiet_after_reset :
  assert property (@(posedge clk) rst |=> !lbk_pulse && lbk_sel == '0 && lbk_fine == '0);

  // INJECTION
  a_select_onehot :
  assert property (@(posedge clk) disable iff (rst) lbk_pulse |-> $onehot(lbk_sel));
  a_select_idle :
  assert property (@(posedge clk) disable iff (rst) !lbk_pulse |-> lbk_sel == '0 && lbk_fine == '0);
  a_one_open :
  assert property (@(posedge clk) disable iff (rst) lbk_pulse |-> !$past(open));
  a_pulse_opens :
  assert property (@(posedge clk) disable iff (rst) lbk_pulse |-> open);

  // GUARD AFTER LIVE RECORDS
  // A live record that leaves in cycle r, with G in force, bars pulses of its
  // channel from r+2 to r+1+G. Each channel keeps the first cycle clear of
  // every bar so far. A record is added one cycle late, because a record in
  // p-1 does not move a pulse in p.
  longint unsigned       cycle;
  longint unsigned       guard_clear  [N_CH];
  logic                  live_seen;
  logic            [4:0] live_channel;
  longint unsigned       live_clear;
  logic                  guard_hit;

  always_ff @(posedge clk) begin
    if (rst) begin
      cycle     <= 0;
      live_seen <= 1'b0;
      for (int ch = 0; ch < N_CH; ch++) guard_clear[ch] <= 0;
    end else begin
      cycle        <= cycle + 1;
      live_seen    <= m_corr_valid && !m_corr_gate && !m_corr_cal && m_corr_channel < N_CH;
      live_channel <= m_corr_channel;
      live_clear   <= cycle + 2 + guard;
      if (live_seen && live_clear > guard_clear[live_channel]) begin
        guard_clear[live_channel] <= live_clear;
      end
    end
  end

  always_comb begin
    guard_hit = 1'b0;
    for (int ch = 0; ch < N_CH; ch++) begin
      if (ch != CH_B && lbk_sel[ch] && cycle < guard_clear[ch]) guard_hit = 1'b1;
    end
  end

  a_pulse_clear_of_guard :
  assert property (@(posedge clk) disable iff (rst) lbk_pulse |-> !guard_hit);

  // GATE
  a_gate_only_open :
  assert property (@(posedge clk) disable iff (rst) gate_active |-> open);
  a_gate_end_stable :
  assert property (@(posedge clk) disable iff (rst) gate_active && $past(
      gate_active
  ) |-> $stable(
      gate_end_time
  ));

  // Order of two times whose seconds wrap modulo 2^48, read within half
  // the wrap: the seconds as a signed 48-bit difference, then the rest.
  function automatic logic at_or_before(logic [93:0] earlier, logic [93:0] later);
    logic [47:0] seconds;
    seconds = later[93:46] - earlier[93:46];
    return seconds == 48'd0 ? earlier[45:0] <= later[45:0] : !seconds[47];
  endfunction

  a_tag_before_end :
  assert property (
        @(posedge clk) disable iff (rst) m_corr_gate |-> m_corr_valid && at_or_before(
      m_corr_time, gate_end_time
  ));
  a_decision_while_open :
  assert property (@(posedge clk) disable iff (rst) s_decision_valid && accept |-> open);

  // RECORD PATH
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (rst) s_fine_valid && accept |-> ##6 m_corr_valid);
  a_no_extra_record :
  assert property (@(posedge clk) disable iff (rst) m_corr_valid |-> $past(
      s_fine_valid && accept, 6
  ));
  a_latency_span :
  assert property (@(posedge clk) disable iff (rst) m_corr_valid |-> m_corr_latency <= LAT_SPAN);
  a_latency_flag :
  assert property (
        @(posedge clk) disable iff (rst)
        m_corr_valid && m_corr_latency != LAT_SPAN && m_corr_latency != '0 |-> !m_corr_lat_range);
  a_lat_max_bound :
  assert property (@(posedge clk) disable iff (rst) m_corr_valid |-> m_corr_latency <= lat_max);

  // RISES HELD FOR THE WATERMARK
  // A record leaving in cycle o carries at most the smallest lat_max of the
  // cycles o - RISE_HOLD + 1 to o - 2, plus the slack of the bound's margin.
  logic [23:0] lat_max_history[RISE_HOLD];
  int          history_fill;
  logic [23:0] hold_lat_max;

  always_ff @(posedge clk) begin
    if (rst) begin
      history_fill <= 0;
    end else if (history_fill < RISE_HOLD) begin
      history_fill <= history_fill + 1;
    end
    lat_max_history[0] <= lat_max;
    for (int age = 1; age < RISE_HOLD; age++) begin
      lat_max_history[age] <= lat_max_history[age-1];
    end
  end

  always_comb begin
    hold_lat_max = lat_max_history[1];
    for (int age = 2; age < RISE_HOLD - 1; age++) begin
      if (lat_max_history[age] < hold_lat_max) hold_lat_max = lat_max_history[age];
    end
  end

  a_rise_held :
  assert property (
      @(posedge clk) disable iff (rst)
      m_corr_valid && history_fill == RISE_HOLD
      |-> {1'b0, m_corr_latency} <= {1'b0, hold_lat_max} + RISE_SLACK);

  // HOST REGISTERS
  a_ack_two_cycles :
  assert property (@(posedge clk) disable iff (rst) s_reg_req && accept |-> ##2 s_reg_ack);
  a_ack_has_request :
  assert property (@(posedge clk) disable iff (rst) s_reg_ack |-> $past(s_reg_req && accept, 2));
  a_idle_data :
  assert property (@(posedge clk) disable iff (rst) !s_reg_ack |-> !s_reg_err && s_reg_rdata == '0);

endmodule
