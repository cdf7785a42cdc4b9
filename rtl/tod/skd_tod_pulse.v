// One pulse output or link mark: target tracking, issue decision and fine-delay code.
module skd_tod_pulse #(
    parameter MARK = 0  // 1: a link mark, whose targets are loaded one at a time
) (
    input wire clk,
    input wire rst,

    // GRID-FRAME TIME AT STAGE 8
    input wire [15:0] time_sec,
    input wire [29:0] time_ns,
    input wire [15:0] time_frac,
    input wire        stepped,

    // TIME OF DAY AND SHIFT OFFSET FOR THE FIRST TARGET
    input wire [15:0] tod_sec,
    input wire [15:0] shift_sec_less,  // shift seconds, less one unless the ns are zero
    input wire [29:0] shift_neg_ns,    // (10^9 - shift ns) modulo 10^9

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

    // LINK MARK TARGET, GRID FRAME
    input  wire        load_valid,
    input  wire [15:0] load_sec,
    input  wire [29:0] load_ns,
    input  wire        tick,
    output wire        before_tick, // the issued mark's tick had not come yet

    // OUTPUT
    output wire       skipped,
    output wire       pulse,
    output wire [7:0] fine
);

  localparam [31:0] NS_PER_SEC = 32'd1000000000;
  localparam [29:0] RESET_PERIOD = 30'd1000000000;
  localparam [29:0] MIN_PERIOD = 30'd1000;
  // 2^30 - 10^9, so that a sum at or past 10^9 carries into bit 30
  localparam [29:0] WRAP_BIAS = 30'd73741824;
  // Time of day from which a target in the next second can be near
  localparam [29:0] NS_LATE = 30'd999999997;
  // The code is floor(E / 273066) with E = 512 d + 136533 for a lead d of
  // the target, taken as floor((w K + CODE_BIAS) / 2^35) with w = d + 266,
  // which is exact for every w below 2^18. E has 341 in its low nine bits,
  // and CODE_BIAS is floor(341 K / 512).
  localparam signed [19:0] PASSED_LIMIT = -20'sd267;
  localparam [19:0] LEAD_OFFSET = 20'd266;
  localparam [25:0] CODE_K = 26'd64424667;  // ceil(2^44 / 273066)
  localparam [31:0] CODE_BIAS = 32'd42907834;

  // PERIOD CHECK
  // A period divides 10^9 ns when it is 2^a 5^b with a and b up to 9. The
  // write is compared with every such value from MIN_PERIOD on at once and
  // the hits are ORed, which keeps the check a few gates deep behind the
  // register write data.
  function [29:0] power_of_five(input integer exponent);
    integer step;
    begin
      power_of_five = 30'd1;
      for (step = 0; step < exponent; step = step + 1) power_of_five = power_of_five * 30'd5;
    end
  endfunction

  function period_valid(input [29:0] value);
    integer twos;
    integer fives;
    reg [29:0] candidate;
    begin
      period_valid = 1'b0;
      for (twos = 0; twos <= 9; twos = twos + 1) begin
        for (fives = 0; fives <= 9; fives = fives + 1) begin
          candidate = (30'd1 << twos) * power_of_five(fives);
          if (candidate >= MIN_PERIOD) begin
            period_valid = period_valid | (value == candidate);
          end
        end
      end
    end
  endfunction

  wire [29:0] write_period = write_data[29:0];
  wire period_ok = (write_data[31:30] == 2'd0) && period_valid(write_period);
  wire phase_ok = (write_data < NS_PER_SEC);
  wire width_ok = (write_data[31:16] == 16'd0) && (write_data[15:0] != 16'd0);

  // CONFIGURATION
  reg [29:0] period_reg;
  reg [29:0] phase_ns_reg;
  reg [15:0] phase_frac_reg;
  reg [15:0] width_reg;
  reg enable_reg;
  reg error_reg;

  // FIRST TARGET
  reg [2:0] start_reg;
  reg [15:0] start_sec_reg;
  reg start_add_reg;  // start_reg is 2

  // TARGET, SECONDS MODULO 2^16
  reg [15:0] target_sec_reg;
  reg [29:0] target_ns_reg;
  reg [15:0] target_frac_reg;
  reg generation_reg;

  // NEXT TARGET, TWO STAGES
  reg [14:0] plus1_plain_reg;
  reg plus1_plain_carry_reg;
  reg [14:0] plus1_wrapped_reg;
  reg [1:0] plus1_wrapped_carry_reg;
  reg [14:0] plus1_high_reg;
  reg [14:0] plus1_addend_high_reg;
  reg [29:0] plus_ns_reg;
  reg plus_wrap_reg;

  // COMPARE, STAGES 9 TO 13
  reg [15:0] sec_diff_reg;
  reg [15:0] ns_lo_diff_reg;
  reg [15:0] ns_hi_diff_reg;
  reg [16:0] frac_diff_reg;
  reg time_late_reg;
  reg target_early_reg;
  reg [4:0] generation_pipe_reg;
  reg [3:0] stepped_pipe_reg;
  reg eq_s10_reg;
  reg lt_s10_reg;
  reg ns_low_s10_reg;
  reg ns_high_s10_reg;
  reg [19:0] small_s10_reg;
  reg eq_s11_reg;
  reg lt_s11_reg;
  reg ns_low_s11_reg;
  reg ns_high_s11_reg;
  reg [19:0] small_s11_reg;
  reg passed_s12_reg;
  reg big_s12_reg;
  reg [17:0] lead_s12_reg;
  reg passed_s13_reg;

  // CODE, STAGES 13 TO 16
  reg [17:0] prod_00_reg;  // w[8:0] K[8:0]
  reg [17:0] prod_01_reg;  // w[8:0] K[17:9]
  reg [17:0] prod_10_reg;  // w[17:9] K[8:0]
  reg [16:0] prod_02_reg;  // w[8:0] K[25:18]
  reg [17:0] prod_11_reg;  // w[17:9] K[17:9]
  reg [16:0] prod_12_reg;  // w[17:9] K[25:18]
  reg big_s13_reg;
  reg [1:0] low_carry_reg;
  reg [18:0] mid_sum_reg;
  reg [13:0] high_sum_s14_reg;
  reg big_s14_reg;
  reg issue_s14_reg;
  reg [2:0] mid_carry_reg;
  reg [13:0] high_sum_s15_reg;
  reg big_s15_reg;
  reg issue_s15_reg;

  // LINK MARK
  // One mark waits in the stage while the previous one is examined. Each
  // carries whether its tick has come, so that its tag can be chosen when
  // it leaves.
  reg stage_valid_reg;
  reg [15:0] stage_sec_reg;
  reg [29:0] stage_ns_reg;
  reg stage_before_reg;
  reg target_before_reg;
  reg before_s14_reg;
  reg before_s15_reg;
  reg before_out_reg;

  // OUTPUT
  reg pulse_reg;
  reg [7:0] fine_reg;
  reg [15:0] width_count_reg;
  reg skipped_reg;

  // NEXT TARGET
  // The adder forms the target plus the period, or for the first target the
  // phase plus the negated shift. Both sums are formed in 15-bit halves, once
  // as they are and once with 2^30 - 10^9 added, and bit 30 of the second
  // is the wrap past 10^9.
  wire [29:0] plus_base = start_add_reg ? phase_ns_reg : target_ns_reg;
  wire [14:0] plus_addend = start_add_reg ? shift_neg_ns[14:0] : period_reg[14:0];
  wire [15:0] plus_plain_lo = {1'b0, plus_base[14:0]} + {1'b0, plus_addend};
  wire [16:0] plus_wrapped_lo = {2'b0, plus_base[14:0]} + {2'b0, plus_addend} +
      {2'b0, WRAP_BIAS[14:0]};
  wire [14:0] plus_plain_hi = plus1_high_reg + plus1_addend_high_reg + {14'd0, plus1_plain_carry_reg};
  wire [15:0] plus_wrapped_hi = {1'b0, plus1_high_reg} + {1'b0, plus1_addend_high_reg} +
      {1'b0, WRAP_BIAS[29:15]} + {14'd0, plus1_wrapped_carry_reg};
  wire plus_wrap = plus_wrapped_hi[15];

  // COMPARE
  // The nanosecond difference target - time is kept as a high half H and a
  // low half L with its borrow, and only tested against the window around
  // zero, so it is never carried across the halves. A target in the next
  // second can only be within 4 ns of a time at or past NS_LATE, and since
  // 10^9 is a multiple of 8 its low bits are those of the plain difference.
  wire borrow = ns_lo_diff_reg[15];
  wire [14:0] ns_low_half = ns_lo_diff_reg[14:0];
  wire hi_zero = (ns_hi_diff_reg == 16'd0);
  wire hi_one = (ns_hi_diff_reg == 16'd1);
  wire hi_ones = (ns_hi_diff_reg == 16'hFFFF);
  wire ns_negative = ns_hi_diff_reg[15] | (hi_zero & borrow);
  wire ns_high_zero = borrow ? hi_one : hi_zero;
  wire ns_high_ones = borrow ? hi_zero : hi_ones;
  wire same_low = ns_negative & ~(ns_high_ones & (&ns_low_half));
  wire same_high = ~ns_negative & (~ns_high_zero | (ns_low_half[14:2] != 13'd0));
  wire next_high = ~(time_late_reg & target_early_reg) | ns_low_half[2];
  wire sec_same = (sec_diff_reg == 16'd0);
  wire sec_next = (sec_diff_reg == 16'd1);
  wire [19:0] small_sum = {ns_low_half[2], ns_low_half[2:0], 16'd0} +
      {{3{frac_diff_reg[16]}}, frac_diff_reg};
  wire small_passed = ($signed(small_s11_reg) <= PASSED_LIMIT);
  wire passed_now = lt_s11_reg | (eq_s11_reg & (ns_low_s11_reg | (~ns_high_s11_reg & small_passed)));
  wire [19:0] lead_now = small_s11_reg + LEAD_OFFSET;
  wire big_now = ~passed_now & (~eq_s11_reg | ns_high_s11_reg | (lead_now[19:18] != 2'd0));

  // DECISION
  wire pair_valid = enable_reg & (start_reg == 3'd0) & (generation_pipe_reg[4] == generation_reg) &
      (generation_pipe_reg[3] == generation_reg);
  wire skip_now = pair_valid & (passed_s13_reg | (passed_s12_reg & stepped_pipe_reg[3]));
  wire issue_now = pair_valid & ~passed_s13_reg & passed_s12_reg & ~stepped_pipe_reg[3];
  wire advance = skip_now | issue_now;

  // A mark target replaces no other, so only its load starts a new
  // generation of compares. Toggling at its decision as well would let
  // compares of the old target pass for the new one.
  wire mark_mode = (MARK != 0);
  wire mark_load = mark_mode & stage_valid_reg & ~enable_reg;

  // CODE
  // w K is formed from 9-bit by 9-bit partial products, which are placed at
  // their weights and summed with the bias in 16-bit segments, one carry a
  // stage. Only the carry of the low segment is kept, and the code is taken
  // from 2^35 up.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [47:0] part_00 = {30'd0, prod_00_reg};
  wire [47:0] part_01 = {21'd0, prod_01_reg, 9'd0};
  wire [47:0] part_10 = {21'd0, prod_10_reg, 9'd0};
  wire [47:0] part_02 = {13'd0, prod_02_reg, 18'd0};
  wire [47:0] part_11 = {12'd0, prod_11_reg, 18'd0};
  wire [47:0] part_12 = {4'd0, prod_12_reg, 27'd0};
  wire [47:0] part_bias = {16'd0, CODE_BIAS};
  wire [17:0] low_sum = {2'd0, part_00[15:0]} + {2'd0, part_01[15:0]} + {2'd0, part_10[15:0]} +
      {2'd0, part_bias[15:0]};
  wire [18:0] mid_carried = mid_sum_reg + {17'd0, low_carry_reg};
  wire [13:0] code_top = high_sum_s15_reg + {11'd0, mid_carry_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [18:0] mid_sum = {3'd0, part_00[31:16]} + {3'd0, part_01[31:16]} +
      {3'd0, part_10[31:16]} + {3'd0, part_02[31:16]} + {3'd0, part_11[31:16]} +
      {3'd0, part_12[31:16]} + {3'd0, part_bias[31:16]};
  wire [13:0] high_sum = part_02[45:32] + part_11[45:32] + part_12[45:32];
  wire [7:0] code_now = (big_s15_reg | code_top[11]) ? 8'd255 : code_top[10:3];

  always @(posedge clk) begin
    if (rst) begin
      period_reg              <= RESET_PERIOD;
      phase_ns_reg            <= 30'd0;
      phase_frac_reg          <= 16'd0;
      width_reg               <= 16'd1;
      enable_reg              <= 1'b0;
      error_reg               <= 1'b0;
      start_reg               <= 3'd0;
      start_sec_reg           <= 16'd0;
      start_add_reg           <= 1'b0;
      target_sec_reg          <= 16'd0;
      target_ns_reg           <= 30'd0;
      target_frac_reg         <= 16'd0;
      generation_reg          <= 1'b0;
      plus1_plain_reg         <= 15'd0;
      plus1_plain_carry_reg   <= 1'b0;
      plus1_wrapped_reg       <= 15'd0;
      plus1_wrapped_carry_reg <= 2'd0;
      plus1_high_reg          <= 15'd0;
      plus1_addend_high_reg   <= 15'd0;
      plus_ns_reg             <= 30'd0;
      plus_wrap_reg           <= 1'b0;
      sec_diff_reg            <= 16'd0;
      ns_lo_diff_reg          <= 16'd0;
      ns_hi_diff_reg          <= 16'd0;
      frac_diff_reg           <= 17'd0;
      time_late_reg           <= 1'b0;
      target_early_reg        <= 1'b0;
      generation_pipe_reg     <= 5'd0;
      stepped_pipe_reg        <= 4'd0;
      eq_s10_reg              <= 1'b0;
      lt_s10_reg              <= 1'b0;
      ns_low_s10_reg          <= 1'b0;
      ns_high_s10_reg         <= 1'b0;
      small_s10_reg           <= 20'd0;
      eq_s11_reg              <= 1'b0;
      lt_s11_reg              <= 1'b0;
      ns_low_s11_reg          <= 1'b0;
      ns_high_s11_reg         <= 1'b0;
      small_s11_reg           <= 20'd0;
      passed_s12_reg          <= 1'b0;
      big_s12_reg             <= 1'b0;
      lead_s12_reg            <= 18'd0;
      passed_s13_reg          <= 1'b0;
      prod_00_reg             <= 18'd0;
      prod_01_reg             <= 18'd0;
      prod_10_reg             <= 18'd0;
      prod_02_reg             <= 17'd0;
      prod_11_reg             <= 18'd0;
      prod_12_reg             <= 17'd0;
      big_s13_reg             <= 1'b0;
      low_carry_reg           <= 2'd0;
      mid_sum_reg             <= 19'd0;
      high_sum_s14_reg        <= 14'd0;
      big_s14_reg             <= 1'b0;
      issue_s14_reg           <= 1'b0;
      mid_carry_reg           <= 3'd0;
      high_sum_s15_reg        <= 14'd0;
      big_s15_reg             <= 1'b0;
      issue_s15_reg           <= 1'b0;
      pulse_reg               <= 1'b0;
      fine_reg                <= 8'd0;
      width_count_reg         <= 16'd0;
      skipped_reg             <= 1'b0;
      stage_valid_reg         <= 1'b0;
      stage_sec_reg           <= 16'd0;
      stage_ns_reg            <= 30'd0;
      stage_before_reg        <= 1'b0;
      target_before_reg       <= 1'b0;
      before_s14_reg          <= 1'b0;
      before_s15_reg          <= 1'b0;
      before_out_reg          <= 1'b0;
    end else begin
      // CONFIGURATION
      error_reg <= (period_write & ~period_ok) | (phase_ns_write & ~phase_ok) |
          (width_write & ~width_ok);
      if (period_write && period_ok) begin
        period_reg <= write_period;
      end
      if (phase_ns_write && phase_ok) begin
        phase_ns_reg <= write_data[29:0];
      end
      if (phase_frac_write) begin
        phase_frac_reg <= write_data[15:0];
      end
      if (width_write && width_ok) begin
        width_reg <= write_data[15:0];
      end
      skipped_reg <= skip_now;

      // FIRST TARGET
      // The first target is the next whole second of the time of day plus
      // the phase, taken into the grid frame by subtracting the shift offset.
      if (enable_write) begin
        enable_reg    <= write_data[0];
        start_reg     <= write_data[0] ? 3'd1 : 3'd0;
        start_sec_reg <= tod_sec;
      end else if (mark_load) begin
        enable_reg <= 1'b1;
      end else if (mark_mode && advance) begin
        enable_reg <= 1'b0;
      end else if (start_reg != 3'd0) begin
        start_reg <= (start_reg == 3'd4) ? 3'd0 : start_reg + 3'd1;
      end
      start_add_reg <= (start_reg == 3'd1) && !enable_write;
      if (start_add_reg && !enable_write) begin
        start_sec_reg <= start_sec_reg - shift_sec_less;
      end

      // TARGET
      if (start_reg == 3'd4) begin
        target_sec_reg  <= start_sec_reg + {15'd0, plus_wrap_reg};
        target_ns_reg   <= plus_ns_reg;
        target_frac_reg <= phase_frac_reg;
        generation_reg  <= ~generation_reg;
      end else if (mark_load) begin
        target_sec_reg  <= stage_sec_reg;
        target_ns_reg   <= stage_ns_reg;
        target_frac_reg <= 16'd0;
        generation_reg  <= ~generation_reg;
      end else if (advance && !mark_mode) begin
        target_sec_reg <= target_sec_reg + {15'd0, plus_wrap_reg};
        target_ns_reg  <= plus_ns_reg;
        generation_reg <= ~generation_reg;
      end

      // LINK MARK
      if (load_valid) begin
        stage_valid_reg  <= mark_mode;
        stage_sec_reg    <= load_sec;
        stage_ns_reg     <= load_ns;
        stage_before_reg <= ~tick;
      end else begin
        if (mark_load) begin
          stage_valid_reg <= 1'b0;
        end
        stage_before_reg <= stage_before_reg & ~tick;
      end
      target_before_reg <= (mark_load ? stage_before_reg : target_before_reg) & ~tick;
      before_s14_reg <= target_before_reg & ~tick;
      before_s15_reg <= before_s14_reg & ~tick;
      before_out_reg <= before_s15_reg & ~tick;

      // NEXT TARGET
      plus1_plain_reg <= plus_plain_lo[14:0];
      plus1_plain_carry_reg <= plus_plain_lo[15];
      plus1_wrapped_reg <= plus_wrapped_lo[14:0];
      plus1_wrapped_carry_reg <= plus_wrapped_lo[16:15];
      plus1_high_reg <= plus_base[29:15];
      plus1_addend_high_reg <= start_add_reg ? shift_neg_ns[29:15] : period_reg[29:15];
      plus_ns_reg             <= plus_wrap ? {plus_wrapped_hi[14:0], plus1_wrapped_reg} :
          {plus_plain_hi, plus1_plain_reg};
      plus_wrap_reg <= plus_wrap;

      // COMPARE
      sec_diff_reg <= target_sec_reg - time_sec;
      ns_lo_diff_reg <= {1'b0, target_ns_reg[14:0]} - {1'b0, time_ns[14:0]};
      ns_hi_diff_reg <= {1'b0, target_ns_reg[29:15]} - {1'b0, time_ns[29:15]};
      frac_diff_reg <= {1'b0, target_frac_reg} - {1'b0, time_frac};
      time_late_reg <= (time_ns >= NS_LATE);
      target_early_reg <= (target_ns_reg < 30'd3);
      generation_pipe_reg <= {generation_pipe_reg[3:0], generation_reg};
      stepped_pipe_reg <= {stepped_pipe_reg[2:0], stepped};

      // Seconds ahead by two or more are far, and behind by any amount up
      // to 2^15 are passed.
      eq_s10_reg <= sec_same | sec_next;
      lt_s10_reg <= sec_diff_reg[15];
      ns_low_s10_reg <= sec_same & same_low;
      ns_high_s10_reg <= sec_next ? next_high : same_high;
      small_s10_reg <= small_sum;

      eq_s11_reg <= eq_s10_reg;
      lt_s11_reg <= lt_s10_reg;
      ns_low_s11_reg <= ns_low_s10_reg;
      ns_high_s11_reg <= ns_high_s10_reg;
      small_s11_reg <= small_s10_reg;

      passed_s12_reg <= passed_now;
      big_s12_reg <= big_now;
      lead_s12_reg <= lead_now[17:0];

      passed_s13_reg <= passed_s12_reg;

      // CODE
      prod_00_reg <= lead_s12_reg[8:0] * CODE_K[8:0];
      prod_01_reg <= lead_s12_reg[8:0] * CODE_K[17:9];
      prod_10_reg <= lead_s12_reg[17:9] * CODE_K[8:0];
      prod_02_reg <= lead_s12_reg[8:0] * CODE_K[25:18];
      prod_11_reg <= lead_s12_reg[17:9] * CODE_K[17:9];
      prod_12_reg <= lead_s12_reg[17:9] * CODE_K[25:18];
      big_s13_reg <= big_s12_reg;

      low_carry_reg <= low_sum[17:16];
      mid_sum_reg <= mid_sum;
      high_sum_s14_reg <= high_sum;
      big_s14_reg <= big_s13_reg;
      issue_s14_reg <= issue_now;

      mid_carry_reg <= mid_carried[18:16];
      high_sum_s15_reg <= high_sum_s14_reg;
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

  // SKIPPED TARGETS
  skd_event_counter #(
      .WIDTH     (32),
      .CLEAR_RULE("CLEAR_WINS")
  ) u_skip_count (
      .clk  (clk),
      .rst  (rst),
      .clear(skip_clear),
      .step (skip_now),
      .count(skip_count)
  );

  assign period       = period_reg;
  assign phase_ns     = phase_ns_reg;
  assign phase_frac   = phase_frac_reg;
  assign width        = width_reg;
  assign enable       = enable_reg;
  assign config_error = error_reg;
  assign skipped      = skipped_reg;
  assign pulse        = pulse_reg & ~rst;
  assign fine         = fine_reg;
  assign before_tick  = before_out_reg;

endmodule
