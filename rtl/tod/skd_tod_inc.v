// Forms the counter increments for the rate, the slew bound and the slew remainder.
module skd_tod_inc (
    input  wire        clk,
    input  wire        rst,
    input  wire        start,
    input  wire [31:0] rate,           // signed, 2^-48 per LSB
    input  wire [43:0] bound,          // 2^-48/12 ns units, at most 2^-12 P
    input  wire [43:0] slew_rem,       // 2^-48/12 ns units, below the bound
    input  wire        slew_negative,
    output wire        busy,
    output wire        commit,
    output wire [51:0] inc_base,       // {sub, frac}, plus 2 ns
    output wire [51:0] inc_plus,
    output wire [51:0] inc_minus,
    output wire [51:0] inc_rem
);

  localparam DIGITS = 11;
  localparam DIV_W = DIGITS * 4;

  // P = 2 ns + PERIOD_FRAC x 2^-48 ns + 4 x 2^-48/12 ns. The rate term is
  // divided with a bias of 12 x 2^39 added, which is taken back here.
  localparam [47:0] BASE_FRAC = 48'd22906492245333;
  localparam [3:0] PERIOD_SUB = 4'd4;
  localparam [26:0] BIAS_HI = 27'h600_0000;  // 3 x 2^41 above bit 16
  localparam [51:0] PERIOD_INC = {PERIOD_SUB, 48'd23456248059221};

  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_MUL = 4'd1;
  localparam [3:0] STATE_BIAS = 4'd2;
  localparam [3:0] STATE_DIV = 4'd3;
  localparam [3:0] STATE_WAIT = 4'd4;
  localparam [3:0] STATE_BASE_LO = 4'd5;
  localparam [3:0] STATE_BASE_HI = 4'd6;
  localparam [3:0] STATE_DER_LO = 4'd7;
  localparam [3:0] STATE_DER_HI = 4'd8;

  reg [3:0] state_reg;
  reg [3:0] state_next;

  // INPUTS
  reg [31:0] rate_reg;
  reg [DIV_W-1:0] bound_reg;
  reg [DIV_W-1:0] rem_reg;
  reg negative_reg;

  // RATE TIMES 25
  reg [20:0] prod_lo_reg;
  reg [20:0] prod_hi_reg;
  reg [DIV_W-1:0] biased_reg;

  // BASE AND DERIVED VALUES
  // The 48-bit fractions are added in 16-bit segments, one a cycle, with
  // the derived values one segment behind the base. Their operands are
  // registered a state ahead, so no state decode sits before the adders.
  reg [3:0] base_sub_reg;
  reg [47:0] base_reg;
  reg base_carry_reg;
  reg [3:0] plus_sub_reg;
  reg [31:0] plus_reg;
  reg plus_carry_reg;
  reg [3:0] minus_sub_reg;
  reg [31:0] minus_reg;
  reg minus_borrow_reg;
  reg [3:0] rem_sub_reg;
  reg [31:0] rem_lo_reg;
  reg rem_carry_reg;
  reg [15:0] last_base_reg;
  reg [15:0] bound_segment_reg;
  reg [15:0] rem_segment_reg;

  // RESULTS
  reg [51:0] out_base_reg;
  reg [51:0] out_plus_reg;
  reg [51:0] out_minus_reg;
  reg [51:0] out_rem_reg;
  reg commit_reg;

  wire [DIV_W-1:0] rate_quot;
  wire [3:0] rate_mod;
  wire [DIV_W-1:0] bound_quot;
  wire [3:0] bound_mod;
  wire [DIV_W-1:0] rem_quot;
  wire [3:0] rem_mod;
  wire div_done;
  wire bound_done;
  wire rem_done;
  wire [47:0] rate_quot_full = {{(48 - DIV_W) {1'b0}}, rate_quot};
  wire [47:0] bound_quot_full = {{(48 - DIV_W) {1'b0}}, bound_quot};
  wire [47:0] rem_quot_full = {{(48 - DIV_W) {1'b0}}, rem_quot};
  wire div_start = (state_reg == STATE_DIV);

  skd_tod_div12 #(
      .DIGITS(DIGITS)
  ) u_div_rate (
      .clk      (clk),
      .rst      (rst),
      .start    (div_start),
      .dividend (biased_reg),
      .quotient (rate_quot),
      .remainder(rate_mod),
      .done     (div_done)
  );

  skd_tod_div12 #(
      .DIGITS(DIGITS)
  ) u_div_bound (
      .clk      (clk),
      .rst      (rst),
      .start    (div_start),
      .dividend (bound_reg),
      .quotient (bound_quot),
      .remainder(bound_mod),
      .done     (bound_done)
  );

  skd_tod_div12 #(
      .DIGITS(DIGITS)
  ) u_div_rem (
      .clk      (clk),
      .rst      (rst),
      .start    (div_start),
      .dividend (rem_reg),
      .quotient (rem_quot),
      .remainder(rem_mod),
      .done     (rem_done)
  );

  // SEGMENT SELECT
  // The base takes segment 0, 1, 2 in BASE_LO, BASE_HI, DER_LO, and the
  // derived values take the same segment one state later.
  reg [15:0] base_const;
  reg [15:0] rate_segment;
  reg [15:0] bound_segment;
  reg [15:0] rem_segment;
  always @(*) begin
    case (state_reg)
      STATE_BASE_LO: begin
        base_const    = BASE_FRAC[15:0];
        rate_segment  = rate_quot_full[15:0];
        bound_segment = bound_quot_full[15:0];
        rem_segment   = rem_quot_full[15:0];
      end
      STATE_BASE_HI: begin
        base_const    = BASE_FRAC[31:16];
        rate_segment  = rate_quot_full[31:16];
        bound_segment = bound_quot_full[31:16];
        rem_segment   = rem_quot_full[31:16];
      end
      default: begin
        base_const    = BASE_FRAC[47:32];
        rate_segment  = rate_quot_full[47:32];
        bound_segment = bound_quot_full[47:32];
        rem_segment   = rem_quot_full[47:32];
      end
    endcase
  end

  // BASE
  wire [4:0] base_sub_sum = {1'b0, PERIOD_SUB} + {1'b0, rate_mod};
  wire base_sub_wrap = (base_sub_sum >= 5'd12);
  wire [3:0] base_sub_fixed = base_sub_wrap ? base_sub_sum[3:0] - 4'd12 : base_sub_sum[3:0];
  wire base_carry_in = (state_reg == STATE_BASE_LO) ? base_sub_wrap : base_carry_reg;
  wire [16:0] base_sum = {1'b0, base_const} + {1'b0, rate_segment} + {16'd0, base_carry_in};

  // DIGITS OF THE DERIVED VALUES, FORMED WITH THE BASE DIGIT
  wire [4:0] plus_sub_sum = {1'b0, base_sub_fixed} + {1'b0, bound_mod};
  wire plus_sub_wrap = (plus_sub_sum >= 5'd12);
  wire [3:0] plus_sub_fixed = plus_sub_wrap ? plus_sub_sum[3:0] - 4'd12 : plus_sub_sum[3:0];
  wire minus_sub_wrap = (base_sub_fixed < bound_mod);
  wire [3:0] minus_sub_fixed = minus_sub_wrap ? base_sub_fixed + 4'd12 - bound_mod :
      base_sub_fixed - bound_mod;
  wire [4:0] rem_add_sum = {1'b0, base_sub_fixed} + {1'b0, rem_mod};
  wire rem_add_wrap = (rem_add_sum >= 5'd12);
  wire [3:0] rem_add_fixed = rem_add_wrap ? rem_add_sum[3:0] - 4'd12 : rem_add_sum[3:0];
  wire rem_sub_wrap = (base_sub_fixed < rem_mod);
  wire [3:0] rem_sub_fixed = rem_sub_wrap ? base_sub_fixed + 4'd12 - rem_mod : base_sub_fixed - rem_mod;

  // DERIVED SEGMENTS
  wire [16:0] plus_sum = {1'b0, last_base_reg} + {1'b0, bound_segment_reg} +
      {16'd0, plus_carry_reg};
  wire [16:0] minus_diff = {1'b0, last_base_reg} - {1'b0, bound_segment_reg} -
      {16'd0, minus_borrow_reg};
  wire [16:0] rem_sum = negative_reg ?
      {1'b0, last_base_reg} - {1'b0, rem_segment_reg} - {16'd0, rem_carry_reg} :
      {1'b0, last_base_reg} + {1'b0, rem_segment_reg} + {16'd0, rem_carry_reg};

  // SEQUENCE
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE:    if (start) state_next = STATE_MUL;
      STATE_MUL:     state_next = STATE_BIAS;
      STATE_BIAS:    state_next = STATE_DIV;
      STATE_DIV:     state_next = STATE_WAIT;
      STATE_WAIT:    if (div_done & bound_done & rem_done) state_next = STATE_BASE_LO;
      STATE_BASE_LO: state_next = STATE_BASE_HI;
      STATE_BASE_HI: state_next = STATE_DER_LO;
      STATE_DER_LO:  state_next = STATE_DER_HI;
      default:       state_next = STATE_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg         <= STATE_IDLE;
      rate_reg          <= 32'd0;
      bound_reg         <= {DIV_W{1'b0}};
      rem_reg           <= {DIV_W{1'b0}};
      negative_reg      <= 1'b0;
      prod_lo_reg       <= 21'd0;
      prod_hi_reg       <= 21'd0;
      biased_reg        <= {DIV_W{1'b0}};
      base_sub_reg      <= 4'd0;
      base_reg          <= 48'd0;
      base_carry_reg    <= 1'b0;
      plus_sub_reg      <= 4'd0;
      plus_reg          <= 32'd0;
      plus_carry_reg    <= 1'b0;
      minus_sub_reg     <= 4'd0;
      minus_reg         <= 32'd0;
      minus_borrow_reg  <= 1'b0;
      rem_sub_reg       <= 4'd0;
      rem_lo_reg        <= 32'd0;
      rem_carry_reg     <= 1'b0;
      last_base_reg     <= 16'd0;
      bound_segment_reg <= 16'd0;
      rem_segment_reg   <= 16'd0;
      out_base_reg      <= PERIOD_INC;
      out_plus_reg      <= PERIOD_INC;
      out_minus_reg     <= PERIOD_INC;
      out_rem_reg       <= PERIOD_INC;
      commit_reg        <= 1'b0;
    end else begin
      state_reg  <= state_next;
      commit_reg <= (state_reg == STATE_DER_HI);

      if (state_reg == STATE_IDLE && start) begin
        rate_reg     <= rate;
        bound_reg    <= bound;
        rem_reg      <= slew_rem;
        negative_reg <= slew_negative;
      end

      if (state_reg == STATE_MUL) begin
        prod_lo_reg <= {5'd0, rate_reg[15:0]} * 21'd25;
        prod_hi_reg <= {{5{rate_reg[31]}}, rate_reg[31:16]} * 21'd25;
      end

      if (state_reg == STATE_BIAS) begin
        biased_reg <= {
          1'b0,
          {{6{prod_hi_reg[20]}}, prod_hi_reg} + {22'd0, prod_lo_reg[20:16]} + BIAS_HI,
          prod_lo_reg[15:0]
        };
      end

      // BASE SEGMENTS
      if (state_reg == STATE_BASE_LO) begin
        base_sub_reg   <= base_sub_fixed;
        base_reg[15:0] <= base_sum[15:0];
        base_carry_reg <= base_sum[16];
      end
      if (state_reg == STATE_BASE_HI) begin
        base_reg[31:16] <= base_sum[15:0];
        base_carry_reg  <= base_sum[16];
      end
      if (state_reg == STATE_DER_LO) begin
        base_reg[47:32] <= base_sum[15:0];
      end

      // DERIVED SEGMENTS
      last_base_reg     <= base_sum[15:0];
      bound_segment_reg <= bound_segment;
      rem_segment_reg   <= rem_segment;
      if (state_reg == STATE_BASE_LO) begin
        plus_sub_reg     <= plus_sub_fixed;
        minus_sub_reg    <= minus_sub_fixed;
        rem_sub_reg      <= negative_reg ? rem_sub_fixed : rem_add_fixed;
        plus_carry_reg   <= plus_sub_wrap;
        minus_borrow_reg <= minus_sub_wrap;
        rem_carry_reg    <= negative_reg ? rem_sub_wrap : rem_add_wrap;
      end
      if (state_reg == STATE_BASE_HI) begin
        plus_reg[15:0]   <= plus_sum[15:0];
        minus_reg[15:0]  <= minus_diff[15:0];
        rem_lo_reg[15:0] <= rem_sum[15:0];
      end
      if (state_reg == STATE_DER_LO) begin
        plus_reg[31:16]   <= plus_sum[15:0];
        minus_reg[31:16]  <= minus_diff[15:0];
        rem_lo_reg[31:16] <= rem_sum[15:0];
      end
      if (state_reg == STATE_BASE_HI || state_reg == STATE_DER_LO) begin
        plus_carry_reg   <= plus_sum[16];
        minus_borrow_reg <= minus_diff[16];
        rem_carry_reg    <= rem_sum[16];
      end

      if (state_reg == STATE_DER_HI) begin
        out_base_reg  <= {base_sub_reg, base_reg};
        out_plus_reg  <= {plus_sub_reg, plus_sum[15:0], plus_reg};
        out_minus_reg <= {minus_sub_reg, minus_diff[15:0], minus_reg};
        out_rem_reg   <= {rem_sub_reg, rem_sum[15:0], rem_lo_reg};
      end
    end
  end

  assign busy      = (state_reg != STATE_IDLE);
  assign commit    = commit_reg;
  assign inc_base  = out_base_reg;
  assign inc_plus  = out_plus_reg;
  assign inc_minus = out_minus_reg;
  assign inc_rem   = out_rem_reg;

endmodule
