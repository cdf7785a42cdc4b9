// Time of day, epoch grid, time history, steps, slews, pulse outputs and link marks.
`include "skd_defines.vh"

module skd_tod #(
    parameter N_OUT = 8,
    parameter N_FIB = 4
) (
    input wire clk,
    input wire rst,

    // TIME BASE
    output wire [`SKD_COARSE_W-1:0] coarse_count,
    output wire [  `SKD_TIME_W-1:0] tod_time,
    output wire                     epoch_tick,
    output wire [  `SKD_TIME_W-1:0] grid_time,
    output wire [              7:0] epoch_tag,
    output wire [             19:0] interval_us,
    output wire [             19:0] interval_next_us,
    output wire                     interval_changed,
    output wire                     tod_slewing,
    output wire [              7:0] tod_generation,
    output wire [             15:0] tick_tag,

    // HISTORY READ
    input  wire                        hist_rd_en,
    input  wire [`SKD_HIST_ADDR_W-1:0] hist_rd_addr,
    output wire [     `SKD_TIME_W-1:0] hist_rd_data,

    // LOOP ACTUATION
    input wire [`SKD_RATE_W-1:0] loop_rate,
    input wire                   loop_rate_enable,
    input wire                   loop_step_valid,
    input wire [`SKD_TIME_W-1:0] loop_step_amount,
    input wire                   loop_slew_valid,
    input wire                   loop_slew_negative,
    input wire [           31:0] loop_slew_count,
    input wire [`SKD_SLEW_W-1:0] loop_slew_rem,

    // PULSE OUTPUTS
    output wire [            N_OUT-1:0] pps_pulse,
    output wire [N_OUT*`SKD_CODE_W-1:0] pps_fine,

    // LINK MARKS
    input  wire [            N_FIB-1:0] link_enable,
    input  wire [         30*N_FIB-1:0] link_phase,
    output wire [            N_FIB-1:0] fib_mark_pulse,
    output wire [N_FIB*`SKD_CODE_W-1:0] fib_mark_fine,
    output wire [            N_FIB-1:0] mark_valid,
    output wire [         16*N_FIB-1:0] mark_tag,
    output wire [          8*N_FIB-1:0] mark_generation,
    output wire [            N_FIB-1:0] mark_slewing,
    output wire [N_FIB*`SKD_TIME_W-1:0] mark_time,

    // EVENTS
    output wire step_done,
    output wire step_refused,
    output wire pulse_skipped,
    output wire config_error,

    // HOST REGISTERS
    input  wire                       s_reg_req,
    input  wire                       s_reg_write,
    input  wire [`SKD_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`SKD_REG_DATA_W-1:0] s_reg_wdata,
    output wire                       s_reg_ack,
    output wire [`SKD_REG_DATA_W-1:0] s_reg_rdata,
    output wire                       s_reg_err,

    // MICROPROGRAM LOAD/STORE
    input  wire                      s_ls_rd,
    input  wire                      s_ls_wr,
    input  wire [`SKD_LS_ADDR_W-1:0] s_ls_addr,
    input  wire [`SKD_LS_DATA_W-1:0] s_ls_wdata,
    output wire [`SKD_LS_DATA_W-1:0] s_ls_rdata
);

  localparam LEAD = 16;
  localparam TIME_STAGE = 8;
  localparam OUT_DELAY = LEAD - TIME_STAGE;
  localparam STEP_DONE_DELAY = 5;
  // A step shows at stage 8 and a slew edge at stage 0, and the generation
  // counts each with the output cycle of its time.
  localparam GEN_STEP_DELAY = LEAD - TIME_STAGE - 1;
  localparam GEN_SLEW_DELAY = LEAD - 1;
  // Largest slew bound, 2^-12 of P in 2^-48/12 ns units
  localparam [47:0] BOUND_CAP = 48'd1717986918400;

  // The constant functions for reset values use only the low bits of their
  // wide intermediates.
  /* verilator lint_off UNUSEDSIGNAL */
  function [29:0] ns_at(input integer k);
    integer whole;
    begin
      whole = (25 * k) / 12;
      ns_at = whole[29:0];
    end
  endfunction

  function [15:0] frac16_at(input integer k);
    reg [63:0] rest;
    reg [63:0] frac;
    begin
      rest = (64'd25 * k % 64'd12) << 48;
      frac = rest / 64'd12;
      frac16_at = frac[47:32];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // COARSE COUNT
  reg [`SKD_COARSE_W-1:0] coarse_reg;
  reg live_reg;

  // GENERATION AND SUBFINE CARRY
  reg [3:0] subfine_pipe_reg[1:OUT_DELAY];
  reg [GEN_STEP_DELAY:1] gen_step_pipe_reg;
  reg [GEN_SLEW_DELAY:1] gen_slew_pipe_reg;
  reg [7:0] generation_reg;
  reg [29:0] next_interval_ns_reg;

  // TIME DELAY TO THE OUTPUT STAGE
  reg [`SKD_TIME_W-1:0] time_pipe_reg[1:OUT_DELAY];

  // RATE, BOUND AND SLEWS
  reg [31:0] rate_active_reg;
  reg rate_from_loop_reg;
  reg [47:0] bound_active_reg;
  reg [47:0] bound_pend_value_reg;
  reg bound_pend_reg;
  reg bound_error_reg;
  reg bound_check_reg;
  reg bound_hi_above_reg;
  reg bound_hi_equal_reg;
  reg bound_lo_above_reg;
  reg host_check_reg;
  reg host_hi_below_reg;
  reg host_hi_equal_reg;
  reg host_lo_below_reg;
  reg loop_check_reg;
  reg loop_hi_below_reg;
  reg loop_hi_equal_reg;
  reg loop_lo_below_reg;
  reg [31:0] loop_in_count_reg;
  reg [43:0] loop_in_rem_reg;
  reg loop_in_negative_reg;
  reg host_slew_pend_reg;
  reg [31:0] host_slew_count_reg;
  reg [43:0] host_slew_rem_reg;  // below the bound, so below 2^41
  reg host_slew_negative_reg;
  reg loop_slew_pend_reg;
  reg [31:0] loop_slew_count_reg;
  reg [43:0] loop_slew_rem_reg;
  reg loop_slew_negative_reg;
  reg slew_error_reg;
  reg slew_start_reg;
  reg [31:0] slew_start_count_reg;
  reg [31:0] slew_start_less_reg;
  reg slew_start_negative_reg;
  reg [43:0] slew_rem_reg;
  reg slew_negative_reg;
  reg [STEP_DONE_DELAY-1:0] step_done_pipe_reg;

  // UNIT WIRES
  wire [47:0] tframe_sec;
  wire [29:0] tframe_ns;
  wire [15:0] tframe_frac;
  // The pulse outputs compare seconds modulo 2^16.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [47:0] gframe_sec;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [29:0] gframe_ns;
  wire [15:0] gframe_frac;
  wire stepped;
  wire counter_slewing;
  wire tick_early;
  wire interval_switch;
  wire interval_announce;
  wire interval_error;
  wire interval_pending;
  wire [19:0] active_us;
  wire [29:0] active_ns;
  wire [16:0] active_eps;
  wire [47:0] grid_sec;
  wire [29:0] grid_ns;
  wire [63:0] epoch_number;
  wire inc_busy;
  wire inc_commit;
  wire [51:0] inc_base;
  wire [51:0] inc_plus;
  wire [51:0] inc_minus;
  wire [51:0] inc_rem;
  wire [47:0] grid_offset_sec;
  wire [29:0] grid_offset_ns;
  wire [15:0] grid_offset_frac;
  wire [47:0] total_offset_sec;
  wire [29:0] total_offset_ns;
  wire [15:0] total_offset_frac;
  wire [15:0] shift_sec_less;
  wire [29:0] shift_neg_ns;
  wire offset_switch;
  wire shift_apply;
  wire [47:0] shift_sec;
  wire [29:0] shift_ns;
  wire [29:0] shift_ns_less;
  wire [16:0] shift_intervals;
  wire [16:0] shift_eps_less;
  wire step_applied;
  wire host_step_pending;
  wire loop_step_pending;
  wire interval_write;
  wire [19:0] interval_value;
  wire [31:0] host_rate;
  wire bound_write;
  wire [47:0] bound_value;
  wire step_go;
  wire [47:0] step_sec;
  wire [16:0] step_intervals;
  wire [29:0] step_ns;
  wire [15:0] step_frac;
  wire slew_go;
  wire [31:0] slew_count;
  wire [47:0] slew_rem;
  wire slew_negative;
  wire [N_OUT-1:0] out_period_write;
  wire [N_OUT-1:0] out_phase_ns_write;
  wire [N_OUT-1:0] out_phase_frac_write;
  wire [N_OUT-1:0] out_width_write;
  wire [N_OUT-1:0] out_enable_write;
  wire [N_OUT-1:0] out_skip_clear;
  wire [31:0] out_write_data;
  wire [N_OUT*30-1:0] out_period;
  wire [N_OUT*30-1:0] out_phase_ns;
  wire [N_OUT*16-1:0] out_phase_frac;
  wire [N_OUT*16-1:0] out_width;
  wire [N_OUT-1:0] out_enable;
  wire [N_OUT*32-1:0] out_skip_count;
  wire [N_OUT-1:0] out_error;
  wire [N_OUT-1:0] out_skipped;
  wire [31:0] slew_left;
  wire [19:0] interval_request;
  wire [3:0] subfine_s8;
  wire slew_edge;
  wire [15:0] next_tag;
  wire [15:0] next_sec;
  wire [N_OUT-1:0] unused_before;
  wire [29:0] next_ns;

  wire loop_step_live = loop_step_valid & live_reg;

  // Outputs that skipped a target in this cycle, counted for SKIP_TOTAL
  reg [3:0] skipped_count;
  integer skip_index;
  always @(*) begin
    skipped_count = 4'd0;
    for (skip_index = 0; skip_index < N_OUT; skip_index = skip_index + 1) begin
      skipped_count = skipped_count + {3'd0, out_skipped[skip_index]};
    end
  end
  wire loop_slew_live = loop_slew_valid & live_reg;
  wire [`SKD_TIME_W-1:0] time_s8 = {tframe_sec, tframe_ns, tframe_frac};

  // COARSE COUNT AND OUTPUT TIME
  integer stage;
  always @(posedge clk) begin
    if (rst) begin
      coarse_reg <= {`SKD_COARSE_W{1'b0}};
      live_reg   <= 1'b0;
      for (stage = 1; stage <= OUT_DELAY; stage = stage + 1) begin
        time_pipe_reg[stage] <= {
          48'd0, ns_at(LEAD - TIME_STAGE - stage), frac16_at(LEAD - TIME_STAGE - stage)
        };
        subfine_pipe_reg[stage] <= 4'd0;
      end
      gen_step_pipe_reg    <= {GEN_STEP_DELAY{1'b0}};
      gen_slew_pipe_reg    <= {GEN_SLEW_DELAY{1'b0}};
      generation_reg       <= 8'd0;
      next_interval_ns_reg <= 30'd10000;
    end else begin
      coarse_reg          <= coarse_reg + 1'b1;
      live_reg            <= 1'b1;
      time_pipe_reg[1]    <= time_s8;
      subfine_pipe_reg[1] <= subfine_s8;
      for (stage = 2; stage <= OUT_DELAY; stage = stage + 1) begin
        time_pipe_reg[stage]    <= time_pipe_reg[stage-1];
        subfine_pipe_reg[stage] <= subfine_pipe_reg[stage-1];
      end

      // GENERATION
      gen_step_pipe_reg <= {gen_step_pipe_reg[GEN_STEP_DELAY-1:1], stepped};
      gen_slew_pipe_reg <= {gen_slew_pipe_reg[GEN_SLEW_DELAY-1:1], slew_edge};
      generation_reg <= generation_reg + {7'd0, gen_step_pipe_reg[GEN_STEP_DELAY]} +
          {7'd0, gen_slew_pipe_reg[GEN_SLEW_DELAY]};

      // INTERVAL OF THE NEXT TICK IN NS
      next_interval_ns_reg <= ({10'd0, interval_next_us} << 10) - ({10'd0, interval_next_us} << 4) -
          ({10'd0, interval_next_us} << 3);
    end
  end

  // RATE, BOUND AND SLEW REQUESTS
  // Everything that changes the increment is taken at a tick and goes
  // through the increment former together. A tick that finds the former
  // busy leaves the requests pending for the next one.
  wire take_at_tick = tick_early & ~inc_busy;
  wire start_host_slew = take_at_tick & host_slew_pend_reg;
  wire start_loop_slew = take_at_tick & ~host_slew_pend_reg & loop_slew_pend_reg;
  wire start_slew = start_host_slew | start_loop_slew;
  wire slew_busy = host_slew_pend_reg | loop_slew_pend_reg | slew_start_reg | counter_slewing;
  wire take_bound = take_at_tick & bound_pend_reg & ~slew_busy;
  wire [47:0] next_bound = take_bound ? bound_pend_value_reg : bound_active_reg;
  // Requests are checked against the cap or the bound in force in two
  // 24-bit halves, registered, and decided in the next cycle.
  wire bound_above = bound_hi_above_reg | (bound_hi_equal_reg & bound_lo_above_reg);
  wire host_slew_ok = host_hi_below_reg | (host_hi_equal_reg & host_lo_below_reg);
  wire loop_slew_ok = loop_hi_below_reg | (loop_hi_equal_reg & loop_lo_below_reg);
  wire [43:0] start_rem = start_slew ? (start_host_slew ? host_slew_rem_reg : loop_slew_rem_reg) :
      slew_rem_reg;
  wire start_negative = start_slew ? (start_host_slew ? host_slew_negative_reg :
      loop_slew_negative_reg) : slew_negative_reg;

  always @(posedge clk) begin
    if (rst) begin
      rate_active_reg         <= 32'd0;
      rate_from_loop_reg      <= 1'b0;
      bound_active_reg        <= 48'd0;
      bound_pend_value_reg    <= 48'd0;
      bound_pend_reg          <= 1'b0;
      bound_error_reg         <= 1'b0;
      bound_check_reg         <= 1'b0;
      bound_hi_above_reg      <= 1'b0;
      bound_hi_equal_reg      <= 1'b0;
      bound_lo_above_reg      <= 1'b0;
      host_check_reg          <= 1'b0;
      host_hi_below_reg       <= 1'b0;
      host_hi_equal_reg       <= 1'b0;
      host_lo_below_reg       <= 1'b0;
      loop_check_reg          <= 1'b0;
      loop_hi_below_reg       <= 1'b0;
      loop_hi_equal_reg       <= 1'b0;
      loop_lo_below_reg       <= 1'b0;
      loop_in_count_reg       <= 32'd0;
      loop_in_rem_reg         <= 44'd0;
      loop_in_negative_reg    <= 1'b0;
      host_slew_pend_reg      <= 1'b0;
      host_slew_count_reg     <= 32'd0;
      host_slew_rem_reg       <= 44'd0;
      host_slew_negative_reg  <= 1'b0;
      loop_slew_pend_reg      <= 1'b0;
      loop_slew_count_reg     <= 32'd0;
      loop_slew_rem_reg       <= 44'd0;
      loop_slew_negative_reg  <= 1'b0;
      slew_error_reg          <= 1'b0;
      slew_start_reg          <= 1'b0;
      slew_start_count_reg    <= 32'd0;
      slew_start_less_reg     <= 32'd0;
      slew_start_negative_reg <= 1'b0;
      slew_rem_reg            <= 44'd0;
      slew_negative_reg       <= 1'b0;
      step_done_pipe_reg      <= {STEP_DONE_DELAY{1'b0}};
    end else begin
      step_done_pipe_reg <= {step_done_pipe_reg[STEP_DONE_DELAY-2:0], step_applied};

      // REQUEST CHECKS
      bound_check_reg    <= bound_write;
      bound_hi_above_reg <= bound_value[47:24] > BOUND_CAP[47:24];
      bound_hi_equal_reg <= bound_value[47:24] == BOUND_CAP[47:24];
      bound_lo_above_reg <= bound_value[23:0] > BOUND_CAP[23:0];
      host_check_reg     <= slew_go;
      host_hi_below_reg  <= slew_rem[47:24] < bound_active_reg[47:24];
      host_hi_equal_reg  <= slew_rem[47:24] == bound_active_reg[47:24];
      host_lo_below_reg  <= slew_rem[23:0] < bound_active_reg[23:0];
      loop_check_reg     <= loop_slew_live;
      loop_hi_below_reg  <= loop_slew_rem[47:24] < bound_active_reg[47:24];
      loop_hi_equal_reg  <= loop_slew_rem[47:24] == bound_active_reg[47:24];
      loop_lo_below_reg  <= loop_slew_rem[23:0] < bound_active_reg[23:0];
      if (loop_slew_live) begin
        loop_in_count_reg    <= loop_slew_count;
        loop_in_rem_reg      <= loop_slew_rem[43:0];
        loop_in_negative_reg <= loop_slew_negative;
      end

      // BOUND
      bound_error_reg <= bound_check_reg & bound_above;
      if (bound_check_reg && !bound_above) begin
        bound_pend_reg       <= 1'b1;
        bound_pend_value_reg <= bound_value;
      end else if (take_bound) begin
        bound_pend_reg <= 1'b0;
      end

      // TAKEN AT A TICK
      if (take_at_tick) begin
        rate_active_reg    <= loop_rate_enable ? loop_rate : host_rate;
        rate_from_loop_reg <= loop_rate_enable;
        bound_active_reg   <= next_bound;
      end
      if (start_slew) begin
        slew_start_reg          <= 1'b1;
        slew_start_count_reg    <= start_host_slew ? host_slew_count_reg : loop_slew_count_reg;
        slew_start_negative_reg <= start_negative;
        slew_rem_reg            <= start_rem;
        slew_negative_reg       <= start_negative;
      end else if (inc_commit) begin
        slew_start_reg <= 1'b0;
      end
      if (slew_start_reg) begin
        slew_start_less_reg <= slew_start_count_reg - 32'd1;
      end

      // SLEW REQUESTS
      // The host's request wins over the loop's at one tick, and the loop's
      // is then dropped with a configuration error.
      slew_error_reg <= (host_check_reg & ~host_slew_ok) | (loop_check_reg & ~loop_slew_ok) |
          (start_host_slew & loop_slew_pend_reg);
      if (start_slew) begin
        host_slew_pend_reg <= 1'b0;
        loop_slew_pend_reg <= 1'b0;
      end
      if (host_check_reg && host_slew_ok) begin
        host_slew_pend_reg     <= 1'b1;
        host_slew_count_reg    <= slew_count;
        host_slew_rem_reg      <= slew_rem[43:0];
        host_slew_negative_reg <= slew_negative;
      end
      if (loop_check_reg && loop_slew_ok) begin
        loop_slew_pend_reg     <= 1'b1;
        loop_slew_count_reg    <= loop_in_count_reg;
        loop_slew_rem_reg      <= loop_in_rem_reg;
        loop_slew_negative_reg <= loop_in_negative_reg;
      end
    end
  end

  // INCREMENT FORMER
  skd_tod_inc u_inc (
      .clk          (clk),
      .rst          (rst),
      .start        (take_at_tick),
      .rate         (loop_rate_enable ? loop_rate : host_rate),
      .bound        (next_bound[43:0]),
      .slew_rem     (start_rem),
      .slew_negative(start_negative),
      .busy         (inc_busy),
      .commit       (inc_commit),
      .inc_base     (inc_base),
      .inc_plus     (inc_plus),
      .inc_minus    (inc_minus),
      .inc_rem      (inc_rem)
  );

  // COUNTER
  skd_tod_counter u_counter (
      .clk              (clk),
      .rst              (rst),
      .inc_commit       (inc_commit),
      .inc_base         (inc_base),
      .inc_plus         (inc_plus),
      .inc_minus        (inc_minus),
      .inc_rem          (inc_rem),
      .slew_start       (slew_start_reg),
      .slew_negative    (slew_start_negative_reg),
      .slew_count       (slew_start_count_reg),
      .slew_count_less  (slew_start_less_reg),
      .offset_switch    (offset_switch),
      .grid_offset_sec  (grid_offset_sec),
      .grid_offset_ns   (grid_offset_ns),
      .grid_offset_frac (grid_offset_frac),
      .total_offset_sec (total_offset_sec),
      .total_offset_ns  (total_offset_ns),
      .total_offset_frac(total_offset_frac),
      .grid_frame_sec   (gframe_sec),
      .grid_frame_ns    (gframe_ns),
      .grid_frame_frac  (gframe_frac),
      .time_sec         (tframe_sec),
      .time_ns          (tframe_ns),
      .time_frac        (tframe_frac),
      .time_subfine     (subfine_s8),
      .stepped          (stepped),
      .slewing          (counter_slewing),
      .slew_edge        (slew_edge),
      .slew_left        (slew_left)
  );

  // EPOCH GRID
  skd_tod_grid u_grid (
      .clk              (clk),
      .rst              (rst),
      .time_sec         (tframe_sec),
      .time_ns          (tframe_ns),
      .stepped          (stepped),
      .interval_write   (interval_write),
      .interval_value   (interval_value),
      .interval_error   (interval_error),
      .interval_pending (interval_pending),
      .interval_request (interval_request),
      .shift_apply      (shift_apply),
      .shift_sec        (shift_sec),
      .shift_ns         (shift_ns),
      .shift_ns_less    (shift_ns_less),
      .shift_intervals  (shift_intervals),
      .shift_eps_less   (shift_eps_less),
      .tick_early       (tick_early),
      .interval_switch  (interval_switch),
      .interval_announce(interval_announce),
      .active_us        (active_us),
      .active_ns        (active_ns),
      .active_eps       (active_eps),
      .epoch_tick       (epoch_tick),
      .grid_sec         (grid_sec),
      .grid_ns          (grid_ns),
      .epoch_tag        (epoch_tag),
      .interval_us      (interval_us),
      .interval_next_us (interval_next_us),
      .interval_changed (interval_changed),
      .epoch_number     (epoch_number),
      .tick_tag         (tick_tag),
      .next_tag         (next_tag),
      .next_sec         (next_sec),
      .next_ns          (next_ns)
  );

  // STEPS
  skd_tod_step u_step (
      .clk              (clk),
      .rst              (rst),
      .host_go          (step_go),
      .host_sec         (step_sec),
      .host_intervals   (step_intervals),
      .host_ns          (step_ns),
      .host_frac        (step_frac),
      .loop_valid       (loop_step_live),
      .loop_amount      (loop_step_amount),
      .active_ns        (active_ns),
      .active_eps       (active_eps),
      .tick_early       (tick_early),
      .interval_switch  (interval_switch),
      .interval_announce(interval_announce),
      .grid_offset_sec  (grid_offset_sec),
      .grid_offset_ns   (grid_offset_ns),
      .grid_offset_frac (grid_offset_frac),
      .total_offset_sec (total_offset_sec),
      .total_offset_ns  (total_offset_ns),
      .total_offset_frac(total_offset_frac),
      .shift_sec_less   (shift_sec_less),
      .shift_neg_ns     (shift_neg_ns),
      .offset_switch    (offset_switch),
      .shift_apply      (shift_apply),
      .shift_sec        (shift_sec),
      .shift_ns         (shift_ns),
      .shift_ns_less    (shift_ns_less),
      .shift_intervals  (shift_intervals),
      .shift_eps_less   (shift_eps_less),
      .step_applied     (step_applied),
      .step_refused     (step_refused),
      .host_pending     (host_step_pending),
      .loop_pending     (loop_step_pending)
  );

  // PULSE OUTPUTS
  genvar out_index;
  generate
    for (out_index = 0; out_index < N_OUT; out_index = out_index + 1) begin : g_out
      skd_tod_pulse u_pulse (
          .clk             (clk),
          .rst             (rst),
          .time_sec        (gframe_sec[15:0]),
          .time_ns         (gframe_ns),
          .time_frac       (gframe_frac),
          .stepped         (stepped),
          .tod_sec         (tod_time[`SKD_TIME_SEC_LSB+:16]),
          .shift_sec_less  (shift_sec_less),
          .shift_neg_ns    (shift_neg_ns),
          .period_write    (out_period_write[out_index]),
          .phase_ns_write  (out_phase_ns_write[out_index]),
          .phase_frac_write(out_phase_frac_write[out_index]),
          .width_write     (out_width_write[out_index]),
          .enable_write    (out_enable_write[out_index]),
          .skip_clear      (out_skip_clear[out_index]),
          .write_data      (out_write_data),
          .period          (out_period[out_index*30+:30]),
          .phase_ns        (out_phase_ns[out_index*30+:30]),
          .phase_frac      (out_phase_frac[out_index*16+:16]),
          .width           (out_width[out_index*16+:16]),
          .enable          (out_enable[out_index]),
          .skip_count      (out_skip_count[out_index*32+:32]),
          .config_error    (out_error[out_index]),
          .load_valid      (1'b0),
          .load_sec        (16'd0),
          .load_ns         (30'd0),
          .tick            (1'b0),
          .before_tick     (unused_before[out_index]),
          .skipped         (out_skipped[out_index]),
          .pulse           (pps_pulse[out_index]),
          .fine            (pps_fine[out_index*`SKD_CODE_W+:`SKD_CODE_W])
      );
    end
  endgenerate

  // LINK MARKS
  genvar fib_index;
  generate
    for (fib_index = 0; fib_index < N_FIB; fib_index = fib_index + 1) begin : g_fib
      skd_tod_link u_link (
          .clk             (clk),
          .rst             (rst),
          .epoch_tick      (epoch_tick),
          .link_enable     (link_enable[fib_index]),
          .link_phase      (link_phase[fib_index*30+:30]),
          .next_interval_ns(next_interval_ns_reg),
          .next_sec        (next_sec),
          .next_ns         (next_ns),
          .shift_sec_less  (shift_sec_less),
          .shift_neg_ns    (shift_neg_ns),
          .time_sec        (gframe_sec[15:0]),
          .time_ns         (gframe_ns),
          .time_frac       (gframe_frac),
          .stepped         (stepped),
          .tod_time        (tod_time),
          .time_subfine    (subfine_pipe_reg[OUT_DELAY]),
          .tod_generation  (generation_reg),
          .tod_slewing     (tod_slewing),
          .tick_tag        (tick_tag),
          .next_tag        (next_tag),
          .mark_pulse      (fib_mark_pulse[fib_index]),
          .mark_fine       (fib_mark_fine[fib_index*`SKD_CODE_W+:`SKD_CODE_W]),
          .mark_valid      (mark_valid[fib_index]),
          .mark_tag        (mark_tag[fib_index*16+:16]),
          .mark_generation (mark_generation[fib_index*8+:8]),
          .mark_slewing    (mark_slewing[fib_index]),
          .mark_time       (mark_time[fib_index*`SKD_TIME_W+:`SKD_TIME_W])
      );
    end
  endgenerate

  // REGISTERS
  skd_tod_regs #(
      .N_OUT(N_OUT)
  ) u_regs (
      .clk                 (clk),
      .rst                 (rst),
      .s_reg_req           (s_reg_req),
      .s_reg_write         (s_reg_write),
      .s_reg_addr          (s_reg_addr),
      .s_reg_wdata         (s_reg_wdata),
      .s_reg_ack           (s_reg_ack),
      .s_reg_rdata         (s_reg_rdata),
      .s_reg_err           (s_reg_err),
      .s_ls_rd             (s_ls_rd),
      .s_ls_wr             (s_ls_wr),
      .s_ls_addr           (s_ls_addr),
      .s_ls_wdata          (s_ls_wdata),
      .s_ls_rdata          (s_ls_rdata),
      .coarse_count        (coarse_reg),
      .tod_time            (tod_time),
      .slewing             (tod_slewing),
      .host_step_pending   (host_step_pending),
      .loop_step_pending   (loop_step_pending),
      .interval_pending    (interval_pending),
      .rate_from_loop      (rate_from_loop_reg),
      .bound_pending       (bound_pend_reg),
      .slew_pending        (host_slew_pend_reg | loop_slew_pend_reg),
      .event_config_error  (config_error),
      .event_step_refused  (step_refused),
      .event_step_done     (step_done),
      .event_pulse_skipped (pulse_skipped),
      .skipped_outputs     (skipped_count),
      .interval_request    (interval_request),
      .active_us           (active_us),
      .active_ns           (active_ns),
      .active_eps          (active_eps),
      .active_rate         (rate_active_reg),
      .active_bound        (bound_active_reg),
      .epoch_number        (epoch_number),
      .grid_sec            (grid_sec),
      .grid_ns             (grid_ns),
      .slew_left           (slew_left),
      .interval_write      (interval_write),
      .interval_value      (interval_value),
      .host_rate           (host_rate),
      .bound_write         (bound_write),
      .bound_value         (bound_value),
      .step_go             (step_go),
      .step_sec            (step_sec),
      .step_intervals      (step_intervals),
      .step_ns             (step_ns),
      .step_frac           (step_frac),
      .slew_go             (slew_go),
      .slew_count          (slew_count),
      .slew_rem            (slew_rem),
      .slew_negative       (slew_negative),
      .out_period_write    (out_period_write),
      .out_phase_ns_write  (out_phase_ns_write),
      .out_phase_frac_write(out_phase_frac_write),
      .out_width_write     (out_width_write),
      .out_enable_write    (out_enable_write),
      .out_skip_clear      (out_skip_clear),
      .out_write_data      (out_write_data),
      .out_period          (out_period),
      .out_phase_ns        (out_phase_ns),
      .out_phase_frac      (out_phase_frac),
      .out_width           (out_width),
      .out_enable          (out_enable),
      .out_skip_count      (out_skip_count)
  );

  // HISTORY
  skd_ram_1r1w #(
      .DEPTH (`SKD_HIST_DEPTH),
      .WIDTH (`SKD_TIME_W),
      .ADDR_W(`SKD_HIST_ADDR_W)
  ) u_history (
      .clk    (clk),
      .wr_en  (1'b1),
      .wr_addr(coarse_reg[`SKD_HIST_ADDR_W-1:0]),
      .wr_data(tod_time),
      .rd_en  (hist_rd_en),
      .rd_addr(hist_rd_addr),
      .rd_data(hist_rd_data)
  );

  assign coarse_count   = coarse_reg;
  assign tod_time       = time_pipe_reg[OUT_DELAY];
  assign grid_time      = {grid_sec, grid_ns, 16'd0};
  assign tod_slewing    = slew_busy;
  assign tod_generation = generation_reg;
  assign step_done      = step_done_pipe_reg[STEP_DONE_DELAY-1];
  assign pulse_skipped  = |out_skipped;
  assign config_error   = interval_error | bound_error_reg | slew_error_reg | (|out_error);

endmodule
