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
    input  wire                      add_carry,    // adds the carry flag
    input  wire [              31:0] imm,
    input  wire                      carry_flag,
    output wire                      write_en,     // E2
    output wire [               5:0] write_addr,
    output wire [              63:0] write_data,
    output wire                      carry_write,
    output wire                      carry_next,
    output wire [`SKD_ALU_SAT_W-1:0] clamped
);

  localparam WORD_W = 64;
  localparam HALF_W = 32;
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
  wire op_shift_arith = (op == `SKD_OP_SAR) || (op == `SKD_OP_SARV);
  wire op_count = (op == `SKD_OP_CLZ) || (op == `SKD_OP_CTZ);
  wire operand_zero = (operand_a == {WORD_W{1'b0}});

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

  // STAGE E1: ADD
  // The low half is added with its carry in. The high half is added both
  // without and with a carry in, and E2 picks one by the low carry, so no
  // carry runs past one half in a stage.
  `include "skd_select_add.vh"

  wire carry_low_in = add_carry ? (carry_flag ^ subtract) : subtract;
  wire [HALF_W:0] low_sum = select_add(operand_a[HALF_W-1:0], addend[HALF_W-1:0], carry_low_in);
  wire [HALF_W:0] high_sum_plain = select_add(
      operand_a[WORD_W-1:HALF_W], addend[WORD_W-1:HALF_W], 1'b0
  );
  wire [HALF_W:0] high_sum_carried = select_add(
      operand_a[WORD_W-1:HALF_W], addend[WORD_W-1:HALF_W], 1'b1
  );

  // STAGE E1: SHIFTS
  wire [AMOUNT_W-1:0] amount = op_shift_variable ? operand_b[AMOUNT_W-1:0] : {1'b0, imm[5:0]};
  wire amount_wide = amount[AMOUNT_W-1];
  wire [WORD_W-1:0] sign_fill = {WORD_W{operand_a[63]}};
  wire fill = op_shift_arith & operand_a[63];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_W:0] shifted_wide = $signed({fill, operand_a}) >>> amount[5:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WORD_W-1:0] shifted_left = amount_wide ? {WORD_W{1'b0}} : (operand_a << amount[5:0]);
  wire [WORD_W-1:0] shifted_right = amount_wide ? {WORD_W{fill}} : shifted_wide[WORD_W-1:0];

  // A left shift by k keeps the value when the top k+1 bits all equal the
  // sign. An amount of 64 or more keeps only zero.
  wire [WORD_W-1:0] magnitude_bits = operand_a ^ sign_fill;
  wire [WORD_W-1:0] top_bits = {WORD_W{1'b1}} << ~amount[5:0];
  wire shift_loses = amount_wide ? !operand_zero : ((magnitude_bits & top_bits) != {WORD_W{1'b0}});

  // STAGE E1: RECIPROCAL SEED
  wire [HALF_W-1:0] seed;

  skd_alu_seed u_seed (
      .index(operand_a[62:55]),
      .seed (seed)
  );

  // STAGE E1: OTHER RESULTS
  wire [WORD_W-1:0] immediate = {{HALF_W{imm[31]}}, imm};

  reg  [WORD_W-1:0] other;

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
      `SKD_OP_SHR, `SKD_OP_SHRV, `SKD_OP_SAR, `SKD_OP_SARV: other = shifted_right;
      `SKD_OP_RSEED: other = operand_zero ? {32'd0, {HALF_W{1'b1}}} : {32'd0, seed};
      default: other = {WORD_W{1'b0}};
    endcase
  end

  // E2 REGISTERS
  reg              valid_reg;
  reg [       5:0] rd_reg;
  reg [       1:0] result_select_reg;
  reg              sum_saturate_reg;
  reg              compare_signed_reg;
  reg              minimum_reg;
  reg              sets_carry_reg;
  reg              subtract_reg;
  reg [HALF_W-1:0] low_reg;
  reg              low_carry_reg;
  reg [  HALF_W:0] high_plain_reg;
  reg [  HALF_W:0] high_carried_reg;
  reg              signs_agree_reg;
  reg [WORD_W-1:0] operand_a_reg;
  reg [WORD_W-1:0] operand_b_reg;
  reg [WORD_W-1:0] other_reg;
  reg              shift_clamps_reg;
  reg              count_reg;
  reg              count_trailing_reg;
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
    result_select_reg  <= result_select;
    sum_saturate_reg   <= (op == `SKD_OP_ADDS) || (op == `SKD_OP_SUBS);
    compare_signed_reg <= (op == `SKD_OP_SLT);
    minimum_reg        <= (op == `SKD_OP_MIN);
    sets_carry_reg     <= op_sets_carry;
    subtract_reg       <= subtract;
    low_reg            <= low_sum[HALF_W-1:0];
    low_carry_reg      <= low_sum[HALF_W];
    high_plain_reg     <= high_sum_plain;
    high_carried_reg   <= high_sum_carried;
    signs_agree_reg    <= (operand_a[63] == addend[63]);
    operand_a_reg      <= operand_a;
    operand_b_reg      <= operand_b;
    other_reg          <= other;
    shift_clamps_reg   <= op_shift_saturate && shift_loses;
    count_reg          <= op_count;
    count_trailing_reg <= (op == `SKD_OP_CTZ);
    seed_zero_reg      <= (op == `SKD_OP_RSEED) && operand_zero;
  end

  // STAGE E2: CARRY SELECT
  wire [HALF_W:0] high_sum = low_carry_reg ? high_carried_reg : high_plain_reg;
  wire [WORD_W-1:0] sum = {high_sum[HALF_W-1:0], low_reg};
  wire carry_out = high_sum[HALF_W];
  wire overflow = signs_agree_reg && (sum[63] != operand_a_reg[63]);
  wire less_signed = signs_agree_reg ? operand_a_reg[63] : sum[63];
  wire less_unsigned = ~carry_out;

  // STAGE E2: BIT COUNTS
  // leading zeros of a byte, 0 to 7, as a zero byte is flagged apart
  function [2:0] byte_leading_zeros;
    input [7:0] value;
    begin
      casez (value)
        8'b1???????: byte_leading_zeros = 3'd0;
        8'b01??????: byte_leading_zeros = 3'd1;
        8'b001?????: byte_leading_zeros = 3'd2;
        8'b0001????: byte_leading_zeros = 3'd3;
        8'b00001???: byte_leading_zeros = 3'd4;
        8'b000001??: byte_leading_zeros = 3'd5;
        8'b0000001?: byte_leading_zeros = 3'd6;
        default: byte_leading_zeros = 3'd7;
      endcase
    end
  endfunction

  // The count of a field is that of its upper half, or half the width plus
  // that of its lower half when the upper half is zero.
  function [6:0] count_leading_zeros;
    input [WORD_W-1:0] value;
    reg [7:0] byte_zero;
    reg [23:0] byte_count;
    reg [3:0] pair_zero;
    reg [15:0] pair_count;
    reg [1:0] quad_zero;
    reg [9:0] quad_count;
    integer index;
    begin
      for (index = 0; index < 8; index = index + 1) begin
        byte_zero[index] = (value[index*8+:8] == 8'd0);
        byte_count[index*3+:3] = byte_leading_zeros(value[index*8+:8]);
      end
      for (index = 0; index < 4; index = index + 1) begin
        pair_zero[index] = byte_zero[2*index+1] & byte_zero[2*index];
        pair_count[index*4+:4] = byte_zero[2*index+1] ? {1'b1, byte_count[(2*index)*3+:3]} :
            {1'b0, byte_count[(2*index+1)*3+:3]};
      end
      for (index = 0; index < 2; index = index + 1) begin
        quad_zero[index] = pair_zero[2*index+1] & pair_zero[2*index];
        quad_count[index*5+:5] = pair_zero[2*index+1] ? {1'b1, pair_count[(2*index)*4+:4]} :
            {1'b0, pair_count[(2*index+1)*4+:4]};
      end
      if (quad_zero[1] && quad_zero[0]) begin
        count_leading_zeros = 7'd64;
      end else if (quad_zero[1]) begin
        count_leading_zeros = {2'b01, quad_count[4:0]};
      end else begin
        count_leading_zeros = {2'b00, quad_count[9:5]};
      end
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

  wire [WORD_W-1:0] count_source = count_trailing_reg ? reverse(operand_a_reg) : operand_a_reg;
  wire [6:0] count = count_leading_zeros(count_source);

  // STAGE E2: SELECT
  wire sum_clamps = overflow && sum_saturate_reg;
  wire [WORD_W-1:0] clamp = operand_a_reg[63] ? MIN_VALUE : MAX_VALUE;
  wire take_a = minimum_reg ? less_signed : ~less_signed;

  reg [WORD_W-1:0] result;

  always @(*) begin
    case (result_select_reg)
      RESULT_SUM: result = sum_clamps ? clamp : sum;
      RESULT_COMPARE: result = {63'd0, compare_signed_reg ? less_signed : less_unsigned};
      RESULT_MINMAX: result = take_a ? operand_a_reg : operand_b_reg;
      default: begin
        if (shift_clamps_reg) begin
          result = clamp;
        end else if (count_reg) begin
          result = {57'd0, count};
        end else begin
          result = other_reg;
        end
      end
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
  assign clamped[`SKD_ALU_SAT_SHIFT] = valid_reg && shift_clamps_reg;
  assign clamped[`SKD_ALU_SAT_RECIP] = valid_reg && seed_zero_reg;

endmodule
