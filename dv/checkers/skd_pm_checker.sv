// Bound checker for skd_pm.
module skd_pm_checker (
    input logic        clk,
    input logic        rst,
    input logic        active,
    input logic        s_reg_req,
    input logic        s_reg_ack,
    input logic        s_ls_rd,
    input logic [63:0] s_ls_rdata,
    input logic        program_start,
    input logic        ag_busy,
    input logic        ab_busy,
    input logic [ 5:0] residue,
    input logic        m_reading_valid
);

  // HOST AND LOAD/STORE PORTS
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !s_reg_ack);
  a_ack_after_two :
  assert property (@(posedge clk) disable iff (rst) active && s_reg_req |-> ##2 s_reg_ack);
  a_no_ack_unasked :
  assert property (@(posedge clk) disable iff (rst) s_reg_ack |-> $past(active && s_reg_req, 2));
  a_ls_zero_when_idle :
  assert property (@(posedge clk) disable iff (rst) !$past(s_ls_rd, 2) |-> s_ls_rdata == 64'd0);

  // MEASUREMENTS
  // Nothing is still in flight when the set of an epoch is frozen.
  a_frozen_complete :
  assert property (@(posedge clk) disable iff (rst) program_start |-> !ag_busy && !ab_busy);
  // READING
  // A reading is handed over only in the cycle after a program start, so
  // an epoch gives at most one.
  a_reading_after_start :
  assert property (@(posedge clk) disable iff (rst) m_reading_valid |-> $past(active && program_start));
  a_reading_quiet_in_reset :
  assert property (@(posedge clk) rst |=> !m_reading_valid);

  a_residue_range :
  assert property (@(posedge clk) disable iff (rst) residue < 6'd48);

endmodule
