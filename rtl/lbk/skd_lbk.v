// Loopback calibration and latency correction of the timestamp path.
`include "skd_defines.vh"

module skd_lbk #(
    parameter N_IN  = 16,
    parameter N_FIB = 4
) (
    input wire clk,
    input wire rst,

    // FINE-TIMED RECORDS
    input wire                     s_fine_valid,
    input wire [    `SKD_CH_W-1:0] s_fine_channel,
    input wire [  `SKD_CODE_W-1:0] s_fine_code,
    input wire                     s_fine_cal,
    input wire [`SKD_COARSE_W-1:0] s_fine_coarse,
    input wire [  `SKD_TIME_W-1:0] s_fine_time,
    input wire [  `SKD_FINE_W-1:0] s_fine_fine,
    input wire                     s_fine_uncal,

    // CORRECTED RECORDS
    output wire                     m_corr_valid,
    output wire [    `SKD_CH_W-1:0] m_corr_channel,
    output wire [  `SKD_CODE_W-1:0] m_corr_code,
    output wire                     m_corr_cal,
    output wire [`SKD_COARSE_W-1:0] m_corr_coarse,
    output wire [  `SKD_TIME_W-1:0] m_corr_time,
    output wire [  `SKD_FINE_W-1:0] m_corr_fine,
    output wire [   `SKD_LAT_W-1:0] m_corr_latency,
    output wire                     m_corr_uncal,
    output wire                     m_corr_gate,
    output wire                     m_corr_lat_range,

    // WATERMARK INPUTS OF THE REORDER BUFFER
    output wire [ `SKD_LAT_W-1:0] lat_max,
    output wire                   gate_active,
    output wire [`SKD_TIME_W-1:0] gate_end_time,

    // LOOPBACK DECISION
    input wire                     s_decision_valid,
    input wire [              1:0] s_decision_kind,
    input wire [    `SKD_CH_W-1:0] s_decision_channel,
    input wire [`SKD_COARSE_W-1:0] s_decision_coarse,
    input wire [  `SKD_FINE_W-1:0] s_decision_fine,
    input wire [  `SKD_TIME_W-1:0] s_decision_time,

    // OSCILLATOR B EPOCH RECORD
    input wire                     s_bedge_valid,
    input wire [`SKD_COARSE_W-1:0] s_bedge_coarse,
    input wire [  `SKD_FINE_W-1:0] s_bedge_fine,
    input wire [   `SKD_LAT_W-1:0] s_bedge_latency,

    // TIME BASE AND CALIBRATION STATE
    input wire [`SKD_COARSE_W-1:0] coarse_count,
    input wire [  `SKD_TIME_W-1:0] tod_time,
    input wire                     epoch_tick,
    input wire [             19:0] interval_us,
    input wire [   N_IN+N_FIB+1:0] cal_active,

    // LOOPBACK OUTPUT
    output wire                   lbk_pulse,
    output wire [`SKD_CODE_W-1:0] lbk_fine,
    output wire [ N_IN+N_FIB+1:0] lbk_sel,
    output wire                   lbk_fault,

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
  localparam CH_B = N_IN + 1;
  localparam LAT_W = `SKD_LAT_W;

  // RESET HOLD
  // Inputs are ignored while rst is high and in the cycle after it falls.
  reg  reset_hold_reg;
  wire accept;

  always @(posedge clk) begin
    reset_hold_reg <= rst;
  end

  assign accept = !rst && !reset_hold_reg;

  // UNUSED INPUTS
  // The measurement is taken from the decision's coarse count and fine time,
  // and the B slot from B's coarse count and fine time, so these fields are
  // not needed here.
  wire unused_inputs;

  assign unused_inputs = ^{s_decision_channel, s_decision_time, s_bedge_latency, interval_us};

  // REGISTERS
  wire [      N_CH-1:0] enable_next;
  wire [           3:0] gain_alpha_shift;
  wire [           3:0] gain_beta_shift;
  wire [          19:0] gate_half;
  wire [          15:0] guard;
  wire [N_CH*LAT_W-1:0] path_flat;
  wire [   N_CH*32-1:0] window_start_flat;
  wire [   N_CH*32-1:0] window_length_flat;
  wire                  load_valid;
  wire [ `SKD_CH_W-1:0] load_channel;
  wire [     LAT_W-1:0] load_value;
  wire [   N_CH*32-1:0] estimate_flat;
  wire [   N_CH*32-1:0] drift_flat;
  wire [N_CH*LAT_W-1:0] lat_use_flat;
  wire [      N_CH-1:0] lat_range_flat;
  wire [N_CH*LAT_W-1:0] lat_announce_flat;
  wire                  gate_valid;
  wire                  open;
  wire [ `SKD_CH_W-1:0] open_channel;
  wire                  count_sample;
  wire                  count_collide;
  wire                  count_missing;
  wire [           5:0] count_skip;
  wire                  ack;

  skd_lbk_regs #(
      .N_CH(N_CH)
  ) u_regs (
      .clk               (clk),
      .rst               (rst),
      .accept            (accept),
      .epoch_tick        (epoch_tick),
      .s_reg_req         (s_reg_req),
      .s_reg_write       (s_reg_write),
      .s_reg_addr        (s_reg_addr),
      .s_reg_wdata       (s_reg_wdata),
      .s_reg_ack         (ack),
      .s_reg_rdata       (s_reg_rdata),
      .s_reg_err         (s_reg_err),
      .enable_next       (enable_next),
      .gain_alpha_shift  (gain_alpha_shift),
      .gain_beta_shift   (gain_beta_shift),
      .gate_half         (gate_half),
      .guard             (guard),
      .path_flat         (path_flat),
      .window_start_flat (window_start_flat),
      .window_length_flat(window_length_flat),
      .load_valid        (load_valid),
      .load_channel      (load_channel),
      .load_value        (load_value),
      .estimate_flat     (estimate_flat),
      .drift_flat        (drift_flat),
      .lat_use_flat      (lat_use_flat),
      .lat_range_flat    (lat_range_flat),
      .lat_max           (lat_max),
      .gate_active       (gate_valid),
      .open              (open),
      .open_channel      (open_channel),
      .count_sample      (count_sample),
      .count_collide     (count_collide),
      .count_missing     (count_missing),
      .count_skip        (count_skip)
  );

  assign s_reg_ack = ack && !rst;

  // TRACKER
  wire                 sample_valid;
  wire [`SKD_CH_W-1:0] sample_channel;
  wire [         31:0] sample_value;
  wire [     N_CH-1:0] coast_set;
  wire                 lat_write;
  wire [    LAT_W-1:0] lat_write_value;

  skd_lbk_track #(
      .N_CH(N_CH)
  ) u_track (
      .clk              (clk),
      .rst              (rst),
      .gain_alpha_shift (gain_alpha_shift),
      .gain_beta_shift  (gain_beta_shift),
      .load_valid       (load_valid),
      .load_channel     (load_channel),
      .load_value       (load_value),
      .sample_valid     (sample_valid),
      .sample_channel   (sample_channel),
      .sample_value     (sample_value),
      .coast_set        (coast_set),
      .estimate_flat    (estimate_flat),
      .drift_flat       (drift_flat),
      .lat_use_flat     (lat_use_flat),
      .lat_range_flat   (lat_range_flat),
      .lat_announce_flat(lat_announce_flat),
      .lat_write        (lat_write),
      .lat_write_value  (lat_write_value)
  );

  // RECORD PATH
  wire                   corr_valid;
  wire                   corr_gate;
  wire                   corr_cal;
  wire [  `SKD_CH_W-1:0] corr_channel;
  wire [`SKD_TIME_W-1:0] gate_low;
  wire [`SKD_TIME_W-1:0] gate_high;

  skd_lbk_corr #(
      .N_CH(N_CH)
  ) u_corr (
      .clk              (clk),
      .rst              (rst),
      .accept           (accept),
      .s_fine_valid     (s_fine_valid),
      .s_fine_channel   (s_fine_channel),
      .s_fine_code      (s_fine_code),
      .s_fine_cal       (s_fine_cal),
      .s_fine_coarse    (s_fine_coarse),
      .s_fine_time      (s_fine_time),
      .s_fine_fine      (s_fine_fine),
      .s_fine_uncal     (s_fine_uncal),
      .m_corr_valid     (corr_valid),
      .m_corr_channel   (corr_channel),
      .m_corr_code      (m_corr_code),
      .m_corr_cal       (corr_cal),
      .m_corr_coarse    (m_corr_coarse),
      .m_corr_time      (m_corr_time),
      .m_corr_fine      (m_corr_fine),
      .m_corr_latency   (m_corr_latency),
      .m_corr_uncal     (m_corr_uncal),
      .m_corr_gate      (corr_gate),
      .m_corr_lat_range (m_corr_lat_range),
      .lat_use_flat     (lat_use_flat),
      .lat_range_flat   (lat_range_flat),
      .lat_announce_flat(lat_announce_flat),
      .lat_write        (lat_write),
      .lat_write_value  (lat_write_value),
      .lat_max          (lat_max),
      .gate_valid       (gate_valid),
      .gate_channel     (open_channel),
      .gate_low         (gate_low),
      .gate_high        (gate_high)
  );

  assign m_corr_valid   = corr_valid && !rst;
  assign m_corr_gate    = corr_gate && !rst;
  assign m_corr_cal     = corr_cal;
  assign m_corr_channel = corr_channel;

  // SCHEDULE, GATE AND DECISION
  wire                   pulse;
  wire [`SKD_CODE_W-1:0] pulse_fine;
  wire [       N_CH-1:0] pulse_select;
  wire                   fault;
  wire                   live_valid;

  assign live_valid = corr_valid && !corr_gate && !corr_cal;

  skd_lbk_sched #(
      .N_IN (N_IN),
      .N_FIB(N_FIB),
      .N_CH (N_CH)
  ) u_sched (
      .clk               (clk),
      .rst               (rst),
      .accept            (accept),
      .epoch_tick        (epoch_tick),
      .coarse_count      (coarse_count),
      .tod_time          (tod_time),
      .cal_active        (cal_active),
      .enable_next       (enable_next),
      .path_flat         (path_flat),
      .window_start_flat (window_start_flat),
      .window_length_flat(window_length_flat),
      .guard             (guard),
      .gate_half         (gate_half),
      .b_latency         (lat_use_flat[CH_B*LAT_W+:LAT_W]),
      .bedge_valid       (s_bedge_valid),
      .bedge_coarse      (s_bedge_coarse),
      .bedge_fine        (s_bedge_fine),
      .live_valid        (live_valid),
      .live_channel      (corr_channel),
      .decision_valid    (s_decision_valid),
      .decision_kind     (s_decision_kind),
      .decision_coarse   (s_decision_coarse),
      .decision_fine     (s_decision_fine),
      .pulse             (pulse),
      .pulse_fine        (pulse_fine),
      .pulse_select      (pulse_select),
      .gate_valid        (gate_valid),
      .open_channel      (open_channel),
      .open              (open),
      .gate_low          (gate_low),
      .gate_high         (gate_high),
      .sample_valid      (sample_valid),
      .sample_channel    (sample_channel),
      .sample_value      (sample_value),
      .coast_set         (coast_set),
      .count_sample      (count_sample),
      .count_collide     (count_collide),
      .count_missing     (count_missing),
      .count_skip        (count_skip),
      .fault             (fault)
  );

  assign lbk_pulse     = pulse;
  assign lbk_fine      = pulse_fine;
  assign lbk_sel       = pulse_select;
  assign lbk_fault     = fault && !rst;
  assign gate_active   = gate_valid;
  assign gate_end_time = gate_high;

endmodule
