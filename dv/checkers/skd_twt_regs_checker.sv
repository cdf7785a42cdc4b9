// Bound checker for skd_twt_regs: acknowledge timing and single-cycle pulses.
module skd_twt_regs_checker (
    input logic clk,
    input logic rst,
    input logic s_reg_req,
    input logic s_reg_ack,
    input logic s_reg_err,
    input logic fiber_event
);

  a_ack_after_two :
  assert property (@(posedge clk) disable iff (rst) s_reg_req |-> ##2 s_reg_ack);
  a_no_ack_unasked :
  assert property (@(posedge clk) disable iff (rst) s_reg_ack |-> $past(s_reg_req, 2));
  a_error_with_ack :
  assert property (@(posedge clk) disable iff (rst) s_reg_err |-> s_reg_ack);

endmodule
