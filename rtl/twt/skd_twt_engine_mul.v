// PROD = R x RTT rounded to a fine unit, by an array of partial products, five stages.
`include "skd_defines.vh"

module skd_twt_engine_mul (
    input  wire                   clk,
    input  wire [           31:0] ratio,
    input  wire [`SKD_DIFF_W-1:0] rtt,
    output wire [`SKD_DIFF_W-1:0] product,
    output wire                   formed
);

  // RTT is used only below 2^47 in magnitude, where its low 48 bits hold it.
  localparam RATIO_W = 32;
  localparam RTT_W = 48;
  localparam PRODUCT_W = RATIO_W + RTT_W;
  localparam ROWS = 64;
  localparam [PRODUCT_W-1:0] HALF = 80'd1 << 39;

  wire rtt_short = (rtt[63:47] == 17'd0) || ((rtt[63:47] == {17{1'b1}}) && (rtt[46:0] != 47'd0));

  // OPERANDS
  reg [RATIO_W-1:0] ratio_reg;
  reg [RTT_W-1:0] rtt_reg;
  reg short_1_reg;

  always @(posedge clk) begin
    ratio_reg   <= ratio;
    rtt_reg     <= rtt[RTT_W-1:0];
    short_1_reg <= rtt_short;
  end

  // PARTIAL PRODUCTS
  // Both operands are taken unsigned, one row for each bit of RTT. Their
  // signs add two rows, -2^32 x RTT and -2^48 x R modulo 2^80, each as its
  // complement with the one added in the constant row, which also holds the
  // rounding half.
  wire ratio_negative = ratio_reg[RATIO_W-1];
  wire rtt_negative = rtt_reg[RTT_W-1];
  wire [ROWS*PRODUCT_W-1:0] level_0;

  genvar k;
  generate
    for (k = 0; k < ROWS; k = k + 1) begin : g_row
      if (k < RTT_W) begin : g_bit
        assign level_0[k*PRODUCT_W+:PRODUCT_W] =
            rtt_reg[k] ? ({{RTT_W{1'b0}}, ratio_reg} << k) : {PRODUCT_W{1'b0}};
      end else if (k == RTT_W) begin : g_ratio_sign
        assign level_0[k*PRODUCT_W+:PRODUCT_W] =
            ratio_negative ? {~rtt_reg, {RATIO_W{1'b0}}} : {PRODUCT_W{1'b0}};
      end else if (k == RTT_W + 1) begin : g_rtt_sign
        assign level_0[k*PRODUCT_W+:PRODUCT_W] =
            rtt_negative ? {~ratio_reg, {RTT_W{1'b0}}} : {PRODUCT_W{1'b0}};
      end else if (k == RTT_W + 2) begin : g_constant
        assign level_0[k*PRODUCT_W+:PRODUCT_W] = HALF |
            ({{(PRODUCT_W - 1) {1'b0}}, ratio_negative} << RATIO_W) |
            ({{(PRODUCT_W - 1) {1'b0}}, rtt_negative} << RTT_W);
      end else begin : g_empty
        assign level_0[k*PRODUCT_W+:PRODUCT_W] = {PRODUCT_W{1'b0}};
      end
    end
  endgenerate

  // 64 ROWS TO 8
  wire [(ROWS/2)*PRODUCT_W-1:0] level_1;
  wire [(ROWS/4)*PRODUCT_W-1:0] level_2;
  wire [(ROWS/8)*PRODUCT_W-1:0] level_3;

  generate
    for (k = 0; k < ROWS / 4; k = k + 1) begin : g_level_1
      skd_twt_compress #(
          .WIDTH(PRODUCT_W)
      ) u_compress (
          .row_0(level_0[(4*k)*PRODUCT_W+:PRODUCT_W]),
          .row_1(level_0[(4*k+1)*PRODUCT_W+:PRODUCT_W]),
          .row_2(level_0[(4*k+2)*PRODUCT_W+:PRODUCT_W]),
          .row_3(level_0[(4*k+3)*PRODUCT_W+:PRODUCT_W]),
          .sum  (level_1[(2*k)*PRODUCT_W+:PRODUCT_W]),
          .carry(level_1[(2*k+1)*PRODUCT_W+:PRODUCT_W])
      );
    end
    for (k = 0; k < ROWS / 8; k = k + 1) begin : g_level_2
      skd_twt_compress #(
          .WIDTH(PRODUCT_W)
      ) u_compress (
          .row_0(level_1[(4*k)*PRODUCT_W+:PRODUCT_W]),
          .row_1(level_1[(4*k+1)*PRODUCT_W+:PRODUCT_W]),
          .row_2(level_1[(4*k+2)*PRODUCT_W+:PRODUCT_W]),
          .row_3(level_1[(4*k+3)*PRODUCT_W+:PRODUCT_W]),
          .sum  (level_2[(2*k)*PRODUCT_W+:PRODUCT_W]),
          .carry(level_2[(2*k+1)*PRODUCT_W+:PRODUCT_W])
      );
    end
    for (k = 0; k < ROWS / 16; k = k + 1) begin : g_level_3
      skd_twt_compress #(
          .WIDTH(PRODUCT_W)
      ) u_compress (
          .row_0(level_2[(4*k)*PRODUCT_W+:PRODUCT_W]),
          .row_1(level_2[(4*k+1)*PRODUCT_W+:PRODUCT_W]),
          .row_2(level_2[(4*k+2)*PRODUCT_W+:PRODUCT_W]),
          .row_3(level_2[(4*k+3)*PRODUCT_W+:PRODUCT_W]),
          .sum  (level_3[(2*k)*PRODUCT_W+:PRODUCT_W]),
          .carry(level_3[(2*k+1)*PRODUCT_W+:PRODUCT_W])
      );
    end
  endgenerate

  reg [(ROWS/8)*PRODUCT_W-1:0] level_3_reg;
  reg                          short_2_reg;

  always @(posedge clk) begin
    level_3_reg <= level_3;
    short_2_reg <= short_1_reg;
  end

  // 8 ROWS TO 2
  wire [(ROWS/16)*PRODUCT_W-1:0] level_4;
  wire [(ROWS/32)*PRODUCT_W-1:0] level_5;

  generate
    for (k = 0; k < ROWS / 32; k = k + 1) begin : g_level_4
      skd_twt_compress #(
          .WIDTH(PRODUCT_W)
      ) u_compress (
          .row_0(level_3_reg[(4*k)*PRODUCT_W+:PRODUCT_W]),
          .row_1(level_3_reg[(4*k+1)*PRODUCT_W+:PRODUCT_W]),
          .row_2(level_3_reg[(4*k+2)*PRODUCT_W+:PRODUCT_W]),
          .row_3(level_3_reg[(4*k+3)*PRODUCT_W+:PRODUCT_W]),
          .sum  (level_4[(2*k)*PRODUCT_W+:PRODUCT_W]),
          .carry(level_4[(2*k+1)*PRODUCT_W+:PRODUCT_W])
      );
    end
  endgenerate

  skd_twt_compress #(
      .WIDTH(PRODUCT_W)
  ) u_level_5 (
      .row_0(level_4[0+:PRODUCT_W]),
      .row_1(level_4[PRODUCT_W+:PRODUCT_W]),
      .row_2(level_4[2*PRODUCT_W+:PRODUCT_W]),
      .row_3(level_4[3*PRODUCT_W+:PRODUCT_W]),
      .sum  (level_5[0+:PRODUCT_W]),
      .carry(level_5[PRODUCT_W+:PRODUCT_W])
  );

  reg [PRODUCT_W-1:0] row_sum_reg;
  reg [PRODUCT_W-1:0] row_carry_reg;
  reg                 short_3_reg;

  always @(posedge clk) begin
    row_sum_reg   <= level_5[0+:PRODUCT_W];
    row_carry_reg <= level_5[PRODUCT_W+:PRODUCT_W];
    short_3_reg   <= short_2_reg;
  end

  // SUM
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] total;  // bits 39:0 are rounded away
  /* verilator lint_on UNUSEDSIGNAL */
  reg                  short_4_reg;
  reg                  short_5_reg;

  skd_twt_part_add #(
      .WIDTH(PRODUCT_W)
  ) u_total (
      .clk     (clk),
      .a       (row_sum_reg),
      .b       (row_carry_reg),
      .carry_in(1'b0),
      .sum     (total)
  );

  always @(posedge clk) begin
    short_4_reg <= short_3_reg;
    short_5_reg <= short_4_reg;
  end

  assign product = short_5_reg ? {{24{total[79]}}, total[79:40]} : 64'd0;
  assign formed  = short_5_reg;

endmodule
