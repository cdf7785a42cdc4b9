// Calibration sample X - 2 (g_s - g_m - bias), exact, with its range check, five stages.
`include "skd_defines.vh"

module skd_twt_engine_sample (
    input  wire                   clk,
    input  wire [`SKD_DIFF_W-1:0] exchange,
    input  wire [`SKD_DIFF_W-1:0] station,
    input  wire [`SKD_DIFF_W-1:0] ours,
    input  wire [           31:0] bias,
    output reg  [`SKD_DIFF_W-1:0] sample,
    output reg                    out_of_range
);

  localparam OFFSET_W = 66;  // g_s - g_m - bias
  localparam SAMPLE_W = 68;  // the offset doubled and taken from X

  // OFFSET
  // The two subtrahends are complemented, and their two ones enter as the
  // free bit 0 of the carry row and as the carry-in.
  wire [OFFSET_W-1:0] station_wide = {{2{station[63]}}, station};
  wire [OFFSET_W-1:0] ours_negated = ~{{2{ours[63]}}, ours};
  wire [OFFSET_W-1:0] bias_negated = ~{{34{bias[31]}}, bias};
  wire [OFFSET_W-1:0] offset_sum = station_wide ^ ours_negated ^ bias_negated;
  wire [OFFSET_W-1:0] offset_carry = {
    (station_wide[OFFSET_W-2:0] & ours_negated[OFFSET_W-2:0]) |
        (station_wide[OFFSET_W-2:0] & bias_negated[OFFSET_W-2:0]) |
        (ours_negated[OFFSET_W-2:0] & bias_negated[OFFSET_W-2:0]),
    1'b1
  };
  wire [OFFSET_W-1:0] offset;

  skd_twt_part_add #(
      .WIDTH(OFFSET_W)
  ) u_offset (
      .clk     (clk),
      .a       (offset_sum),
      .b       (offset_carry),
      .carry_in(1'b1),
      .sum     (offset)
  );

  reg [63:0] exchange_1_reg;
  reg [63:0] exchange_2_reg;

  always @(posedge clk) begin
    exchange_1_reg <= exchange;
    exchange_2_reg <= exchange_1_reg;
  end

  // SAMPLE
  wire [SAMPLE_W-1:0] exchange_wide = {{4{exchange_2_reg[63]}}, exchange_2_reg};
  wire [SAMPLE_W-1:0] twice_negated = ~{offset[OFFSET_W-1], offset, 1'b0};
  wire [SAMPLE_W-1:0] exact;

  skd_twt_part_add #(
      .WIDTH(SAMPLE_W)
  ) u_sample (
      .clk     (clk),
      .a       (exchange_wide),
      .b       (twice_negated),
      .carry_in(1'b1),
      .sum     (exact)
  );

  // RANGE
  // A sample is in range when its magnitude is below 2^47.
  wire [20:0] top = exact[SAMPLE_W-1:47];
  wire in_range = (top == 21'd0) || ((top == {21{1'b1}}) && (exact[46:0] != 47'd0));

  always @(posedge clk) begin
    sample <= exact[63:0];
    out_of_range <= ~in_range;
  end

endmodule
