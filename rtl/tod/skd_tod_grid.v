// Epoch grid: interval, grid times, tick detection and epoch number.
module skd_tod_grid (
    input wire clk,
    input wire rst,

    // TIME AT STAGE 8
    input wire [47:0] time_sec,
    input wire [29:0] time_ns,
    input wire        stepped,

    // INTERVAL WRITE
    input  wire        interval_write,
    input  wire [19:0] interval_value,
    output wire        interval_error,
    output wire        interval_pending,
    output wire [19:0] interval_request,

    // STEP SHIFT (whole seconds and whole intervals)
    input wire        shift_apply,
    input wire [47:0] shift_sec,
    input wire [29:0] shift_ns,
    input wire [29:0] shift_ns_less,    // shift_ns - 10^9, modulo 2^30
    input wire [16:0] shift_intervals,
    input wire [16:0] shift_eps_less,   // epochs per second - shift_intervals

    // TICK AT STAGE 10
    output wire tick_early,
    output wire interval_switch,
    output wire interval_announce,

    // INTERVAL IN FORCE
    output wire [19:0] active_us,
    output wire [29:0] active_ns,
    output wire [16:0] active_eps,

    // OUTPUT-ALIGNED TIME BASE
    output wire        epoch_tick,
    output wire [47:0] grid_sec,
    output wire [29:0] grid_ns,
    output wire [ 7:0] epoch_tag,
    output wire [19:0] interval_us,
    output wire [19:0] interval_next_us,
    output wire        interval_changed,
    output wire [63:0] epoch_number,
    output wire [15:0] tick_tag,
    output wire [15:0] next_tag,          // tag of the next grid time
    output wire [15:0] next_sec,          // next grid time, seconds modulo 2^16
    output wire [29:0] next_ns
);

  localparam OUT_DELAY = 6;
  localparam [19:0] RESET_US = 20'd10;
  localparam [29:0] RESET_NS = 30'd10000;
  localparam [16:0] RESET_EPS = 17'd100000;
  localparam [4:0] MUL_START = 5'd22;  // 17 bits, the index and four segments
  localparam [4:0] MUL_INDEX = 5'd5;
  localparam [1:0] QUADRANT_NEXT = 2'd2;

  `include "skd_select_add.vh"

  // INTERVAL DECODE
  // An interval divides 10^6 us when it is 2^a 5^b with a and b up to 6, and
  // then E is 2^(6-a) 5^(6-b). The write is compared with all 49 such values
  // at once and the hits are ORed, which keeps the decode a few gates deep
  // behind the register write data.
  function [16:0] power_of_five(input integer exponent);
    integer step;
    begin
      power_of_five = 17'd1;
      for (step = 0; step < exponent; step = step + 1) power_of_five = power_of_five * 17'd5;
    end
  endfunction

  function [17:0] interval_decode(input [19:0] value);  // {valid, E}
    integer twos;
    integer fives;
    reg [19:0] us;
    reg [16:0] eps;
    begin
      interval_decode = 18'd0;
      for (twos = 0; twos <= 6; twos = twos + 1) begin
        for (fives = 0; fives <= 6; fives = fives + 1) begin
          us  = (20'd1 << twos) * {3'd0, power_of_five(fives)};
          eps = (17'd1 << (6 - twos)) * power_of_five(6 - fives);
          if (us >= 20'd10) begin
            interval_decode = interval_decode | ({18{value == us}} & {1'b1, eps});
          end
        end
      end
    end
  endfunction

  reg decode_valid_reg;
  reg [19:0] decode_us_reg;
  reg [16:0] decode_eps_reg;
  reg decode_ok_reg;
  reg error_reg;
  reg pend_reg;  // written, not yet announced
  reg [19:0] pend_us_reg;
  reg [29:0] pend_ns_reg;
  reg [16:0] pend_eps_reg;
  reg pend_second_reg;

  // ANNOUNCED INTERVAL
  reg announce_reg;
  reg [19:0] announce_us_reg;
  reg [29:0] announce_ns_reg;
  reg [16:0] announce_eps_reg;
  reg announce_second_reg;

  wire [17:0] write_decode = interval_decode(interval_value);
  wire write_ok = write_decode[17];
  wire [16:0] write_eps = write_decode[16:0];
  wire [29:0] decode_ns = ({10'd0, decode_us_reg} << 10) - ({10'd0, decode_us_reg} << 4) -
      ({10'd0, decode_us_reg} << 3);

  // INTERVAL IN FORCE
  reg [19:0] active_us_reg;
  reg [29:0] active_ns_reg;
  reg [16:0] active_eps_reg;
  reg [19:0] next_us_reg;

  // GRID POINTS
  reg [47:0] cur_sec_reg;
  reg [29:0] cur_ns_reg;
  reg [16:0] cur_idx_reg;
  reg [47:0] next_sec_reg;
  reg [29:0] next_ns_reg;
  reg [16:0] next_idx_reg;
  reg generation_reg;

  // FOLLOWING GRID POINT
  reg [29:0] follow_ns_reg;
  reg [16:0] follow_idx_reg;
  reg follow_wrap_reg;
  reg [24:0] follow_sec_lo_reg;
  reg [23:0] follow_sec_hi_reg;
  reg [29:0] follow2_ns_reg;
  reg [16:0] follow2_idx_reg;
  reg follow2_wrap_reg;
  reg [47:0] next_sec_plus_reg;

  // COMPARE, STAGES 9 AND 10
  reg hi_gt_reg;
  reg hi_eq_reg;
  reg lo_gt_reg;
  reg lo_eq_reg;
  reg ns_ge_reg;
  reg compare_generation_reg;
  reg stepped_s9_reg;
  reg tick_reg;
  reg stepped_s10_reg;

  // STEP SHIFT
  reg [2:0] shift_wait_reg;
  reg [15:0] shift_cur_plain_reg;
  reg [15:0] shift_cur_wrapped_reg;
  reg [14:0] shift_cur_high_reg;
  reg [16:0] shift_cur_down_reg;
  reg [16:0] shift_cur_up_reg;
  reg [24:0] shift_cur_lo_reg;
  reg shift_cur_wrap_reg;
  reg [23:0] shift_cur_lo2_reg;
  reg shift_cur_carry_reg;
  reg [23:0] shift_cur_hi2_reg;
  reg [29:0] shift_cur_ns3_reg;
  reg [16:0] shift_cur_idx3_reg;
  reg [23:0] shift_cur_hi_sum_reg;
  reg [47:0] shift_cur_sec_reg;
  reg [29:0] shift_cur_ns2_reg;
  reg [16:0] shift_cur_idx2_reg;
  reg [15:0] shift_next_plain_reg;
  reg [15:0] shift_next_wrapped_reg;
  reg [14:0] shift_next_high_reg;
  reg [16:0] shift_next_down_reg;
  reg [16:0] shift_next_up_reg;
  reg [24:0] shift_next_lo_reg;
  reg shift_next_wrap_reg;
  reg [23:0] shift_next_lo2_reg;
  reg shift_next_carry_reg;
  reg [23:0] shift_next_hi2_reg;
  reg [29:0] shift_next_ns3_reg;
  reg [16:0] shift_next_idx3_reg;
  reg [23:0] shift_next_hi_sum_reg;
  reg [47:0] shift_next_sec_reg;
  reg [29:0] shift_next_ns2_reg;
  reg [16:0] shift_next_idx2_reg;

  // OUTPUT HOLD AND DELAY
  reg [47:0] hold_sec_reg;
  reg [29:0] hold_ns_reg;
  reg [7:0] hold_tag_reg;
  reg [19:0] hold_us_reg;
  reg [16:0] hold_idx_reg;
  reg [16:0] hold_eps_reg;
  reg [OUT_DELAY-1:0] event_pipe_reg;
  reg [OUT_DELAY-1:0] tick_pipe_reg;
  reg [OUT_DELAY-1:0] change_pipe_reg;
  reg [47:0] out_sec_reg;
  reg [29:0] out_ns_reg;
  reg [7:0] out_tag_reg;
  reg [19:0] out_us_reg;
  reg [19:0] out_next_us_reg;
  reg out_tick_reg;
  reg out_change_reg;

  // SIXTEEN-BIT TAGS
  // Only the low 16 bits of the epoch number are needed, so E enters the
  // product with its low 16 bits.
  reg [15:0] tag_product_reg;
  reg [15:0] tag_idx_reg;
  reg [15:0] tag_sum_reg;
  reg [15:0] hold_next_sec_reg;
  reg [29:0] hold_next_ns_reg;
  reg [15:0] hold_next_idx_reg;
  reg [15:0] hold_next_eps_reg;
  reg [15:0] next_product_reg;
  reg [15:0] next_idx_d1_reg;
  reg [15:0] next_sum_reg;
  reg [15:0] out_tag16_reg;
  reg [15:0] out_next_tag16_reg;
  reg [15:0] out_next_sec_reg;
  reg [29:0] out_next_ns_reg;

  // EPOCH NUMBER
  reg [4:0] mul_count_reg;
  reg [16:0] mul_eps_reg;
  reg [47:0] mul_sec_reg;
  reg [16:0] mul_idx_reg;
  reg [63:0] mul_sum_reg;
  reg [63:0] mul_carry_reg;
  reg mul_final_carry_reg;
  reg [63:0] epoch_number_reg;

  // TICK DECISION
  wire event_tick = tick_reg;
  wire event_shift = (shift_wait_reg == 3'd1);
  wire generation_next = generation_reg ^ (event_tick | event_shift);
  wire switch_now = event_tick & announce_reg & (next_idx_reg == 17'd0);
  wire next_whole = switch_now ? announce_second_reg : follow2_wrap_reg;
  wire announce_now = event_tick & ~event_shift & pend_reg & next_whole;
  wire [19:0] next_us = (announce_reg && next_idx_reg == 17'd0) ? announce_us_reg : active_us_reg;
  wire ge_now = hi_gt_reg | (hi_eq_reg & (lo_gt_reg | (lo_eq_reg & ns_ge_reg)));
  wire tick_next = ge_now & (compare_generation_reg == generation_next);

  // SECONDS ORDER ACROSS THE WRAP
  // The seconds wrap modulo 2^48, so the top two bits of the time are taken
  // relative to the quadrant of the next grid time, which sits in quadrant 2.
  // The two are never more than a few seconds apart and keep their order.
  wire [1:0] time_quadrant = time_sec[47:46] - next_sec_reg[47:46] + QUADRANT_NEXT;
  wire [23:0] time_sec_key = {time_quadrant, time_sec[45:24]};
  wire [23:0] next_sec_key = {QUADRANT_NEXT, next_sec_reg[45:24]};

  // FOLLOWING GRID POINT, TWO STAGES
  wire [16:0] next_idx_plus = next_idx_reg + 17'd1;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SELECT_W:0] next_ns_select = select_add({2'd0, next_ns_reg}, {2'd0, active_ns_reg}, 1'b0);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [29:0] next_ns_plus = next_ns_select[29:0];
  wire [24:0] next_sec_lo_plus = {1'b0, next_sec_reg[23:0]} + 25'd1;
  wire [23:0] follow_sec_hi = follow_sec_hi_reg + {23'd0, follow_sec_lo_reg[24]};

  // STEP SHIFT, THREE STAGES
  wire cur_shift_wrap = (cur_idx_reg >= shift_eps_less);
  wire [15:0] cur_shift_plain = {1'b0, cur_ns_reg[14:0]} + {1'b0, shift_ns[14:0]};
  wire [15:0] cur_shift_wrapped = {1'b0, cur_ns_reg[14:0]} + {1'b0, shift_ns_less[14:0]};
  wire [15:0] cur_shift_ns_lo = shift_cur_wrap_reg ? shift_cur_wrapped_reg : shift_cur_plain_reg;
  wire [14:0] cur_shift_ns_hi = shift_cur_high_reg +
      (shift_cur_wrap_reg ? shift_ns_less[29:15] : shift_ns[29:15]) + {14'd0, cur_shift_ns_lo[15]};
  wire [16:0] cur_shift_down = cur_idx_reg - shift_eps_less;
  wire [16:0] cur_shift_up = cur_idx_reg + shift_intervals;
  wire [24:0] cur_shift_lo = {1'b0, cur_sec_reg[23:0]} + {1'b0, shift_sec[23:0]};
  wire [24:0] cur_shift_lo2 = {1'b0, shift_cur_lo_reg[23:0]} + {24'd0, shift_cur_wrap_reg};
  wire next_shift_wrap = (next_idx_reg >= shift_eps_less);
  wire [15:0] next_shift_plain = {1'b0, next_ns_reg[14:0]} + {1'b0, shift_ns[14:0]};
  wire [15:0] next_shift_wrapped = {1'b0, next_ns_reg[14:0]} + {1'b0, shift_ns_less[14:0]};
  wire [15:0] next_shift_ns_lo = shift_next_wrap_reg ? shift_next_wrapped_reg : shift_next_plain_reg;
  wire [14:0] next_shift_ns_hi = shift_next_high_reg +
      (shift_next_wrap_reg ? shift_ns_less[29:15] : shift_ns[29:15]) + {14'd0, next_shift_ns_lo[15]};
  wire [16:0] next_shift_down = next_idx_reg - shift_eps_less;
  wire [16:0] next_shift_up = next_idx_reg + shift_intervals;
  wire [24:0] next_shift_lo = {1'b0, next_sec_reg[23:0]} + {1'b0, shift_sec[23:0]};
  wire [24:0] next_shift_lo2 = {1'b0, shift_next_lo_reg[23:0]} + {24'd0, shift_next_wrap_reg};

  // OUTPUT EVENT
  wire [47:0] event_sec = event_tick ? next_sec_reg : cur_sec_reg;
  wire [29:0] event_ns = event_tick ? next_ns_reg : cur_ns_reg;
  wire [16:0] event_idx = event_tick ? next_idx_reg : cur_idx_reg;
  wire [16:0] event_eps = switch_now ? announce_eps_reg : active_eps_reg;
  wire [19:0] event_us = switch_now ? announce_us_reg : active_us_reg;
  wire [7:0] event_product = event_sec[7:0] * event_eps[7:0];
  wire [7:0] event_tag = event_product[7:0] + event_idx[7:0];
  wire event_any = event_tick | stepped_s10_reg;

  // The next grid point is read one cycle after the event, once a tick has
  // moved it. It counts epochs with the E of the interval it starts.
  wire [15:0] next_point_eps = (announce_reg && next_idx_reg == 17'd0) ? announce_eps_reg[15:0] :
      active_eps_reg[15:0];

  // EPOCH NUMBER
  // The product is accumulated in carry-save form, one bit of E a cycle from
  // the top, then the index is added the same way. The two halves are then
  // added in four 16-bit segments, lowest first, each rotated into the top.
  wire mul_bits = (mul_count_reg > MUL_INDEX);
  wire [63:0] mul_x = mul_bits ? {mul_sum_reg[62:0], 1'b0} : mul_sum_reg;
  wire [63:0] mul_y = mul_bits ? {mul_carry_reg[62:0], 1'b0} : mul_carry_reg;
  wire [63:0] mul_z = mul_bits ? {16'd0, mul_sec_reg & {48{mul_eps_reg[16]}}} : {47'd0, mul_idx_reg};
  wire [62:0] mul_majority = (mul_x[62:0] & mul_y[62:0]) | (mul_x[62:0] & mul_z[62:0]) |
      (mul_y[62:0] & mul_z[62:0]);
  wire [16:0] mul_segment = {1'b0, mul_sum_reg[15:0]} + {1'b0, mul_carry_reg[15:0]} +
      {16'd0, mul_final_carry_reg};

  always @(posedge clk) begin
    if (rst) begin
      decode_valid_reg       <= 1'b0;
      decode_us_reg          <= 20'd0;
      decode_eps_reg         <= 17'd0;
      decode_ok_reg          <= 1'b0;
      error_reg              <= 1'b0;
      pend_reg               <= 1'b0;
      pend_us_reg            <= RESET_US;
      pend_ns_reg            <= RESET_NS;
      pend_eps_reg           <= RESET_EPS;
      pend_second_reg        <= 1'b0;
      announce_reg           <= 1'b0;
      announce_us_reg        <= RESET_US;
      announce_ns_reg        <= RESET_NS;
      announce_eps_reg       <= RESET_EPS;
      announce_second_reg    <= 1'b0;
      active_us_reg          <= RESET_US;
      active_ns_reg          <= RESET_NS;
      active_eps_reg         <= RESET_EPS;
      next_us_reg            <= RESET_US;
      cur_sec_reg            <= 48'd0;
      cur_ns_reg             <= 30'd0;
      cur_idx_reg            <= 17'd0;
      next_sec_reg           <= 48'd0;
      next_ns_reg            <= RESET_NS;
      next_idx_reg           <= 17'd1;
      generation_reg         <= 1'b0;
      follow_ns_reg          <= 30'd0;
      follow_idx_reg         <= 17'd0;
      follow_wrap_reg        <= 1'b0;
      follow_sec_lo_reg      <= 25'd0;
      follow_sec_hi_reg      <= 24'd0;
      follow2_ns_reg         <= 30'd0;
      follow2_idx_reg        <= 17'd0;
      follow2_wrap_reg       <= 1'b0;
      next_sec_plus_reg      <= 48'd0;
      hi_gt_reg              <= 1'b0;
      hi_eq_reg              <= 1'b0;
      lo_gt_reg              <= 1'b0;
      lo_eq_reg              <= 1'b0;
      ns_ge_reg              <= 1'b0;
      compare_generation_reg <= 1'b1;
      stepped_s9_reg         <= 1'b0;
      tick_reg               <= 1'b0;
      stepped_s10_reg        <= 1'b0;
      shift_wait_reg         <= 3'd0;
      shift_cur_plain_reg    <= 16'd0;
      shift_cur_wrapped_reg  <= 16'd0;
      shift_cur_high_reg     <= 15'd0;
      shift_cur_down_reg     <= 17'd0;
      shift_cur_up_reg       <= 17'd0;
      shift_cur_lo_reg       <= 25'd0;
      shift_cur_hi_sum_reg   <= 24'd0;
      shift_cur_sec_reg      <= 48'd0;
      shift_cur_ns2_reg      <= 30'd0;
      shift_cur_wrap_reg     <= 1'b0;
      shift_cur_lo2_reg      <= 24'd0;
      shift_cur_carry_reg    <= 1'b0;
      shift_cur_hi2_reg      <= 24'd0;
      shift_cur_ns3_reg      <= 30'd0;
      shift_cur_idx3_reg     <= 17'd0;
      shift_next_wrap_reg    <= 1'b0;
      shift_next_lo2_reg     <= 24'd0;
      shift_next_carry_reg   <= 1'b0;
      shift_next_hi2_reg     <= 24'd0;
      shift_next_ns3_reg     <= 30'd0;
      shift_next_idx3_reg    <= 17'd0;
      shift_cur_idx2_reg     <= 17'd0;
      shift_next_plain_reg   <= 16'd0;
      shift_next_wrapped_reg <= 16'd0;
      shift_next_high_reg    <= 15'd0;
      shift_next_down_reg    <= 17'd0;
      shift_next_up_reg      <= 17'd0;
      shift_next_lo_reg      <= 25'd0;
      shift_next_hi_sum_reg  <= 24'd0;
      shift_next_sec_reg     <= 48'd0;
      shift_next_ns2_reg     <= 30'd0;
      shift_next_idx2_reg    <= 17'd0;
      hold_sec_reg           <= 48'd0;
      hold_ns_reg            <= 30'd0;
      hold_tag_reg           <= 8'd0;
      hold_us_reg            <= RESET_US;
      hold_idx_reg           <= 17'd0;
      hold_eps_reg           <= RESET_EPS;
      event_pipe_reg         <= {OUT_DELAY{1'b0}};
      tick_pipe_reg          <= {OUT_DELAY{1'b0}};
      change_pipe_reg        <= {OUT_DELAY{1'b0}};
      out_sec_reg            <= 48'd0;
      out_ns_reg             <= 30'd0;
      out_tag_reg            <= 8'd0;
      out_us_reg             <= RESET_US;
      out_next_us_reg        <= RESET_US;
      out_tick_reg           <= 1'b0;
      out_change_reg         <= 1'b0;
      mul_count_reg          <= 5'd0;
      epoch_number_reg       <= 64'd0;
      tag_product_reg        <= 16'd0;
      tag_idx_reg            <= 16'd0;
      tag_sum_reg            <= 16'd0;
      hold_next_sec_reg      <= 16'd0;
      hold_next_ns_reg       <= RESET_NS;
      hold_next_idx_reg      <= 16'd1;
      hold_next_eps_reg      <= RESET_EPS[15:0];
      next_product_reg       <= 16'd0;
      next_idx_d1_reg        <= 16'd1;
      next_sum_reg           <= 16'd1;
      out_tag16_reg          <= 16'd0;
      out_next_tag16_reg     <= 16'd1;
      out_next_sec_reg       <= 16'd0;
      out_next_ns_reg        <= RESET_NS;
    end else begin
      // INTERVAL WRITE
      decode_valid_reg <= interval_write;
      if (interval_write) begin
        decode_us_reg  <= interval_value;
        decode_eps_reg <= write_eps;
        decode_ok_reg  <= write_ok;
      end
      error_reg <= decode_valid_reg & ~decode_ok_reg;
      if (decode_valid_reg && decode_ok_reg) begin
        pend_reg        <= 1'b1;
        pend_us_reg     <= decode_us_reg;
        pend_ns_reg     <= decode_ns;
        pend_eps_reg    <= decode_eps_reg;
        pend_second_reg <= (decode_eps_reg == 17'd1);
      end else if (announce_now) begin
        pend_reg <= 1'b0;
      end

      // ANNOUNCE
      // A tick whose next grid point is a whole second announces the
      // pending interval, so the program of that epoch can form its terms
      // with the interval in which they apply. The switch tick itself can
      // announce again when the interval it puts in force is 1 s.
      if (announce_now) begin
        announce_reg        <= 1'b1;
        announce_us_reg     <= pend_us_reg;
        announce_ns_reg     <= pend_ns_reg;
        announce_eps_reg    <= pend_eps_reg;
        announce_second_reg <= pend_second_reg;
      end else if (switch_now) begin
        announce_reg <= 1'b0;
      end
      next_us_reg            <= next_us;

      // COMPARE
      hi_gt_reg              <= time_sec_key > next_sec_key;
      hi_eq_reg              <= time_sec_key == next_sec_key;
      lo_gt_reg              <= time_sec[23:0] > next_sec_reg[23:0];
      lo_eq_reg              <= time_sec[23:0] == next_sec_reg[23:0];
      ns_ge_reg              <= time_ns >= next_ns_reg;
      compare_generation_reg <= generation_reg;
      stepped_s9_reg         <= stepped;
      tick_reg               <= tick_next;
      stepped_s10_reg        <= stepped_s9_reg;
      generation_reg         <= generation_next;

      // FOLLOWING GRID POINT
      follow_ns_reg          <= next_ns_plus;
      follow_idx_reg         <= next_idx_plus;
      follow_wrap_reg        <= (next_idx_plus == active_eps_reg);
      follow_sec_lo_reg      <= next_sec_lo_plus;
      follow_sec_hi_reg      <= next_sec_reg[47:24];
      follow2_ns_reg         <= follow_ns_reg;
      follow2_idx_reg        <= follow_idx_reg;
      follow2_wrap_reg       <= follow_wrap_reg;
      next_sec_plus_reg      <= {follow_sec_hi, follow_sec_lo_reg[23:0]};

      // STEP SHIFT
      if (shift_apply) begin
        shift_wait_reg <= 3'd3;
      end else if (shift_wait_reg != 3'd0) begin
        shift_wait_reg <= shift_wait_reg - 3'd1;
      end
      shift_cur_plain_reg <= cur_shift_plain;
      shift_cur_wrapped_reg <= cur_shift_wrapped;
      shift_cur_high_reg <= cur_ns_reg[29:15];
      shift_cur_down_reg <= cur_shift_down;
      shift_cur_up_reg <= cur_shift_up;
      shift_cur_lo_reg <= cur_shift_lo;
      shift_cur_wrap_reg <= cur_shift_wrap;
      shift_cur_hi_sum_reg <= cur_sec_reg[47:24] + shift_sec[47:24];
      shift_cur_ns2_reg <= {cur_shift_ns_hi, cur_shift_ns_lo[14:0]};
      shift_cur_idx2_reg <= shift_cur_wrap_reg ? shift_cur_down_reg : shift_cur_up_reg;
      shift_cur_lo2_reg <= cur_shift_lo2[23:0];
      shift_cur_carry_reg <= shift_cur_lo_reg[24] | cur_shift_lo2[24];
      shift_cur_hi2_reg <= shift_cur_hi_sum_reg;
      shift_cur_ns3_reg <= shift_cur_ns2_reg;
      shift_cur_idx3_reg <= shift_cur_idx2_reg;
      shift_cur_sec_reg <= {shift_cur_hi2_reg + {23'd0, shift_cur_carry_reg}, shift_cur_lo2_reg};
      shift_next_plain_reg <= next_shift_plain;
      shift_next_wrapped_reg <= next_shift_wrapped;
      shift_next_high_reg <= next_ns_reg[29:15];
      shift_next_down_reg <= next_shift_down;
      shift_next_up_reg <= next_shift_up;
      shift_next_lo_reg <= next_shift_lo;
      shift_next_wrap_reg <= next_shift_wrap;
      shift_next_hi_sum_reg <= next_sec_reg[47:24] + shift_sec[47:24];
      shift_next_ns2_reg <= {next_shift_ns_hi, next_shift_ns_lo[14:0]};
      shift_next_idx2_reg <= shift_next_wrap_reg ? shift_next_down_reg : shift_next_up_reg;
      shift_next_lo2_reg <= next_shift_lo2[23:0];
      shift_next_carry_reg <= shift_next_lo_reg[24] | next_shift_lo2[24];
      shift_next_hi2_reg <= shift_next_hi_sum_reg;
      shift_next_ns3_reg <= shift_next_ns2_reg;
      shift_next_idx3_reg <= shift_next_idx2_reg;
      shift_next_sec_reg <= {
        shift_next_hi2_reg + {23'd0, shift_next_carry_reg}, shift_next_lo2_reg
      };

      // GRID UPDATE
      if (event_shift) begin
        cur_sec_reg  <= shift_cur_sec_reg;
        cur_ns_reg   <= shift_cur_ns3_reg;
        cur_idx_reg  <= shift_cur_idx3_reg;
        next_sec_reg <= shift_next_sec_reg;
        next_ns_reg  <= shift_next_ns3_reg;
        next_idx_reg <= shift_next_idx3_reg;
      end else if (event_tick) begin
        cur_sec_reg <= next_sec_reg;
        cur_ns_reg  <= next_ns_reg;
        cur_idx_reg <= next_idx_reg;
        if (switch_now) begin
          active_us_reg  <= announce_us_reg;
          active_ns_reg  <= announce_ns_reg;
          active_eps_reg <= announce_eps_reg;
          if (announce_second_reg) begin
            next_sec_reg <= next_sec_plus_reg;
            next_ns_reg  <= 30'd0;
            next_idx_reg <= 17'd0;
          end else begin
            next_ns_reg  <= announce_ns_reg;
            next_idx_reg <= 17'd1;
          end
        end else if (follow2_wrap_reg) begin
          next_sec_reg <= next_sec_plus_reg;
          next_ns_reg  <= 30'd0;
          next_idx_reg <= 17'd0;
        end else begin
          next_ns_reg  <= follow2_ns_reg;
          next_idx_reg <= follow2_idx_reg;
        end
      end

      // OUTPUT HOLD
      if (event_any) begin
        hold_sec_reg <= event_sec;
        hold_ns_reg  <= event_ns;
        hold_tag_reg <= event_tag;
        hold_us_reg  <= event_us;
        hold_idx_reg <= event_idx;
        hold_eps_reg <= event_eps;
      end
      event_pipe_reg  <= {event_pipe_reg[OUT_DELAY-2:0], event_any};
      tick_pipe_reg   <= {tick_pipe_reg[OUT_DELAY-2:0], event_tick};
      change_pipe_reg <= {change_pipe_reg[OUT_DELAY-2:0], switch_now};
      if (event_pipe_reg[OUT_DELAY-2]) begin
        out_sec_reg     <= hold_sec_reg;
        out_ns_reg      <= hold_ns_reg;
        out_tag_reg     <= hold_tag_reg;
        out_us_reg      <= hold_us_reg;
        out_next_us_reg <= next_us_reg;
      end
      out_tick_reg <= tick_pipe_reg[OUT_DELAY-2];
      out_change_reg <= change_pipe_reg[OUT_DELAY-2];

      // SIXTEEN-BIT TAGS
      tag_product_reg <= hold_sec_reg[15:0] * hold_eps_reg[15:0];
      tag_idx_reg <= hold_idx_reg[15:0];
      tag_sum_reg <= tag_product_reg + tag_idx_reg;
      if (event_pipe_reg[0]) begin
        hold_next_sec_reg <= next_sec_reg[15:0];
        hold_next_ns_reg  <= next_ns_reg;
        hold_next_idx_reg <= next_idx_reg[15:0];
        hold_next_eps_reg <= next_point_eps;
      end
      next_product_reg <= hold_next_sec_reg * hold_next_eps_reg;
      next_idx_d1_reg <= hold_next_idx_reg;
      next_sum_reg <= next_product_reg + next_idx_d1_reg;
      if (event_pipe_reg[OUT_DELAY-2]) begin
        out_tag16_reg      <= tag_sum_reg;
        out_next_tag16_reg <= next_sum_reg;
        out_next_sec_reg   <= hold_next_sec_reg;
        out_next_ns_reg    <= hold_next_ns_reg;
      end

      // EPOCH NUMBER
      if (event_pipe_reg[0]) begin
        mul_count_reg <= MUL_START;
      end else if (mul_count_reg != 5'd0) begin
        mul_count_reg <= mul_count_reg - 5'd1;
      end
      if (mul_count_reg == 5'd1 && !event_pipe_reg[0]) begin
        epoch_number_reg <= {mul_segment[15:0], mul_sum_reg[63:16]};
      end
    end
  end

  // EPOCH NUMBER DATAPATH
  // The operands are loaded at the start, so the accumulator needs no reset.
  always @(posedge clk) begin
    if (event_pipe_reg[0]) begin
      mul_eps_reg         <= hold_eps_reg;
      mul_sec_reg         <= hold_sec_reg;
      mul_idx_reg         <= hold_idx_reg;
      mul_sum_reg         <= 64'd0;
      mul_carry_reg       <= 64'd0;
      mul_final_carry_reg <= 1'b0;
    end else if (mul_count_reg >= MUL_INDEX) begin
      mul_eps_reg   <= {mul_eps_reg[15:0], 1'b0};
      mul_sum_reg   <= mul_x ^ mul_y ^ mul_z;
      mul_carry_reg <= {mul_majority, 1'b0};
    end else if (mul_count_reg != 5'd0) begin
      mul_sum_reg         <= {mul_segment[15:0], mul_sum_reg[63:16]};
      mul_carry_reg       <= {16'd0, mul_carry_reg[63:16]};
      mul_final_carry_reg <= mul_segment[16];
    end
  end

  assign interval_error    = error_reg;
  assign interval_pending  = pend_reg | announce_reg;
  assign interval_request  = pend_us_reg;
  assign tick_early        = tick_reg;
  assign interval_switch   = switch_now;
  assign interval_announce = announce_now;
  assign active_us         = active_us_reg;
  assign active_ns         = active_ns_reg;
  assign active_eps        = active_eps_reg;
  assign epoch_tick        = out_tick_reg;
  assign grid_sec          = out_sec_reg;
  assign grid_ns           = out_ns_reg;
  assign epoch_tag         = out_tag_reg;
  assign interval_us       = out_us_reg;
  assign interval_next_us  = out_next_us_reg;
  assign interval_changed  = out_change_reg;
  assign epoch_number      = epoch_number_reg;
  assign tick_tag          = out_tag16_reg;
  assign next_tag          = out_next_tag16_reg;
  assign next_sec          = out_next_sec_reg;
  assign next_ns           = out_next_ns_reg;

endmodule
