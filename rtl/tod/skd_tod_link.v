// One fiber port's link mark: target at each tick, the mark itself and its realized time.
`include "skd_defines.vh"

module skd_tod_link (
    input wire clk,
    input wire rst,

    // SETTINGS, SAMPLED AT A TICK
    input wire        epoch_tick,
    input wire        link_enable,
    input wire [29:0] link_phase,
    input wire [29:0] next_interval_ns, // interval from the next tick, valid a cycle after it

    // NEXT GRID TIME AND SHIFT OFFSET
    input wire [15:0] next_sec,
    input wire [29:0] next_ns,
    input wire [15:0] shift_sec_less,
    input wire [29:0] shift_neg_ns,

    // GRID-FRAME TIME AT STAGE 8
    input wire [15:0] time_sec,
    input wire [29:0] time_ns,
    input wire [15:0] time_frac,
    input wire        stepped,

    // TIME OF DAY AT THE OUTPUT
    input wire [`SKD_TIME_W-1:0] tod_time,
    input wire [            3:0] time_subfine,
    input wire [            7:0] tod_generation,
    input wire                   tod_slewing,
    input wire [           15:0] tick_tag,
    input wire [           15:0] next_tag,

    // MARK
    output wire                   mark_pulse,
    output wire [            7:0] mark_fine,
    output wire                   mark_valid,
    output wire [           15:0] mark_tag,
    output wire [            7:0] mark_generation,
    output wire                   mark_slewing,
    output wire [`SKD_TIME_W-1:0] mark_time
);

  localparam [30:0] WRAP_BIAS = 31'd73741824;  // 2^30 - 10^9
  localparam [9:0] CODE_FINE = 10'd533;  // P/256 is 533 1/3 fine units
  localparam [7:0] THIRD_K = 8'd171;  // floor(c / 3) = (171 c) >> 9 for c below 256

  `include "skd_select_add.vh"

  // TARGET AT A TICK
  // The grid time and the shift are read three cycles after the tick, where
  // they agree also when a step at this tick or a remainder tick moves them.
  reg [4:0] tick_pipe_reg;
  reg enable_reg;
  reg [29:0] phase_reg;
  reg phase_ok_reg;
  reg [29:0] lead_ns_reg;
  reg [15:0] sec_reg;
  reg [15:0] sec_plus_reg;
  reg [29:0] neg_ns_reg;
  reg [30:0] sum_reg;
  reg load_valid_reg;
  reg [15:0] load_sec_reg;
  reg [29:0] load_ns_reg;

  // Both wide adds are carry-select adds of 8-bit blocks.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SELECT_W:0] lead_sum = select_add({2'd0, next_ns}, {2'd0, phase_reg}, 1'b0);
  wire [SELECT_W:0] target_sum = select_add({2'd0, lead_ns_reg}, {2'd0, neg_ns_reg}, 1'b0);
  wire [SELECT_W:0] wrap_sum = select_add({1'b0, sum_reg}, {1'b0, WRAP_BIAS}, 1'b0);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [30:0] wrapped = wrap_sum[30:0];

  always @(posedge clk) begin
    if (rst) begin
      tick_pipe_reg  <= 5'd0;
      enable_reg     <= 1'b0;
      phase_reg      <= 30'd0;
      phase_ok_reg   <= 1'b0;
      load_valid_reg <= 1'b0;
    end else begin
      tick_pipe_reg <= {tick_pipe_reg[3:0], epoch_tick};
      if (epoch_tick) begin
        enable_reg <= link_enable;
        phase_reg  <= link_phase;
      end
      if (tick_pipe_reg[0]) begin
        phase_ok_reg <= (phase_reg < next_interval_ns);
      end
      load_valid_reg <= tick_pipe_reg[4] & enable_reg & phase_ok_reg;
    end
  end

  // TARGET
  // The data stages carry no reset, so that the 31-bit sum keeps its whole
  // cycle. Each stage is written before load_valid_reg can rise.
  always @(posedge clk) begin
    // The grid time plus a phase below the interval stays in its second.
    if (tick_pipe_reg[2]) begin
      lead_ns_reg  <= lead_sum[29:0];
      sec_reg      <= next_sec - 16'd1 - shift_sec_less;
      sec_plus_reg <= next_sec - shift_sec_less;
      neg_ns_reg   <= shift_neg_ns;
    end
    sum_reg      <= target_sum[30:0];
    load_sec_reg <= wrapped[30] ? sec_plus_reg : sec_reg;
    load_ns_reg  <= wrapped[30] ? wrapped[29:0] : sum_reg[29:0];
  end

  // MARK
  wire before_tick;
  wire unused_skipped;
  wire [29:0] unused_period;
  wire [29:0] unused_phase_ns;
  wire [15:0] unused_phase_frac;
  wire [15:0] unused_width;
  wire unused_enable;
  wire [31:0] unused_skip_count;
  wire unused_error;

  skd_tod_pulse #(
      .MARK(1)
  ) u_pulse (
      .clk             (clk),
      .rst             (rst),
      .time_sec        (time_sec),
      .time_ns         (time_ns),
      .time_frac       (time_frac),
      .stepped         (stepped),
      .tod_sec         (16'd0),
      .shift_sec_less  (16'd0),
      .shift_neg_ns    (30'd0),
      .period_write    (1'b0),
      .phase_ns_write  (1'b0),
      .phase_frac_write(1'b0),
      .width_write     (1'b0),
      .enable_write    (1'b0),
      .skip_clear      (1'b0),
      .write_data      (32'd0),
      .period          (unused_period),
      .phase_ns        (unused_phase_ns),
      .phase_frac      (unused_phase_frac),
      .width           (unused_width),
      .enable          (unused_enable),
      .skip_count      (unused_skip_count),
      .config_error    (unused_error),
      .load_valid      (load_valid_reg),
      .load_sec        (load_sec_reg),
      .load_ns         (load_ns_reg),
      .tick            (epoch_tick),
      .before_tick     (before_tick),
      .skipped         (unused_skipped),
      .pulse           (mark_pulse),
      .fine            (mark_fine)
  );

  // REALIZED TIME
  // M = T(n) + code P / 256, floored to a fine unit. With T = fine + (12 f +
  // d) / (12 2^32), f the 32 bits below the fine unit and d the mod-12
  // digit, the added fine units are floor((6400 code + h) / 12), where h is
  // the subfine carry. That is 533 code + floor(code / 3), plus one when
  // 4 (code mod 3) + h reaches 12.
  reg valid_m1_reg;
  reg [1:0] code_low_m1_reg;
  reg [3:0] subfine_m1_reg;
  reg [17:0] code_fine_m1_reg;
  reg [7:0] third_m1_reg;
  reg valid_m2_reg;
  reg [17:0] add_m2_reg;
  reg carry_m2_reg;
  reg valid_m3_reg;
  reg [17:0] add_m3_reg;
  reg valid_m4_reg;
  reg [16:0] frac_m4_reg;
  reg [29:0] ns_m4_reg;
  reg valid_m5_reg;
  reg [15:0] frac_m5_reg;
  reg [29:0] ns_m5_reg;
  reg wrap_m5_reg;
  reg valid_m6_reg;
  reg [15:0] frac_m6_reg;
  reg [29:0] ns_m6_reg;
  reg [24:0] sec_lo_m6_reg;
  reg valid_m7_reg;
  reg [`SKD_TIME_W-1:0] time_m7_reg;
  reg [47:0] sec_pipe_reg[1:6];
  reg [15:0] frac_pipe_reg[1:3];
  reg [29:0] ns_pipe_reg[1:3];
  reg [15:0] tag_pipe_reg[1:7];
  reg [7:0] generation_pipe_reg[1:7];
  reg slewing_pipe_reg[1:7];

  // Only the high bits of the third's product and the carries of the sums
  // are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] third_product = mark_fine * THIRD_K;
  wire [30:0] ns_plain = {1'b0, ns_m4_reg} + {30'd0, frac_m4_reg[16]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] third_times = {third_m1_reg[0], 1'b0} + third_m1_reg[1:0];
  wire [1:0] code_mod3 = code_low_m1_reg - third_times;
  wire [4:0] carry_test = {1'b0, code_mod3, 2'd0} + {1'b0, subfine_m1_reg};
  wire [16:0] frac_sum = {1'b0, frac_pipe_reg[3]} + {1'b0, add_m3_reg[15:0]};
  wire [30:0] ns_wrapped = {1'b0, ns_m4_reg} + WRAP_BIAS + {30'd0, frac_m4_reg[16]};
  wire [15:0] tag_now = (before_tick & ~epoch_tick) ? next_tag : tick_tag;

  integer stage;
  always @(posedge clk) begin
    if (rst) begin
      valid_m1_reg     <= 1'b0;
      code_low_m1_reg  <= 2'd0;
      subfine_m1_reg   <= 4'd0;
      code_fine_m1_reg <= 18'd0;
      third_m1_reg     <= 8'd0;
      valid_m2_reg     <= 1'b0;
      add_m2_reg       <= 18'd0;
      carry_m2_reg     <= 1'b0;
      valid_m3_reg     <= 1'b0;
      add_m3_reg       <= 18'd0;
      valid_m4_reg     <= 1'b0;
      frac_m4_reg      <= 17'd0;
      ns_m4_reg        <= 30'd0;
      valid_m5_reg     <= 1'b0;
      frac_m5_reg      <= 16'd0;
      ns_m5_reg        <= 30'd0;
      wrap_m5_reg      <= 1'b0;
      valid_m6_reg     <= 1'b0;
      frac_m6_reg      <= 16'd0;
      ns_m6_reg        <= 30'd0;
      sec_lo_m6_reg    <= 25'd0;
      valid_m7_reg     <= 1'b0;
      time_m7_reg      <= {`SKD_TIME_W{1'b0}};
      for (stage = 1; stage <= 7; stage = stage + 1) begin
        tag_pipe_reg[stage]        <= 16'd0;
        generation_pipe_reg[stage] <= 8'd0;
        slewing_pipe_reg[stage]    <= 1'b0;
      end
      for (stage = 1; stage <= 6; stage = stage + 1) begin
        sec_pipe_reg[stage] <= 48'd0;
      end
      for (stage = 1; stage <= 3; stage = stage + 1) begin
        frac_pipe_reg[stage] <= 16'd0;
        ns_pipe_reg[stage]   <= 30'd0;
      end
    end else begin
      // CAPTURE IN THE CYCLE OF THE PULSE
      valid_m1_reg           <= mark_pulse;
      code_low_m1_reg        <= mark_fine[1:0];
      subfine_m1_reg         <= time_subfine;
      code_fine_m1_reg       <= mark_fine * CODE_FINE;
      third_m1_reg           <= {1'b0, third_product[15:9]};
      sec_pipe_reg[1]        <= tod_time[`SKD_TIME_SEC_LSB+:48];
      ns_pipe_reg[1]         <= tod_time[16+:30];
      frac_pipe_reg[1]       <= tod_time[15:0];
      tag_pipe_reg[1]        <= tag_now;
      generation_pipe_reg[1] <= tod_generation;
      slewing_pipe_reg[1]    <= tod_slewing;
      for (stage = 2; stage <= 7; stage = stage + 1) begin
        tag_pipe_reg[stage]        <= tag_pipe_reg[stage-1];
        generation_pipe_reg[stage] <= generation_pipe_reg[stage-1];
        slewing_pipe_reg[stage]    <= slewing_pipe_reg[stage-1];
      end
      for (stage = 2; stage <= 6; stage = stage + 1) begin
        sec_pipe_reg[stage] <= sec_pipe_reg[stage-1];
      end
      for (stage = 2; stage <= 3; stage = stage + 1) begin
        frac_pipe_reg[stage] <= frac_pipe_reg[stage-1];
        ns_pipe_reg[stage]   <= ns_pipe_reg[stage-1];
      end

      // ADDED FINE UNITS
      valid_m2_reg <= valid_m1_reg;
      add_m2_reg <= code_fine_m1_reg + {10'd0, third_m1_reg};
      carry_m2_reg <= (carry_test >= 5'd12);

      valid_m3_reg <= valid_m2_reg;
      add_m3_reg <= add_m2_reg + {17'd0, carry_m2_reg};

      // SUM WITH THE TIME
      valid_m4_reg <= valid_m3_reg;
      frac_m4_reg <= frac_sum;
      ns_m4_reg <= ns_pipe_reg[3] + {28'd0, add_m3_reg[17:16]};

      valid_m5_reg <= valid_m4_reg;
      frac_m5_reg <= frac_m4_reg[15:0];
      wrap_m5_reg <= ns_wrapped[30];
      ns_m5_reg <= ns_wrapped[30] ? ns_wrapped[29:0] : ns_plain[29:0];

      valid_m6_reg <= valid_m5_reg;
      frac_m6_reg <= frac_m5_reg;
      ns_m6_reg <= ns_m5_reg;
      sec_lo_m6_reg <= {1'b0, sec_pipe_reg[5][23:0]} + {24'd0, wrap_m5_reg};

      valid_m7_reg <= valid_m6_reg;
      time_m7_reg <= {
        sec_pipe_reg[6][47:24] + {23'd0, sec_lo_m6_reg[24]},
        sec_lo_m6_reg[23:0],
        ns_m6_reg,
        frac_m6_reg
      };
    end
  end

  // The record registers start from any value, so the strobe is held low
  // while rst is high, its first cycle included.
  assign mark_valid      = valid_m7_reg & ~rst;
  assign mark_tag        = tag_pipe_reg[7];
  assign mark_generation = generation_pipe_reg[7];
  assign mark_slewing    = slewing_pipe_reg[7];
  assign mark_time       = time_m7_reg;

endmodule
