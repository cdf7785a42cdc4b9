// Monotonic time of the counter and its offset adders, with free increments and rising offsets.
module skd_tod_counter_formal (
    input logic        clk,
    input logic        inc_commit,
    input logic [51:0] inc_base,
    input logic [51:0] inc_plus,
    input logic [51:0] inc_minus,
    input logic [51:0] inc_rem,
    input logic        slew_start,
    input logic        slew_negative,
    input logic [31:0] slew_count,
    input logic [31:0] slew_count_less,
    input logic        offset_switch,
    input logic [47:0] grid_sec,
    input logic [29:0] grid_ns,
    input logic [15:0] grid_frac,
    input logic [47:0] total_sec,
    input logic [29:0] total_ns,
    input logic [15:0] total_frac
);

  localparam logic [29:0] NS_PER_SEC = 30'd1000000000;

  logic rst;
  logic first_cycle = 1'b1;
  logic checking = 1'b0;
  logic [47:0] frame_sec;
  logic [29:0] frame_ns;
  logic [15:0] frame_frac;
  logic [47:0] time_sec;
  logic [29:0] time_ns;
  logic [15:0] time_frac;
  logic stepped;
  logic slewing;
  logic [31:0] slew_left;
  logic [3:0] time_subfine;
  logic slew_edge;
  logic [93:0] time_last;
  logic [93:0] frame_last;
  logic [93:0] grid_last;
  logic [93:0] total_last;
  logic [51:0] base_last;
  logic [51:0] plus_last;
  logic [51:0] minus_last;
  logic [51:0] rem_last;
  logic slew_started;

  skd_tod_counter u_counter (
      .clk              (clk),
      .rst              (rst),
      .inc_commit       (inc_commit),
      .inc_base         (inc_base),
      .inc_plus         (inc_plus),
      .inc_minus        (inc_minus),
      .inc_rem          (inc_rem),
      .slew_start       (slew_start),
      .slew_negative    (slew_negative),
      .slew_count       (slew_count),
      .slew_count_less  (slew_count_less),
      .offset_switch    (offset_switch),
      .grid_offset_sec  (grid_sec),
      .grid_offset_ns   (grid_ns),
      .grid_offset_frac (grid_frac),
      .total_offset_sec (total_sec),
      .total_offset_ns  (total_ns),
      .total_offset_frac(total_frac),
      .grid_frame_sec   (frame_sec),
      .grid_frame_ns    (frame_ns),
      .grid_frame_frac  (frame_frac),
      .time_sec         (time_sec),
      .time_ns          (time_ns),
      .time_frac        (time_frac),
      .time_subfine     (time_subfine),
      .stepped          (stepped),
      .slewing          (slewing),
      .slew_edge        (slew_edge),
      .slew_left        (slew_left)
  );

  assign rst = first_cycle;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    checking    <= !first_cycle;
    time_last   <= {time_sec, time_ns, time_frac};
    frame_last  <= {frame_sec, frame_ns, frame_frac};
    grid_last   <= {grid_sec, grid_ns, grid_frac};
    total_last  <= {total_sec, total_ns, total_frac};
    base_last   <= inc_base;
    plus_last   <= inc_plus;
    minus_last  <= inc_minus;
    rem_last    <= inc_rem;
    if (rst) begin
      slew_started <= 1'b0;
    end else if (inc_commit && slew_start) begin
      slew_started <= 1'b1;
    end
  end

  // INPUTS: digits below twelve, offsets in range that never fall, and
  // seconds far enough from the top that the sum does not wrap
  always_comb begin
    assume (inc_base[51:48] < 4'd12);
    assume (inc_plus[51:48] < 4'd12);
    assume (inc_minus[51:48] < 4'd12);
    assume (inc_rem[51:48] < 4'd12);
    assume (grid_ns < NS_PER_SEC);
    assume (total_ns < NS_PER_SEC);
    assume (grid_sec[47:46] == 2'd0);
    assume (total_sec[47:46] == 2'd0);
    if (rst) begin
      assume ({grid_sec, grid_ns, grid_frac} == 94'd0);
      assume ({total_sec, total_ns, total_frac} == 94'd0);
    end else begin
      assume ({grid_sec, grid_ns, grid_frac} >= grid_last);
      assume ({total_sec, total_ns, total_frac} >= total_last);
    end
  end

  // SLEW BOUND
  // Every increment is one of the former's four values, and the base unless
  // a slew was started. The former's harness proves that the other three
  // differ from the base by the bound or by a remainder below it.
  always_ff @(posedge clk) begin
    if (checking) begin
      assert (u_counter.inc_reg == base_last || u_counter.inc_reg == plus_last ||
              u_counter.inc_reg == minus_last || u_counter.inc_reg == rem_last);
      if (!slew_started) begin
        assert (u_counter.inc_reg == base_last);
      end
    end
  end

  // TIME NEVER GOES BACKWARD
  always_ff @(posedge clk) begin
    if (checking) begin
      assert ({time_sec, time_ns, time_frac} > time_last);
      assert ({frame_sec, frame_ns, frame_frac} > frame_last);
      assert (time_ns < NS_PER_SEC);
    end
  end

endmodule
