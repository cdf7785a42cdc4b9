// Wide sum in 16-bit parts over two stages, for the engine and the link.
module skd_twt_part_add #(
    parameter WIDTH = 66
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] a,
    input  wire [WIDTH-1:0] b,
    input  wire             carry_in,
    output reg  [WIDTH-1:0] sum
);

  localparam PART_W = 16;
  localparam PARTS = (WIDTH + PART_W - 1) / PART_W;
  localparam PAD_W = PARTS * PART_W;

  wire [PAD_W-1:0] a_pad = {{(PAD_W - WIDTH) {1'b0}}, a};
  wire [PAD_W-1:0] b_pad = {{(PAD_W - WIDTH) {1'b0}}, b};

  // PARTS
  // Each part keeps its carry out in bit 16.
  reg [PART_W:0] part_reg[0:PARTS-1];

  integer i;
  always @(posedge clk) begin
    for (i = 0; i < PARTS; i = i + 1) begin
      part_reg[i] <= {1'b0, a_pad[i*PART_W+:PART_W]} + {1'b0, b_pad[i*PART_W+:PART_W]} +
          {{PART_W{1'b0}}, (i == 0) ? carry_in : 1'b0};
    end
  end

  // CARRIES
  reg [PARTS-1:0] carry;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PAD_W-1:0] joined;  // the padding above WIDTH is dropped
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    carry[0] = 1'b0;
    for (i = 1; i < PARTS; i = i + 1) begin
      carry[i] = part_reg[i-1][PART_W] | ((&part_reg[i-1][PART_W-1:0]) & carry[i-1]);
    end
    for (i = 0; i < PARTS; i = i + 1) begin
      joined[i*PART_W+:PART_W] = part_reg[i][PART_W-1:0] + {{(PART_W - 1) {1'b0}}, carry[i]};
    end
  end

  always @(posedge clk) begin
    sum <= joined[WIDTH-1:0];
  end

endmodule
