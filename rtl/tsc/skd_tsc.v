// Timestamp capture, merge, stamp, reorder and routing.
`include "skd_defines.vh"

module skd_tsc #(
    parameter N_IN          = 16,
    parameter N_FIB         = 4,
    parameter HOLD_CYCLES   = 40,
    parameter REORDER_DEPTH = HOLD_CYCLES + 4 * (N_IN + 2 + N_FIB),
    parameter FLIGHT_DEPTH  = 32
) (
    input wire clk,
    input wire rst,

    // INTERPOLATORS
    input wire [                N_IN+N_FIB+1:0] tdc_valid,
    input wire [(N_IN+2+N_FIB)*`SKD_CODE_W-1:0] tdc_code,

    // TIME BASE
    input  wire [`SKD_COARSE_W-1:0] coarse_count,
    input  wire [  `SKD_TIME_W-1:0] tod_time,
    input  wire                     epoch_tick,
    input  wire [  `SKD_TIME_W-1:0] grid_time,
    input  wire [   N_IN+N_FIB+1:0] cal_active,
    input  wire                     time_step,
    output wire [              1:0] step_generation,

    // TOD HISTORY
    output wire                        hist_rd_en,
    output wire [`SKD_HIST_ADDR_W-1:0] hist_rd_addr,
    input  wire [     `SKD_TIME_W-1:0] hist_rd_data,

    // STAMPED RECORDS
    output wire                     m_stamp_valid,
    output wire [    `SKD_CH_W-1:0] m_stamp_channel,
    output wire [  `SKD_CODE_W-1:0] m_stamp_code,
    output wire                     m_stamp_cal,
    output wire [`SKD_COARSE_W-1:0] m_stamp_coarse,
    output wire [  `SKD_TIME_W-1:0] m_stamp_time,

    // CORRECTED RECORDS
    input wire                     s_corr_valid,
    input wire [    `SKD_CH_W-1:0] s_corr_channel,
    input wire [  `SKD_CODE_W-1:0] s_corr_code,
    input wire                     s_corr_cal,
    input wire [`SKD_COARSE_W-1:0] s_corr_coarse,
    input wire [  `SKD_TIME_W-1:0] s_corr_time,
    input wire [  `SKD_FINE_W-1:0] s_corr_fine,
    input wire [   `SKD_LAT_W-1:0] s_corr_latency,
    input wire                     s_corr_uncal,
    input wire                     s_corr_gate,
    input wire                     s_corr_lat_range,

    // WATERMARK AND LOOPBACK GATE
    input wire [ `SKD_LAT_W-1:0] lat_max,
    input wire                   gate_active,
    input wire [`SKD_TIME_W-1:0] gate_end_time,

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

    // DELIVERY BOUND, {step generation, key}
    output wire [33:0] delivery_bound,

    output wire capture_drop,

    // HOST REGISTERS
    input  wire                       s_reg_req,
    input  wire                       s_reg_write,
    input  wire [`SKD_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`SKD_REG_DATA_W-1:0] s_reg_wdata,
    output wire                       s_reg_ack,
    output wire [`SKD_REG_DATA_W-1:0] s_reg_rdata,
    output wire                       s_reg_err
);

  localparam N_CH = N_IN + 2 + N_FIB;
  localparam CODE_DEPTH = 4;
  localparam GROUP_DEPTH = CODE_DEPTH * N_CH;
  localparam KEY_W = 32;
  localparam GEN_W = 2;
  localparam ORDER_W = GEN_W + KEY_W;
  localparam ENTRY_W = `SKD_CODE_W + 1;
  localparam LEVEL_W = $clog2(REORDER_DEPTH + 1);

  // RECORD PAYLOAD FIELDS
  localparam GENERATION_LSB = 0;
  localparam LAT_RANGE_LSB = GENERATION_LSB + GEN_W;
  localparam UNCAL_LSB = LAT_RANGE_LSB + 1;
  localparam LATENCY_LSB = UNCAL_LSB + 1;
  localparam FINE_LSB = LATENCY_LSB + `SKD_LAT_W;
  localparam TIME_LSB = FINE_LSB + `SKD_FINE_W;
  localparam COARSE_LSB = TIME_LSB + `SKD_TIME_W;
  localparam CAL_LSB = COARSE_LSB + `SKD_COARSE_W;
  localparam CODE_LSB = CAL_LSB + 1;
  localparam CHANNEL_LSB = CODE_LSB + `SKD_CODE_W;
  localparam PAYLOAD_W = CHANNEL_LSB + `SKD_CH_W;

  // CAPTURE
  wire [         N_CH-1:0] channel_enable;
  wire [         N_CH-1:0] drop;
  wire                     group_valid;
  wire                     group_ready;
  wire [`SKD_COARSE_W-1:0] group_coarse;
  wire [         N_CH-1:0] group_hits;
  wire [ N_CH*ENTRY_W-1:0] code_head;
  wire [         N_CH-1:0] code_pop;
  wire                     capture_busy;
  wire                     group_overflow;

  skd_tsc_capture #(
      .N_CH       (N_CH),
      .CODE_DEPTH (CODE_DEPTH),
      .GROUP_DEPTH(GROUP_DEPTH)
  ) u_capture (
      .clk           (clk),
      .rst           (rst),
      .tdc_valid     (tdc_valid),
      .tdc_code      (tdc_code),
      .coarse_count  (coarse_count),
      .armed         (channel_enable | cal_active),
      .cal_active    (cal_active),
      .m_group_valid (group_valid),
      .m_group_ready (group_ready),
      .m_group_coarse(group_coarse),
      .m_group_hits  (group_hits),
      .code_head     (code_head),
      .code_pop      (code_pop),
      .drop          (drop),
      .busy          (capture_busy),
      .group_overflow(group_overflow)
  );

  // STEP GENERATIONS
  wire [`SKD_COARSE_W-1:0] step_boundary;
  wire [        GEN_W-1:0] step_count;
  wire                     step_recent;
  wire [        GEN_W-1:0] tod_generation;

  skd_tsc_step #(
      .GEN_W(GEN_W)
  ) u_step (
      .clk           (clk),
      .rst           (rst),
      .time_step     (time_step),
      .coarse_count  (coarse_count),
      .boundary      (step_boundary),
      .generation    (step_count),
      .recent        (step_recent),
      .tod_generation(step_generation)
  );

  skd_tsc_generation #(
      .GEN_W(GEN_W)
  ) u_tod_generation (
      .coarse           (coarse_count),
      .boundary         (step_boundary),
      .generation       (step_count),
      .recent           (step_recent),
      .coarse_generation(tod_generation)
  );

  // MERGE AND STAMP
  wire                     emit_valid;
  wire [  `SKD_TIME_W-1:0] emit_time;
  wire [`SKD_COARSE_W-1:0] emit_coarse;
  wire [        GEN_W-1:0] emit_generation;
  wire                     merge_busy;

  skd_tsc_merge #(
      .N_CH(N_CH)
  ) u_merge (
      .clk            (clk),
      .rst            (rst),
      .s_group_valid  (group_valid),
      .s_group_ready  (group_ready),
      .s_group_coarse (group_coarse),
      .s_group_hits   (group_hits),
      .code_head      (code_head),
      .code_pop       (code_pop),
      .hist_rd_en     (hist_rd_en),
      .hist_rd_addr   (hist_rd_addr),
      .hist_rd_data   (hist_rd_data),
      .m_stamp_valid  (m_stamp_valid),
      .m_stamp_channel(m_stamp_channel),
      .m_stamp_code   (m_stamp_code),
      .m_stamp_cal    (m_stamp_cal),
      .m_stamp_coarse (m_stamp_coarse),
      .m_stamp_time   (m_stamp_time),
      .emit_valid     (emit_valid),
      .emit_time      (emit_time),
      .emit_coarse    (emit_coarse),
      .busy           (merge_busy)
  );

  skd_tsc_generation #(
      .GEN_W(GEN_W)
  ) u_emit_generation (
      .coarse           (emit_coarse),
      .boundary         (step_boundary),
      .generation       (step_count),
      .recent           (step_recent),
      .coarse_generation(emit_generation)
  );

  // ARRIVAL STAGE
  // Corrected records are taken in from the first cycle after the one that
  // follows reset, like every other input of the unit. The gate state is
  // registered with them so that the gate end and its key change together.
  reg                  settled_reg;
  reg                  arrive_reg;
  reg  [PAYLOAD_W-1:0] arrive_payload_reg;
  reg  [  ORDER_W-1:0] arrive_key_reg;
  reg                  arrive_gate_reg;
  reg                  gate_active_reg;
  reg  [  ORDER_W-1:0] gate_end_key_reg;
  reg  [    GEN_W-1:0] gate_generation_reg;
  wire [    KEY_W-1:0] corr_key;
  wire [    GEN_W-1:0] corr_generation;
  wire [    KEY_W-1:0] gate_end_key;
  wire [PAYLOAD_W-1:0] corr_payload;

  assign corr_payload[CHANNEL_LSB+:`SKD_CH_W]    = s_corr_channel;
  assign corr_payload[CODE_LSB+:`SKD_CODE_W]     = s_corr_code;
  assign corr_payload[CAL_LSB]                   = s_corr_cal;
  assign corr_payload[COARSE_LSB+:`SKD_COARSE_W] = s_corr_coarse;
  assign corr_payload[TIME_LSB+:`SKD_TIME_W]     = s_corr_time;
  assign corr_payload[FINE_LSB+:`SKD_FINE_W]     = s_corr_fine;
  assign corr_payload[LATENCY_LSB+:`SKD_LAT_W]   = s_corr_latency;
  assign corr_payload[UNCAL_LSB]                 = s_corr_uncal;
  assign corr_payload[LAT_RANGE_LSB]             = s_corr_lat_range;
  assign corr_payload[GENERATION_LSB+:GEN_W]     = corr_generation;

  skd_tsc_key u_corr_key (
      .time_value(s_corr_time),
      .key       (corr_key)
  );

  skd_tsc_generation #(
      .GEN_W(GEN_W)
  ) u_corr_generation (
      .coarse           (s_corr_coarse),
      .boundary         (step_boundary),
      .generation       (step_count),
      .recent           (step_recent),
      .coarse_generation(corr_generation)
  );

  skd_tsc_key u_gate_end_key (
      .time_value(gate_end_time),
      .key       (gate_end_key)
  );

  // The gate end is a time of the generation in force when the gate opened.
  always @(posedge clk) begin
    if (rst) begin
      settled_reg         <= 1'b0;
      arrive_reg          <= 1'b0;
      gate_active_reg     <= 1'b0;
      gate_generation_reg <= {GEN_W{1'b0}};
    end else begin
      settled_reg     <= 1'b1;
      arrive_reg      <= s_corr_valid & settled_reg;
      gate_active_reg <= gate_active & settled_reg;
      if (!gate_active_reg) begin
        gate_generation_reg <= tod_generation;
      end
    end
  end

  always @(posedge clk) begin
    arrive_payload_reg <= corr_payload;
    arrive_key_reg     <= {corr_generation, corr_key};
    arrive_gate_reg    <= s_corr_gate;
    gate_end_key_reg   <= {gate_generation_reg, gate_end_key};
  end

  // WATERMARK
  wire [ORDER_W-1:0] watermark;
  wire               flight_overflow;
  reg                place_reg;

  skd_tsc_watermark #(
      .FLIGHT_DEPTH(FLIGHT_DEPTH),
      .GEN_W       (GEN_W)
  ) u_watermark (
      .clk            (clk),
      .rst            (rst),
      .tod_time       (tod_time),
      .tod_generation (tod_generation),
      .lat_max        (lat_max),
      .emit_valid     (emit_valid),
      .emit_time      (emit_time),
      .emit_generation(emit_generation),
      .arrive         (place_reg),
      .upstream_busy  (capture_busy | merge_busy),
      .watermark      (watermark),
      .flight_overflow(flight_overflow)
  );

  // PLACE STAGE
  // A record behind the watermark takes the watermark as its key. It then
  // leaves at once, behind every record already due and in arrival order.
  reg [PAYLOAD_W-1:0] place_payload_reg;
  reg [ORDER_W-1:0] place_key_reg;
  reg place_gate_reg;
  reg place_gate_active_reg;
  reg [ORDER_W-1:0] place_gate_end_key_reg;
  reg late_reg;
  wire [KEY_W-1:0] arrive_lead = arrive_key_reg[KEY_W-1:0] - watermark[KEY_W-1:0];
  wire [GEN_W-1:0] arrive_gen_lead = arrive_key_reg[KEY_W+:GEN_W] - watermark[KEY_W+:GEN_W];
  wire                 arrive_behind = (arrive_gen_lead == {GEN_W{1'b0}}) ? arrive_lead[KEY_W-1]
                                                                          : arrive_gen_lead[GEN_W-1];
  wire arrive_late = arrive_reg & arrive_behind;

  always @(posedge clk) begin
    if (rst) begin
      place_reg             <= 1'b0;
      place_gate_active_reg <= 1'b0;
      late_reg              <= 1'b0;
    end else begin
      place_reg             <= arrive_reg;
      place_gate_active_reg <= gate_active_reg;
      late_reg              <= arrive_late;
    end
  end

  always @(posedge clk) begin
    place_payload_reg      <= arrive_payload_reg;
    place_key_reg          <= arrive_behind ? watermark : arrive_key_reg;
    place_gate_reg         <= arrive_gate_reg;
    place_gate_end_key_reg <= gate_end_key_reg;
  end

  // REORDER
  wire                 release_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  ORDER_W-1:0] release_key;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PAYLOAD_W-1:0] release_payload;
  wire                 release_sample;
  wire                 release_collide;
  wire                 decision_valid;
  wire [          1:0] decision_kind;
  wire [  LEVEL_W-1:0] reorder_level;
  wire                 reorder_overflow;
  wire                 stray;

  skd_tsc_buffer #(
      .DEPTH    (REORDER_DEPTH),
      .GEN_W    (GEN_W),
      .KEY_W    (KEY_W),
      .PAYLOAD_W(PAYLOAD_W)
  ) u_buffer (
      .clk           (clk),
      .rst           (rst),
      .s_valid       (place_reg),
      .s_key         (place_key_reg),
      .s_payload     (place_payload_reg),
      .s_gate        (place_gate_reg),
      .watermark     (watermark),
      .gate_active   (place_gate_active_reg),
      .gate_end_key  (place_gate_end_key_reg),
      .m_valid       (release_valid),
      .m_key         (release_key),
      .m_payload     (release_payload),
      .m_sample      (release_sample),
      .m_collide     (release_collide),
      .decision_valid(decision_valid),
      .decision_kind (decision_kind),
      .level         (reorder_level),
      .overflow      (reorder_overflow),
      .stray         (stray),
      .delivery_bound(delivery_bound)
  );

  // ROUTING
  wire             gnss_stream;
  wire [N_FIB-1:0] fiber_stream;
  wire             discard;

  skd_tsc_route #(
      .N_IN (N_IN),
      .N_FIB(N_FIB)
  ) u_route (
      .clk               (clk),
      .rst               (rst),
      .s_valid           (release_valid),
      .s_channel         (release_payload[CHANNEL_LSB+:`SKD_CH_W]),
      .s_code            (release_payload[CODE_LSB+:`SKD_CODE_W]),
      .s_cal             (release_payload[CAL_LSB]),
      .s_coarse          (release_payload[COARSE_LSB+:`SKD_COARSE_W]),
      .s_time            (release_payload[TIME_LSB+:`SKD_TIME_W]),
      .s_fine            (release_payload[FINE_LSB+:`SKD_FINE_W]),
      .s_latency         (release_payload[LATENCY_LSB+:`SKD_LAT_W]),
      .s_uncal           (release_payload[UNCAL_LSB]),
      .s_lat_range       (release_payload[LAT_RANGE_LSB]),
      .s_generation      (release_payload[GENERATION_LSB+:GEN_W]),
      .s_sample          (release_sample),
      .s_collide         (release_collide),
      .s_decision_valid  (decision_valid),
      .s_decision_kind   (decision_kind),
      .epoch_tick        (epoch_tick),
      .grid_time         (grid_time),
      .gnss_stream       (gnss_stream),
      .fiber_stream      (fiber_stream),
      .m_decision_valid  (m_decision_valid),
      .m_decision_kind   (m_decision_kind),
      .m_decision_channel(m_decision_channel),
      .m_decision_coarse (m_decision_coarse),
      .m_decision_fine   (m_decision_fine),
      .m_decision_time   (m_decision_time),
      .m_hit_valid       (m_hit_valid),
      .m_hit_channel     (m_hit_channel),
      .m_hit_code        (m_hit_code),
      .m_bedge_valid     (m_bedge_valid),
      .m_bedge_coarse    (m_bedge_coarse),
      .m_bedge_fine      (m_bedge_fine),
      .m_bedge_latency   (m_bedge_latency),
      .m_bedge_time      (m_bedge_time),
      .m_gnss_valid      (m_gnss_valid),
      .m_gnss_coarse     (m_gnss_coarse),
      .m_gnss_fine       (m_gnss_fine),
      .m_gnss_latency    (m_gnss_latency),
      .m_gnss_time       (m_gnss_time),
      .m_rec_valid       (m_rec_valid),
      .m_rec_time        (m_rec_time),
      .m_rec_channel     (m_rec_channel),
      .m_rec_flags       (m_rec_flags),
      .m_fib_valid       (m_fib_valid),
      .m_fib_port        (m_fib_port),
      .m_fib_time        (m_fib_time),
      .m_fib_generation  (m_fib_generation),
      .discard           (discard)
  );

  // REGISTERS AND COUNTERS
  wire decision_sample = m_decision_valid & (m_decision_kind == `SKD_LBK_SAMPLE);
  wire decision_collide = m_decision_valid & (m_decision_kind == `SKD_LBK_COLLIDE);
  wire decision_missing = m_decision_valid & (m_decision_kind == `SKD_LBK_MISSING);

  skd_tsc_regs #(
      .N_IN         (N_IN),
      .N_FIB        (N_FIB),
      .REORDER_DEPTH(REORDER_DEPTH),
      .CODE_DEPTH   (CODE_DEPTH)
  ) u_regs (
      .clk             (clk),
      .rst             (rst),
      .s_reg_req       (s_reg_req),
      .s_reg_write     (s_reg_write),
      .s_reg_addr      (s_reg_addr),
      .s_reg_wdata     (s_reg_wdata),
      .s_reg_ack       (s_reg_ack),
      .s_reg_rdata     (s_reg_rdata),
      .s_reg_err       (s_reg_err),
      .channel_enable  (channel_enable),
      .gnss_stream     (gnss_stream),
      .fiber_stream    (fiber_stream),
      .drop            (drop),
      .count_stream    (m_rec_valid),
      .count_hit       (m_hit_valid),
      .count_bedge     (m_bedge_valid),
      .count_gnss      (m_gnss_valid),
      .count_discard   (discard),
      .count_sample    (decision_sample),
      .count_collide   (decision_collide),
      .count_missing   (decision_missing),
      .reorder_level   (reorder_level),
      .reorder_overflow(reorder_overflow),
      .late            (late_reg),
      .stray           (stray),
      .flight_overflow (flight_overflow),
      .group_overflow  (group_overflow),
      .capture_drop    (capture_drop)
  );

endmodule
