// Two-stage adder, logic, shift and bit-count unit of the sequencer.
`include "skd_alu_ops.vh"

module skd_alu_exec (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      issue,        // E1
    input  wire [               6:0] op,
    input  wire [               5:0] rd,
    input  wire [              63:0] operand_a,
    input  wire [              63:0] operand_b,
    input  wire [              63:0] addend,       // operand b or imm, inverted to subtract
    input  wire                      subtract,
    input  wire                      carry_in,     // adds the carry flag
    input  wire [              31:0] imm,
    input  wire                      carry,
    output wire                      write_en,     // E2
    output wire [               5:0] write_addr,
    output wire [              63:0] write_data,
    output wire                      carry_write,
    output wire                      carry_next,
    output wire [`SKD_ALU_SAT_W-1:0] clamped
);

  localparam WORD_W = 64;
  localparam HALF_W = 32;
  localparam QUARTER_W = 16;
  localparam AMOUNT_W = 7;

  // RESULT SELECTS
  localparam RESULT_SUM = 2'd0;
  localparam RESULT_COMPARE = 2'd1;
  localparam RESULT_MINMAX = 2'd2;
  localparam RESULT_OTHER = 2'd3;

  localparam [WORD_W-1:0] MAX_VALUE = {1'b0, {(WORD_W - 1) {1'b1}}};
  localparam [WORD_W-1:0] MIN_VALUE = {1'b1, {(WORD_W - 1) {1'b0}}};

  // STAGE E1: DECODE
  wire op_sets_carry = (op == `SKD_OP_ADDC) || (op == `SKD_OP_ADC) ||
                       (op == `SKD_OP_SUBC) || (op == `SKD_OP_SBC);
  wire op_shift_saturate = (op == `SKD_OP_SHLS) || (op == `SKD_OP_SHLSV);
  wire op_shift_variable = (op == `SKD_OP_SHLV) || (op == `SKD_OP_SHRV) ||
                           (op == `SKD_OP_SARV) || (op == `SKD_OP_SHLSV);

  reg [1:0] result_select;

  always @(*) begin
    case (op)
      `SKD_OP_ADD, `SKD_OP_SUB, `SKD_OP_ADDS, `SKD_OP_SUBS, `SKD_OP_ADDC, `SKD_OP_ADC,
      `SKD_OP_SUBC, `SKD_OP_SBC, `SKD_OP_ADDI:
      result_select = RESULT_SUM;
      `SKD_OP_SLT, `SKD_OP_SLTU: result_select = RESULT_COMPARE;
      `SKD_OP_MIN, `SKD_OP_MAX: result_select = RESULT_MINMAX;
      default: result_select = RESULT_OTHER;
    endcase
  end

  // STAGE E1: LOW ADD
  wire [WORD_W-1:0] immediate = {{HALF_W{imm[31]}}, imm};
  // The low word is added in two halves of 16 bits. The upper half is formed
  // with and without a carry in, and the carry of the lower half picks one.
  wire carry_low_in = carry_in ? (carry ^ subtract) : subtract;
  wire [QUARTER_W:0] low_quarter = {1'b0, operand_a[QUARTER_W-1:0]} +
      {1'b0, addend[QUARTER_W-1:0]} + {{QUARTER_W{1'b0}}, carry_low_in};
  wire [QUARTER_W:0] high_quarter = {1'b0, operand_a[HALF_W-1:QUARTER_W]} +
      {1'b0, addend[HALF_W-1:QUARTER_W]};
  wire [QUARTER_W:0] high_quarter_carry = {1'b0, operand_a[HALF_W-1:QUARTER_W]} +
      {1'b0, addend[HALF_W-1:QUARTER_W]} + {{QUARTER_W{1'b0}}, 1'b1};
  wire [HALF_W:0] low_sum = {
    low_quarter[QUARTER_W] ? high_quarter_carry : high_quarter, low_quarter[QUARTER_W-1:0]
  };

  // STAGE E1: SHIFTS
  wire [AMOUNT_W-1:0] amount = op_shift_variable ? operand_b[AMOUNT_W-1:0] : {1'b0, imm[5:0]};
  wire amount_wide = amount[AMOUNT_W-1];
  wire [WORD_W-1:0] sign_fill = {WORD_W{operand_a[63]}};
  wire [WORD_W-1:0] shifted_left = amount_wide ? {WORD_W{1'b0}} : (operand_a << amount[5:0]);
  wire [  WORD_W-1:0] shifted_right_logical = amount_wide ? {WORD_W{1'b0}} : (operand_a >> amount[5:0]);
  wire [WORD_W-1:0] shifted_right_arith = amount_wide ? sign_fill : $unsigned(
      $signed(operand_a) >>> amount[5:0]
  );

  // A left shift by k keeps the value when the top k+1 bits all equal the
  // sign. The bits that must be clear are gathered here and tested in E2.
  wire [WORD_W-1:0] magnitude_bits = operand_a ^ sign_fill;
  wire [WORD_W-1:0] lost_bits = amount_wide ? operand_a : (magnitude_bits >> (6'd63 - amount[5:0]));

  // STAGE E1: BIT COUNTS
  function [6:0] count_leading_zeros;
    input [WORD_W-1:0] value;
    reg [WORD_W-1:0] rest;
    reg [6:0] count;
    begin
      rest  = value;
      count = 7'd0;
      if (rest[63:32] == 32'd0) begin
        count = count + 7'd32;
        rest  = rest << 32;
      end
      if (rest[63:48] == 16'd0) begin
        count = count + 7'd16;
        rest  = rest << 16;
      end
      if (rest[63:56] == 8'd0) begin
        count = count + 7'd8;
        rest  = rest << 8;
      end
      if (rest[63:60] == 4'd0) begin
        count = count + 7'd4;
        rest  = rest << 4;
      end
      if (rest[63:62] == 2'd0) begin
        count = count + 7'd2;
        rest  = rest << 2;
      end
      if (rest[63] == 1'b0) begin
        count = count + 7'd1;
        rest  = rest << 1;
      end
      if (value == {WORD_W{1'b0}}) begin
        count = 7'd64;
      end
      count_leading_zeros = count;
    end
  endfunction

  function [WORD_W-1:0] reverse;
    input [WORD_W-1:0] value;
    integer bit_index;
    begin
      reverse = {WORD_W{1'b0}};
      for (bit_index = 0; bit_index < WORD_W; bit_index = bit_index + 1) begin
        reverse[bit_index] = value[WORD_W-1-bit_index];
      end
    end
  endfunction

  // STAGE E1: RECIPROCAL SEED
  wire [HALF_W-1:0] seed;
  wire              operand_zero = (operand_a == {WORD_W{1'b0}});

  skd_alu_seed u_seed (
      .index(operand_a[62:55]),
      .seed (seed)
  );

  // STAGE E1: OTHER RESULTS
  reg [WORD_W-1:0] other;

  always @(*) begin
    case (op)
      `SKD_OP_AND: other = operand_a & operand_b;
      `SKD_OP_OR: other = operand_a | operand_b;
      `SKD_OP_XOR: other = operand_a ^ operand_b;
      `SKD_OP_ANDI: other = operand_a & immediate;
      `SKD_OP_ORI: other = operand_a | immediate;
      `SKD_OP_XORI: other = operand_a ^ immediate;
      `SKD_OP_LIH: other = {imm, operand_a[31:0]};
      `SKD_OP_SHL, `SKD_OP_SHLS, `SKD_OP_SHLV, `SKD_OP_SHLSV: other = shifted_left;
      `SKD_OP_SHR, `SKD_OP_SHRV: other = shifted_right_logical;
      `SKD_OP_SAR, `SKD_OP_SARV: other = shifted_right_arith;
      `SKD_OP_CLZ: other = {57'd0, count_leading_zeros(operand_a)};
      `SKD_OP_CTZ: other = {57'd0, count_leading_zeros(reverse(operand_a))};
      `SKD_OP_RSEED: other = operand_zero ? {32'd0, {HALF_W{1'b1}}} : {32'd0, seed};
      default: other = {WORD_W{1'b0}};
    endcase
  end

  // E2 REGISTERS
  reg              valid_reg;
  reg [       5:0] rd_reg;
  reg [       6:0] op_reg;
  reg [       1:0] result_select_reg;
  reg              sets_carry_reg;
  reg              subtract_reg;
  reg [HALF_W-1:0] low_reg;
  reg              low_carry_reg;
  reg [HALF_W-1:0] high_a_reg;
  reg [HALF_W-1:0] high_b_reg;
  reg [WORD_W-1:0] operand_a_reg;
  reg [WORD_W-1:0] operand_b_reg;
  reg [WORD_W-1:0] other_reg;
  reg [WORD_W-1:0] lost_bits_reg;
  reg              shift_saturate_reg;
  reg              seed_zero_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    rd_reg             <= rd;
    op_reg             <= op;
    result_select_reg  <= result_select;
    sets_carry_reg     <= op_sets_carry;
    subtract_reg       <= subtract;
    low_reg            <= low_sum[HALF_W-1:0];
    low_carry_reg      <= low_sum[HALF_W];
    high_a_reg         <= operand_a[63:32];
    high_b_reg         <= addend[63:32];
    operand_a_reg      <= operand_a;
    operand_b_reg      <= operand_b;
    other_reg          <= other;
    lost_bits_reg      <= lost_bits;
    shift_saturate_reg <= op_shift_saturate;
    seed_zero_reg      <= (op == `SKD_OP_RSEED) && operand_zero;
  end

  // STAGE E2: HIGH ADD
  // Both carries into the high half are added beside each other, and the
  // registered low carry picks one, so it does not start the carry chain.
  // x + y + 1 is taken as ~(~x + ~y), which keeps it a plain two-input add.
  wire [HALF_W:0] high_sum_plain = {1'b0, high_a_reg} + {1'b0, high_b_reg};
  wire [HALF_W:0] high_sum_inverted = {1'b1, ~high_a_reg} + {1'b1, ~high_b_reg};
  wire [HALF_W:0] high_sum = low_carry_reg ? ~high_sum_inverted : high_sum_plain;
  wire [WORD_W-1:0] sum = {high_sum[HALF_W-1:0], low_reg};
  wire carry_out = high_sum[HALF_W];
  wire overflow = (high_a_reg[31] == high_b_reg[31]) && (high_sum[31] != high_a_reg[31]);
  wire less_signed = (high_a_reg[31] == high_b_reg[31]) ? high_a_reg[31] : sum[63];
  wire less_unsigned = ~carry_out;

  // STAGE E2: SELECT
  wire sum_clamps = overflow && ((op_reg == `SKD_OP_ADDS) || (op_reg == `SKD_OP_SUBS));
  wire shift_clamps = shift_saturate_reg && (lost_bits_reg != {WORD_W{1'b0}});
  wire [WORD_W-1:0] clamp = operand_a_reg[63] ? MIN_VALUE : MAX_VALUE;
  wire take_a = (op_reg == `SKD_OP_MIN) ? less_signed : ~less_signed;

  reg [WORD_W-1:0] result;

  always @(*) begin
    case (result_select_reg)
      RESULT_SUM: result = sum_clamps ? clamp : sum;
      RESULT_COMPARE: result = {63'd0, (op_reg == `SKD_OP_SLT) ? less_signed : less_unsigned};
      RESULT_MINMAX: result = take_a ? operand_a_reg : operand_b_reg;
      default: result = shift_clamps ? clamp : other_reg;
    endcase
  end

  assign write_en = valid_reg && (rd_reg != 6'd0);
  assign write_addr = rd_reg;
  assign write_data = result;
  assign carry_write = valid_reg && sets_carry_reg;
  assign carry_next = subtract_reg ? ~carry_out : carry_out;

  assign clamped[`SKD_ALU_SAT_ADD] = valid_reg && sum_clamps && !subtract_reg;
  assign clamped[`SKD_ALU_SAT_SUB] = valid_reg && sum_clamps && subtract_reg;
  assign clamped[`SKD_ALU_SAT_MUL] = 1'b0;
  assign clamped[`SKD_ALU_SAT_SHIFT] = valid_reg && shift_clamps;
  assign clamped[`SKD_ALU_SAT_RECIP] = valid_reg && seed_zero_reg;

endmodule
