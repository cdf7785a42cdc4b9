// Multiplier of the sequencer: 32x32 from four carry-save Booth products, then a post-shift.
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
  localparam PART_W = 17;  // a 16-bit half of an operand, with its sign
  localparam PRODUCTS = 4;
  localparam DIGITS = 9;  // radix-4 digits of a 17-bit multiplier
  localparam ROW_W = PART_W + 1;  // multiplicand times 0, 1 or 2
  localparam TREE_W = 34;  // carry-save pair of one product
  localparam TOP_W = WORD_W - HALF_W;  // the top product is only needed modulo 2^32
  localparam MIDDLE = 16;  // place of the two middle products

  // PRODUCT INDICES
  localparam PRODUCT_LL = 0;  // a[15:0] x b[15:0]
  localparam PRODUCT_LH = 1;  // a[15:0] x b[31:16]
  localparam PRODUCT_HL = 2;  // a[31:16] x b[15:0]
  localparam PRODUCT_HH = 3;  // a[31:16] x b[31:16]

  // Every Booth row has its sign bit inverted and stands in the tree as an
  // unsigned number, which leaves 2^(17+2i) to subtract for row i. The sum
  // over the nine rows is ROW_BIAS, and WORD_BIAS takes it off the four
  // products at their places in the word.
  localparam [WORD_W-1:0] ROW_BIAS = {
    {(WORD_W - PART_W - 2 * DIGITS) {1'b0}}, {DIGITS{2'b01}}, {PART_W{1'b0}}
  };
  localparam [WORD_W-1:0] WORD_BIAS = -(ROW_BIAS + (ROW_BIAS << MIDDLE) + (ROW_BIAS << MIDDLE) +
                                        (ROW_BIAS << HALF_W));

  // 3:2 COMPRESSOR ROWS
  function [WORD_W-1:0] sum_row;
    input [WORD_W-1:0] first;
    input [WORD_W-1:0] second;
    input [WORD_W-1:0] third;
    begin
      sum_row = first ^ second ^ third;
    end
  endfunction

  // The carry row is moved up by one place, and its top carry leaves the word.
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

  // FINAL ADDS
  // A half is added as a carry-select adder of 8-bit blocks, because
  // synthesis otherwise builds a 32-bit ripple carry that only just fits its
  // own estimate.
  `include "skd_select_add.vh"

  // OPERAND HALVES
  // The multiplier of each product is recoded. Every product but the top one
  // takes an unsigned half as its multiplier, so its top digit is never
  // negative.
  wire [         PART_W-1:0] a_low = {1'b0, half_a[15:0]};
  wire [         PART_W-1:0] a_high = {signed_a & half_a[31], half_a[31:16]};
  wire [         PART_W-1:0] b_low = {1'b0, half_b[15:0]};
  wire [         PART_W-1:0] b_high = {signed_b & half_b[31], half_b[31:16]};

  wire [PART_W*PRODUCTS-1:0] multiplicands = {a_high, a_high, b_high, a_low};
  wire [PART_W*PRODUCTS-1:0] multipliers = {b_high, b_low, a_low, b_low};

  // STAGE E1: BOOTH PRODUCTS
  // Each product leaves E1 as a carry-save pair whose sum is the product plus
  // the constants its rows owe. The pair is exact in 34 bits, because every
  // row of the tree is non-negative and no larger than that sum. The top
  // product uses 32 bits of its pair, and only its top digit can be negative.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TREE_W*PRODUCTS-1:0] tree_sum;
  wire [TREE_W*PRODUCTS-1:0] tree_carry;
  wire [       PRODUCTS-1:0] top_negated;

  genvar product;
  genvar digit;
  generate
    for (product = 0; product < PRODUCTS; product = product + 1) begin : g_product
      wire [PART_W-1:0] multiplicand = multiplicands[product*PART_W+:PART_W];
      wire [PART_W-1:0] multiplier = multipliers[product*PART_W+:PART_W];
      wire [ROW_W-1:0] times_one = {multiplicand[PART_W-1], multiplicand};
      wire [ROW_W-1:0] times_two = {multiplicand, 1'b0};
      wire [PART_W+1:0] window = {multiplier[PART_W-1], multiplier, 1'b0};
      wire [DIGITS-1:0] negated;
      wire [WORD_W-1:0] rows[0:DIGITS-1];

      // booth rows
      for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_digit
        wire [2:0] triple = window[2*digit+:3];
        wire one = triple[1] ^ triple[0];
        wire two = (triple[2] & ~triple[1] & ~triple[0]) | (~triple[2] & triple[1] & triple[0]);
        wire [ROW_W-1:0] row = (({ROW_W{one}} & times_one) | ({ROW_W{two}} & times_two)) ^
            {ROW_W{triple[2]}};
        wire [WORD_W-1:0] placed = {{(WORD_W - ROW_W) {1'b0}}, ~row[ROW_W-1], row[ROW_W-2:0]} <<
            (2 * digit);

        assign negated[digit] = triple[2];

        // The +1 of a negated row goes into the free column two places
        // below the next row.
        if (digit == 0) begin : g_first
          assign rows[digit] = placed;
        end else begin : g_next
          assign rows[digit] = placed |
              ({{(WORD_W - 1) {1'b0}}, negated[digit-1]} << (2 * digit - 2));
        end
      end

      // nine rows to two
      wire [WORD_W-1:0] level1_sum0 = sum_row(rows[0], rows[1], rows[2]);
      wire [WORD_W-1:0] level1_carry0 = carry_row(rows[0], rows[1], rows[2]);
      wire [WORD_W-1:0] level1_sum1 = sum_row(rows[3], rows[4], rows[5]);
      wire [WORD_W-1:0] level1_carry1 = carry_row(rows[3], rows[4], rows[5]);
      wire [WORD_W-1:0] level1_sum2 = sum_row(rows[6], rows[7], rows[8]);
      wire [WORD_W-1:0] level1_carry2 = carry_row(rows[6], rows[7], rows[8]);
      wire [WORD_W-1:0] level2_sum0 = sum_row(level1_sum0, level1_carry0, level1_sum1);
      wire [WORD_W-1:0] level2_carry0 = carry_row(level1_sum0, level1_carry0, level1_sum1);
      wire [WORD_W-1:0] level2_sum1 = sum_row(level1_carry1, level1_sum2, level1_carry2);
      wire [WORD_W-1:0] level2_carry1 = carry_row(level1_carry1, level1_sum2, level1_carry2);
      wire [WORD_W-1:0] level3_sum = sum_row(level2_sum0, level2_carry0, level2_sum1);
      wire [WORD_W-1:0] level3_carry = carry_row(level2_sum0, level2_carry0, level2_sum1);
      wire [WORD_W-1:0] pair_sum = sum_row(level3_sum, level3_carry, level2_carry1);
      wire [WORD_W-1:0] pair_carry = carry_row(level3_sum, level3_carry, level2_carry1);

      assign tree_sum[product*TREE_W+:TREE_W]   = pair_sum[TREE_W-1:0];
      assign tree_carry[product*TREE_W+:TREE_W] = pair_carry[TREE_W-1:0];
      assign top_negated[product]               = negated[DIGITS-1];
    end
  endgenerate
  /* verilator lint_on UNUSEDSIGNAL */

  reg [TREE_W-1:0] ll_sum_reg;
  reg [TREE_W-1:0] ll_carry_reg;
  reg [TREE_W-1:0] lh_sum_reg;
  reg [TREE_W-1:0] lh_carry_reg;
  reg [TREE_W-1:0] hl_sum_reg;
  reg [TREE_W-1:0] hl_carry_reg;
  reg [ TOP_W-1:0] hh_sum_reg;
  reg [ TOP_W-1:0] hh_carry_reg;
  reg              hh_negated_reg;  // +1 of a negative top digit of the top product
  reg              e2_valid_reg;
  reg              e2_saturate_reg;
  reg              e2_signed_reg;
  reg [       5:0] e2_shift_reg;

  always @(posedge clk) begin
    ll_sum_reg      <= tree_sum[PRODUCT_LL*TREE_W+:TREE_W];
    ll_carry_reg    <= tree_carry[PRODUCT_LL*TREE_W+:TREE_W];
    lh_sum_reg      <= tree_sum[PRODUCT_LH*TREE_W+:TREE_W];
    lh_carry_reg    <= tree_carry[PRODUCT_LH*TREE_W+:TREE_W];
    hl_sum_reg      <= tree_sum[PRODUCT_HL*TREE_W+:TREE_W];
    hl_carry_reg    <= tree_carry[PRODUCT_HL*TREE_W+:TREE_W];
    hh_sum_reg      <= tree_sum[PRODUCT_HH*TREE_W+:TOP_W];
    hh_carry_reg    <= tree_carry[PRODUCT_HH*TREE_W+:TOP_W];
    hh_negated_reg  <= top_negated[PRODUCT_HH];
    e2_saturate_reg <= saturate;
    e2_signed_reg   <= signed_a | signed_b;
    e2_shift_reg    <= shift;
  end

  // STAGE E2: COMPRESSION TO TWO ROWS
  // Nine rows, the bias among them, go to two. The top digit's +1 shares a
  // row with the low carry row, which ends below it.
  wire [WORD_W-1:0] row_ll_sum = {{(WORD_W - TREE_W) {1'b0}}, ll_sum_reg};
  wire [WORD_W-1:0] row_ll_carry = {{(WORD_W - TREE_W) {1'b0}}, ll_carry_reg} |
      ({{(WORD_W - 1) {1'b0}}, hh_negated_reg} << (HALF_W + 2 * (DIGITS - 1)));
  wire [WORD_W-1:0] row_lh_sum = {{(WORD_W - TREE_W - MIDDLE) {1'b0}}, lh_sum_reg, {MIDDLE{1'b0}}};
  wire [WORD_W-1:0] row_lh_carry = {
    {(WORD_W - TREE_W - MIDDLE) {1'b0}}, lh_carry_reg, {MIDDLE{1'b0}}
  };
  wire [WORD_W-1:0] row_hl_sum = {{(WORD_W - TREE_W - MIDDLE) {1'b0}}, hl_sum_reg, {MIDDLE{1'b0}}};
  wire [WORD_W-1:0] row_hl_carry = {
    {(WORD_W - TREE_W - MIDDLE) {1'b0}}, hl_carry_reg, {MIDDLE{1'b0}}
  };
  wire [WORD_W-1:0] row_hh_sum = {hh_sum_reg, {HALF_W{1'b0}}};
  wire [WORD_W-1:0] row_hh_carry = {hh_carry_reg, {HALF_W{1'b0}}};

  wire [WORD_W-1:0] merge1_sum0 = sum_row(row_ll_sum, row_ll_carry, row_lh_sum);
  wire [WORD_W-1:0] merge1_carry0 = carry_row(row_ll_sum, row_ll_carry, row_lh_sum);
  wire [WORD_W-1:0] merge1_sum1 = sum_row(row_lh_carry, row_hl_sum, row_hl_carry);
  wire [WORD_W-1:0] merge1_carry1 = carry_row(row_lh_carry, row_hl_sum, row_hl_carry);
  wire [WORD_W-1:0] merge1_sum2 = sum_row(row_hh_sum, row_hh_carry, WORD_BIAS);
  wire [WORD_W-1:0] merge1_carry2 = carry_row(row_hh_sum, row_hh_carry, WORD_BIAS);
  wire [WORD_W-1:0] merge2_sum0 = sum_row(merge1_sum0, merge1_carry0, merge1_sum1);
  wire [WORD_W-1:0] merge2_carry0 = carry_row(merge1_sum0, merge1_carry0, merge1_sum1);
  wire [WORD_W-1:0] merge2_sum1 = sum_row(merge1_carry1, merge1_sum2, merge1_carry2);
  wire [WORD_W-1:0] merge2_carry1 = carry_row(merge1_carry1, merge1_sum2, merge1_carry2);
  wire [WORD_W-1:0] merge3_sum = sum_row(merge2_sum0, merge2_carry0, merge2_sum1);
  wire [WORD_W-1:0] merge3_carry = carry_row(merge2_sum0, merge2_carry0, merge2_sum1);

  reg [WORD_W-1:0] e3_sum_reg;
  reg [WORD_W-1:0] e3_carry_reg;
  reg e3_valid_reg;
  reg e3_saturate_reg;
  reg e3_signed_reg;
  reg [5:0] e3_shift_reg;

  always @(posedge clk) begin
    e3_sum_reg      <= sum_row(merge3_sum, merge3_carry, merge2_carry1);
    e3_carry_reg    <= carry_row(merge3_sum, merge3_carry, merge2_carry1);
    e3_saturate_reg <= e2_saturate_reg;
    e3_signed_reg   <= e2_signed_reg;
    e3_shift_reg    <= e2_shift_reg;
  end

  // STAGE E3: FINAL ADD
  // The high half is added both without and with a carry in, and the low
  // carry picks one.
  wire [HALF_W:0] low_sum = select_add(e3_sum_reg[HALF_W-1:0], e3_carry_reg[HALF_W-1:0], 1'b0);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HALF_W:0] high_sum = select_add(
      e3_sum_reg[WORD_W-1:HALF_W], e3_carry_reg[WORD_W-1:HALF_W], 1'b0
  );
  wire [HALF_W:0] high_sum_carry = select_add(
      e3_sum_reg[WORD_W-1:HALF_W], e3_carry_reg[WORD_W-1:HALF_W], 1'b1
  );
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WORD_W-1:0] final_sum = {
    low_sum[HALF_W] ? high_sum_carry[HALF_W-1:0] : high_sum[HALF_W-1:0], low_sum[HALF_W-1:0]
  };

  reg [WORD_W-1:0] e4_product_reg;
  reg e4_valid_reg;
  reg e4_saturate_reg;
  reg e4_signed_reg;
  reg [5:0] e4_shift_reg;

  always @(posedge clk) begin
    e4_product_reg  <= final_sum;
    e4_saturate_reg <= e3_saturate_reg;
    e4_signed_reg   <= e3_signed_reg;
    e4_shift_reg    <= e3_shift_reg;
  end

  // STAGE E4: POST-SHIFT
  // A left shift by k overflows unless the top k+1 bits of the product are
  // all clear, or all set in a signed product.
  wire negative = e4_signed_reg & e4_product_reg[63];
  wire [WORD_W-1:0] top_bits = {WORD_W{1'b1}} << ~e4_shift_reg;
  wire top_clear = ((e4_product_reg & top_bits) == {WORD_W{1'b0}});
  wire top_set = ((~e4_product_reg & top_bits) == {WORD_W{1'b0}});
  wire overflow = e4_saturate_reg && !(top_clear || (e4_signed_reg && top_set));
  wire [WORD_W-1:0] right_shifted = e4_signed_reg ? $unsigned(
      $signed(e4_product_reg) >>> e4_shift_reg
  ) : (e4_product_reg >> e4_shift_reg);
  wire [WORD_W-1:0] left_shifted = e4_product_reg << e4_shift_reg;
  wire [WORD_W-1:0] clamp = negative ? {1'b1, {(WORD_W - 1) {1'b0}}} : {1'b0, {(WORD_W - 1) {1'b1}}};

  assign result = overflow ? clamp : (e4_saturate_reg ? left_shifted : right_shifted);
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
