// Loopback injection schedule, gate and decision handling.
`include "skd_defines.vh"

module skd_lbk_sched #(
    parameter N_IN  = 16,
    parameter N_FIB = 4,
    parameter N_CH  = N_IN + 2 + N_FIB
) (
    input wire clk,
    input wire rst,
    input wire accept,

    // TIME BASE
    input wire                     epoch_tick,
    input wire [`SKD_COARSE_W-1:0] coarse_count,
    input wire [  `SKD_TIME_W-1:0] tod_time,
    input wire [         N_CH-1:0] cal_active,

    // CONFIGURATION
    input wire [           N_CH-1:0] enable_next,
    input wire [N_CH*`SKD_LAT_W-1:0] path_flat,
    input wire [        N_CH*32-1:0] window_start_flat,
    input wire [        N_CH*32-1:0] window_length_flat,
    input wire [               15:0] guard,
    input wire [               19:0] gate_half,
    input wire [     `SKD_LAT_W-1:0] b_latency,

    // OSCILLATOR B EPOCH RECORD
    input wire                     bedge_valid,
    input wire [`SKD_COARSE_W-1:0] bedge_coarse,
    input wire [  `SKD_FINE_W-1:0] bedge_fine,

    // LIVE RECORDS LEAVING THE LATENCY STAGE
    input wire                 live_valid,
    input wire [`SKD_CH_W-1:0] live_channel,

    // DECISION
    input wire                     decision_valid,
    input wire [              1:0] decision_kind,
    input wire [`SKD_COARSE_W-1:0] decision_coarse,
    input wire [  `SKD_FINE_W-1:0] decision_fine,

    // INJECTION
    output reg                   pulse,
    output reg [`SKD_CODE_W-1:0] pulse_fine,
    output reg [       N_CH-1:0] pulse_select,

    // GATE
    output reg                   gate_valid,
    output reg [  `SKD_CH_W-1:0] open_channel,
    output reg                   open,
    output reg [`SKD_TIME_W-1:0] gate_low,
    output reg [`SKD_TIME_W-1:0] gate_high,

    // TRACKER REQUESTS
    output reg                 sample_valid,
    output reg [`SKD_CH_W-1:0] sample_channel,
    output reg [         31:0] sample_value,
    output reg [     N_CH-1:0] coast_set,

    // EVENTS
    output reg       count_sample,
    output reg       count_collide,
    output reg       count_missing,
    output reg [5:0] count_skip,
    output reg       fault
);

  localparam CH_W = `SKD_CH_W;
  localparam LAT_W = `SKD_LAT_W;
  localparam CODE_W = `SKD_CODE_W;
  localparam FINE_W = `SKD_FINE_W;
  localparam TIME_W = `SKD_TIME_W;
  localparam NS_W = `SKD_NS_W;
  localparam SEC_W = `SKD_SEC_W;
  localparam FRAC_W = `SKD_FRAC_W;
  localparam FRAC_LSB = `SKD_TIME_FRAC_LSB;
  localparam NS_LSB = `SKD_TIME_NS_LSB;
  localparam SEC_LSB = `SKD_TIME_SEC_LSB;
  localparam SEC_LOW_W = 32;
  localparam WORD_W = 32;
  localparam HALF_W = 16;
  localparam REDUCE_HALF_W = 14;
  localparam integer CH_B_INDEX = N_IN + 1;
  localparam [CH_W-1:0] CH_B = CH_B_INDEX[CH_W-1:0];
  localparam [17:0] PERIOD_FINE = `SKD_PERIOD_FINE;
  localparam [17:0] HALF_PERIOD_FINE = 18'd68266;
  localparam [NS_W+1:0] NS_PER_SEC = {2'b00, `SKD_NS_PER_SEC};
  localparam OFFSET_W = 28;  // signed injection-to-gate offset, fine units
  localparam QUOTIENT_W = 9;
  localparam [5:0] B_SPACING = 6'd48;  // cycles between B edges
  localparam [5:0] B_TARGET = 6'd22;  // half the spacing, less the two-cycle lead of the phase count
  localparam PHASE_W = 12;
  localparam [PHASE_W-1:0] PHASE_WRAP = 12'd47;

  // STATES
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PREP = 3'd1;
  localparam [2:0] ST_B_WAIT = 3'd2;
  localparam [2:0] ST_B_CALC = 3'd3;
  localparam [2:0] ST_WAIT = 3'd4;

  localparam [2:0] PREP_LAST = 3'd4;
  localparam [4:0] B_STEP_REDUCE = 5'd12;
  localparam [4:0] B_STEP_TARGET = 5'd16;
  localparam [27:0] DIVISOR_FIRST = {2'd0, PERIOD_FINE, 8'd0};  // P_f x 2^(QUOTIENT_W-1)
  localparam [QUOTIENT_W-1:0] QUOTIENT_FIRST = {1'b1, {(QUOTIENT_W - 1) {1'b0}}};

  function [CODE_W-1:0] bit_reverse;
    input [CODE_W-1:0] value;
    integer bit_index;
    begin
      bit_reverse = {CODE_W{1'b0}};
      for (bit_index = 0; bit_index < CODE_W; bit_index = bit_index + 1) begin
        bit_reverse[bit_index] = value[CODE_W-1-bit_index];
      end
    end
  endfunction

  function [5:0] popcount;
    input [N_CH-1:0] value;
    integer bit_index;
    begin
      popcount = 6'd0;
      for (bit_index = 0; bit_index < N_CH; bit_index = bit_index + 1) begin
        popcount = popcount + {5'd0, value[bit_index]};
      end
    end
  endfunction

  function [N_CH-1:0] channel_onehot;
    input [CH_W-1:0] channel;
    begin
      channel_onehot = {{(N_CH - 1) {1'b0}}, 1'b1} << channel;
    end
  endfunction

  wire tick;
  wire decision;
  wire [N_CH-1:0] channel_mask;

  assign tick = epoch_tick && accept;
  assign decision = decision_valid && accept && open;
  assign channel_mask = {N_CH{1'b1}};

  // EPOCH CYCLE COUNT
  // Holds the epoch cycle index of the next cycle, so that the window test of
  // a registered pulse compares the cycle in which the pulse is high.
  reg [WORD_W-1:0] lead_reg;

  always @(posedge clk) begin
    if (rst) begin
      lead_reg <= {WORD_W{1'b0}};
    end else if (tick) begin
      lead_reg <= 32'd2;
    end else if (lead_reg != {WORD_W{1'b1}}) begin
      lead_reg <= lead_reg + 32'd1;
    end
  end

  // GUARD AFTER LIVE RECORDS
  // A live record reloads the count only when its guard reaches at least as
  // far as the one running. GUARD can fall at a tick, and a shorter guard
  // must not cut off the guard of an earlier record.
  reg [15:0] guard_count_reg[0:N_CH-1];
  wire [N_CH-1:0] guard_free;
  integer guard_index;

  always @(posedge clk) begin
    for (guard_index = 0; guard_index < N_CH; guard_index = guard_index + 1) begin
      if (rst) begin
        guard_count_reg[guard_index] <= 16'd0;
      end else if (live_valid && live_channel == guard_index[CH_W-1:0] &&
                   guard >= guard_count_reg[guard_index]) begin
        guard_count_reg[guard_index] <= guard;
      end else if (guard_count_reg[guard_index] != 16'd0) begin
        guard_count_reg[guard_index] <= guard_count_reg[guard_index] - 16'd1;
      end
    end
  end

  genvar free_index;
  generate
    for (free_index = 0; free_index < N_CH; free_index = free_index + 1) begin : g_free
      assign guard_free[free_index] = guard_count_reg[free_index] == 16'd0;
    end
  endgenerate

  // OSCILLATOR B PHASE
  // The phase count holds (coarse_count - 1 - C_b) mod 48 once it has
  // settled. It starts from the unreduced age of B's record and sheds 48 per
  // cycle until it is below 48, which takes a few cycles at most.
  localparam AGE_HIGH_W = WORD_W - PHASE_W;

  reg                   b_seen_reg;
  reg  [    FINE_W-1:0] b_fine_reg;
  reg  [   PHASE_W-1:0] phase_reg;
  reg                   phase_known_reg;
  wire [     PHASE_W:0] age_low;
  wire [AGE_HIGH_W-1:0] coarse_high;
  wire [AGE_HIGH_W-1:0] bedge_high_inverted;
  wire                  age_known;
  wire                  phase_settled;

  // The age of B's record is split at PHASE_W. The low part is the phase,
  // and the record is recent when the high part, less the borrow of the low
  // part, is zero. That zero test is made without a carry chain, because a
  // 32-bit subtract and compare misses the cycle: a + b + c is zero exactly
  // when every bit of a ^ b equals the carry that a zero sum needs there,
  // which is c at bit 0 and (a | b) of the bit below elsewhere.
  assign age_low = {1'b0, coarse_count[PHASE_W-1:0]} - {1'b0, bedge_coarse[PHASE_W-1:0]};
  assign coarse_high = coarse_count[WORD_W-1:PHASE_W];
  assign bedge_high_inverted = ~bedge_coarse[WORD_W-1:PHASE_W];
  assign age_known = (coarse_high ^ bedge_high_inverted) == {
    coarse_high[AGE_HIGH_W-2:0] | bedge_high_inverted[AGE_HIGH_W-2:0], ~age_low[PHASE_W]
  };
  assign phase_settled = phase_known_reg && phase_reg < {{(PHASE_W - 6) {1'b0}}, B_SPACING};

  always @(posedge clk) begin
    if (rst) begin
      b_seen_reg      <= 1'b0;
      b_fine_reg      <= {FINE_W{1'b0}};
      phase_reg       <= {PHASE_W{1'b0}};
      phase_known_reg <= 1'b0;
    end else begin
      if (bedge_valid && accept) begin
        b_seen_reg      <= 1'b1;
        b_fine_reg      <= bedge_fine;
        phase_reg       <= age_low[PHASE_W-1:0];
        phase_known_reg <= age_known;
      end else begin
        if (tick) begin
          b_seen_reg <= 1'b0;
        end
        phase_reg <= (phase_reg >= PHASE_WRAP) ? phase_reg - PHASE_WRAP : phase_reg + 1'b1;
      end
    end
  end

  // PER-CHANNEL INJECTION COUNT (dither index)
  reg     [    CODE_W-1:0] inject_count_reg     [0:N_CH-1];

  // CANDIDATE
  reg     [           2:0] state_reg;
  reg     [      N_CH-1:0] pending_reg;
  reg     [      CH_W-1:0] candidate_reg;
  reg     [      N_CH-1:0] candidate_onehot_reg;
  reg     [           2:0] prep_step_reg;
  reg     [           4:0] b_step_reg;
  reg     [    CODE_W-1:0] code_reg;
  reg     [     LAT_W-1:0] path_reg;
  reg     [    WORD_W-1:0] start_reg;
  reg     [    WORD_W-1:0] length_reg;
  reg     [      HALF_W:0] end_low_reg;
  reg     [      WORD_W:0] end_reg;
  reg     [          25:0] product_reg;
  reg     [    FINE_W-1:0] inject_offset_reg;
  reg     [       LAT_W:0] path_offset_reg;
  reg     [  OFFSET_W-1:0] offset_low_reg;
  reg     [  OFFSET_W-1:0] offset_high_reg;
  reg     [          27:0] b_offset_reg;
  reg     [          27:0] b_base_reg;
  reg     [          27:0] b_total_reg;
  reg     [          27:0] remainder_reg;
  reg     [QUOTIENT_W-1:0] quotient_reg;
  reg     [          27:0] divisor_reg;
  reg     [QUOTIENT_W-1:0] quotient_bit_reg;
  reg     [           5:0] b_target_reg;
  reg     [      N_CH-1:0] lowest_pending;
  reg     [      CH_W-1:0] lowest_index;
  integer                  scan;

  always @* begin
    lowest_pending = {N_CH{1'b0}};
    lowest_index   = {CH_W{1'b0}};
    for (scan = N_CH - 1; scan >= 0; scan = scan - 1) begin
      if (pending_reg[scan]) begin
        lowest_pending = {{(N_CH - 1) {1'b0}}, 1'b1} << scan;
        lowest_index   = scan[CH_W-1:0];
      end
    end
  end

  wire             pick;
  wire             pick_calibrating;
  wire             candidate_is_b;
  wire             window_hit;
  wire             slot_clear;
  wire             fire;
  wire [     28:0] reduced;
  wire [25:CODE_W] rounded_product;
  wire [ N_CH-1:0] skipped;

  assign pick = state_reg == ST_IDLE && !tick && !open && pending_reg != {N_CH{1'b0}};
  assign pick_calibrating = (cal_active & lowest_pending) != {N_CH{1'b0}};
  assign candidate_is_b = candidate_reg == CH_B;
  assign window_hit = lead_reg >= start_reg && {1'b0, lead_reg} < end_reg;
  assign slot_clear = candidate_is_b ? (phase_settled && phase_reg[5:0] == b_target_reg) :
      ((guard_free & candidate_onehot_reg) != {N_CH{1'b0}});
  assign fire = state_reg == ST_WAIT && !tick && !window_hit && slot_clear;
  assign rounded_product = product_reg[25:CODE_W] + {{(25 - CODE_W) {1'b0}}, product_reg[CODE_W-1]};
  // The trial subtraction runs in two halves of 14 bits. The upper half is
  // formed with and without the borrow of the lower one, and x - y - 1 is
  // taken as x + ~y, so that each half stays a plain two-input operation.
  wire [REDUCE_HALF_W:0] reduced_low;
  wire [REDUCE_HALF_W:0] reduced_high;
  wire [REDUCE_HALF_W:0] reduced_high_borrow;

  assign reduced_low = {1'b0, remainder_reg[REDUCE_HALF_W-1:0]} -
      {1'b0, divisor_reg[REDUCE_HALF_W-1:0]};
  assign reduced_high = {1'b0, remainder_reg[27:REDUCE_HALF_W]} -
      {1'b0, divisor_reg[27:REDUCE_HALF_W]};
  assign reduced_high_borrow = {1'b0, remainder_reg[27:REDUCE_HALF_W]} +
      ~{1'b0, divisor_reg[27:REDUCE_HALF_W]};
  assign reduced = {
    reduced_low[REDUCE_HALF_W] ? reduced_high_borrow : reduced_high, reduced_low[REDUCE_HALF_W-1:0]
  };
  assign skipped = pending_reg | ((state_reg != ST_IDLE) ? candidate_onehot_reg : {N_CH{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      state_reg            <= ST_IDLE;
      pending_reg          <= {N_CH{1'b0}};
      candidate_reg        <= {CH_W{1'b0}};
      candidate_onehot_reg <= {N_CH{1'b0}};
      prep_step_reg        <= 3'd0;
      b_step_reg           <= 5'd0;
    end else if (tick) begin
      state_reg   <= ST_IDLE;
      pending_reg <= enable_next & channel_mask;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (pick) begin
            pending_reg          <= pending_reg & ~lowest_pending;
            candidate_reg        <= lowest_index;
            candidate_onehot_reg <= lowest_pending;
            prep_step_reg        <= 3'd0;
            if (!pick_calibrating) begin
              state_reg <= ST_PREP;
            end
          end
        end
        ST_PREP: begin
          if (prep_step_reg == PREP_LAST) begin
            state_reg  <= candidate_is_b ? ST_B_WAIT : ST_WAIT;
            b_step_reg <= 5'd0;
          end else begin
            prep_step_reg <= prep_step_reg + 3'd1;
          end
        end
        ST_B_WAIT: begin
          if (b_seen_reg) begin
            state_reg <= ST_B_CALC;
          end
        end
        ST_B_CALC: begin
          if (b_step_reg == B_STEP_TARGET) begin
            state_reg <= ST_WAIT;
          end else begin
            b_step_reg <= b_step_reg + 5'd1;
          end
        end
        ST_WAIT: begin
          if (fire) begin
            state_reg <= ST_IDLE;
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // CANDIDATE SETTINGS
  reg     [CODE_W-1:0] candidate_count;
  reg     [ LAT_W-1:0] candidate_path;
  reg     [WORD_W-1:0] candidate_start;
  reg     [WORD_W-1:0] candidate_length;
  integer              select;

  always @* begin
    candidate_count  = {CODE_W{1'b0}};
    candidate_path   = {LAT_W{1'b0}};
    candidate_start  = {WORD_W{1'b0}};
    candidate_length = {WORD_W{1'b0}};
    for (select = 0; select < N_CH; select = select + 1) begin
      candidate_count = candidate_count |
          (inject_count_reg[select] & {CODE_W{candidate_onehot_reg[select]}});
      candidate_path = candidate_path |
          (path_flat[select*LAT_W+:LAT_W] & {LAT_W{candidate_onehot_reg[select]}});
      candidate_start = candidate_start |
          (window_start_flat[select*WORD_W+:WORD_W] & {WORD_W{candidate_onehot_reg[select]}});
      candidate_length = candidate_length |
          (window_length_flat[select*WORD_W+:WORD_W] & {WORD_W{candidate_onehot_reg[select]}});
    end
  end

  // SLOT ARITHMETIC
  always @(posedge clk) begin
    if (state_reg == ST_PREP) begin
      case (prep_step_reg)
        3'd0: begin
          code_reg   <= bit_reverse(candidate_count);
          path_reg   <= candidate_path;
          start_reg  <= candidate_start;
          length_reg <= candidate_length;
        end
        3'd1: begin
          product_reg <= code_reg * PERIOD_FINE;
          end_low_reg <= {1'b0, start_reg[HALF_W-1:0]} + {1'b0, length_reg[HALF_W-1:0]};
        end
        3'd2: begin
          inject_offset_reg <= rounded_product;
          end_reg <= {
            {1'b0, start_reg[WORD_W-1:HALF_W]} + {1'b0, length_reg[WORD_W-1:HALF_W]} +
                {{HALF_W{1'b0}}, end_low_reg[HALF_W]},
            end_low_reg[HALF_W-1:0]
          };
        end
        3'd3:
        path_offset_reg <= {1'b0, path_reg} + {{(LAT_W + 1 - FINE_W) {1'b0}}, inject_offset_reg};
        default: begin
          offset_low_reg  <= {3'd0, path_offset_reg} - {8'd0, gate_half};
          offset_high_reg <= {3'd0, path_offset_reg} + {8'd0, gate_half};
          b_offset_reg    <= {3'd0, path_offset_reg} + {10'd0, HALF_PERIOD_FINE};
        end
      endcase
    end

    // B slot: k = round((fine_b + offset + D_path + L_B) / P_f), target phase
    // (22 - k) mod 48, by restoring division with the constant divisor. Each
    // sum has a register of its own, so that no step select is placed in
    // front of a shared carry chain.
    if (state_reg == ST_B_CALC) begin
      if (b_step_reg == 5'd0) begin
        b_base_reg   <= b_offset_reg + {10'd0, b_fine_reg};
        quotient_reg <= {QUOTIENT_W{1'b0}};
      end else if (b_step_reg == 5'd1) begin
        b_total_reg <= b_base_reg + {4'd0, b_latency};
      end else if (b_step_reg == 5'd2) begin
        remainder_reg    <= b_total_reg;
        divisor_reg      <= DIVISOR_FIRST;
        quotient_bit_reg <= QUOTIENT_FIRST;
      end else if (b_step_reg < B_STEP_REDUCE) begin
        divisor_reg      <= divisor_reg >> 1;
        quotient_bit_reg <= quotient_bit_reg >> 1;
        if (!reduced[28]) begin
          remainder_reg <= reduced[27:0];
          quotient_reg  <= quotient_reg | quotient_bit_reg;
        end
      end else if (b_step_reg < B_STEP_TARGET) begin
        if (quotient_reg >= ({3'd0, B_SPACING} << (B_STEP_TARGET - 1 - b_step_reg))) begin
          quotient_reg <= quotient_reg - ({3'd0, B_SPACING} << (B_STEP_TARGET - 1 - b_step_reg));
        end
      end else begin
        b_target_reg <= (quotient_reg[5:0] <= B_TARGET) ? B_TARGET - quotient_reg[5:0] :
            B_TARGET + B_SPACING - quotient_reg[5:0];
      end
    end
  end

  // INJECTION
  reg     [OFFSET_W-1:0] open_offset_low_reg;
  reg     [OFFSET_W-1:0] open_offset_high_reg;
  reg     [     LAT_W:0] open_path_offset_reg;
  reg     [  WORD_W-1:0] inject_coarse_reg;
  reg     [  TIME_W-1:0] inject_time_reg;
  reg     [         2:0] gate_step_reg;
  integer                count_index;

  always @(posedge clk) begin
    if (rst) begin
      pulse        <= 1'b0;
      pulse_fine   <= {CODE_W{1'b0}};
      pulse_select <= {N_CH{1'b0}};
      open         <= 1'b0;
      open_channel <= {CH_W{1'b0}};
      for (count_index = 0; count_index < N_CH; count_index = count_index + 1) begin
        inject_count_reg[count_index] <= {CODE_W{1'b0}};
      end
    end else begin
      pulse        <= fire;
      pulse_fine   <= fire ? code_reg : {CODE_W{1'b0}};
      pulse_select <= fire ? candidate_onehot_reg : {N_CH{1'b0}};
      if (fire) begin
        open <= 1'b1;
        open_channel <= candidate_reg;
        for (count_index = 0; count_index < N_CH; count_index = count_index + 1) begin
          if (candidate_onehot_reg[count_index]) begin
            inject_count_reg[count_index] <= inject_count_reg[count_index] + 1'b1;
          end
        end
      end else if (decision) begin
        open <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (fire) begin
      open_offset_low_reg  <= offset_low_reg;
      open_offset_high_reg <= offset_high_reg;
      open_path_offset_reg <= path_offset_reg;
    end
    if (pulse) begin
      inject_coarse_reg <= coarse_count;
      inject_time_reg   <= tod_time;
    end
  end

  // GATE EDGES
  // gate = T(C_inject) + offset, with a signed offset of under 2^27 fine units,
  // in three steps: fraction and nanoseconds apart, the fraction's carry into
  // the nanoseconds, then the carry or borrow of a second.
  localparam OFFSET_NS_W = OFFSET_W - FRAC_W;  // nanosecond bits of an offset
  localparam NS_HIGH_W = NS_W + 2 - OFFSET_NS_W;

  reg  [   FRAC_W:0] low_frac_reg;
  reg  [   FRAC_W:0] high_frac_reg;
  reg  [   NS_W+1:0] low_ns_base_reg;
  reg  [   NS_W+1:0] high_ns_base_reg;
  reg  [   NS_W+1:0] low_ns_reg;
  reg  [   NS_W+1:0] high_ns_reg;
  reg  [SEC_LOW_W:0] sec_inc_low_reg;
  reg  [SEC_LOW_W:0] sec_dec_low_reg;
  reg  [  SEC_W-1:0] sec_reg;
  reg  [  SEC_W-1:0] sec_inc_reg;
  reg  [  SEC_W-1:0] sec_dec_reg;
  reg  [ FRAC_W-1:0] low_frac_hold_reg;
  reg  [ FRAC_W-1:0] high_frac_hold_reg;
  wire [   NS_W-1:0] base_ns;
  wire [  SEC_W-1:0] base_sec;
  wire [ FRAC_W-1:0] base_frac;
  wire [   NS_W+1:0] low_ns_sum;
  wire [   NS_W+1:0] high_ns_sum;

  assign base_frac = inject_time_reg[FRAC_LSB+:FRAC_W];
  assign base_ns   = inject_time_reg[NS_LSB+:NS_W];
  assign base_sec  = inject_time_reg[SEC_LSB+:SEC_W];

  // The nanoseconds of an offset span only the low 12 bits of the sum. Those
  // are added, and their carry less the offset's sign picks the upper bits
  // as they are, one up or one down, so that no carry runs the full width.
  wire [OFFSET_NS_W:0] low_ns_part;
  wire [OFFSET_NS_W:0] high_ns_part;
  wire [NS_HIGH_W-1:0] base_ns_high;
  wire [NS_HIGH_W-1:0] base_ns_up;
  wire [NS_HIGH_W-1:0] base_ns_down;

  assign low_ns_part = {1'b0, base_ns[OFFSET_NS_W-1:0]} + {1'b0, open_offset_low_reg[OFFSET_W-1:FRAC_W]};
  assign high_ns_part = {1'b0, base_ns[OFFSET_NS_W-1:0]} +
      {1'b0, open_offset_high_reg[OFFSET_W-1:FRAC_W]};
  assign base_ns_high = {2'b00, base_ns[NS_W-1:OFFSET_NS_W]};
  assign base_ns_up = base_ns_high + 1'b1;
  assign base_ns_down = base_ns_high - 1'b1;
  assign low_ns_sum = {
    (low_ns_part[OFFSET_NS_W] == open_offset_low_reg[OFFSET_W-1]) ? base_ns_high :
        (low_ns_part[OFFSET_NS_W] ? base_ns_up : base_ns_down),
    low_ns_part[OFFSET_NS_W-1:0]
  };
  assign high_ns_sum = {
    (high_ns_part[OFFSET_NS_W] == open_offset_high_reg[OFFSET_W-1]) ? base_ns_high :
        (high_ns_part[OFFSET_NS_W] ? base_ns_up : base_ns_down),
    high_ns_part[OFFSET_NS_W-1:0]
  };

  function [TIME_W-1:0] normalize;
    input [NS_W+1:0] ns_sum;
    input [FRAC_W-1:0] frac;
    input [SEC_W-1:0] sec;
    input [SEC_W-1:0] sec_inc;
    input [SEC_W-1:0] sec_dec;
    begin
      if (ns_sum[NS_W+1]) begin
        normalize = {sec_dec, ns_sum[NS_W-1:0] + NS_PER_SEC[NS_W-1:0], frac};
      end else if (ns_sum >= NS_PER_SEC) begin
        normalize = {sec_inc, ns_sum[NS_W-1:0] - NS_PER_SEC[NS_W-1:0], frac};
      end else begin
        normalize = {sec, ns_sum[NS_W-1:0], frac};
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      gate_step_reg <= 3'd0;
      gate_valid    <= 1'b0;
    end else begin
      if (pulse) begin
        gate_step_reg <= 3'd1;
      end else if (gate_step_reg != 3'd0) begin
        gate_step_reg <= (gate_step_reg == 3'd3) ? 3'd0 : gate_step_reg + 3'd1;
      end
      if (decision) begin
        gate_valid <= 1'b0;
      end else if (gate_step_reg == 3'd3) begin
        gate_valid <= open;
      end
    end
  end

  always @(posedge clk) begin
    case (gate_step_reg)
      3'd1: begin
        low_frac_reg    <= {1'b0, base_frac} + {1'b0, open_offset_low_reg[FRAC_W-1:0]};
        high_frac_reg   <= {1'b0, base_frac} + {1'b0, open_offset_high_reg[FRAC_W-1:0]};
        low_ns_base_reg <= low_ns_sum;
        high_ns_base_reg <= high_ns_sum;
        sec_inc_low_reg <= {1'b0, base_sec[SEC_LOW_W-1:0]} + 1'b1;
        sec_dec_low_reg <= {1'b0, base_sec[SEC_LOW_W-1:0]} - 1'b1;
      end
      3'd2: begin
        low_ns_reg <= low_ns_base_reg + {{(NS_W + 1) {1'b0}}, low_frac_reg[FRAC_W]};
        high_ns_reg <= high_ns_base_reg + {{(NS_W + 1) {1'b0}}, high_frac_reg[FRAC_W]};
        low_frac_hold_reg <= low_frac_reg[FRAC_W-1:0];
        high_frac_hold_reg <= high_frac_reg[FRAC_W-1:0];
        sec_reg <= base_sec;
        sec_inc_reg <= {
          base_sec[SEC_W-1:SEC_LOW_W] + sec_inc_low_reg[SEC_LOW_W], sec_inc_low_reg[SEC_LOW_W-1:0]
        };
        sec_dec_reg <= {
          base_sec[SEC_W-1:SEC_LOW_W] - sec_dec_low_reg[SEC_LOW_W], sec_dec_low_reg[SEC_LOW_W-1:0]
        };
      end
      3'd3: begin
        gate_low  <= normalize(low_ns_reg, low_frac_hold_reg, sec_reg, sec_inc_reg, sec_dec_reg);
        gate_high <= normalize(high_ns_reg, high_frac_hold_reg, sec_reg, sec_inc_reg, sec_dec_reg);
      end
      default: begin
      end
    endcase
  end

  // DECISION AND MEASUREMENT
  // L_meas = (C_record - C_inject) x P_f - fine_record - (offset + D_path),
  // which is the record's raw fine time less the injection time and path.
  reg  [       3:0] measure_step_reg;
  reg  [HALF_W-1:0] delta_low_reg;
  reg               delta_borrow_reg;
  reg  [HALF_W-1:0] delta_high_reg;  // before the borrow from the low half
  reg  [FINE_W-1:0] record_fine_reg;
  reg  [      26:0] delta_product_reg;
  reg               delta_ok_reg;
  reg  [WORD_W-1:0] record_coarse_reg;
  reg  [      25:0] offset_total_reg;
  reg  [WORD_W-1:0] measure_reg;
  reg  [  CH_W-1:0] measure_channel_reg;
  wire              decision_sample;
  wire              measure_done;
  wire [  N_CH-1:0] coast_tick;
  wire [  N_CH-1:0] coast_calibrating;
  wire [  N_CH-1:0] coast_decision;
  wire [  N_CH-1:0] coast_measure;

  assign decision_sample = decision && decision_kind == `SKD_LBK_SAMPLE;
  assign measure_done = measure_step_reg == 4'd4;
  assign coast_tick = tick ? skipped : {N_CH{1'b0}};
  assign coast_calibrating = (pick && pick_calibrating) ? lowest_pending : {N_CH{1'b0}};
  assign coast_decision = (decision && !decision_sample) ? channel_onehot(
      open_channel
  ) : {N_CH{1'b0}};
  assign coast_measure = (measure_done && !delta_ok_reg) ? channel_onehot(
      measure_channel_reg
  ) : {N_CH{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      measure_step_reg    <= 4'd0;
      measure_channel_reg <= {CH_W{1'b0}};
      sample_valid        <= 1'b0;
      sample_channel      <= {CH_W{1'b0}};
      sample_value        <= {WORD_W{1'b0}};
      coast_set           <= {N_CH{1'b0}};
      count_sample        <= 1'b0;
      count_collide       <= 1'b0;
      count_missing       <= 1'b0;
      count_skip          <= 6'd0;
      fault               <= 1'b0;
    end else begin
      coast_set     <= coast_tick | coast_calibrating | coast_decision | coast_measure;
      count_sample  <= decision_sample;
      count_collide <= decision && decision_kind == `SKD_LBK_COLLIDE;
      count_missing <= decision && !decision_sample && decision_kind != `SKD_LBK_COLLIDE;
      count_skip    <= tick ? popcount(skipped) : 6'd0;
      fault         <= (decision && !decision_sample) || coast_tick != {N_CH{1'b0}};
      sample_valid  <= measure_done && delta_ok_reg;
      if (measure_done) begin
        sample_channel <= measure_channel_reg;
        sample_value   <= measure_reg;
      end

      if (decision_sample) begin
        measure_step_reg    <= 4'd1;
        measure_channel_reg <= open_channel;
      end else if (measure_done) begin
        measure_step_reg <= 4'd0;
      end else if (measure_step_reg != 4'd0) begin
        measure_step_reg <= measure_step_reg + 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    // The decision fields are registered before any arithmetic, because they
    // arrive late from the reorder buffer.
    if (decision) begin
      record_coarse_reg <= decision_coarse;
      record_fine_reg   <= decision_fine;
    end
    // The coarse difference is taken as two 16-bit halves, and the borrow
    // between them is applied in the next step as part of the range test,
    // because a 32-bit subtract misses the cycle.
    case (measure_step_reg)
      4'd1: begin
        {delta_borrow_reg, delta_low_reg} <= {1'b0, record_coarse_reg[HALF_W-1:0]} -
            {1'b0, inject_coarse_reg[HALF_W-1:0]};
        delta_high_reg <= record_coarse_reg[WORD_W-1:HALF_W] - inject_coarse_reg[WORD_W-1:HALF_W];
        offset_total_reg <= {8'd0, record_fine_reg} + {1'b0, open_path_offset_reg};
      end
      4'd2: begin
        delta_product_reg <= delta_low_reg[QUOTIENT_W-1:0] * PERIOD_FINE;
        delta_ok_reg <= delta_low_reg[HALF_W-1:QUOTIENT_W] == {(HALF_W - QUOTIENT_W) {1'b0}} &&
            delta_high_reg == {{(HALF_W - 1) {1'b0}}, delta_borrow_reg};
      end
      4'd3: measure_reg <= {5'd0, delta_product_reg} - {6'd0, offset_total_reg};
      default: begin
      end
    endcase
  end

endmodule
