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
  localparam signed [8:0] NS_PER_SEC_3 = 9'h03B;  // 10^9 = 0x3B9A_CA00
  localparam signed [8:0] NS_PER_SEC_2 = 9'h09A;
  localparam signed [8:0] NS_PER_SEC_1 = 9'h0CA;
  localparam signed [33:0] D_MAX_HIGH = 34'sh01DCD6500;  // D_MAX = 0x1DCD6500 x 2^32
  localparam [63:0] D_MAX = 64'h1DCD6500_00000000;

  wire [`SKD_SEC_W-1:0] sec_a = time_a[`SKD_TIME_SEC_LSB+:`SKD_SEC_W];
  wire [`SKD_SEC_W-1:0] sec_b = time_b[`SKD_TIME_SEC_LSB+:`SKD_SEC_W];
  wire [NF_W-1:0] nf_a = time_a[NF_W-1:0];
  wire [NF_W-1:0] nf_b = time_b[NF_W-1:0];

  // SIXTEEN-BIT PARTS
  // Each part is subtracted on its own, and the borrows ripple in the next
  // stage, to keep a 32-bit carry chain out of the stage after the issue
  // register.
  reg [16:0] sec_0_reg;
  reg [16:0] sec_1_reg;
  reg [SEC_HIGH_W-1:0] sec_2_reg;
  reg [16:0] nf_0_reg;
  reg [16:0] nf_1_reg;
  reg [NF_HIGH_W:0] nf_2_reg;

  always @(posedge clk) begin
    sec_0_reg <= {1'b0, sec_a[15:0]} - {1'b0, sec_b[15:0]};
    sec_1_reg <= {1'b0, sec_a[31:16]} - {1'b0, sec_b[31:16]};
    sec_2_reg <= sec_a[`SKD_SEC_W-1:32] - sec_b[`SKD_SEC_W-1:32];
    nf_0_reg  <= {1'b0, nf_a[15:0]} - {1'b0, nf_b[15:0]};
    nf_1_reg  <= {1'b0, nf_a[31:16]} - {1'b0, nf_b[31:16]};
    nf_2_reg  <= {1'b0, nf_a[NF_W-1:32]} - {1'b0, nf_b[NF_W-1:32]};
  end

  // BORROWS
  // The seconds difference is read modulo 2^48 as a signed number.
  wire sec_borrow_1 = sec_1_reg[16] | (sec_0_reg[16] & (sec_1_reg[15:0] == 16'd0));
  wire nf_borrow_1 = nf_1_reg[16] | (nf_0_reg[16] & (nf_1_reg[15:0] == 16'd0));

  reg [`SKD_SEC_W-1:0] sec_diff_reg;
  reg [NF_W:0] nf_diff_reg;

  always @(posedge clk) begin
    sec_diff_reg <= {
      sec_2_reg - {{(SEC_HIGH_W - 1) {1'b0}}, sec_borrow_1},
      sec_1_reg[15:0] - {15'd0, sec_0_reg[16]},
      sec_0_reg[15:0]
    };
    nf_diff_reg <= {
      nf_2_reg - {{NF_HIGH_W{1'b0}}, nf_borrow_1},
      nf_1_reg[15:0] - {15'd0, nf_0_reg[16]},
      nf_0_reg[15:0]
    };
  end

  // SECONDS TIMES 10^9
  // Seconds beyond +/-2^16 saturate whatever the rest, so only 17 bits are
  // multiplied, by three bytes of 10^9 (0x3B9ACA00).
  wire                 far = ~(&sec_diff_reg[`SKD_SEC_W-1:16]) & (|sec_diff_reg[`SKD_SEC_W-1:16]);
  wire signed [  16:0] sec_short = sec_diff_reg[16:0];

  reg                  far_reg;
  reg                  far_negative_reg;
  reg signed  [  25:0] product_3_reg;
  reg signed  [  25:0] product_2_reg;
  reg signed  [  25:0] product_1_reg;
  reg         [NF_W:0] nf_product_reg;

  always @(posedge clk) begin
    far_reg <= far;
    far_negative_reg <= sec_diff_reg[`SKD_SEC_W-1];
    product_3_reg <= sec_short * NS_PER_SEC_3;
    product_2_reg <= sec_short * NS_PER_SEC_2;
    product_1_reg <= sec_short * NS_PER_SEC_1;
    nf_product_reg <= nf_diff_reg;
  end

  // SUM
  // value = sec x 10^9 x 2^16 + nf, its four terms reduced to two by two
  // rows of full adders.
  wire [65:0] term_3 = {product_3_reg, 40'd0};
  wire [65:0] term_2 = {{8{product_2_reg[25]}}, product_2_reg, 32'd0};
  wire [65:0] term_1 = {{16{product_1_reg[25]}}, product_1_reg, 24'd0};
  wire [65:0] term_nf = {{(65 - NF_W) {nf_product_reg[NF_W]}}, nf_product_reg};

  function [65:0] carry_of;
    input [64:0] x;
    input [64:0] y;
    input [64:0] z;
    begin
      carry_of = {(x & y) | (x & z) | (y & z), 1'b0};
    end
  endfunction

  wire [65:0] row_a_sum = term_3 ^ term_2 ^ term_1;
  wire [65:0] row_a_carry = carry_of(term_3[64:0], term_2[64:0], term_1[64:0]);
  wire [65:0] carry_save_sum = row_a_sum ^ row_a_carry ^ term_nf;
  wire [65:0] carry_save_carry = carry_of(row_a_sum[64:0], row_a_carry[64:0], term_nf[64:0]);
  wire [65:0] value;

  skd_twt_part_add #(
      .WIDTH(66)
  ) u_sum (
      .clk     (clk),
      .a       (carry_save_sum),
      .b       (carry_save_carry),
      .carry_in(1'b0),
      .sum     (value)
  );

  reg far_hold_reg;
  reg far_negative_hold_reg;
  reg far_last_reg;
  reg far_negative_last_reg;

  always @(posedge clk) begin
    far_hold_reg <= far_reg;
    far_negative_hold_reg <= far_negative_reg;
    far_last_reg <= far_hold_reg;
    far_negative_last_reg <= far_negative_hold_reg;
  end

  wire signed [33:0] high_word = $signed(value[65:32]);
  wire [31:0] low_word = value[31:0];

  // SATURATION
  // The low word of D_MAX is zero, so the high word alone decides, except
  // for a value just above D_MAX.
  wire above = (high_word > D_MAX_HIGH) || ((high_word == D_MAX_HIGH) && (low_word != 32'd0));
  wire below = (high_word < -D_MAX_HIGH);

  always @(posedge clk) begin
    if ((far_last_reg && !far_negative_last_reg) || (!far_last_reg && above)) begin
      diff <= D_MAX;
      saturated <= 1'b1;
    end else if (far_last_reg || below) begin
      diff <= -D_MAX;
      saturated <= 1'b1;
    end else begin
      diff <= {high_word[31:0], low_word};
      saturated <= 1'b0;
    end
  end

endmodule
