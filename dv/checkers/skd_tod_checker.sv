// Bound checker for skd_tod: monotonic time, slew bound, step spacing and bus rules.
module skd_tod_checker #(
    parameter N_OUT = 8
) (
    input logic             clk,
    input logic             rst,
    input logic [     93:0] tod_time,
    input logic [     31:0] coarse_count,
    input logic             epoch_tick,
    input logic [     51:0] inc_selected,
    input logic [     51:0] inc_base,
    input logic [     47:0] bound,
    input logic             s_reg_req,
    input logic             s_reg_ack,
    input logic             s_reg_err,
    input logic             s_ls_rd,
    input logic [     63:0] s_ls_rdata,
    input logic [N_OUT-1:0] pps_pulse,
    input logic             step_done
);

  // Increments in units of 2^-48/12 ns, 2 ns included
  localparam longint unsigned TWO_NS_UNITS = 64'd2 * 64'd12 * (64'd1 << 48);
  localparam int STEP_SPACING = 1024;

  logic [63:0] inc_units;
  logic [63:0] base_units;
  logic [51:0] inc_base_used;
  logic [63:0] deviation;
  logic        after_reset;
  logic [ 3:0] ls_rd_history;
  logic [ 4:0] open_requests;
  logic        step_seen;
  logic [10:0] since_step;  // saturates at STEP_SPACING

  assign inc_units  = TWO_NS_UNITS + 64'd12 * inc_selected[47:0] + inc_selected[51:48];
  assign base_units = TWO_NS_UNITS + 64'd12 * inc_base_used[47:0] + inc_base_used[51:48];
  assign deviation  = (inc_units > base_units) ? inc_units - base_units : base_units - inc_units;

  // The selected increment was picked from the values of the cycle before.
  always_ff @(posedge clk) begin
    inc_base_used <= inc_base;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      after_reset   <= 1'b0;
      ls_rd_history <= '0;
      open_requests <= '0;
      step_seen     <= 1'b0;
      since_step    <= '0;
    end else begin
      after_reset   <= 1'b1;
      ls_rd_history <= {ls_rd_history[2:0], s_ls_rd};
      open_requests <= open_requests + 5'(s_reg_req) - 5'(s_reg_ack);
      if (step_done) begin
        step_seen  <= 1'b1;
        since_step <= 11'd1;
      end else if (since_step < 11'(STEP_SPACING)) begin
        since_step <= since_step + 11'd1;
      end
    end
  end

  // TIME
  a_time_advances :
  assert property (@(posedge clk) disable iff (rst) after_reset |-> tod_time > $past(tod_time));
  a_coarse_counts :
  assert property (@(posedge clk) disable iff (rst) after_reset |-> coarse_count == $past(
      coarse_count
  ) + 32'd1);
  a_time_zero_after_reset :
  assert property (@(posedge clk) $fell(rst) |-> tod_time == '0 && coarse_count == '0);

  // SLEW BOUND
  a_slew_bound :
  assert property (@(posedge clk) disable iff (rst) deviation <= {16'd0, bound});
  a_digit_range :
  assert property (@(posedge clk) disable iff (rst) inc_selected[51:48] < 4'd12);

  // REGISTER BUS
  a_ack_answers_request :
  assert property (@(posedge clk) disable iff (rst) s_reg_ack |-> open_requests != 5'd0);
  a_err_with_ack :
  assert property (@(posedge clk) disable iff (rst) s_reg_err |-> s_reg_ack);
  a_no_ack_in_reset :
  assert property (@(posedge clk) rst |-> !s_reg_ack);
  a_no_ack_after_reset :
  assert property (@(posedge clk) rst |=> !s_reg_ack);

  // STEP SPACING
  a_step_spacing :
  assert property (@(posedge clk) disable iff (rst) step_done && step_seen |->
      since_step >= 11'(STEP_SPACING));

  // LOAD/STORE READ DATA ONLY TWO CYCLES AFTER A READ
  a_ls_quiet :
  assert property (@(posedge clk) disable iff (rst) !ls_rd_history[1] |-> s_ls_rdata == '0);

  // NO PULSE IN RESET
  a_no_pulse_in_reset :
  assert property (@(posedge clk) rst |-> pps_pulse == '0);
  a_no_pulse_after_reset :
  assert property (@(posedge clk) rst |=> pps_pulse == '0);

endmodule
