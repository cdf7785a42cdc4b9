// Bound checker for skd_alu: run-length bound, port rules and pipeline invariants.
module skd_alu_checker #(
    parameter RUN_BOUND = 3000
) (
    input logic        clk,
    input logic        rst,
    input logic        program_start,
    input logic        run,
    input logic        run_done,
    input logic        after_reset,
    input logic        m_ls_rd,
    input logic        m_ls_wr,
    input logic        saturation,
    input logic        overrun,
    input logic        s_reg_req,
    input logic        s_reg_ack,
    input logic        issue_call,
    input logic        issue_ret,
    input logic [ 2:0] stack_ptr,
    input logic        write_a_en,
    input logic [ 5:0] write_a_addr,
    input logic        write_l_en,
    input logic [ 5:0] write_l_addr,
    input logic [63:0] e1_a,
    input logic        e1_a_zero
);

  localparam STACK_DEPTH = 4;

  // QUIET AFTER RESET
  // Nothing is in flight after reset, so no register is written and no flag
  // is raised until the first program start.
  logic idle_since_reset;

  always_ff @(posedge clk) begin
    if (rst) begin
      idle_since_reset <= 1'b1;
    end else if (program_start) begin
      idle_since_reset <= 1'b0;
    end
  end

  a_quiet_after_reset : assert property (
    @(posedge clk) disable iff (rst)
    idle_since_reset |-> !write_a_en && !write_l_en && !saturation);

  // RUN LENGTH
  // The checker counts the cycles of every run itself, from the cycle after
  // the accepted start to the cycle in which the run ends.
  int unsigned cycles;
  int unsigned worst;
  int unsigned runs;

  always_ff @(posedge clk) begin
    if (rst) begin
      cycles <= 0;
    end else if (program_start && !run && !after_reset) begin
      cycles <= 0;
    end else if (run) begin
      cycles <= cycles + 1;
    end
  end

  always @(posedge clk) begin
    if (!rst && run_done) begin
      runs <= runs + 1;
      if (cycles + 1 > worst) begin
        worst <= cycles + 1;
      end
      assert (cycles + 1 <= RUN_BOUND)
      else $error("skd_alu: run of %0d cycles exceeds the bound of %0d", cycles + 1, RUN_BOUND);
    end
  end

  initial begin
    worst = 0;
    runs  = 0;
  end

  final begin
    $display("skd_alu_checker: %0d runs, worst %0d cycles (bound %0d)", runs, worst, RUN_BOUND);
  end

  // PORTS
  // The outputs are quiet from the first reset cycle. after_reset is a
  // design register, so it is trusted only once a reset has been seen.
  logic reset_seen;

  always @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
    end
  end

  initial reset_seen = 1'b0;

  property no_transfer_in_reset;
    @(posedge clk) rst || (reset_seen && after_reset) |-> !m_ls_rd && !m_ls_wr && !s_reg_ack;
  endproperty
  assert property (no_transfer_in_reset)
  else $error("skd_alu: transfer during or just after reset");

  property one_transfer;
    @(posedge clk) disable iff (rst) !(m_ls_rd && m_ls_wr);
  endproperty
  assert property (one_transfer)
  else $error("skd_alu: load and store in one cycle");

  property ack_follows_request;
    @(posedge clk) disable iff (rst) s_reg_req && !after_reset |=> s_reg_ack;
  endproperty
  assert property (ack_follows_request)
  else $error("skd_alu: register request without acknowledge");

  property ack_only_after_request;
    @(posedge clk) disable iff (rst) s_reg_ack |-> $past(
        s_reg_req
    );
  endproperty
  assert property (ack_only_after_request)
  else $error("skd_alu: acknowledge without request");

  property overrun_on_busy_start;
    @(posedge clk) disable iff (rst) program_start && run && !after_reset |=> overrun;
  endproperty
  assert property (overrun_on_busy_start)
  else $error("skd_alu: start during a run without overrun");

  property overrun_only_on_busy_start;
    @(posedge clk) disable iff (rst) overrun |-> $past(
        program_start && run
    );
  endproperty
  assert property (overrun_only_on_busy_start)
  else $error("skd_alu: overrun without a start during a run");

  // PIPELINE
  property return_stack_bounds;
    @(posedge clk) disable iff (rst)
      !(issue_call && stack_ptr == STACK_DEPTH) && !(issue_ret && stack_ptr == 0);
  endproperty
  assert property (return_stack_bounds)
  else $error("skd_alu: return stack overflow or underflow");

  // The zero test of a branch operand is registered beside the operand.
  property zero_test_matches_operand;
    @(posedge clk) disable iff (rst) reset_seen |-> e1_a_zero == (e1_a == 64'd0);
  endproperty
  assert property (zero_test_matches_operand)
  else $error("skd_alu: branch zero test disagrees with its operand");

  property one_write_per_register;
    @(posedge clk) disable iff (rst) !(write_a_en && write_l_en && write_a_addr == write_l_addr);
  endproperty
  assert property (one_write_per_register)
  else $error("skd_alu: two writes of r%0d in one cycle", write_a_addr);

endmodule
