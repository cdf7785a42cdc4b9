// Bound checker for skd_alu_mul: fixed latency and clean results.
module skd_alu_mul_checker (
    input logic        clk,
    input logic        rst,
    input logic        issue,
    input logic        result_valid,
    input logic [63:0] result,
    input logic        clamped
);

  localparam LATENCY = 3;

  // RESET
  a_quiet_after_reset :
  assert property (@(posedge clk) rst |=> !result_valid && !clamped);

  // LATENCY
  a_result_follows_issue :
  assert property (@(posedge clk) disable iff (rst) issue |-> ##LATENCY result_valid);
  a_result_only_after_issue :
  assert property (@(posedge clk) disable iff (rst) result_valid |-> $past(
      issue, LATENCY
  ));

  // RESULTS
  a_clamp_with_result :
  assert property (@(posedge clk) disable iff (rst) clamped |-> result_valid);
  a_result_known :
  assert property (@(posedge clk) disable iff (rst) result_valid |-> !$isunknown(result));

endmodule
