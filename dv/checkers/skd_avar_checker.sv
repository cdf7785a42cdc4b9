// Bound checker for skd_avar: load/store timing, host handshake and scheduler invariants.
module skd_avar_checker #(
    parameter N_TAU = 17
) (
    input logic             clk,
    input logic             rst,
    input logic             live,
    input logic             pending,
    input logic             s_reg_req,
    input logic             s_reg_ack,
    input logic             s_ls_rd,
    input logic [     63:0] s_ls_rdata,
    input logic [N_TAU-1:0] due,
    input logic [N_TAU-1:0] committed,
    input logic             sum_write,
    input logic             ls_pair_ok,
    input logic             sample_write,
    input logic             ls_level_due
);

  logic outstanding;

  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding <= 1'b0;
    end else if (s_reg_ack) begin
      outstanding <= 1'b0;
    end else if (s_reg_req && live) begin
      outstanding <= 1'b1;
    end
  end

  // LOAD/STORE READ DATA
  a_rdata_quiet :
  assert property (@(posedge clk) disable iff (rst) !$past(
      s_ls_rd && live, 2
  ) |-> s_ls_rdata == '0);
  a_rdata_reset :
  assert property (@(posedge clk) rst |=> s_ls_rdata == '0);

  // HOST HANDSHAKE
  a_ack_bound :
  assert property (@(posedge clk) disable iff (rst) s_reg_req && live |-> ##[1:16] s_reg_ack);
  a_ack_requested :
  assert property (@(posedge clk) disable iff (rst) s_reg_ack |-> outstanding);
  a_no_ack_in_reset :
  assert property (@(posedge clk) rst |-> !s_reg_ack);
  a_no_ack_reset :
  assert property (@(posedge clk) rst |=> !s_reg_ack);

  // SCHEDULER
  a_due_prefix :
  assert property (@(posedge clk) disable iff (rst) ((due + 1'b1) & due) == '0);
  a_base_levels_due :
  assert property (@(posedge clk) disable iff (rst) !pending |-> &due[(N_TAU>4?3 : N_TAU-1):0]);
  a_committed_due :
  assert property (@(posedge clk) disable iff (rst) (committed & ~due) == '0);

  // GATED WRITES
  a_sum_write_gated :
  assert property (@(posedge clk) disable iff (rst) sum_write |-> ls_pair_ok);
  a_sample_write_gated :
  assert property (@(posedge clk) disable iff (rst) sample_write |-> ls_level_due);

endmodule
