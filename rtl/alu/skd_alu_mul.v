// Multiplier of the sequencer: 32x32 from eight short products, then a post-shift.
module skd_alu_mul (
    input  wire        clk,
    input  wire        rst,
    input  wire        issue,         // E1
    input  wire        saturate,
    input  wire        signed_a,
    input  wire        signed_b,
    input  wire [ 5:0] shift,
    input  wire [31:0] half_a,        // operand halves, chosen at issue
    input  wire [31:0] half_b,
    output wire        result_valid,  // E4
    output wire [63:0] result,
    output wire        clamped
);

  localparam WORD_W = 64;
  localparam HALF_W = 32;
  localparam PART_W = 17;  // a half of a operand, with its sign
  localparam WIDE_W = 27;  // product with a 10-bit digit of b
  localparam NARROW_W = 25;  // product with an 8-bit digit of b

  // Carry row of a 3:2 compressor, moved up by one place. Its top carry
  // leaves the word.
  /* verilator lint_off UNUSEDSIGNAL */
  function [WORD_W-1:0] carry_row;
    input [WORD_W-1:0] first;
    input [WORD_W-1:0] second;
    input [WORD_W-1:0] third;
    reg [WORD_W-1:0] majority;
    begin
      majority  = (first & second) | (first & third) | (second & third);
      carry_row = {majority[WORD_W-2:0], 1'b0};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // OPERAND DIGITS
  // Each 17-bit half of b is split into a low digit of 9 bits and a signed
  // high digit of 8, so that every product in E1 is at most 17x10 and its
  // carry chain is short.
  wire signed [  PART_W-1:0] a_low = {1'b0, half_a[15:0]};
  wire signed [  PART_W-1:0] a_high = {signed_a & half_a[31], half_a[31:16]};
  wire signed [         9:0] b_low_digit0 = {1'b0, half_b[8:0]};
  wire signed [         7:0] b_low_digit1 = {1'b0, half_b[15:9]};
  wire signed [         9:0] b_high_digit0 = {1'b0, half_b[24:16]};
  wire signed [         7:0] b_high_digit1 = {signed_b & half_b[31], half_b[31:25]};

  // STAGE E1: PRODUCTS
  // Products of a_low are never negative, so they are kept without sign.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  WIDE_W-1:0] product_ll0 = a_low * b_low_digit0;
  wire signed [NARROW_W-1:0] product_ll1 = a_low * b_low_digit1;
  wire signed [  WIDE_W-1:0] product_lh0 = a_low * b_high_digit0;
  wire signed [NARROW_W-1:0] product_hh1 = a_high * b_high_digit1;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [        24:0] part_ll0_reg;
  reg         [        22:0] part_ll1_reg;
  reg         [        24:0] part_lh0_reg;
  reg signed  [NARROW_W-1:0] part_lh1_reg;
  reg signed  [  WIDE_W-1:0] part_hl0_reg;
  reg signed  [NARROW_W-1:0] part_hl1_reg;
  reg signed  [  WIDE_W-1:0] part_hh0_reg;
  reg         [        22:0] part_hh1_reg;
  reg                        e2_valid_reg;
  reg                        e2_saturate_reg;
  reg                        e2_signed_reg;
  reg         [         5:0] e2_shift_reg;

  always @(posedge clk) begin
    part_ll0_reg    <= product_ll0[24:0];
    part_ll1_reg    <= product_ll1[22:0];
    part_lh0_reg    <= product_lh0[24:0];
    part_lh1_reg    <= a_low * b_high_digit1;
    part_hl0_reg    <= a_high * b_low_digit0;
    part_hl1_reg    <= a_high * b_low_digit1;
    part_hh0_reg    <= a_high * b_high_digit0;
    part_hh1_reg    <= product_hh1[22:0];
    e2_saturate_reg <= saturate;
    e2_signed_reg   <= signed_a | signed_b;
    e2_shift_reg    <= shift;
  end

  // STAGE E2: COMPRESSION TO TWO ROWS
  // Rows that do not overlap share one row, which leaves six. The top
  // product is kept modulo 2^23, because its bits above 63 drop out.
  wire [WORD_W-1:0] row_outer0 = {{5{part_hh0_reg[WIDE_W-1]}}, part_hh0_reg, 7'd0, part_ll0_reg};
  wire [WORD_W-1:0] row_outer1 = {part_hh1_reg, 9'd0, part_ll1_reg, 9'd0};
  wire [WORD_W-1:0] row_lh0 = {23'd0, part_lh0_reg, 16'd0};
  wire [WORD_W-1:0] row_hl0 = {{21{part_hl0_reg[WIDE_W-1]}}, part_hl0_reg, 16'd0};
  wire [WORD_W-1:0] row_lh1 = {{14{part_lh1_reg[NARROW_W-1]}}, part_lh1_reg, 25'd0};
  wire [WORD_W-1:0] row_hl1 = {{14{part_hl1_reg[NARROW_W-1]}}, part_hl1_reg, 25'd0};

  wire [WORD_W-1:0] level1_sum0 = row_outer0 ^ row_outer1 ^ row_lh0;
  wire [WORD_W-1:0] level1_carry0 = carry_row(row_outer0, row_outer1, row_lh0);
  wire [WORD_W-1:0] level1_sum1 = row_hl0 ^ row_lh1 ^ row_hl1;
  wire [WORD_W-1:0] level1_carry1 = carry_row(row_hl0, row_lh1, row_hl1);
  wire [WORD_W-1:0] level2_sum = level1_sum0 ^ level1_carry0 ^ level1_sum1;
  wire [WORD_W-1:0] level2_carry = carry_row(level1_sum0, level1_carry0, level1_sum1);
  wire [WORD_W-1:0] level3_sum = level2_sum ^ level2_carry ^ level1_carry1;
  wire [WORD_W-1:0] level3_carry = carry_row(level2_sum, level2_carry, level1_carry1);

  reg  [WORD_W-1:0] e3_sum_reg;
  reg  [WORD_W-1:0] e3_carry_reg;
  reg               e3_valid_reg;
  reg               e3_saturate_reg;
  reg               e3_signed_reg;
  reg  [       5:0] e3_shift_reg;

  always @(posedge clk) begin
    e3_sum_reg      <= level3_sum;
    e3_carry_reg    <= level3_carry;
    e3_saturate_reg <= e2_saturate_reg;
    e3_signed_reg   <= e2_signed_reg;
    e3_shift_reg    <= e2_shift_reg;
  end

  // STAGE E3: LOW AND HIGH ADDS
  // The high half is added both without and with a carry in, and the low
  // carry picks one in E4.
  wire [HALF_W:0] low_sum = {1'b0, e3_sum_reg[HALF_W-1:0]} + {1'b0, e3_carry_reg[HALF_W-1:0]};
  wire [HALF_W-1:0] high_sum = e3_sum_reg[WORD_W-1:HALF_W] + e3_carry_reg[WORD_W-1:HALF_W];
  wire [HALF_W-1:0] high_sum_carry = e3_sum_reg[WORD_W-1:HALF_W] +
      e3_carry_reg[WORD_W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, 1'b1};

  reg [HALF_W-1:0] e4_low_reg;
  reg e4_low_carry_reg;
  reg [HALF_W-1:0] e4_high_reg;
  reg [HALF_W-1:0] e4_high_carry_reg;
  reg e4_valid_reg;
  reg e4_saturate_reg;
  reg e4_signed_reg;
  reg [5:0] e4_shift_reg;

  always @(posedge clk) begin
    e4_low_reg        <= low_sum[HALF_W-1:0];
    e4_low_carry_reg  <= low_sum[HALF_W];
    e4_high_reg       <= high_sum;
    e4_high_carry_reg <= high_sum_carry;
    e4_saturate_reg   <= e3_saturate_reg;
    e4_signed_reg     <= e3_signed_reg;
    e4_shift_reg      <= e3_shift_reg;
  end

  wire [WORD_W-1:0] e4_product = {e4_low_carry_reg ? e4_high_carry_reg : e4_high_reg, e4_low_reg};

  // STAGE E4: POST-SHIFT
  // A left shift by k overflows when any of the top k+1 bits differs from the
  // sign of a signed product, or is set in an unsigned one.
  wire negative = e4_signed_reg & e4_product[63];
  wire [WORD_W-1:0] magnitude_bits = e4_product ^ {WORD_W{negative}};
  wire [WORD_W-1:0] lost_bits = magnitude_bits >> (6'd63 - e4_shift_reg);
  wire [WORD_W-1:0] right_shifted = e4_signed_reg ? $unsigned(
      $signed(e4_product) >>> e4_shift_reg
  ) : (e4_product >> e4_shift_reg);
  wire [WORD_W-1:0] left_shifted = e4_product << e4_shift_reg;
  wire overflow = e4_saturate_reg && (lost_bits != {WORD_W{1'b0}});
  wire [WORD_W-1:0] clamp = negative ? {1'b1, {(WORD_W - 1) {1'b0}}} : {1'b0, {(WORD_W - 1) {1'b1}}};

  assign result = !e4_saturate_reg ? right_shifted : (overflow ? clamp : left_shifted);
  assign clamped = e4_valid_reg & overflow;
  assign result_valid = e4_valid_reg;

  // VALID BITS
  always @(posedge clk) begin
    if (rst) begin
      e2_valid_reg <= 1'b0;
      e3_valid_reg <= 1'b0;
      e4_valid_reg <= 1'b0;
    end else begin
      e2_valid_reg <= issue;
      e3_valid_reg <= e2_valid_reg;
      e4_valid_reg <= e3_valid_reg;
    end
  end

endmodule
