// Signed 64-bit sum or difference, exact after two stages and saturated at D_MAX after three.
`include "skd_defines.vh"

module skd_twt_engine_add #(
    parameter SUBTRACT = 0
) (
    input  wire                   clk,
    input  wire [`SKD_DIFF_W-1:0] a,
    input  wire [`SKD_DIFF_W-1:0] b,
    output wire [  `SKD_DIFF_W:0] exact,     // after two stages
    output reg  [`SKD_DIFF_W-1:0] sum,       // after three stages
    output reg                    saturated
);

  localparam signed [33:0] D_MAX_HIGH = 34'sh01DCD6500;
  localparam [63:0] D_MAX = 64'h1DCD6500_00000000;

  // EXACT SUM
  wire [65:0] a_wide = {{2{a[63]}}, a};
  wire [65:0] b_wide = {{2{b[63]}}, b};
  wire [65:0] exact_sum;

  skd_twt_part_add #(
      .WIDTH(66)
  ) u_sum (
      .clk     (clk),
      .a       (a_wide),
      .b       (SUBTRACT ? ~b_wide : b_wide),
      .carry_in(SUBTRACT != 0),
      .sum     (exact_sum)
  );

  wire signed [33:0] high_word = $signed(exact_sum[65:32]);
  wire [31:0] low_word = exact_sum[31:0];

  assign exact = {high_word[32:0], low_word};

  // SATURATION
  wire above = (high_word > D_MAX_HIGH) || ((high_word == D_MAX_HIGH) && (low_word != 32'd0));
  wire below = (high_word < -D_MAX_HIGH);

  always @(posedge clk) begin
    if (above) begin
      sum <= D_MAX;
      saturated <= 1'b1;
    end else if (below) begin
      sum <= -D_MAX;
      saturated <= 1'b1;
    end else begin
      sum <= {high_word[31:0], low_word};
      saturated <= 1'b0;
    end
  end

endmodule
