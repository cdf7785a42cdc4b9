// Weight-sum check of the ensemble, one member added per cycle, then compared.
module skd_ens_check #(
    parameter N_MEMBERS = 2,
    parameter WEIGHT_W  = 31
) (
    input wire clk,
    input wire rst,

    input wire                          start,
    input wire [N_MEMBERS*WEIGHT_W-1:0] weights,
    input wire [         N_MEMBERS-1:0] inactive,

    output reg         done,
    output reg         error,
    output wire [31:0] sum
);

  localparam COUNT_W = $clog2(N_MEMBERS + 1);
  localparam [31:0] WEIGHT_ONE = 32'h4000_0000;

  // CARRY-SELECT ADD
  `include "skd_select_add.vh"

  // SNAPSHOT
  // The weights and member states are copied at the start, so the program
  // may go on writing while the sum is formed.
  reg  [N_MEMBERS*WEIGHT_W-1:0] weights_reg;
  reg  [         N_MEMBERS-1:0] inactive_reg;
  reg                           busy_reg;
  reg  [           COUNT_W-1:0] index_reg;
  reg  [                  31:0] acc_reg;
  reg                           stray_reg;  // an inactive member holds weight
  reg  [                  31:0] sum_reg;
  reg                           all_inactive_reg;  // coasting, weights sum to zero
  reg                           compare_reg;  // the sum is complete, compare it next
  wire [                  31:0] expected_sum = all_inactive_reg ? 32'd0 : WEIGHT_ONE;

  wire [          WEIGHT_W-1:0] weight = weights_reg[WEIGHT_W-1:0];
  wire                          last = ({{(32 - COUNT_W) {1'b0}}, index_reg} == N_MEMBERS - 1);
  wire [                  31:0] weight_wide = {{(32 - WEIGHT_W) {1'b0}}, weight};
  // The carry out of the sum is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            SELECT_W:0] acc_sum = select_add(acc_reg, weight_wide, 1'b0);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                  31:0] acc_next = acc_sum[SELECT_W-1:0];
  wire                          stray_next = stray_reg | (inactive_reg[0] & |weight);

  always @(posedge clk) begin
    if (rst) begin
      inactive_reg <= {N_MEMBERS{1'b0}};
      busy_reg     <= 1'b0;
      index_reg    <= {COUNT_W{1'b0}};
      acc_reg      <= 32'd0;
      stray_reg    <= 1'b0;
      sum_reg      <= WEIGHT_ONE;
      compare_reg  <= 1'b0;
      done         <= 1'b0;
      error        <= 1'b0;
    end else begin
      done        <= compare_reg;
      error       <= compare_reg & (stray_reg | (sum_reg != expected_sum));
      compare_reg <= 1'b0;
      if (start) begin
        inactive_reg <= inactive;
        busy_reg     <= 1'b1;
        index_reg    <= {COUNT_W{1'b0}};
        acc_reg      <= 32'd0;
        stray_reg    <= 1'b0;
      end else if (busy_reg) begin
        inactive_reg <= inactive_reg >> 1;
        index_reg    <= index_reg + 1'b1;
        acc_reg      <= acc_next;
        stray_reg    <= stray_next;
        if (last) begin
          busy_reg    <= 1'b0;
          sum_reg     <= acc_next;
          compare_reg <= 1'b1;
        end
      end
    end
  end

  // The snapshot is data, read only while busy, so it takes no reset.
  always @(posedge clk) begin
    if (start) begin
      weights_reg <= weights;
    end else if (busy_reg) begin
      weights_reg <= weights_reg >> WEIGHT_W;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      all_inactive_reg <= 1'b0;
    end else if (start) begin
      all_inactive_reg <= &inactive;
    end
  end

  assign sum = sum_reg;

endmodule
