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

  // LOW WORD
  reg [32:0] low_reg;
  reg [31:0] high_a_reg;
  reg [31:0] high_b_reg;

  always @(posedge clk) begin
    if (SUBTRACT) begin
      low_reg <= {1'b0, a[31:0]} - {1'b0, b[31:0]};
    end else begin
      low_reg <= {1'b0, a[31:0]} + {1'b0, b[31:0]};
    end
    high_a_reg <= a[63:32];
    high_b_reg <= b[63:32];
  end

  // HIGH WORD
  wire signed [33:0] high_a = $signed({{2{high_a_reg[31]}}, high_a_reg});
  wire signed [33:0] high_b = $signed({{2{high_b_reg[31]}}, high_b_reg});
  wire signed [33:0] carry = $signed({33'd0, low_reg[32]});

  reg signed  [33:0] high_reg;
  reg         [31:0] low_word_reg;

  always @(posedge clk) begin
    if (SUBTRACT) begin
      high_reg <= high_a - high_b - carry;
    end else begin
      high_reg <= high_a + high_b + carry;
    end
    low_word_reg <= low_reg[31:0];
  end

  assign exact = {high_reg[32:0], low_word_reg};

  // SATURATION
  wire above = (high_reg > D_MAX_HIGH) || ((high_reg == D_MAX_HIGH) && (low_word_reg != 32'd0));
  wire below = (high_reg < -D_MAX_HIGH);

  always @(posedge clk) begin
    if (above) begin
      sum <= D_MAX;
      saturated <= 1'b1;
    end else if (below) begin
      sum <= -D_MAX;
      saturated <= 1'b1;
    end else begin
      sum <= {high_reg[31:0], low_word_reg};
      saturated <= 1'b0;
    end
  end

endmodule
