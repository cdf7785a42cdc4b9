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

  // OFFSET, LOW WORD
  wire       [31:0] bias_high = {32{bias[31]}};

  reg signed [34:0] offset_low_reg;
  reg        [31:0] station_high_reg;
  reg        [31:0] ours_high_reg;
  reg        [31:0] bias_high_reg;
  reg        [63:0] exchange_1_reg;

  always @(posedge clk) begin
    offset_low_reg <= $signed(
        {3'b000, station[31:0]}
    ) - $signed(
        {3'b000, ours[31:0]}
    ) - $signed(
        {3'b000, bias}
    );
    station_high_reg <= station[63:32];
    ours_high_reg <= ours[63:32];
    bias_high_reg <= bias_high;
    exchange_1_reg <= exchange;
  end

  // OFFSET, HIGH WORD
  // g_s - g_m - bias needs 66 bits.
  reg signed [33:0] offset_high_reg;
  reg        [31:0] offset_word_reg;
  reg        [63:0] exchange_2_reg;

  always @(posedge clk) begin
    offset_high_reg <= $signed(
        {{2{station_high_reg[31]}}, station_high_reg}
    ) - $signed(
        {{2{ours_high_reg[31]}}, ours_high_reg}
    ) - $signed(
        {{2{bias_high_reg[31]}}, bias_high_reg}
    ) + $signed(
        {{31{offset_low_reg[34]}}, offset_low_reg[34:32]}
    );
    offset_word_reg <= offset_low_reg[31:0];
    exchange_2_reg <= exchange_1_reg;
  end

  // SAMPLE, LOW WORD
  // The offset is doubled by a shift, so the sample needs 68 bits.
  wire       [65:0] offset = {offset_high_reg, offset_word_reg};
  wire       [66:0] twice = {offset, 1'b0};

  reg        [32:0] sample_low_reg;
  reg signed [35:0] twice_high_reg;
  reg        [31:0] exchange_high_reg;

  always @(posedge clk) begin
    sample_low_reg <= {1'b0, exchange_2_reg[31:0]} - {1'b0, twice[31:0]};
    twice_high_reg <= $signed({twice[66], twice[66:32]});
    exchange_high_reg <= exchange_2_reg[63:32];
  end

  // SAMPLE, HIGH WORD
  reg signed [35:0] sample_high_reg;
  reg        [31:0] sample_word_reg;

  always @(posedge clk) begin
    sample_high_reg <= $signed(
        {{4{exchange_high_reg[31]}}, exchange_high_reg}
    ) - twice_high_reg - $signed(
        {35'd0, sample_low_reg[32]}
    );
    sample_word_reg <= sample_low_reg[31:0];
  end

  // RANGE
  // A sample is in range when its magnitude is below 2^47.
  wire [20:0] top = {sample_high_reg[35:15]};
  wire in_range = (top == 21'd0) || ((top == {21{1'b1}}) && ({sample_high_reg[14:0], sample_word_reg} != 47'd0));

  always @(posedge clk) begin
    sample <= {sample_high_reg[31:0], sample_word_reg};
    out_of_range <= ~in_range;
  end

endmodule
