// Exact difference of two times in signed fine units, saturated at D_MAX, six stages.
`include "skd_defines.vh"

module skd_twt_engine_diff (
    input  wire                   clk,
    input  wire [`SKD_TIME_W-1:0] time_a,
    input  wire [`SKD_TIME_W-1:0] time_b,
    output reg  [`SKD_DIFF_W-1:0] diff,
    output reg                    saturated
);

  localparam NF_W = `SKD_NS_W + `SKD_FRAC_W;  // ns and fraction as one count
  localparam NF_HIGH_W = NF_W - 32;
  localparam SEC_HIGH_W = `SKD_SEC_W - 32;
  localparam [15:0] NS_PER_SEC_LOW = 16'hCA00;  // 10^9 = 0x3B9A_CA00
  localparam [15:0] NS_PER_SEC_HIGH = 16'h3B9A;
  localparam signed [33:0] D_MAX_HIGH = 34'sh01DCD6500;  // D_MAX = 0x1DCD6500 x 2^32
  localparam [63:0] D_MAX = 64'h1DCD6500_00000000;

  wire [`SKD_SEC_W-1:0] sec_a = time_a[`SKD_TIME_SEC_LSB+:`SKD_SEC_W];
  wire [`SKD_SEC_W-1:0] sec_b = time_b[`SKD_TIME_SEC_LSB+:`SKD_SEC_W];
  wire [NF_W-1:0] nf_a = time_a[NF_W-1:0];
  wire [NF_W-1:0] nf_b = time_b[NF_W-1:0];

  // LOW WORDS
  reg [32:0] sec_low_reg;
  reg [32:0] nf_low_reg;
  reg [SEC_HIGH_W-1:0] sec_high_a_reg;
  reg [SEC_HIGH_W-1:0] sec_high_b_reg;
  reg [NF_HIGH_W-1:0] nf_high_a_reg;
  reg [NF_HIGH_W-1:0] nf_high_b_reg;

  always @(posedge clk) begin
    sec_low_reg <= {1'b0, sec_a[31:0]} - {1'b0, sec_b[31:0]};
    nf_low_reg <= {1'b0, nf_a[31:0]} - {1'b0, nf_b[31:0]};
    sec_high_a_reg <= sec_a[`SKD_SEC_W-1:32];
    sec_high_b_reg <= sec_b[`SKD_SEC_W-1:32];
    nf_high_a_reg <= nf_a[NF_W-1:32];
    nf_high_b_reg <= nf_b[NF_W-1:32];
  end

  // HIGH WORDS
  // The seconds difference is read modulo 2^48 as a signed number.
  reg [`SKD_SEC_W-1:0] sec_diff_reg;
  reg [NF_W:0] nf_diff_reg;

  always @(posedge clk) begin
    sec_diff_reg <= {
      sec_high_a_reg - sec_high_b_reg - {{(SEC_HIGH_W - 1) {1'b0}}, sec_low_reg[32]},
      sec_low_reg[31:0]
    };
    nf_diff_reg <= {
      {1'b0, nf_high_a_reg} - {1'b0, nf_high_b_reg} - {{NF_HIGH_W{1'b0}}, nf_low_reg[32]},
      nf_low_reg[31:0]
    };
  end

  // SECONDS TIMES 10^9
  // Seconds beyond +/-2^16 saturate whatever the rest, so only 17 bits are
  // multiplied, by the two halves of 10^9.
  wire                 far = ~(&sec_diff_reg[`SKD_SEC_W-1:16]) & (|sec_diff_reg[`SKD_SEC_W-1:16]);
  wire signed [  16:0] sec_short = sec_diff_reg[16:0];

  reg                  far_reg;
  reg                  far_negative_reg;
  reg signed  [  33:0] product_low_reg;
  reg signed  [  33:0] product_high_reg;
  reg         [NF_W:0] nf_product_reg;

  always @(posedge clk) begin
    far_reg <= far;
    far_negative_reg <= sec_diff_reg[`SKD_SEC_W-1];
    product_low_reg <= sec_short * $signed({1'b0, NS_PER_SEC_LOW});
    product_high_reg <= sec_short * $signed({1'b0, NS_PER_SEC_HIGH});
    nf_product_reg <= nf_diff_reg;
  end

  // LOW WORD OF THE SUM
  // value = product_high x 2^32 + product_low x 2^16 + nf
  reg        [       32:0] low_reg;
  reg signed [       17:0] product_low_high_reg;
  reg signed [       33:0] product_high_hold_reg;
  reg signed [NF_HIGH_W:0] nf_high_reg;
  reg                      far_hold_reg;
  reg                      far_negative_hold_reg;

  always @(posedge clk) begin
    low_reg <= {1'b0, product_low_reg[15:0], 16'd0} + {1'b0, nf_product_reg[31:0]};
    product_low_high_reg <= product_low_reg[33:16];
    product_high_hold_reg <= product_high_reg;
    nf_high_reg <= nf_product_reg[NF_W:32];
    far_hold_reg <= far_reg;
    far_negative_hold_reg <= far_negative_reg;
  end

  // HIGH WORD OF THE SUM
  reg signed [33:0] high_reg;
  reg        [31:0] low_word_reg;
  reg               far_last_reg;
  reg               far_negative_last_reg;

  always @(posedge clk) begin
    high_reg <= product_high_hold_reg + $signed(
        {{16{product_low_high_reg[17]}}, product_low_high_reg}
    ) + $signed(
        {{(33 - NF_HIGH_W) {nf_high_reg[NF_HIGH_W]}}, nf_high_reg}
    ) + $signed(
        {33'd0, low_reg[32]}
    );
    low_word_reg <= low_reg[31:0];
    far_last_reg <= far_hold_reg;
    far_negative_last_reg <= far_negative_hold_reg;
  end

  // SATURATION
  // The low word of D_MAX is zero, so the high word alone decides, except
  // for a value just above D_MAX.
  wire above = (high_reg > D_MAX_HIGH) || ((high_reg == D_MAX_HIGH) && (low_word_reg != 32'd0));
  wire below = (high_reg < -D_MAX_HIGH);

  always @(posedge clk) begin
    if ((far_last_reg && !far_negative_last_reg) || (!far_last_reg && above)) begin
      diff <= D_MAX;
      saturated <= 1'b1;
    end else if (far_last_reg || below) begin
      diff <= -D_MAX;
      saturated <= 1'b1;
    end else begin
      diff <= {high_reg[31:0], low_word_reg};
      saturated <= 1'b0;
    end
  end

endmodule
