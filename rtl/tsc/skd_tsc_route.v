// Routing of released records to the stream, references and histogram.
`include "skd_defines.vh"

module skd_tsc_route #(
    parameter N_IN  = 16,
    parameter N_FIB = 4
) (
    input wire clk,
    input wire rst,

    // RELEASED RECORDS
    input wire                     s_valid,
    input wire [    `SKD_CH_W-1:0] s_channel,
    input wire [  `SKD_CODE_W-1:0] s_code,
    input wire                     s_cal,
    input wire [`SKD_COARSE_W-1:0] s_coarse,
    input wire [  `SKD_TIME_W-1:0] s_time,
    input wire [  `SKD_FINE_W-1:0] s_fine,
    input wire [   `SKD_LAT_W-1:0] s_latency,
    input wire                     s_uncal,
    input wire                     s_lat_range,
    input wire [              1:0] s_generation,
    input wire                     s_sample,
    input wire                     s_collide,

    // COLLIDE AND MISSING DECISIONS
    input wire       s_decision_valid,
    input wire [1:0] s_decision_kind,

    input wire                   epoch_tick,
    input wire [`SKD_TIME_W-1:0] grid_time,
    input wire                   gnss_stream,
    input wire [      N_FIB-1:0] fiber_stream,

    // LOOPBACK DECISION
    output wire                     m_decision_valid,
    output wire [              1:0] m_decision_kind,
    output wire [    `SKD_CH_W-1:0] m_decision_channel,
    output wire [`SKD_COARSE_W-1:0] m_decision_coarse,
    output wire [  `SKD_FINE_W-1:0] m_decision_fine,
    output wire [  `SKD_TIME_W-1:0] m_decision_time,

    // HISTOGRAM
    output wire                   m_hit_valid,
    output wire [  `SKD_CH_W-1:0] m_hit_channel,
    output wire [`SKD_CODE_W-1:0] m_hit_code,

    // OSCILLATOR B EPOCH RECORD
    output wire                     m_bedge_valid,
    output wire [`SKD_COARSE_W-1:0] m_bedge_coarse,
    output wire [  `SKD_FINE_W-1:0] m_bedge_fine,
    output wire [   `SKD_LAT_W-1:0] m_bedge_latency,
    output wire [  `SKD_TIME_W-1:0] m_bedge_time,

    // GNSS RECORDS
    output wire                     m_gnss_valid,
    output wire [`SKD_COARSE_W-1:0] m_gnss_coarse,
    output wire [  `SKD_FINE_W-1:0] m_gnss_fine,
    output wire [   `SKD_LAT_W-1:0] m_gnss_latency,
    output wire [  `SKD_TIME_W-1:0] m_gnss_time,

    // STREAM
    output wire                   m_rec_valid,
    output wire [`SKD_TIME_W-1:0] m_rec_time,
    output wire [  `SKD_CH_W-1:0] m_rec_channel,
    output wire [`SKD_FLAG_W-1:0] m_rec_flags,

    // FIBER RECEIVE MARKS
    output wire                   m_fib_valid,
    output wire [ `SKD_FIB_W-1:0] m_fib_port,
    output wire [`SKD_TIME_W-1:0] m_fib_time,
    output wire [            1:0] m_fib_generation,

    // ROUTING EVENTS, for the counters
    output wire discard
);

  localparam CH_W = `SKD_CH_W;
  localparam integer GNSS_NUMBER = `SKD_CH_GNSS(N_IN);
  localparam integer B_NUMBER = `SKD_CH_B(N_IN);
  localparam [CH_W-1:0] CH_GNSS = GNSS_NUMBER[CH_W-1:0];
  localparam [CH_W-1:0] CH_B = B_NUMBER[CH_W-1:0];
  localparam integer FIB_NUMBER = `SKD_CH_FIB(N_IN, 0);
  localparam integer FIB_END_NUMBER = `SKD_CH_FIB(N_IN, N_FIB);
  localparam [CH_W-1:0] CH_FIB = FIB_NUMBER[CH_W-1:0];
  localparam [CH_W:0] CH_FIB_END = FIB_END_NUMBER[CH_W:0];
  localparam PORT_W = `SKD_FIB_W;
  localparam CHUNK_W = 32;
  localparam TOP_W = `SKD_TIME_W - 2 * CHUNK_W;
  localparam QUAD_W = 2;
  localparam [QUAD_W-1:0] QUAD_GRID = 2'd2;

  // COMPARE STAGE
  // The 94-bit compare against the grid time is split into three chunks
  // here and combined in the next stage. The seconds wrap modulo 2^48, so
  // their top two bits are taken relative to the quadrant of the grid time,
  // which puts the grid in quadrant 2. Times within 2^46 s of the grid then
  // keep their order across the wrap.
  reg                      cmp_valid_reg;
  reg  [         CH_W-1:0] cmp_channel_reg;
  reg  [  `SKD_CODE_W-1:0] cmp_code_reg;
  reg                      cmp_cal_reg;
  reg  [`SKD_COARSE_W-1:0] cmp_coarse_reg;
  reg  [  `SKD_TIME_W-1:0] cmp_time_reg;
  reg  [  `SKD_FINE_W-1:0] cmp_fine_reg;
  reg  [   `SKD_LAT_W-1:0] cmp_latency_reg;
  reg                      cmp_uncal_reg;
  reg                      cmp_lat_range_reg;
  reg  [              1:0] cmp_generation_reg;
  reg                      cmp_fiber_reg;
  reg  [       PORT_W-1:0] cmp_port_reg;
  reg                      cmp_sample_reg;
  reg                      cmp_collide_reg;
  reg                      cmp_decision_reg;
  reg  [              1:0] cmp_kind_reg;
  reg                      top_greater_reg;
  reg                      top_equal_reg;
  reg                      mid_greater_reg;
  reg                      mid_equal_reg;
  reg                      low_at_least_reg;

  wire [       QUAD_W-1:0] grid_quadrant;
  wire [       QUAD_W-1:0] time_quadrant;
  wire [        TOP_W-1:0] time_top;
  wire [        TOP_W-1:0] grid_top;
  wire [      CHUNK_W-1:0] time_mid = s_time[CHUNK_W+:CHUNK_W];
  wire [      CHUNK_W-1:0] grid_mid = grid_time[CHUNK_W+:CHUNK_W];
  wire [      CHUNK_W-1:0] time_low = s_time[0+:CHUNK_W];
  wire [      CHUNK_W-1:0] grid_low = grid_time[0+:CHUNK_W];

  // FIBER PORT
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         CH_W-1:0] port_offset = s_channel - CH_FIB;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                     fiber = (s_channel >= CH_FIB) && ({1'b0, s_channel} < CH_FIB_END);

  // QUADRANT ROTATION
  assign grid_quadrant = grid_time[`SKD_TIME_W-1-:QUAD_W];
  assign time_quadrant = s_time[`SKD_TIME_W-1-:QUAD_W] - grid_quadrant + QUAD_GRID;
  assign time_top = {time_quadrant, s_time[2*CHUNK_W+:TOP_W-QUAD_W]};
  assign grid_top = {QUAD_GRID, grid_time[2*CHUNK_W+:TOP_W-QUAD_W]};

  always @(posedge clk) begin
    if (rst) begin
      cmp_valid_reg    <= 1'b0;
      cmp_decision_reg <= 1'b0;
    end else begin
      cmp_valid_reg    <= s_valid;
      cmp_decision_reg <= s_decision_valid;
    end
  end

  always @(posedge clk) begin
    cmp_channel_reg    <= s_channel;
    cmp_code_reg       <= s_code;
    cmp_cal_reg        <= s_cal;
    cmp_coarse_reg     <= s_coarse;
    cmp_time_reg       <= s_time;
    cmp_fine_reg       <= s_fine;
    cmp_latency_reg    <= s_latency;
    cmp_uncal_reg      <= s_uncal;
    cmp_lat_range_reg  <= s_lat_range;
    cmp_generation_reg <= s_generation;
    cmp_fiber_reg      <= fiber;
    cmp_port_reg       <= port_offset[PORT_W-1:0];
    cmp_sample_reg     <= s_sample;
    cmp_collide_reg    <= s_collide;
    cmp_kind_reg       <= s_decision_kind;
    top_greater_reg    <= time_top > grid_top;
    top_equal_reg      <= time_top == grid_top;
    mid_greater_reg    <= time_mid > grid_mid;
    mid_equal_reg      <= time_mid == grid_mid;
    low_at_least_reg   <= time_low >= grid_low;
  end

  // STREAM BITS, padded to every port number
  localparam PORTS = 1 << PORT_W;
  wire [PORTS-1:0] stream_bits;

  generate
    if (N_FIB < PORTS) begin : g_stream_pad
      assign stream_bits = {{(PORTS - N_FIB) {1'b0}}, fiber_stream};
    end else begin : g_stream_full
      assign stream_bits = fiber_stream[PORTS-1:0];
    end
  endgenerate

  // ROUTING DECISION
  // A tick in this cycle means the compare above used the grid time before
  // it, and every record still in the pipeline is older than the new grid.
  // No B record is selected between reset and the first tick.
  reg bedge_taken_reg;

  wire after_grid = top_greater_reg | top_equal_reg & (mid_greater_reg | mid_equal_reg & low_at_least_reg);
  wire live = cmp_valid_reg & ~cmp_sample_reg;
  wire is_b = (cmp_channel_reg == CH_B);
  wire is_gnss = (cmp_channel_reg == CH_GNSS);
  wire loopback = cmp_collide_reg;
  wire fiber_shown = stream_bits[cmp_port_reg];
  wire to_bedge = live & is_b & ~loopback & after_grid & ~bedge_taken_reg & ~epoch_tick;
  wire to_hit = live & cmp_cal_reg;
  wire to_gnss = live & ~cmp_cal_reg & is_gnss;
  wire to_fib = live & ~cmp_cal_reg & cmp_fiber_reg;
  wire to_rec = live & ~cmp_cal_reg & ~is_b & (~is_gnss | gnss_stream) & (~cmp_fiber_reg | fiber_shown);
  wire to_sample = cmp_valid_reg & cmp_sample_reg;
  wire to_discard = live & is_b & ~cmp_cal_reg & ~to_bedge;

  always @(posedge clk) begin
    if (rst) begin
      bedge_taken_reg <= 1'b1;
    end else if (epoch_tick) begin
      bedge_taken_reg <= 1'b0;
    end else if (to_bedge) begin
      bedge_taken_reg <= 1'b1;
    end
  end

  // OUTPUT REGISTERS
  reg                     decision_valid_reg;
  reg [              1:0] decision_kind_reg;
  reg                     hit_valid_reg;
  reg                     bedge_valid_reg;
  reg                     gnss_valid_reg;
  reg                     rec_valid_reg;
  reg                     fib_valid_reg;
  reg                     discard_reg;
  reg [         CH_W-1:0] out_channel_reg;
  reg [  `SKD_CODE_W-1:0] out_code_reg;
  reg [`SKD_COARSE_W-1:0] out_coarse_reg;
  reg [  `SKD_FINE_W-1:0] out_fine_reg;
  reg [   `SKD_LAT_W-1:0] out_latency_reg;
  reg [  `SKD_TIME_W-1:0] out_time_reg;
  reg [  `SKD_FLAG_W-1:0] out_flags_reg;
  reg [       PORT_W-1:0] out_port_reg;
  reg [              1:0] out_generation_reg;
  reg                     decision_record_reg;

  always @(posedge clk) begin
    if (rst) begin
      decision_valid_reg  <= 1'b0;
      decision_kind_reg   <= `SKD_LBK_MISSING;
      hit_valid_reg       <= 1'b0;
      bedge_valid_reg     <= 1'b0;
      gnss_valid_reg      <= 1'b0;
      rec_valid_reg       <= 1'b0;
      fib_valid_reg       <= 1'b0;
      discard_reg         <= 1'b0;
      decision_record_reg <= 1'b0;
    end else begin
      decision_valid_reg  <= to_sample | cmp_decision_reg;
      decision_kind_reg   <= to_sample ? `SKD_LBK_SAMPLE : cmp_kind_reg;
      decision_record_reg <= to_sample;
      hit_valid_reg       <= to_hit;
      bedge_valid_reg     <= to_bedge;
      gnss_valid_reg      <= to_gnss;
      rec_valid_reg       <= to_rec;
      fib_valid_reg       <= to_fib;
      discard_reg         <= to_discard;
    end
  end

  always @(posedge clk) begin
    out_channel_reg <= cmp_channel_reg;
    out_code_reg    <= cmp_code_reg;
    out_coarse_reg  <= cmp_coarse_reg;
    out_fine_reg    <= cmp_fine_reg;
    out_latency_reg <= cmp_latency_reg;
    out_time_reg    <= cmp_time_reg;
    out_port_reg    <= cmp_port_reg;
    out_generation_reg <= cmp_generation_reg;
    out_flags_reg   <= {`SKD_FLAG_W{1'b0}};
    out_flags_reg[`SKD_FLAG_UNCAL] <= cmp_uncal_reg;
    out_flags_reg[`SKD_FLAG_COLLIDE] <= cmp_collide_reg;
    out_flags_reg[`SKD_FLAG_LAT_RANGE] <= cmp_lat_range_reg;
  end

  // A COLLIDE or MISSING decision carries no record and shows zeros.
  assign m_decision_valid   = decision_valid_reg & ~rst;
  assign m_decision_kind    = decision_kind_reg;
  assign m_decision_channel = decision_record_reg ? out_channel_reg : {CH_W{1'b0}};
  assign m_decision_coarse  = decision_record_reg ? out_coarse_reg : {`SKD_COARSE_W{1'b0}};
  assign m_decision_fine    = decision_record_reg ? out_fine_reg : {`SKD_FINE_W{1'b0}};
  assign m_decision_time    = decision_record_reg ? out_time_reg : {`SKD_TIME_W{1'b0}};

  assign m_hit_valid        = hit_valid_reg & ~rst;
  assign m_hit_channel      = out_channel_reg;
  assign m_hit_code         = out_code_reg;

  assign m_bedge_valid      = bedge_valid_reg & ~rst;
  assign m_bedge_coarse     = out_coarse_reg;
  assign m_bedge_fine       = out_fine_reg;
  assign m_bedge_latency    = out_latency_reg;
  assign m_bedge_time       = out_time_reg;

  assign m_gnss_valid       = gnss_valid_reg & ~rst;
  assign m_gnss_coarse      = out_coarse_reg;
  assign m_gnss_fine        = out_fine_reg;
  assign m_gnss_latency     = out_latency_reg;
  assign m_gnss_time        = out_time_reg;

  assign m_rec_valid        = rec_valid_reg & ~rst;
  assign m_rec_time         = out_time_reg;
  assign m_rec_channel      = out_channel_reg;
  assign m_rec_flags        = out_flags_reg;

  assign m_fib_valid        = fib_valid_reg & ~rst;
  assign m_fib_port         = out_port_reg;
  assign m_fib_time         = out_time_reg;
  assign m_fib_generation   = out_generation_reg;

  assign discard            = discard_reg;

endmodule
