// Multiplier of the sequencer: 32x32 from four 16x16 products, then a post-shift.
module skd_alu_mul (
    input  wire        clk,
    input  wire        rst,
    input  wire        issue,         // E1
    input  wire        saturate,
    input  wire [ 1:0] select_a,      // bit 0 high half, bit 1 signed
    input  wire [ 1:0] select_b,
    input  wire [ 5:0] shift,
    input  wire [63:0] operand_a,
    input  wire [63:0] operand_b,
    output wire        result_valid,  // E4
    output wire [63:0] result,
    output wire        clamped
);

  localparam WORD_W = 64;
  localparam HALF_W = 32;
  localparam PART_W = 17;
  localparam PRODUCT_W = 34;

  // OPERAND HALVES
  wire        [   HALF_W-1:0] half_a = select_a[0] ? operand_a[63:32] : operand_a[31:0];
  wire        [   HALF_W-1:0] half_b = select_b[0] ? operand_b[63:32] : operand_b[31:0];
  wire                        signed_a = select_a[1];
  wire                        signed_b = select_b[1];

  wire signed [   PART_W-1:0] a_low = {1'b0, half_a[15:0]};
  wire signed [   PART_W-1:0] a_high = {signed_a & half_a[31], half_a[31:16]};
  wire signed [   PART_W-1:0] b_low = {1'b0, half_b[15:0]};
  wire signed [   PART_W-1:0] b_high = {signed_b & half_b[31], half_b[31:16]};

  // STAGE E1: PARTIAL PRODUCTS
  // The outer products are kept modulo 2^32, which is exact for the low one
  // and enough for the high one, whose bits above 63 of the result drop out.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W-1:0] product_ll = a_low * b_low;
  wire signed [PRODUCT_W-1:0] product_hh = a_high * b_high;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [   HALF_W-1:0] part_ll_reg;
  reg signed  [PRODUCT_W-1:0] part_hl_reg;
  reg signed  [PRODUCT_W-1:0] part_lh_reg;
  reg         [   HALF_W-1:0] part_hh_reg;
  reg                         e2_valid_reg;
  reg                         e2_saturate_reg;
  reg                         e2_signed_reg;
  reg         [          5:0] e2_shift_reg;

  always @(posedge clk) begin
    part_ll_reg     <= product_ll[HALF_W-1:0];
    part_hl_reg     <= a_high * b_low;
    part_lh_reg     <= a_low * b_high;
    part_hh_reg     <= product_hh[HALF_W-1:0];
    e2_saturate_reg <= saturate;
    e2_signed_reg   <= signed_a | signed_b;
    e2_shift_reg    <= shift;
  end

  // STAGE E2: COMPRESSION AND LOW ADD
  // The outer products do not overlap, so they share one row of the 3:2
  // compressor and only the two middle products need their own.
  wire [WORD_W-1:0] row_outer = {part_hh_reg, part_ll_reg};
  wire [WORD_W-1:0] row_hl = {{14{part_hl_reg[PRODUCT_W-1]}}, part_hl_reg, 16'd0};
  wire [WORD_W-1:0] row_lh = {{14{part_lh_reg[PRODUCT_W-1]}}, part_lh_reg, 16'd0};
  wire [WORD_W-1:0] row_sum = row_outer ^ row_hl ^ row_lh;
  wire [WORD_W-1:0] row_carry = {
    (row_outer[62:0] & row_hl[62:0]) | (row_outer[62:0] & row_lh[62:0]) | (row_hl[62:0] & row_lh[62:0]),
    1'b0
  };
  wire [HALF_W:0] low_sum = {1'b0, row_sum[31:0]} + {1'b0, row_carry[31:0]};

  reg [HALF_W-1:0] e3_low_reg;
  reg e3_carry_reg;
  reg [HALF_W-1:0] e3_sum_high_reg;
  reg [HALF_W-1:0] e3_carry_high_reg;
  reg e3_valid_reg;
  reg e3_saturate_reg;
  reg e3_signed_reg;
  reg [5:0] e3_shift_reg;

  always @(posedge clk) begin
    e3_low_reg        <= low_sum[HALF_W-1:0];
    e3_carry_reg      <= low_sum[HALF_W];
    e3_sum_high_reg   <= row_sum[63:32];
    e3_carry_high_reg <= row_carry[63:32];
    e3_saturate_reg   <= e2_saturate_reg;
    e3_signed_reg     <= e2_signed_reg;
    e3_shift_reg      <= e2_shift_reg;
  end

  // STAGE E3: HIGH ADD
  wire [HALF_W-1:0] high_sum = e3_sum_high_reg + e3_carry_high_reg + {31'd0, e3_carry_reg};

  reg  [WORD_W-1:0] e4_product_reg;
  reg               e4_valid_reg;
  reg               e4_saturate_reg;
  reg               e4_signed_reg;
  reg  [       5:0] e4_shift_reg;

  always @(posedge clk) begin
    e4_product_reg  <= {high_sum, e3_low_reg};
    e4_saturate_reg <= e3_saturate_reg;
    e4_signed_reg   <= e3_signed_reg;
    e4_shift_reg    <= e3_shift_reg;
  end

  // STAGE E4: POST-SHIFT
  // A left shift by k overflows when any of the top k+1 bits differs from the
  // sign of a signed product, or is set in an unsigned one.
  wire negative = e4_signed_reg & e4_product_reg[63];
  wire [WORD_W-1:0] magnitude_bits = e4_product_reg ^ {WORD_W{negative}};
  wire [WORD_W-1:0] lost_bits = magnitude_bits >> (6'd63 - e4_shift_reg);
  wire [WORD_W-1:0] right_shifted = e4_signed_reg ? $unsigned(
      $signed(e4_product_reg) >>> e4_shift_reg
  ) : (e4_product_reg >> e4_shift_reg);
  wire [WORD_W-1:0] left_shifted = e4_product_reg << e4_shift_reg;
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
