// Bound checker for skd_twt_cal: part queue room, one sample at a time and single-cycle events.
module skd_twt_cal_checker (
    input logic       clk,
    input logic       rst,
    input logic       part_overflow,
    input logic       m_sample_valid,
    input logic       m_sample_ready,
    input logic       s_sample_valid,
    input logic [3:0] state,
    input logic       done_event,
    input logic       restart_event,
    input logic       calibrated,
    input logic       sum_phase
);

  localparam logic [3:0] STATE_IDLE = 4'd0;
  localparam logic [3:0] STATE_ENGINE = 4'd1;

  a_part_room :
  assert property (@(posedge clk) disable iff (rst) !part_overflow);
  a_taken_when_offered :
  assert property (@(posedge clk) disable iff (rst) m_sample_ready |-> m_sample_valid);
  a_offered_when_idle :
  assert property (@(posedge clk) disable iff (rst) m_sample_valid |-> state == STATE_IDLE);
  a_result_expected :
  assert property (@(posedge clk) disable iff (rst) s_sample_valid |-> state == STATE_ENGINE);
  a_done_calibrated :
  assert property (@(posedge clk) disable iff (rst) done_event |-> calibrated && !sum_phase);
  a_restart_sums :
  assert property (@(posedge clk) disable iff (rst) restart_event |-> sum_phase);
  a_calibrated_stays :
  assert property (@(posedge clk) disable iff (rst) calibrated |=> calibrated);

endmodule
