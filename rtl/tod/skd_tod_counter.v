// Time-of-day counter: increment select, segmented accumulator and offset adders.
module skd_tod_counter (
    input wire clk,
    input wire rst,

    // INCREMENTS FROM THE FORMER
    input wire        inc_commit,
    input wire [51:0] inc_base,
    input wire [51:0] inc_plus,
    input wire [51:0] inc_minus,
    input wire [51:0] inc_rem,
    input wire        slew_start,
    input wire        slew_negative,
    input wire [31:0] slew_count,
    input wire [31:0] slew_count_less,

    // STEP OFFSETS
    input wire        offset_switch,
    input wire [47:0] grid_offset_sec,
    input wire [29:0] grid_offset_ns,
    input wire [15:0] grid_offset_frac,
    input wire [47:0] total_offset_sec,
    input wire [29:0] total_offset_ns,
    input wire [15:0] total_offset_frac,

    // TIME AT STAGE 8
    output wire [47:0] grid_frame_sec,
    output wire [29:0] grid_frame_ns,
    output wire [15:0] grid_frame_frac,
    output wire [47:0] time_sec,
    output wire [29:0] time_ns,
    output wire [15:0] time_frac,
    output wire [ 3:0] time_subfine,     // carry of 12 frac[31:0] + digit into 2^32
    output wire        stepped,
    output wire        slewing,
    output wire        slew_edge,        // stage 0: the increment starts or stops slewing
    output wire [31:0] slew_left
);

  // The output stage is LEAD stages after the accumulator, so stage s holds
  // index LEAD - s while reset is high, and every stage register resets to
  // the time of its own index (k periods, with the rate at zero).
  localparam LEAD = 16;
  localparam [47:0] PERIOD_FRAC = 48'd23456248059221;
  localparam [3:0] PERIOD_SUB = 4'd4;
  localparam [51:0] PERIOD_INC = {PERIOD_SUB, PERIOD_FRAC};
  localparam [29:0] NS_NEAR_BEFORE = 30'd999999995;
  localparam [14:0] LOW_TOP_BEFORE = 15'd32763;

  localparam [1:0] SLEW_IDLE = 2'd0;
  localparam [1:0] SLEW_BOUND = 2'd1;
  localparam [1:0] SLEW_REM = 2'd2;

  `include "skd_select_add.vh"

  // RESET VALUES
  // The constant functions use only the low bits of their
  // wide intermediates.
  /* verilator lint_off UNUSEDSIGNAL */
  function [63:0] frac_at(input integer k);
    reg [63:0] rest;
    begin
      rest = (64'd25 * k % 64'd12) << 48;
      frac_at = rest / 64'd12;
    end
  endfunction

  function [3:0] sub_at(input integer k);
    reg [63:0] rest;
    reg [63:0] digit;
    begin
      rest   = (64'd25 * k % 64'd12) << 48;
      digit  = rest % 64'd12;
      sub_at = digit[3:0];
    end
  endfunction

  function [29:0] ns_at(input integer k);
    integer whole;
    begin
      whole = (25 * k) / 12;
      ns_at = whole[29:0];
    end
  endfunction

  function [15:0] frac16_at(input integer k);
    reg [63:0] frac;
    begin
      frac = frac_at(k);
      frac16_at = frac[47:32];
    end
  endfunction

  function carry_lo_at(input integer k);
    reg [63:0] frac;
    reg [63:0] sum;
    begin
      frac = frac_at(k - 1);
      sum = {40'd0, frac[23:0]} + {40'd0, PERIOD_FRAC[23:0]} +
          ((sub_at(k - 1) + 4 >= 12) ? 64'd1 : 64'd0);
      carry_lo_at = sum[24];
    end
  endfunction

  function carry_hi_at(input integer k);
    carry_hi_at = (ns_at(k) - ns_at(k - 1) - 2) != 0;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  localparam [63:0] FRAC_0 = frac_at(LEAD);
  localparam [63:0] FRAC_1 = frac_at(LEAD - 1);

  // SLEW STATE
  reg [1:0] slew_phase_reg;
  reg [1:0] slew_phase_next;
  reg [31:0] slew_count_reg;
  reg [31:0] slew_count_next;
  reg slew_negative_reg;
  reg slew_negative_next;
  reg [51:0] inc_reg;
  reg [51:0] inc_next;

  // ACCUMULATOR SEGMENTS
  reg [3:0] sub_reg;
  reg [23:0] frac_lo_reg;
  reg carry_lo_reg;
  reg [23:0] inc_hi_reg;
  reg [23:0] frac_hi_reg;
  reg carry_hi_reg;
  reg [29:0] ns_reg;
  reg near_reg;
  reg low_top_reg;
  reg carry_ns_reg;
  reg [23:0] sec_lo_reg;
  reg carry_sec_reg;
  reg [23:0] sec_hi_reg;

  // ALIGNMENT TO STAGE 4
  reg [23:0] sec_lo_d1_reg;
  reg [29:0] ns_d1_reg;
  reg [29:0] ns_d2_reg;
  reg [15:0] frac16_d1_reg;
  reg [15:0] frac16_d2_reg;
  reg [15:0] frac16_d3_reg;

  // STEP FLAG, STAGES 5 TO 8
  reg [3:0] stepped_reg;

  // SUBFINE CARRY, STAGES 1 TO 8
  // No mark is issued before the first tick, so these start from zero
  // instead of the values of their indices.
  reg [23:0] frac_lo_d1_reg;
  reg [3:0] sub_d1_reg;
  reg [3:0] subfine_lo_reg;
  reg [15:0] frac_mid_reg;
  reg [3:0] subfine_reg[3:8];

  // SLEW EDGES
  reg slew_inc_reg;
  reg slew_edge_reg;

  // INCREMENT SELECT
  // A starting slew brings its count less one, formed at the tick, so that
  // the countdown never decrements a value selected in the same cycle.
  wire start_now = inc_commit & slew_start;
  wire start_empty = (slew_count == 32'd0);
  wire start_last = (slew_count == 32'd1);
  wire count_last = (slew_count_reg == 32'd1);
  // The countdown runs in 16-bit halves, the high half borrowing when the
  // low half is zero, so that neither half waits for the other.
  wire low_empty = (slew_count_reg[15:0] == 16'd0);
  wire [15:0] count_less_lo = slew_count_reg[15:0] - 16'd1;
  wire [15:0] count_less_hi = slew_count_reg[31:16] - {15'd0, low_empty};
  wire [31:0] count_less = {count_less_hi, count_less_lo};

  always @(*) begin
    slew_phase_next    = slew_phase_reg;
    slew_count_next    = slew_count_reg;
    slew_negative_next = slew_negative_reg;
    inc_next           = inc_base;
    if (start_now) begin
      slew_negative_next = slew_negative;
      slew_count_next    = slew_count_less;
      if (start_empty) begin
        inc_next        = inc_rem;
        slew_phase_next = SLEW_IDLE;
      end else begin
        inc_next        = slew_negative ? inc_minus : inc_plus;
        slew_phase_next = start_last ? SLEW_REM : SLEW_BOUND;
      end
    end else begin
      case (slew_phase_reg)
        SLEW_BOUND: begin
          inc_next        = slew_negative_reg ? inc_minus : inc_plus;
          slew_phase_next = count_last ? SLEW_REM : SLEW_BOUND;
          slew_count_next = count_less;
        end
        SLEW_REM: begin
          inc_next        = inc_rem;
          slew_phase_next = SLEW_IDLE;
        end
        default: begin
          inc_next        = inc_base;
          slew_phase_next = SLEW_IDLE;
        end
      endcase
    end
  end

  // SEGMENT 0: MOD-12 DIGIT AND FRACTION BITS 23:0
  wire [4:0] sub_sum = {1'b0, sub_reg} + {1'b0, inc_reg[51:48]};
  wire sub_carry = (sub_sum >= 5'd12);
  wire [3:0] sub_wrapped = sub_carry ? sub_sum[3:0] - 4'd12 : sub_sum[3:0];
  // The digit's carry enters a carry-select add, so it only picks blocks
  // and never starts a ripple through the fraction.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SELECT_W:0] frac_lo_select = select_add(
      {8'd0, frac_lo_reg}, {8'd0, inc_reg[23:0]}, sub_carry
  );
  /* verilator lint_on UNUSEDSIGNAL */
  wire [24:0] frac_lo_sum = frac_lo_select[24:0];

  // SEGMENT 1: FRACTION BITS 47:24
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SELECT_W:0] frac_hi_select = select_add(
      {8'd0, frac_hi_reg}, {8'd0, inc_hi_reg}, carry_lo_reg
  );
  /* verilator lint_on UNUSEDSIGNAL */
  wire [24:0] frac_hi_sum = frac_hi_select[24:0];

  // SEGMENT 2: NANOSECONDS
  // The increment is 2 ns plus a carry, so a wrap at 10^9 is only possible
  // from 999,999,997 up. That range is flagged a cycle ahead, and the wrap
  // itself is then decided on the two low bits.
  // The low 15 bits and the high 15 bits are added side by side. The carry
  // between them is only possible from 32,765 up, which is flagged a cycle
  // ahead like the wrap, so it is decided on the two low bits.
  wire [14:0] low_plain = ns_reg[14:0] + 15'd2 + {14'd0, carry_hi_reg};
  wire [1:0] low_above_top = ns_reg[1:0] - 2'd1;
  wire low_carry = low_top_reg & ((low_above_top != 2'd0) | carry_hi_reg);
  wire [14:0] high_plain = ns_reg[29:15] + {14'd0, low_carry};
  wire [29:0] ns_plain = {high_plain, low_plain};
  wire low_top_next = ~low_carry & (carry_hi_reg ? (ns_reg[14:0] >= LOW_TOP_BEFORE - 15'd1) :
      (ns_reg[14:0] >= LOW_TOP_BEFORE));
  wire [1:0] ns_above_near = ns_reg[1:0] - 2'd1;
  wire ns_wrap = near_reg & ((ns_above_near != 2'd0) | carry_hi_reg);
  wire [29:0] ns_wrapped = {28'd0, ns_above_near} + {29'd0, carry_hi_reg} - 30'd1;
  wire near_next = ~ns_wrap & (carry_hi_reg ? (ns_reg >= NS_NEAR_BEFORE - 30'd1) :
      (ns_reg >= NS_NEAR_BEFORE));

  // SUBFINE CARRY
  // 12 frac[31:0] + digit is formed in two 16-bit halves, and only its
  // carry into 2^32 (0 to 11) is kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [19:0] subfine_lo_sum = {2'd0, frac_lo_d1_reg[15:0], 2'd0} + {1'd0, frac_lo_d1_reg[15:0], 3'd0} +
      {16'd0, sub_d1_reg};
  wire [19:0] subfine_hi_sum = {2'd0, frac_mid_reg, 2'd0} + {1'd0, frac_mid_reg, 3'd0} +
      {16'd0, subfine_lo_reg};

  /* verilator lint_on UNUSEDSIGNAL */

  // SLEW EDGES
  // The increment selected here is that of index 17 ahead of the output.
  // A start counts also when it replaces a running slew.
  wire slew_inc = start_now | (slew_phase_reg != SLEW_IDLE);

  // SEGMENTS 3 AND 4: SECONDS
  wire [24:0] sec_lo_sum = {1'b0, sec_lo_reg} + {24'd0, carry_ns_reg};

  always @(posedge clk) begin
    if (rst) begin
      slew_phase_reg    <= SLEW_IDLE;
      slew_count_reg    <= 32'd0;
      slew_negative_reg <= 1'b0;
      inc_reg           <= PERIOD_INC;
      sub_reg           <= sub_at(LEAD);
      frac_lo_reg       <= FRAC_0[23:0];
      carry_lo_reg      <= carry_lo_at(LEAD);
      inc_hi_reg        <= PERIOD_FRAC[47:24];
      frac_hi_reg       <= FRAC_1[47:24];
      carry_hi_reg      <= carry_hi_at(LEAD - 1);
      ns_reg            <= ns_at(LEAD - 2);
      near_reg          <= 1'b0;
      low_top_reg       <= 1'b0;
      carry_ns_reg      <= 1'b0;
      sec_lo_reg        <= 24'd0;
      carry_sec_reg     <= 1'b0;
      sec_hi_reg        <= 24'd0;
      sec_lo_d1_reg     <= 24'd0;
      ns_d1_reg         <= ns_at(LEAD - 3);
      ns_d2_reg         <= ns_at(LEAD - 4);
      frac16_d1_reg     <= frac16_at(LEAD - 2);
      frac16_d2_reg     <= frac16_at(LEAD - 3);
      frac16_d3_reg     <= frac16_at(LEAD - 4);
      stepped_reg       <= 4'd0;
      slew_inc_reg      <= 1'b0;
      slew_edge_reg     <= 1'b0;
    end else begin
      slew_phase_reg    <= slew_phase_next;
      slew_count_reg    <= slew_count_next;
      slew_negative_reg <= slew_negative_next;
      inc_reg           <= inc_next;

      sub_reg           <= sub_wrapped;
      frac_lo_reg       <= frac_lo_sum[23:0];
      carry_lo_reg      <= frac_lo_sum[24];
      inc_hi_reg        <= inc_reg[47:24];

      frac_hi_reg       <= frac_hi_sum[23:0];
      carry_hi_reg      <= frac_hi_sum[24];

      ns_reg            <= ns_wrap ? ns_wrapped : ns_plain;
      near_reg          <= near_next;
      low_top_reg       <= ~ns_wrap & low_top_next;
      carry_ns_reg      <= ns_wrap;

      sec_lo_reg        <= sec_lo_sum[23:0];
      carry_sec_reg     <= sec_lo_sum[24];

      sec_hi_reg        <= sec_hi_reg + {23'd0, carry_sec_reg};

      sec_lo_d1_reg     <= sec_lo_reg;
      ns_d1_reg         <= ns_reg;
      ns_d2_reg         <= ns_d1_reg;
      frac16_d1_reg     <= frac_hi_reg[23:8];
      frac16_d2_reg     <= frac16_d1_reg;
      frac16_d3_reg     <= frac16_d2_reg;

      stepped_reg       <= {stepped_reg[2:0], offset_switch};

      slew_inc_reg      <= slew_inc;
      slew_edge_reg     <= start_now | (slew_inc_reg & ~slew_inc);
    end
  end

  integer subfine_stage;
  always @(posedge clk) begin
    if (rst) begin
      frac_lo_d1_reg <= 24'd0;
      sub_d1_reg     <= 4'd0;
      subfine_lo_reg <= 4'd0;
      frac_mid_reg   <= 16'd0;
      for (subfine_stage = 3; subfine_stage <= 8; subfine_stage = subfine_stage + 1) begin
        subfine_reg[subfine_stage] <= 4'd0;
      end
    end else begin
      frac_lo_d1_reg <= frac_lo_reg;
      sub_d1_reg     <= sub_reg;
      subfine_lo_reg <= subfine_lo_sum[19:16];
      frac_mid_reg   <= {frac_hi_reg[7:0], frac_lo_d1_reg[23:16]};
      subfine_reg[3] <= subfine_hi_sum[19:16];
      for (subfine_stage = 4; subfine_stage <= 8; subfine_stage = subfine_stage + 1) begin
        subfine_reg[subfine_stage] <= subfine_reg[subfine_stage-1];
      end
    end
  end

  // OFFSET ADDERS
  skd_tod_offset #(
      .RESET_NS_A  (ns_at(LEAD - 5)),
      .RESET_FRAC_A(frac16_at(LEAD - 5)),
      .RESET_NS_B  (ns_at(LEAD - 6)),
      .RESET_FRAC_B(frac16_at(LEAD - 6)),
      .RESET_NS_C  (ns_at(LEAD - 7)),
      .RESET_FRAC_C(frac16_at(LEAD - 7)),
      .RESET_NS_D  (ns_at(LEAD - 8)),
      .RESET_FRAC_D(frac16_at(LEAD - 8))
  ) u_grid_frame (
      .clk        (clk),
      .rst        (rst),
      .time_sec   ({sec_hi_reg, sec_lo_d1_reg}),
      .time_ns    (ns_d2_reg),
      .time_frac  (frac16_d3_reg),
      .offset_sec (grid_offset_sec),
      .offset_ns  (grid_offset_ns),
      .offset_frac(grid_offset_frac),
      .sum_sec    (grid_frame_sec),
      .sum_ns     (grid_frame_ns),
      .sum_frac   (grid_frame_frac)
  );

  skd_tod_offset #(
      .RESET_NS_A  (ns_at(LEAD - 5)),
      .RESET_FRAC_A(frac16_at(LEAD - 5)),
      .RESET_NS_B  (ns_at(LEAD - 6)),
      .RESET_FRAC_B(frac16_at(LEAD - 6)),
      .RESET_NS_C  (ns_at(LEAD - 7)),
      .RESET_FRAC_C(frac16_at(LEAD - 7)),
      .RESET_NS_D  (ns_at(LEAD - 8)),
      .RESET_FRAC_D(frac16_at(LEAD - 8))
  ) u_time (
      .clk        (clk),
      .rst        (rst),
      .time_sec   ({sec_hi_reg, sec_lo_d1_reg}),
      .time_ns    (ns_d2_reg),
      .time_frac  (frac16_d3_reg),
      .offset_sec (total_offset_sec),
      .offset_ns  (total_offset_ns),
      .offset_frac(total_offset_frac),
      .sum_sec    (time_sec),
      .sum_ns     (time_ns),
      .sum_frac   (time_frac)
  );

  assign time_subfine = subfine_reg[8];
  assign slew_edge = slew_edge_reg;
  assign stepped = stepped_reg[3];
  assign slewing = (slew_phase_reg != SLEW_IDLE);
  assign slew_left = slew_count_reg;

endmodule
