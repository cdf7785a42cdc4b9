// Two-stage adder and subtractor with a registered carry between halves.
module skd_gref_add #(
    parameter WIDTH = 64
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] a,
    input  wire [WIDTH-1:0] b,
    input  wire             sub,
    output wire [WIDTH-1:0] sum
);

  localparam LOW_W = WIDTH / 2;
  localparam HIGH_W = WIDTH - LOW_W;

  wire [WIDTH-1:0] operand = sub ? ~b : b;

  // LOW HALF
  reg [LOW_W-1:0] low_reg;
  reg carry_reg;
  reg [HIGH_W-1:0] a_high_reg;
  reg [HIGH_W-1:0] b_high_reg;

  wire [   LOW_W:0] low_next = {1'b0, a[LOW_W-1:0]} + {1'b0, operand[LOW_W-1:0]} + {{LOW_W{1'b0}}, sub};

  always @(posedge clk) begin
    low_reg    <= low_next[LOW_W-1:0];
    carry_reg  <= low_next[LOW_W];
    a_high_reg <= a[WIDTH-1:LOW_W];
    b_high_reg <= operand[WIDTH-1:LOW_W];
  end

  // HIGH HALF
  reg [ LOW_W-1:0] low_out_reg;
  reg [HIGH_W-1:0] high_out_reg;

  always @(posedge clk) begin
    low_out_reg  <= low_reg;
    high_out_reg <= a_high_reg + b_high_reg + {{(HIGH_W - 1) {1'b0}}, carry_reg};
  end

  assign sum = {high_out_reg, low_out_reg};

endmodule
