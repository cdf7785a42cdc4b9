// Bound checker for skd_twt_link: the link comes up only on two accepted exchanges in a row.
module skd_twt_link_checker (
    input logic        clk,
    input logic        rst,
    input logic        enable,
    input logic        accept,
    input logic [15:0] tag,
    input logic        link_up,
    input logic        up_event,
    input logic        down_event,
    input logic        accepted_event,
    input logic        outlier_event,
    input logic [15:0] result_tag,
    input logic [ 2:0] result_flags,
    input logic [63:0] result_theta,
    input logic [63:0] result_d_ms,
    input logic [63:0] result_rtt,
    input logic [63:0] result_asymmetry,
    input logic [63:0] s_result_theta,
    input logic [63:0] s_result_d_ms,
    input logic [63:0] s_result_rtt,
    input logic [63:0] s_result_asymmetry
);

  // The last accepted exchange, seen from outside the link state.
  logic        seen;
  logic [15:0] seen_tag;

  always_ff @(posedge clk) begin
    if (rst || !enable || down_event) begin
      seen <= 1'b0;
    end else if (accept) begin
      seen <= 1'b1;
      seen_tag <= tag;
    end
  end

  a_up_on_two :
  assert property (@(posedge clk) disable iff (rst)
      link_up && !$past(link_up) |-> $past(accept) && $past(seen) && $past(tag) == $past(seen_tag) + 16'd1);
  a_up_event :
  assert property (@(posedge clk) disable iff (rst) up_event |-> link_up && !$past(link_up));
  a_down_event :
  assert property (@(posedge clk) disable iff (rst) down_event |-> !link_up && $past(link_up));
  a_rises_with_event :
  assert property (@(posedge clk) disable iff (rst) link_up && !$past(link_up) |-> up_event);
  // A one-cycle reset leaves the level from before it in $past at e_1, and
  // the link falls with the reset without an event.
  a_falls_with_event :
  assert property (@(posedge clk) disable iff (rst)
      !link_up && $past(link_up) && !$past(rst) |-> down_event);
  // LAST RESULT
  // The set is written whole in the cycle after an accepted exchange and
  // holds in every other cycle.
  logic [271:0] result_set;
  assign result_set = {result_tag, result_theta, result_d_ms, result_rtt, result_asymmetry};

  a_result_written_whole :
  assert property (@(posedge clk) disable iff (rst)
      accept |=> result_tag == $past(tag) && result_theta == $past(s_result_theta) &&
          result_d_ms == $past(s_result_d_ms) && result_rtt == $past(s_result_rtt) &&
          result_asymmetry == $past(s_result_asymmetry));
  a_result_held :
  assert property (@(posedge clk) disable iff (rst)
      !accept |=> $stable(result_set) && $stable(result_flags));

  a_not_both :
  assert property (@(posedge clk) disable iff (rst) !(accepted_event && outlier_event));

endmodule
