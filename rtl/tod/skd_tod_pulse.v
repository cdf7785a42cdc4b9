// One pulse output: target tracking, issue decision and fine-delay code.
module skd_tod_pulse (
    input wire clk,
    input wire rst,

    // GRID-FRAME TIME AT STAGE 8
    input wire [47:0] time_sec,
    input wire [29:0] time_ns,
    input wire [15:0] time_frac,
    input wire        stepped,

    // TIME OF DAY AND SHIFT OFFSET FOR THE FIRST TARGET
    input wire [47:0] tod_sec,
    input wire [47:0] shift_sec,
    input wire [29:0] shift_ns,

    // CONFIGURATION
    input  wire        period_write,
    input  wire        phase_ns_write,
    input  wire        phase_frac_write,
    input  wire        width_write,
    input  wire        enable_write,
    input  wire        skip_clear,
    input  wire [31:0] write_data,
    output wire [29:0] period,
    output wire [29:0] phase_ns,
    output wire [15:0] phase_frac,
    output wire [15:0] width,
    output wire        enable,
    output wire [31:0] skip_count,
    output wire        config_error,

    // OUTPUT
    output wire       skipped,
    output wire       pulse,
    output wire [7:0] fine
);

  localparam [31:0] NS_PER_SEC = 32'd1000000000;
  localparam [29:0] NS_PER_SEC_30 = 30'd1000000000;
  localparam [29:0] RESET_PERIOD = 30'd1000000000;
  localparam [29:0] MIN_PERIOD = 30'd1000;
  // Half a code step (P/512) in units of 2^-16 ns / 512, and one code
  // step times two in the same units.
  localparam [29:0] HALF_STEP_SCALED = 30'd136533;
  localparam signed [19:0] PASSED_LIMIT = -20'sd267;
  localparam [25:0] CODE_K = 26'd64424667;  // ceil(2^44 / 273066)

  // PERIOD CHECK
  // A period divides 10^9 ns when it is 2^a 5^b with a and b up to 9.
  function [3:0] twos_of(input [29:0] value);
    integer bit_index;
    begin
      twos_of = 4'd15;
      for (bit_index = 9; bit_index >= 0; bit_index = bit_index - 1) begin
        if (value[bit_index]) twos_of = bit_index[3:0];
      end
    end
  endfunction

  function is_power_of_five(input [29:0] odd);
    case (odd)
      30'd1, 30'd5, 30'd25, 30'd125, 30'd625, 30'd3125, 30'd15625, 30'd78125, 30'd390625,
      30'd1953125:
      is_power_of_five = 1'b1;
      default: is_power_of_five = 1'b0;
    endcase
  endfunction

  wire [29:0] write_period = write_data[29:0];
  wire [3:0] period_twos = twos_of(write_period);
  wire [29:0] period_odd = write_period >> period_twos;
  wire period_ok = (write_data[31:30] == 2'd0) && (period_twos != 4'd15) && is_power_of_five(
      period_odd
  ) && (write_period >= MIN_PERIOD);
  wire phase_ok = (write_data < NS_PER_SEC);
  wire width_ok = (write_data[31:16] == 16'd0) && (write_data[15:0] != 16'd0);

  // CONFIGURATION
  reg [29:0] period_reg;
  reg [29:0] period_gap_reg;  // 10^9 - period
  reg [29:0] phase_ns_reg;
  reg [15:0] phase_frac_reg;
  reg [15:0] width_reg;
  reg enable_reg;
  reg [31:0] skip_count_reg;
  reg error_reg;

  // FIRST TARGET
  reg [2:0] start_reg;
  reg [47:0] start_sec_reg;
  reg [30:0] start_diff_reg;
  reg [29:0] start_ns_reg;
  reg [24:0] start_m1_lo_reg;
  reg [23:0] start_m1_hi_reg;
  reg [24:0] start_lo_reg;

  // TARGET
  reg [47:0] target_sec_reg;
  reg [47:0] target_m1_reg;
  reg [29:0] target_ns_reg;
  reg [15:0] target_frac_reg;
  reg generation_reg;

  // NEXT TARGET, FOUR STAGES
  reg [14:0] plus1_plain_reg;
  reg plus1_plain_carry_reg;
  reg [14:0] plus1_wrapped_reg;
  reg plus1_wrapped_carry_reg;
  reg [14:0] plus1_high_reg;
  reg [47:0] plus1_sec_reg;
  reg [47:0] plus1_m1_reg;
  reg [29:0] plus2_ns_reg;
  reg plus2_wrap_reg;
  reg [47:0] plus2_sec_reg;
  reg [47:0] plus2_m1_reg;
  reg [29:0] plus3_ns_reg;
  reg [24:0] plus3_lo_reg;
  reg [23:0] plus3_hi_reg;
  reg [47:0] plus3_m1_reg;
  reg [29:0] plus_ns_reg;
  reg [47:0] plus_sec_reg;
  reg [47:0] plus_m1_reg;

  // COMPARE, STAGES 9 TO 13
  reg hi_eq0_reg;
  reg lo_eq0_reg;
  reg hi_eq1_reg;
  reg lo_eq1_reg;
  reg hi_lt_reg;
  reg lo_lt_reg;
  reg [30:0] ns_diff_reg;
  reg [16:0] frac_diff_reg;
  reg [4:0] generation_pipe_reg;
  reg [3:0] stepped_pipe_reg;
  reg eq_s10_reg;
  reg lt_s10_reg;
  reg [31:0] ns_diff_s10_reg;
  reg [16:0] frac_diff_s10_reg;
  reg eq_s11_reg;
  reg lt_s11_reg;
  reg ns_low_s11_reg;
  reg ns_high_s11_reg;
  reg [19:0] small_s11_reg;
  reg passed_s12_reg;
  reg big_s12_reg;
  reg [26:0] scaled_s12_reg;
  reg passed_s13_reg;

  // CODE, STAGES 13 TO 16
  reg [15:0] pp0_reg;
  reg [25:0] pp1_reg;
  reg [26:0] pp2_reg;
  reg [20:0] pp3_reg;
  reg big_s13_reg;
  reg [15:0] pp0_s14_reg;
  reg [27:0] mid_s14_reg;
  reg [20:0] pp3_s14_reg;
  reg big_s14_reg;
  reg issue_s14_reg;
  reg low_s15_reg;
  reg [21:0] high_s15_reg;
  reg big_s15_reg;
  reg issue_s15_reg;

  // OUTPUT
  reg pulse_reg;
  reg [7:0] fine_reg;
  reg [15:0] width_count_reg;
  reg skipped_reg;

  // FIRST TARGET
  wire start_borrow = start_diff_reg[30];
  wire [29:0] start_wrapped = start_diff_reg[29:0] + NS_PER_SEC_30;
  wire [24:0] start_m1_lo = {1'b0, start_sec_reg[23:0]} + {1'b0, ~shift_sec[23:0]} +
      {24'd0, ~start_borrow};
  wire [23:0] start_m1_hi = start_sec_reg[47:24] + ~shift_sec[47:24] + {23'd0, start_m1_lo_reg[24]};
  wire [24:0] start_lo = {1'b0, start_m1_lo_reg[23:0]} + 25'd1;

  // NEXT TARGET
  // The next nanosecond value is the target plus the period, or that less
  // 10^9 when the target is at or past 10^9 - period. Both are formed in
  // 15-bit halves, and the carry out of the second difference is the wrap.
  wire [15:0] plus_plain_lo = {1'b0, target_ns_reg[14:0]} + {1'b0, period_reg[14:0]};
  wire [15:0] plus_wrapped_lo = {1'b0, target_ns_reg[14:0]} + {1'b0, ~period_gap_reg[14:0]} + 16'd1;
  wire [14:0] plus_plain_hi = plus1_high_reg + period_reg[29:15] + {14'd0, plus1_plain_carry_reg};
  wire [15:0] plus_wrapped_hi = {1'b0, plus1_high_reg} + {1'b0, ~period_gap_reg[29:15]} +
      {15'd0, plus1_wrapped_carry_reg};
  wire plus_wrap = plus_wrapped_hi[15];
  wire [24:0] plus_lo = {1'b0, plus2_sec_reg[23:0]} + {24'd0, plus2_wrap_reg};

  // COMPARE
  wire [31:0] ns_diff_wrapped = {ns_diff_reg[30], ns_diff_reg} + NS_PER_SEC;
  wire [31:0] ns_diff_sel = (hi_eq1_reg & lo_eq1_reg) ? ns_diff_wrapped :
      {ns_diff_reg[30], ns_diff_reg};
  wire ns_low = ns_diff_s10_reg[31] & (ns_diff_s10_reg != 32'hFFFF_FFFF);
  wire ns_high = ~ns_diff_s10_reg[31] & (ns_diff_s10_reg[30:2] != 29'd0);
  wire [19:0] small_sum = {ns_diff_s10_reg[2], ns_diff_s10_reg[2:0], 16'd0} +
      {{3{frac_diff_s10_reg[16]}}, frac_diff_s10_reg};
  wire small_passed = ($signed(small_s11_reg) <= PASSED_LIMIT);
  wire passed_now = lt_s11_reg | (eq_s11_reg & (ns_low_s11_reg | (~ns_high_s11_reg & small_passed)));
  wire [29:0] scaled_now = {{10{small_s11_reg[19]}}, small_s11_reg} * 30'sd512 + HALF_STEP_SCALED;
  wire big_now = ~passed_now & (~eq_s11_reg | ns_high_s11_reg | (scaled_now[29:27] != 3'd0));

  // DECISION
  wire pair_valid = enable_reg & (start_reg == 3'd0) & (generation_pipe_reg[4] == generation_reg) &
      (generation_pipe_reg[3] == generation_reg);
  wire skip_now = pair_valid & (passed_s13_reg | (passed_s12_reg & stepped_pipe_reg[3]));
  wire issue_now = pair_valid & ~passed_s13_reg & passed_s12_reg & ~stepped_pipe_reg[3];
  wire advance = skip_now | issue_now;

  // CODE
  // Nothing is added below bit 16 of the product, so the low half of the
  // lowest partial product and of the low sum only give the carry.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] pp0_full = scaled_s12_reg[15:0] * CODE_K[15:0];
  wire [16:0] low_sum = {1'b0, pp0_s14_reg} + {1'b0, mid_s14_reg[15:0]};
  /* verilator lint_on UNUSEDSIGNAL */
  // Only the bits from 2^44 up form the code.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [21:0] code_top = high_s15_reg + {21'd0, low_s15_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] code_now = (big_s15_reg | code_top[20]) ? 8'd255 : code_top[19:12];

  always @(posedge clk) begin
    if (rst) begin
      period_reg              <= RESET_PERIOD;
      period_gap_reg          <= 30'd0;
      phase_ns_reg            <= 30'd0;
      phase_frac_reg          <= 16'd0;
      width_reg               <= 16'd1;
      enable_reg              <= 1'b0;
      skip_count_reg          <= 32'd0;
      error_reg               <= 1'b0;
      start_reg               <= 3'd0;
      start_sec_reg           <= 48'd0;
      start_diff_reg          <= 31'd0;
      start_ns_reg            <= 30'd0;
      start_m1_lo_reg         <= 25'd0;
      start_m1_hi_reg         <= 24'd0;
      start_lo_reg            <= 25'd0;
      target_sec_reg          <= 48'd0;
      target_m1_reg           <= 48'd0;
      target_ns_reg           <= 30'd0;
      target_frac_reg         <= 16'd0;
      generation_reg          <= 1'b0;
      plus1_plain_reg         <= 15'd0;
      plus1_plain_carry_reg   <= 1'b0;
      plus1_wrapped_reg       <= 15'd0;
      plus1_wrapped_carry_reg <= 1'b0;
      plus1_high_reg          <= 15'd0;
      plus1_sec_reg           <= 48'd0;
      plus1_m1_reg            <= 48'd0;
      plus2_ns_reg            <= 30'd0;
      plus2_wrap_reg          <= 1'b0;
      plus2_sec_reg           <= 48'd0;
      plus2_m1_reg            <= 48'd0;
      plus3_ns_reg            <= 30'd0;
      plus3_lo_reg            <= 25'd0;
      plus3_hi_reg            <= 24'd0;
      plus3_m1_reg            <= 48'd0;
      plus_ns_reg             <= 30'd0;
      plus_sec_reg            <= 48'd0;
      plus_m1_reg             <= 48'd0;
      hi_eq0_reg              <= 1'b0;
      lo_eq0_reg              <= 1'b0;
      hi_eq1_reg              <= 1'b0;
      lo_eq1_reg              <= 1'b0;
      hi_lt_reg               <= 1'b0;
      lo_lt_reg               <= 1'b0;
      ns_diff_reg             <= 31'd0;
      frac_diff_reg           <= 17'd0;
      generation_pipe_reg     <= 5'd0;
      stepped_pipe_reg        <= 4'd0;
      eq_s10_reg              <= 1'b0;
      lt_s10_reg              <= 1'b0;
      ns_diff_s10_reg         <= 32'd0;
      frac_diff_s10_reg       <= 17'd0;
      eq_s11_reg              <= 1'b0;
      lt_s11_reg              <= 1'b0;
      ns_low_s11_reg          <= 1'b0;
      ns_high_s11_reg         <= 1'b0;
      small_s11_reg           <= 20'd0;
      passed_s12_reg          <= 1'b0;
      big_s12_reg             <= 1'b0;
      scaled_s12_reg          <= 27'd0;
      passed_s13_reg          <= 1'b0;
      pp0_reg                 <= 16'd0;
      pp1_reg                 <= 26'd0;
      pp2_reg                 <= 27'd0;
      pp3_reg                 <= 21'd0;
      big_s13_reg             <= 1'b0;
      pp0_s14_reg             <= 16'd0;
      mid_s14_reg             <= 28'd0;
      pp3_s14_reg             <= 21'd0;
      big_s14_reg             <= 1'b0;
      issue_s14_reg           <= 1'b0;
      low_s15_reg             <= 1'b0;
      high_s15_reg            <= 22'd0;
      big_s15_reg             <= 1'b0;
      issue_s15_reg           <= 1'b0;
      pulse_reg               <= 1'b0;
      fine_reg                <= 8'd0;
      width_count_reg         <= 16'd0;
      skipped_reg             <= 1'b0;
    end else begin
      // CONFIGURATION
      error_reg <= (period_write & ~period_ok) | (phase_ns_write & ~phase_ok) |
          (width_write & ~width_ok);
      if (period_write && period_ok) begin
        period_reg <= write_period;
      end
      period_gap_reg <= NS_PER_SEC_30 - period_reg;
      if (phase_ns_write && phase_ok) begin
        phase_ns_reg <= write_data[29:0];
      end
      if (phase_frac_write) begin
        phase_frac_reg <= write_data[15:0];
      end
      if (width_write && width_ok) begin
        width_reg <= write_data[15:0];
      end
      if (skip_clear) begin
        skip_count_reg <= 32'd0;
      end else if (skip_now && skip_count_reg != 32'hFFFF_FFFF) begin
        skip_count_reg <= skip_count_reg + 32'd1;
      end
      skipped_reg <= skip_now;

      // FIRST TARGET
      // The first target is the next whole second of the time of day plus
      // the phase, taken into the grid frame by subtracting the shift offset.
      if (enable_write) begin
        enable_reg    <= write_data[0];
        start_reg     <= write_data[0] ? 3'd1 : 3'd0;
        start_sec_reg <= tod_sec;
      end else if (start_reg != 3'd0) begin
        start_reg <= (start_reg == 3'd4) ? 3'd0 : start_reg + 3'd1;
      end
      start_diff_reg  <= {1'b0, phase_ns_reg} - {1'b0, shift_ns};
      start_ns_reg    <= start_borrow ? start_wrapped : start_diff_reg[29:0];
      start_m1_lo_reg <= start_m1_lo;
      start_m1_hi_reg <= start_m1_hi;
      start_lo_reg    <= start_lo;

      // TARGET
      if (start_reg == 3'd4) begin
        target_sec_reg  <= {start_m1_hi_reg + {23'd0, start_lo_reg[24]}, start_lo_reg[23:0]};
        target_m1_reg   <= {start_m1_hi_reg, start_m1_lo_reg[23:0]};
        target_ns_reg   <= start_ns_reg;
        target_frac_reg <= phase_frac_reg;
        generation_reg  <= ~generation_reg;
      end else if (advance) begin
        target_sec_reg <= plus_sec_reg;
        target_m1_reg  <= plus_m1_reg;
        target_ns_reg  <= plus_ns_reg;
        generation_reg <= ~generation_reg;
      end

      // NEXT TARGET
      plus1_plain_reg <= plus_plain_lo[14:0];
      plus1_plain_carry_reg <= plus_plain_lo[15];
      plus1_wrapped_reg <= plus_wrapped_lo[14:0];
      plus1_wrapped_carry_reg <= plus_wrapped_lo[15];
      plus1_high_reg <= target_ns_reg[29:15];
      plus1_sec_reg <= target_sec_reg;
      plus1_m1_reg <= target_m1_reg;
      plus2_ns_reg            <= plus_wrap ? {plus_wrapped_hi[14:0], plus1_wrapped_reg} :
          {plus_plain_hi, plus1_plain_reg};
      plus2_wrap_reg <= plus_wrap;
      plus2_sec_reg <= plus1_sec_reg;
      plus2_m1_reg <= plus1_m1_reg;
      plus3_ns_reg <= plus2_ns_reg;
      plus3_lo_reg <= plus_lo;
      plus3_hi_reg <= plus2_sec_reg[47:24];
      plus3_m1_reg <= plus2_wrap_reg ? plus2_sec_reg : plus2_m1_reg;
      plus_ns_reg <= plus3_ns_reg;
      plus_sec_reg <= {plus3_hi_reg + {23'd0, plus3_lo_reg[24]}, plus3_lo_reg[23:0]};
      plus_m1_reg <= plus3_m1_reg;

      // COMPARE
      hi_eq0_reg <= target_sec_reg[47:24] == time_sec[47:24];
      lo_eq0_reg <= target_sec_reg[23:0] == time_sec[23:0];
      hi_eq1_reg <= target_m1_reg[47:24] == time_sec[47:24];
      lo_eq1_reg <= target_m1_reg[23:0] == time_sec[23:0];
      hi_lt_reg <= target_sec_reg[47:24] < time_sec[47:24];
      lo_lt_reg <= target_sec_reg[23:0] < time_sec[23:0];
      ns_diff_reg <= {1'b0, target_ns_reg} - {1'b0, time_ns};
      frac_diff_reg <= {1'b0, target_frac_reg} - {1'b0, time_frac};
      generation_pipe_reg <= {generation_pipe_reg[3:0], generation_reg};
      stepped_pipe_reg <= {stepped_pipe_reg[2:0], stepped};

      eq_s10_reg <= (hi_eq0_reg & lo_eq0_reg) | (hi_eq1_reg & lo_eq1_reg);
      lt_s10_reg <= hi_lt_reg | (hi_eq0_reg & lo_lt_reg);
      ns_diff_s10_reg <= ns_diff_sel;
      frac_diff_s10_reg <= frac_diff_reg;

      eq_s11_reg <= eq_s10_reg;
      lt_s11_reg <= lt_s10_reg;
      ns_low_s11_reg <= ns_low;
      ns_high_s11_reg <= ns_high;
      small_s11_reg <= small_sum;

      passed_s12_reg <= passed_now;
      big_s12_reg <= big_now;
      scaled_s12_reg <= scaled_now[26:0];

      passed_s13_reg <= passed_s12_reg;

      // CODE
      pp0_reg <= pp0_full[31:16];
      pp1_reg <= scaled_s12_reg[15:0] * CODE_K[25:16];
      pp2_reg <= scaled_s12_reg[26:16] * CODE_K[15:0];
      pp3_reg <= scaled_s12_reg[26:16] * CODE_K[25:16];
      big_s13_reg <= big_s12_reg;

      pp0_s14_reg <= pp0_reg;
      mid_s14_reg <= {2'b0, pp1_reg} + {1'b0, pp2_reg};
      pp3_s14_reg <= pp3_reg;
      big_s14_reg <= big_s13_reg;
      issue_s14_reg <= issue_now;

      low_s15_reg <= low_sum[16];
      high_s15_reg <= {1'b0, pp3_s14_reg} + {10'd0, mid_s14_reg[27:16]};
      big_s15_reg <= big_s14_reg;
      issue_s15_reg <= issue_s14_reg;

      // OUTPUT
      if (issue_s15_reg) begin
        pulse_reg       <= 1'b1;
        fine_reg        <= code_now;
        width_count_reg <= width_reg - 16'd1;
      end else if (pulse_reg) begin
        if (width_count_reg == 16'd0) begin
          pulse_reg <= 1'b0;
        end else begin
          width_count_reg <= width_count_reg - 16'd1;
        end
      end
    end
  end

  assign period       = period_reg;
  assign phase_ns     = phase_ns_reg;
  assign phase_frac   = phase_frac_reg;
  assign width        = width_reg;
  assign enable       = enable_reg;
  assign skip_count   = skip_count_reg;
  assign config_error = error_reg;
  assign skipped      = skipped_reg;
  assign pulse        = pulse_reg;
  assign fine         = fine_reg;

endmodule
