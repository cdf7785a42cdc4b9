// Bound checker for skd_gref.
module skd_gref_checker (
    input logic        clk,
    input logic        rst,
    input logic        active,
    input logic        s_reg_req,
    input logic        s_reg_ack,
    input logic        s_ls_rd,
    input logic [63:0] s_ls_rdata,
    input logic        m_ref_valid,
    input logic        program_start,
    input logic        lock_event,
    input logic        holdover_event,
    input logic        in_push,
    input logic        in_ready,
    input logic        busy,
    input logic        decide_busy,
    input logic [ 1:0] mode,
    input logic        close_now,
    input logic        epoch_tick
);

  // RESET
  a_quiet_in_reset :
  assert property (
        @(posedge clk) rst |-> !m_ref_valid && !program_start && !s_reg_ack && !lock_event && !holdover_event);

  // HOST AND LOAD/STORE PORTS
  a_ack_after_two :
  assert property (@(posedge clk) disable iff (rst) active && s_reg_req |-> ##2 s_reg_ack);
  a_no_ack_unasked :
  assert property (@(posedge clk) disable iff (rst) s_reg_ack |-> $past(active && s_reg_req, 2));
  a_ls_zero_when_idle :
  assert property (@(posedge clk) disable iff (rst) !$past(s_ls_rd, 2) |-> s_ls_rdata == 64'd0);

  // PULSES
  a_ref_one_cycle :
  assert property (@(posedge clk) disable iff (rst) m_ref_valid |=> !m_ref_valid);
  a_start_one_cycle :
  assert property (@(posedge clk) disable iff (rst) program_start |=> !program_start);
  a_events_apart :
  assert property (@(posedge clk) disable iff (rst) !(lock_event && holdover_event));

  // QUEUE AND DECISION
  // The close marker always finds room, and every decision is finished
  // before the program that reads it starts.
  a_queue_room :
  assert property (@(posedge clk) disable iff (rst) in_push |-> in_ready);
  a_decided_before_start :
  assert property (@(posedge clk) disable iff (rst) program_start |-> !busy && !decide_busy);
  a_close_not_busy :
  assert property (@(posedge clk) disable iff (rst) close_now |-> !busy);
  a_mode_legal :
  assert property (@(posedge clk) disable iff (rst) mode != 2'd3);

endmodule
