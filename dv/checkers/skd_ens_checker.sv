// Bound checker for skd_ens: load/store timing, host handshake and the weight sum.
module skd_ens_checker #(
    parameter N_MEMBERS  = 2,
    parameter WEIGHT_W   = 31,
    parameter SUM_ASSERT = 1
) (
    input logic                          clk,
    input logic                          rst,
    input logic                          live,
    input logic                          s_reg_req,
    input logic                          s_reg_ack,
    input logic                          s_ls_rd,
    input logic [                  63:0] s_ls_rdata,
    input logic                          check_start,
    input logic                          check_done,
    input logic                          check_error,
    input logic [N_MEMBERS*WEIGHT_W-1:0] weights,
    input logic [         N_MEMBERS-1:0] inactive,
    input logic [         N_MEMBERS-1:0] new_drop,
    input logic                          member_drop
);

  localparam logic [31:0] WEIGHT_ONE = 32'h4000_0000;

  logic outstanding;
  logic expect_error;
  logic [31:0] total;
  logic stray;

  always_comb begin
    total = '0;
    stray = 1'b0;
    for (int j = 0; j < N_MEMBERS; j++) begin
      total = total + 32'(weights[WEIGHT_W*j+:WEIGHT_W]);
      stray = stray | (inactive[j] && weights[WEIGHT_W*j+:WEIGHT_W] != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding  <= 1'b0;
      expect_error <= 1'b0;
    end else begin
      if (s_reg_ack) begin
        outstanding <= 1'b0;
      end else if (s_reg_req && live) begin
        outstanding <= 1'b1;
      end
      if (check_start) begin
        expect_error <= stray || (total != ((&inactive) ? 32'd0 : WEIGHT_ONE));
      end
    end
  end

  // LOAD/STORE READ DATA
  a_rdata_quiet :
  assert property (@(posedge clk) disable iff (rst) !$past(
      s_ls_rd && live, 2
  ) |-> s_ls_rdata == '0);

  // HOST HANDSHAKE
  a_ack_bound :
  assert property (@(posedge clk) disable iff (rst) s_reg_req && live |-> ##[1:16] s_reg_ack);
  a_ack_requested :
  assert property (@(posedge clk) disable iff (rst) s_reg_ack |-> outstanding);
  a_no_ack_in_reset :
  assert property (@(posedge clk) rst |-> !s_reg_ack);
  a_no_ack_after_reset :
  assert property (@(posedge clk) rst |=> !s_reg_ack);

  // WEIGHT SUM
  // The unit's own check must agree with an independent sum, and unless a
  // test injects bad weights on purpose, the sum must be exact.
  a_check_completes :
  assert property (@(posedge clk) disable iff (rst) check_start |-> ##(N_MEMBERS+2) check_done);
  a_check_agrees :
  assert property (@(posedge clk) disable iff (rst) check_done |-> check_error == expect_error);
  generate
    if (SUM_ASSERT) begin : g_sum
      a_weight_sum :
      assert property (@(posedge clk) disable iff (rst) check_done |-> !check_error);
    end
  endgenerate

  // DROP EVENT
  // After a one-cycle reset, $past at e_1 is the cycle before it.
  a_drop_event :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> member_drop == $past(
      |new_drop
  ));

endmodule
