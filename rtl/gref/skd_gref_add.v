// Two-stage adder and subtractor with registered carries between quarters.
module skd_gref_add #(
    parameter WIDTH = 64
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] a,
    input  wire [WIDTH-1:0] b,
    input  wire             sub,
    output wire [WIDTH-1:0] sum
);

  localparam QUARTER_W = WIDTH / 4;
  localparam TOP_W = WIDTH - 3 * QUARTER_W;
  localparam Q1_LSB = QUARTER_W;
  localparam Q2_LSB = 2 * QUARTER_W;
  localparam Q3_LSB = 3 * QUARTER_W;

  wire [WIDTH-1:0] operand = sub ? ~b : b;

  // STAGE 1: QUARTER SUMS
  // Every quarter is added on its own, and the carries join in stage 2.
  // Synthesis merged a carry select within one stage back into a single
  // ripple chain, so the quarters are kept apart by registers.
  wire [QUARTER_W:0] quarter0 = {1'b0, a[Q1_LSB-1:0]} + {1'b0, operand[Q1_LSB-1:0]} +
      {{QUARTER_W{1'b0}}, sub};
  wire [QUARTER_W:0] quarter1 = {1'b0, a[Q2_LSB-1:Q1_LSB]} + {1'b0, operand[Q2_LSB-1:Q1_LSB]};
  wire [QUARTER_W:0] quarter2 = {1'b0, a[Q3_LSB-1:Q2_LSB]} + {1'b0, operand[Q3_LSB-1:Q2_LSB]};
  wire [TOP_W-1:0] quarter3 = a[WIDTH-1:Q3_LSB] + operand[WIDTH-1:Q3_LSB];

  reg [QUARTER_W-1:0] sum0_reg;
  reg [QUARTER_W-1:0] sum1_reg;
  reg [QUARTER_W-1:0] sum2_reg;
  reg [TOP_W-1:0] sum3_reg;
  reg carry0_reg;
  reg carry1_reg;
  reg carry2_reg;

  always @(posedge clk) begin
    sum0_reg   <= quarter0[QUARTER_W-1:0];
    sum1_reg   <= quarter1[QUARTER_W-1:0];
    sum2_reg   <= quarter2[QUARTER_W-1:0];
    sum3_reg   <= quarter3;
    carry0_reg <= quarter0[QUARTER_W];
    carry1_reg <= quarter1[QUARTER_W];
    carry2_reg <= quarter2[QUARTER_W];
  end

  // STAGE 2: CARRIES AND INCREMENTS
  wire propagate1 = &sum1_reg;
  wire propagate2 = &sum2_reg;
  wire carry_in1 = carry0_reg;
  wire carry_in2 = carry1_reg | (propagate1 & carry0_reg);
  wire carry_in3 = carry2_reg | (propagate2 & carry1_reg) | (propagate2 & propagate1 & carry0_reg);

  reg [WIDTH-1:0] sum_reg;

  always @(posedge clk) begin
    sum_reg <= {
      sum3_reg + {{(TOP_W - 1) {1'b0}}, carry_in3},
      sum2_reg + {{(QUARTER_W - 1) {1'b0}}, carry_in2},
      sum1_reg + {{(QUARTER_W - 1) {1'b0}}, carry_in1},
      sum0_reg
    };
  end

  assign sum = sum_reg;

endmodule
