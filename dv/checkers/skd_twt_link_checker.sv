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
    input logic        outlier_event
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
  a_falls_with_event :
  assert property (@(posedge clk) disable iff (rst) !link_up && $past(link_up) |-> down_event);
  a_not_both :
  assert property (@(posedge clk) disable iff (rst) !(accepted_event && outlier_event));

endmodule
