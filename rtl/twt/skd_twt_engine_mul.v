// PROD = R x RTT rounded to a fine unit, from six signed 17x17 partial products, five stages.
`include "skd_defines.vh"

module skd_twt_engine_mul (
    input  wire                   clk,
    input  wire [           31:0] ratio,
    input  wire [`SKD_DIFF_W-1:0] rtt,
    output wire [`SKD_DIFF_W-1:0] product,
    output wire                   formed
);

  // RTT is used only below 2^47 in magnitude, where its low 48 bits hold it.
  localparam [7:0] HALF_BIT = 8'h80;  // 2^39 in the word of bits 63:32

  wire rtt_short = (rtt[63:47] == 17'd0) || ((rtt[63:47] == {17{1'b1}}) && (rtt[46:0] != 47'd0));

  wire signed [16:0] ratio_low = {1'b0, ratio[15:0]};
  wire signed [16:0] ratio_high = {ratio[31], ratio[31:16]};
  wire signed [16:0] rtt_0 = {1'b0, rtt[15:0]};
  wire signed [16:0] rtt_1 = {1'b0, rtt[31:16]};
  wire signed [16:0] rtt_2 = {rtt[47], rtt[47:32]};

  // PARTIAL PRODUCTS
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [33:0] low_0_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [33:0] low_1_reg;
  reg signed [33:0] low_2_reg;
  reg signed [33:0] high_0_reg;
  reg signed [33:0] high_1_reg;
  reg signed [33:0] high_2_reg;
  reg short_1_reg;

  always @(posedge clk) begin
    low_0_reg   <= ratio_low * rtt_0;
    low_1_reg   <= ratio_low * rtt_1;
    low_2_reg   <= ratio_low * rtt_2;
    high_0_reg  <= ratio_high * rtt_0;
    high_1_reg  <= ratio_high * rtt_1;
    high_2_reg  <= ratio_high * rtt_2;
    short_1_reg <= rtt_short;
  end

  // COLUMNS AT 2^16 AND 2^32
  reg        [31:0] column_0_reg;
  reg signed [34:0] column_16_reg;
  reg signed [34:0] column_32_reg;
  reg signed [33:0] column_48_reg;
  reg               short_2_reg;

  always @(posedge clk) begin
    column_0_reg  <= low_0_reg[31:0];
    column_16_reg <= low_1_reg + high_0_reg;
    column_32_reg <= low_2_reg + high_1_reg;
    column_48_reg <= high_2_reg;
    short_2_reg   <= short_1_reg;
  end

  // BITS 31:0
  /* verilator lint_off UNUSEDSIGNAL */
  reg        [32:0] word_0_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [18:0] column_16_high_reg;
  reg signed [34:0] column_32_hold_reg;
  reg signed [33:0] column_48_hold_reg;
  reg               short_3_reg;

  always @(posedge clk) begin
    word_0_reg <= {1'b0, column_0_reg} + {1'b0, column_16_reg[15:0], 16'd0};
    column_16_high_reg <= column_16_reg[34:16];
    column_32_hold_reg <= column_32_reg;
    column_48_hold_reg <= column_48_reg;
    short_3_reg <= short_2_reg;
  end

  // BITS 63:32, WITH THE ROUNDING HALF
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [37:0] word_1_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [17:0] column_48_high_reg;
  reg               short_4_reg;

  always @(posedge clk) begin
    word_1_reg <= $signed(
        {{19{column_16_high_reg[18]}}, column_16_high_reg}
    ) + $signed(
        {{3{column_32_hold_reg[34]}}, column_32_hold_reg}
    ) + $signed(
        {6'd0, column_48_hold_reg[15:0], 16'd0}
    ) + $signed(
        {37'd0, word_0_reg[32]}
    ) + $signed(
        {30'd0, HALF_BIT}
    );
    column_48_high_reg <= column_48_hold_reg[33:16];
    short_4_reg <= short_3_reg;
  end

  // BITS 79:64 AND THE SHIFT BY 40
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [17:0] word_2_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg        [23:0] word_1_top_reg;
  reg               short_5_reg;

  always @(posedge clk) begin
    word_2_reg <= column_48_high_reg + $signed({{12{word_1_reg[37]}}, word_1_reg[37:32]});
    word_1_top_reg <= word_1_reg[31:8];
    short_5_reg <= short_4_reg;
  end

  assign product = short_5_reg ? {{24{word_2_reg[15]}}, word_2_reg[15:0], word_1_top_reg} : 64'd0;
  assign formed  = short_5_reg;

endmodule
