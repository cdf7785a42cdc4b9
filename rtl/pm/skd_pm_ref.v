// Phase of A against the accepted GNSS pulse, and the output time error.
`include "skd_defines.vh"

module skd_pm_ref (
    input wire clk,
    input wire rst,
    input wire active,

    // ACCEPTED REFERENCE PULSE
    input wire                     s_ref_valid,
    input wire [`SKD_COARSE_W-1:0] s_ref_coarse,
    input wire [`SKD_OFFSET_W-1:0] s_ref_offset,
    input wire [  `SKD_TIME_W-1:0] s_ref_time,

    // TIME BASE
    input wire                   epoch_tick,
    input wire [`SKD_TIME_W-1:0] grid_time,
    input wire [           19:0] interval_us,

    // RESULTS
    output wire        ag_done,
    output wire [63:0] ag_value,
    output wire        ag_restart,
    output wire        ag_fault,
    output wire        et_done,
    output wire [63:0] et_value,
    output wire        et_far
);

  localparam OFFSET_W = `SKD_OFFSET_W;

  // CARRY-SELECT ADD
  `include "skd_select_add.vh"

  // NOMINAL CYCLES SINCE THE LAST REFERENCE
  reg  [19:0] interval_us_reg;
  reg  [31:0] interval_cycles_reg;
  reg  [31:0] nominal_reg;
  reg         interval_moved_reg;
  wire        ref_take = active & s_ref_valid;
  wire        tick_take = active & epoch_tick;
  wire [31:0] tick_cycles = tick_take ? interval_cycles_reg : 32'd0;

  always @(posedge clk) begin
    interval_us_reg     <= interval_us;
    interval_cycles_reg <= {3'd0, interval_us, 9'd0} - {7'd0, interval_us, 5'd0};
  end

  // The nominal count has no reset, to keep the reset net off its 32-bit
  // add. Its value is unused until the first reference after reset, which
  // restarts the phase and clears the count. The tick and the reference are
  // qualified by a registered copy of the reset, so they select after the
  // add rather than ahead of it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SELECT_W:0] interval_sum = select_add(nominal_reg, interval_cycles_reg, 1'b0);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] nominal_sum = tick_take ? interval_sum[SELECT_W-1:0] : nominal_reg;

  always @(posedge clk) begin
    nominal_reg <= ref_take ? tick_cycles : nominal_sum;
  end

  always @(posedge clk) begin
    if (rst) begin
      interval_moved_reg <= 1'b0;
    end else begin
      if (interval_us != interval_us_reg) begin
        interval_moved_reg <= 1'b1;
      end else if (ref_take) begin
        interval_moved_reg <= 1'b0;
      end
    end
  end

  // STAGE 1: SPAN SINCE THE LAST REFERENCE
  reg                    r1_valid_reg;
  reg  [           31:0] r1_span_reg;
  reg  [           31:0] r1_nominal_reg;
  reg  [   OFFSET_W-1:0] r1_offset_reg;
  reg  [`SKD_TIME_W-1:0] r1_time_reg;
  reg  [`SKD_TIME_W-1:0] r1_grid_reg;
  reg                    r1_restart_reg;
  reg                    have_prev_reg;
  reg  [           31:0] prev_coarse_reg;

  // The carry out of the span is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     SELECT_W:0] span_sum = select_add(s_ref_coarse, ~prev_coarse_reg, 1'b1);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= ref_take;
    end
    r1_span_reg    <= span_sum[SELECT_W-1:0];
    r1_nominal_reg <= nominal_sum;
    r1_offset_reg  <= s_ref_offset;
    r1_time_reg    <= s_ref_time;
    r1_grid_reg    <= grid_time;
    r1_restart_reg <= ~have_prev_reg | interval_moved_reg | (interval_us != interval_us_reg);
  end

  always @(posedge clk) begin
    if (rst) begin
      have_prev_reg   <= 1'b0;
      prev_coarse_reg <= 32'd0;
    end else if (ref_take) begin
      have_prev_reg   <= 1'b1;
      prev_coarse_reg <= s_ref_coarse;
    end
  end

  // OUTPUT TIME AGAINST THE GRID
  wire [47:0] time_error;
  reg  [ 2:0] et_pipe_reg;

  skd_gref_time_diff u_time_error (
      .clk   (clk),
      .time_a(r1_time_reg),
      .time_b(r1_grid_reg),
      .diff  (time_error),
      .far   (et_far)
  );

  always @(posedge clk) begin
    if (rst) begin
      et_pipe_reg <= 3'd0;
    end else begin
      et_pipe_reg <= {et_pipe_reg[1:0], r1_valid_reg};
    end
  end

  assign et_done  = et_pipe_reg[2];
  assign et_value = {{16{time_error[47]}}, time_error};

  // STAGE 2: DEVIATION FROM THE NOMINAL COUNT
  // The count wraps at 2^32, so the deviation is exact while it stays below
  // 2^31 cycles, however many wraps lie between two references.
  reg                r2_valid_reg;
  reg [        31:0] r2_deviation_reg;
  reg                r2_restart_reg;
  reg [OFFSET_W-1:0] r2_offset_reg;

  always @(posedge clk) begin
    if (rst) begin
      r2_valid_reg <= 1'b0;
    end else begin
      r2_valid_reg <= r1_valid_reg;
    end
    r2_deviation_reg <= r1_span_reg - r1_nominal_reg;
    r2_restart_reg   <= r1_restart_reg;
    r2_offset_reg    <= r1_offset_reg;
  end

  // STAGE 3: RANGE AND ORIGIN
  reg [63:0] phase_reg;  // A's accumulated deviation, whole fine units
  reg [1:0] third_reg;  // and thirds of a fine unit

  wire deviation_fits = (r2_deviation_reg[31:15] == 17'd0) || (r2_deviation_reg[31:15] == 17'h1FFFF);
  wire origin = r2_restart_reg | ~deviation_fits;
  wire signed [16:0] deviation_wide = {r2_deviation_reg[15], r2_deviation_reg[15:0]};
  wire [63:0] offset_wide = {{(64 - OFFSET_W) {r2_offset_reg[OFFSET_W-1]}}, r2_offset_reg};

  reg r3_valid_reg;
  reg r3_restart_reg;
  reg r3_fault_reg;
  reg [15:0] r3_deviation_reg;
  reg [16:0] r3_thirds_reg;  // deviation plus the carried thirds
  reg [63:0] r3_phase_reg;
  reg [OFFSET_W-1:0] r3_offset_reg;

  always @(posedge clk) begin
    if (rst) begin
      r3_valid_reg <= 1'b0;
      r3_fault_reg <= 1'b0;
    end else begin
      r3_valid_reg <= r2_valid_reg;
      r3_fault_reg <= r2_valid_reg & ~r2_restart_reg & ~deviation_fits;
    end
    r3_restart_reg   <= origin;
    r3_deviation_reg <= origin ? 16'd0 : r2_deviation_reg[15:0];
    r3_thirds_reg    <= origin ? 17'd0 : deviation_wide + {15'd0, third_reg};
    r3_phase_reg     <= origin ? offset_wide : phase_reg;
    r3_offset_reg    <= r2_offset_reg;
  end

  // DEVIATION TIMES THE PERIOD
  // P is 136533 1/3 fine units. The whole part is a multiply, and the third
  // goes to the division by three together with the carried thirds.
  wire [17:0] carry_quotient;
  wire [ 1:0] carry_third;

  skd_pm_div3 u_div3 (
      .clk      (clk),
      .value    (r3_thirds_reg),
      .quotient (carry_quotient),
      .remainder(carry_third)
  );

  // The low part of the period, 5461 = 85 x 64 + 21 with 85 = 5 x 17, is
  // multiplied as shifted adds over three stages, so no stage holds more
  // than one add of 23 bits.
  reg  [18:0] times5_reg;
  reg  [15:0] m1_deviation_reg;
  reg  [22:0] times85_reg;
  reg  [20:0] times21_reg;
  reg  [15:0] m2_deviation_reg;
  reg  [29:0] low_product_reg;
  reg  [15:0] m3_deviation_reg;
  reg  [33:0] whole_reg;
  reg  [33:0] step_whole_reg;

  wire [15:0] deviation3 = r3_deviation_reg;

  always @(posedge clk) begin
    times5_reg <= {{3{deviation3[15]}}, deviation3} + {deviation3[15], deviation3, 2'b00};
    m1_deviation_reg <= deviation3;

    times85_reg <= {{4{times5_reg[18]}}, times5_reg} + {times5_reg, 4'b0000};
    times21_reg      <= {{2{times5_reg[18]}}, times5_reg} + {m1_deviation_reg[15], m1_deviation_reg, 4'b0000};
    m2_deviation_reg <= m1_deviation_reg;

    low_product_reg <= {times85_reg[22], times85_reg, 6'd0} + {{9{times21_reg[20]}}, times21_reg};
    m3_deviation_reg <= m2_deviation_reg;

    whole_reg        <= {m3_deviation_reg[15], m3_deviation_reg, 17'd0} + {{4{low_product_reg[29]}}, low_product_reg};
    step_whole_reg <= whole_reg;
  end

  // PHASE UPDATE
  // The quotient leaves the divider five cycles after stage 3, together
  // with step_whole_reg.
  localparam HOLD_DEPTH = 5;

  wire    [        63:0] step_sum;
  wire    [        63:0] phase_next;
  reg     [        63:0] phase_hold_reg [0:HOLD_DEPTH-1];
  reg     [OFFSET_W-1:0] offset_hold_reg[0:HOLD_DEPTH-1];
  integer                k;

  always @(posedge clk) begin
    phase_hold_reg[0]  <= r3_phase_reg;
    offset_hold_reg[0] <= r3_offset_reg;
    for (k = 1; k < HOLD_DEPTH; k = k + 1) begin
      phase_hold_reg[k]  <= phase_hold_reg[k-1];
      offset_hold_reg[k] <= offset_hold_reg[k-1];
    end
  end

  skd_gref_add u_step (
      .clk(clk),
      .a  ({{30{step_whole_reg[33]}}, step_whole_reg}),
      .b  ({{46{carry_quotient[17]}}, carry_quotient}),
      .sub(1'b0),
      .sum(step_sum)
  );

  reg [63:0] phase_base_reg[0:1];
  reg [OFFSET_W-1:0] offset_base_reg[0:1];
  reg [1:0] third_next_reg[0:1];

  always @(posedge clk) begin
    phase_base_reg[0]  <= phase_hold_reg[HOLD_DEPTH-1];
    phase_base_reg[1]  <= phase_base_reg[0];
    offset_base_reg[0] <= offset_hold_reg[HOLD_DEPTH-1];
    offset_base_reg[1] <= offset_base_reg[0];
    third_next_reg[0]  <= carry_third;
    third_next_reg[1]  <= third_next_reg[0];
  end

  skd_gref_add u_phase (
      .clk(clk),
      .a  (phase_base_reg[1]),
      .b  (step_sum),
      .sub(1'b0),
      .sum(phase_next)
  );

  // ROUNDED RESULT
  // Two thirds round the phase up, which is the offset less one.
  reg [OFFSET_W-1:0] offset_round_reg[0:1];
  reg [1:0] third_final_reg[0:1];

  always @(posedge clk) begin
    offset_round_reg[0] <= offset_base_reg[1] - {{(OFFSET_W - 1) {1'b0}}, (third_next_reg[1] == 2'd2)};
    offset_round_reg[1] <= offset_round_reg[0];
    third_final_reg[0] <= third_next_reg[1];
    third_final_reg[1] <= third_final_reg[0];
  end

  skd_gref_add u_ag (
      .clk(clk),
      .a  (phase_next),
      .b  ({{(64 - OFFSET_W) {offset_round_reg[1][OFFSET_W-1]}}, offset_round_reg[1]}),
      .sub(1'b1),
      .sum(ag_value)
  );

  // RESULT TIMING
  // Stage 3 to the x_AG result: divider 5, step 2, phase 2, x_AG 2.
  localparam AG_DEPTH = 11;
  localparam PHASE_AT = 9;

  reg [AG_DEPTH-1:0] ag_pipe_reg;
  reg [AG_DEPTH-1:0] ag_restart_pipe_reg;
  reg [AG_DEPTH-1:0] ag_fault_pipe_reg;

  always @(posedge clk) begin
    if (rst) begin
      ag_pipe_reg         <= {AG_DEPTH{1'b0}};
      ag_restart_pipe_reg <= {AG_DEPTH{1'b0}};
      ag_fault_pipe_reg   <= {AG_DEPTH{1'b0}};
    end else begin
      ag_pipe_reg         <= {ag_pipe_reg[AG_DEPTH-2:0], r3_valid_reg};
      ag_restart_pipe_reg <= {ag_restart_pipe_reg[AG_DEPTH-2:0], r3_restart_reg};
      ag_fault_pipe_reg   <= {ag_fault_pipe_reg[AG_DEPTH-2:0], r3_fault_reg};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      phase_reg <= 64'd0;
      third_reg <= 2'd0;
    end else if (ag_pipe_reg[PHASE_AT-1]) begin
      phase_reg <= phase_next;
      third_reg <= third_final_reg[1];
    end
  end

  assign ag_done    = ag_pipe_reg[AG_DEPTH-1];
  assign ag_restart = ag_restart_pipe_reg[AG_DEPTH-1];
  assign ag_fault   = ag_fault_pipe_reg[AG_DEPTH-1];

endmodule
