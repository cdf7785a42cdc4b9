// Two-way fiber time transfer: one front end per port and the shared back end.
`include "skd_defines.vh"

module skd_twt #(
    parameter N_FIB = 4
) (
    input wire clk,
    input wire rst,

    // LINK MARKS
    input  wire [             N_FIB-1:0] mark_valid,
    input  wire [  `SKD_TAG_W*N_FIB-1:0] mark_tag,
    input  wire [  `SKD_GEN_W*N_FIB-1:0] mark_generation,
    input  wire [             N_FIB-1:0] mark_slewing,
    input  wire [ `SKD_TIME_W*N_FIB-1:0] mark_time,
    output wire [             N_FIB-1:0] link_enable,
    output wire [`SKD_PHASE_W*N_FIB-1:0] link_phase,

    // TIME OF DAY
    input wire [`SKD_TIME_W-1:0] tod_time,
    input wire [ `SKD_GEN_W-1:0] tod_generation,
    input wire                   tod_slewing,
    input wire                   epoch_tick,

    // RECEIVE MARKS
    input wire                       s_fib_valid,
    input wire [     `SKD_FIB_W-1:0] s_fib_port,
    input wire [    `SKD_TIME_W-1:0] s_fib_time,
    input wire [`SKD_STEP_GEN_W-1:0] s_fib_generation,
    input wire [   `SKD_BOUND_W-1:0] delivery_bound,
    input wire [`SKD_STEP_GEN_W-1:0] step_generation,

    // OUR READINGS
    input wire                   s_reading_valid,
    input wire [ `SKD_TAG_W-1:0] s_reading_tag,
    input wire [`SKD_DIFF_W-1:0] s_reading_value,
    input wire [ `SKD_GEN_W-1:0] s_reading_generation,
    input wire                   s_reading_usable,
    input wire [            1:0] gnss_mode,

    // BYTE STREAMS
    output wire [            N_FIB-1:0] m_fib_tx_valid,
    input  wire [            N_FIB-1:0] m_fib_tx_ready,
    output wire [`SKD_BYTE_W*N_FIB-1:0] m_fib_tx_data,
    output wire [            N_FIB-1:0] m_fib_tx_last,
    input  wire [            N_FIB-1:0] s_fib_rx_valid,
    input  wire [`SKD_BYTE_W*N_FIB-1:0] s_fib_rx_data,
    input  wire [            N_FIB-1:0] s_fib_rx_first,
    input  wire [            N_FIB-1:0] s_fib_rx_last,
    input  wire [            N_FIB-1:0] s_fib_rx_error,

    // INTERRUPT
    output wire fiber_event,

    // HOST REGISTERS
    input  wire                       s_reg_req,
    input  wire                       s_reg_write,
    input  wire [`SKD_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`SKD_REG_DATA_W-1:0] s_reg_wdata,
    output wire                       s_reg_ack,
    output wire [`SKD_REG_DATA_W-1:0] s_reg_rdata,
    output wire                       s_reg_err
);

  localparam TAG_W = `SKD_TAG_W;
  localparam GEN_W = `SKD_GEN_W;
  localparam TIME_W = `SKD_TIME_W;
  localparam DIFF_W = `SKD_DIFF_W;
  localparam [1:0] MODE_TRACK = 2'd0;
  localparam [1:0] MODE_HOLDOVER = 2'd2;

  // SETTINGS
  wire [             N_FIB-1:0] enable;
  wire [             N_FIB-1:0] cal_enable;
  wire [           5*N_FIB-1:0] k_setting;
  wire [`SKD_PHASE_W*N_FIB-1:0] phase_written;
  wire [          32*N_FIB-1:0] tx_delay;
  wire [          32*N_FIB-1:0] ratio;
  wire [          32*N_FIB-1:0] gnss_bias;
  wire [             N_FIB-1:0] a0_load;
  wire [          64*N_FIB-1:0] a0_load_value;
  wire [          16*N_FIB-1:0] win_before;
  wire [          16*N_FIB-1:0] win_after;
  wire [          32*N_FIB-1:0] rtt_gate;
  wire [          32*N_FIB-1:0] cal_gate;
  wire [           8*N_FIB-1:0] link_timeout;

  // Registered handshakes and pulses are held low while rst is high.
  wire                          reg_ack;
  wire                          fiber_pulse;

  assign s_reg_ack   = reg_ack & ~rst;
  assign fiber_event = fiber_pulse & ~rst;
  assign link_enable = enable & {N_FIB{~rst}};
  assign link_phase  = phase_written;

  // PORT STATE AND RESULTS
  wire [N_FIB-1:0] link_up;
  wire [N_FIB-1:0] calibrated;
  wire [N_FIB-1:0] sum_phase;
  wire [8*N_FIB-1:0] sum_count;
  wire [16*N_FIB-1:0] last_mark_tag;
  wire [64*N_FIB-1:0] a0;
  wire [16*N_FIB-1:0] result_tag;
  wire [3*N_FIB-1:0] result_flags;
  wire [64*N_FIB-1:0] result_theta;
  wire [64*N_FIB-1:0] result_d_ms;
  wire [64*N_FIB-1:0] result_rtt;
  wire [64*N_FIB-1:0] result_asymmetry;
  wire [18*N_FIB-1:0] count_events;
  wire [3*N_FIB-1:0] mark_unpaired;
  wire [4*N_FIB-1:0] irq_events;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [N_FIB-1:0] part_overflow;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  // DECISIONS TO THE ENGINE
  wire [N_FIB-1:0] exchange_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [N_FIB-1:0] exchange_ready;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TAG_W*N_FIB-1:0] exchange_tag;
  wire [TIME_W*N_FIB-1:0] exchange_t1;
  wire [TIME_W*N_FIB-1:0] exchange_t2;
  wire [TIME_W*N_FIB-1:0] exchange_t3;
  wire [TIME_W*N_FIB-1:0] exchange_t4;
  wire [GEN_W*N_FIB-1:0] exchange_generation;
  wire [GEN_W*N_FIB-1:0] exchange_station_generation;

  // SAMPLES TO THE ENGINE
  wire [N_FIB-1:0] sample_valid;
  wire [N_FIB-1:0] sample_ready;
  wire [DIFF_W*N_FIB-1:0] sample_exchange;
  wire [DIFF_W*N_FIB-1:0] sample_station;
  wire [DIFF_W*N_FIB-1:0] sample_ours;
  wire [32*N_FIB-1:0] sample_bias;

  // ENGINE RESULTS
  wire result_valid;
  wire [`SKD_FIB_W-1:0] result_port;
  wire [TAG_W-1:0] engine_tag;
  wire [GEN_W-1:0] engine_generation;
  wire [GEN_W-1:0] engine_station_generation;
  wire [DIFF_W-1:0] engine_theta;
  wire [DIFF_W-1:0] engine_d_ms;
  wire [DIFF_W-1:0] engine_rtt;
  wire [DIFF_W-1:0] engine_asymmetry;
  wire [DIFF_W-1:0] engine_x;
  wire engine_saturated;
  wire engine_calibrated;
  wire [DIFF_W-1:0] check_rtt;
  wire sample_result_valid;
  wire [`SKD_FIB_W-1:0] sample_result_port;
  wire [DIFF_W-1:0] sample_result_value;
  wire sample_result_out_of_range;

  wire [7:0] status_common = {6'd0, gnss_mode == MODE_HOLDOVER, gnss_mode == MODE_TRACK};

  genvar p;
  generate
    for (p = 0; p < N_FIB; p = p + 1) begin : g_port
      localparam [`SKD_FIB_W-1:0] PORT = p;

      // FRONT END
      wire              decision_valid;
      wire              decision_exchange;
      wire [      15:0] decision_tag;
      wire [TIME_W-1:0] decision_t1;
      wire [TIME_W-1:0] decision_t2;
      wire [TIME_W-1:0] decision_t3;
      wire [TIME_W-1:0] decision_t4;
      wire [       7:0] decision_generation;
      wire [       7:0] decision_station_generation;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [       7:0] decision_station_status;  // bit 0 alone, GNSS usable
      wire [      15:0] decision_reading_tag;
      wire [       7:0] decision_reading_flags;  // bit 0 alone, reading valid
      /* verilator lint_on UNUSEDSIGNAL */
      wire [       7:0] decision_reading_generation;
      wire [      63:0] decision_reading_value;
      wire [       2:0] flags;
      wire [       7:0] status = status_common | {4'd0, link_up[p], calibrated[p], 2'd0};

      skd_twt_port u_port (
          .clk                          (clk),
          .rst                          (rst),
          .enable                       (enable[p]),
          .win_before                   (win_before[16*p+:16]),
          .win_after                    (win_after[16*p+:16]),
          .tx_delay                     (tx_delay[32*p+:32]),
          .mark_valid                   (mark_valid[p]),
          .mark_tag                     (mark_tag[TAG_W*p+:TAG_W]),
          .mark_generation              (mark_generation[GEN_W*p+:GEN_W]),
          .mark_slewing                 (mark_slewing[p]),
          .mark_time                    (mark_time[TIME_W*p+:TIME_W]),
          .tod_time                     (tod_time),
          .tod_generation               (tod_generation),
          .tod_slewing                  (tod_slewing),
          .epoch_tick                   (epoch_tick),
          .step_generation              (step_generation),
          .delivery_bound               (delivery_bound),
          .s_mark_valid                 (s_fib_valid && (s_fib_port == PORT)),
          .s_mark_time                  (s_fib_time),
          .s_mark_generation            (s_fib_generation),
          .m_tx_valid                   (m_fib_tx_valid[p]),
          .m_tx_data                    (m_fib_tx_data[8*p+:8]),
          .m_tx_last                    (m_fib_tx_last[p]),
          .m_tx_ready                   (m_fib_tx_ready[p]),
          .s_rx_valid                   (s_fib_rx_valid[p]),
          .s_rx_data                    (s_fib_rx_data[8*p+:8]),
          .s_rx_first                   (s_fib_rx_first[p]),
          .s_rx_last                    (s_fib_rx_last[p]),
          .s_rx_error                   (s_fib_rx_error[p]),
          .status                       (status),
          .result_tag                   (result_tag[16*p+:16]),
          .result_flags                 ({5'd0, result_flags[3*p+:3]}),
          .result_theta                 (result_theta[64*p+:64]),
          .result_d_ms                  (result_d_ms[64*p+:64]),
          .m_decision_valid             (decision_valid),
          .m_decision_exchange          (decision_exchange),
          .m_decision_tag               (decision_tag),
          .m_decision_t1                (decision_t1),
          .m_decision_t2                (decision_t2),
          .m_decision_t3                (decision_t3),
          .m_decision_t4                (decision_t4),
          .m_decision_generation        (decision_generation),
          .m_decision_station_generation(decision_station_generation),
          .m_decision_station_status    (decision_station_status),
          .m_decision_reading_tag       (decision_reading_tag),
          .m_decision_reading_flags     (decision_reading_flags),
          .m_decision_reading_generation(decision_reading_generation),
          .m_decision_reading_value     (decision_reading_value),
          .event_tx_frame               (count_events[18*p+0]),
          .event_tx_skip                (count_events[18*p+1]),
          .event_rx_frame               (count_events[18*p+2]),
          .event_rx_crc                 (count_events[18*p+3]),
          .event_rx_length              (count_events[18*p+4]),
          .event_rx_type                (count_events[18*p+5]),
          .event_rx_phy                 (count_events[18*p+6]),
          .event_rx_restart             (count_events[18*p+7]),
          .event_queue_full             (count_events[18*p+8]),
          .event_stale                  (count_events[18*p+9]),
          .event_duplicate              (count_events[18*p+10]),
          .event_no_mark                (count_events[18*p+11]),
          .event_multi_mark             (count_events[18*p+12]),
          .event_stepped                (count_events[18*p+13]),
          .event_mark_unpaired          (mark_unpaired[3*p+:3]),
          .last_mark_tag                (last_mark_tag[16*p+:16])
      );

      assign exchange_valid[p] = decision_valid & decision_exchange & enable[p];
      assign exchange_tag[TAG_W*p+:TAG_W] = decision_tag;
      assign exchange_t1[TIME_W*p+:TIME_W] = decision_t1;
      assign exchange_t2[TIME_W*p+:TIME_W] = decision_t2;
      assign exchange_t3[TIME_W*p+:TIME_W] = decision_t3;
      assign exchange_t4[TIME_W*p+:TIME_W] = decision_t4;
      assign exchange_generation[GEN_W*p+:GEN_W] = decision_generation;
      assign exchange_station_generation[GEN_W*p+:GEN_W] = decision_station_generation;

      // LINK AND LAST RESULT
      wire part_valid;
      wire [TAG_W-1:0] part_tag;
      wire [DIFF_W-1:0] part_x;
      wire [GEN_W-1:0] part_generation;
      wire [GEN_W-1:0] part_station_generation;
      wire link_up_event;
      wire link_down_event;
      wire cal_done_event;
      wire cal_restart_event;

      skd_twt_link u_link (
          .clk                        (clk),
          .rst                        (rst),
          .enable                     (enable[p]),
          .epoch_tick                 (epoch_tick),
          .rtt_gate                   (rtt_gate[32*p+:32]),
          .link_timeout               (link_timeout[8*p+:8]),
          .s_check_rtt                (check_rtt),
          .s_result_valid             (result_valid && (result_port == PORT)),
          .s_result_tag               (engine_tag),
          .s_result_generation        (engine_generation),
          .s_result_station_generation(engine_station_generation),
          .s_result_theta             (engine_theta),
          .s_result_d_ms              (engine_d_ms),
          .s_result_rtt               (engine_rtt),
          .s_result_asymmetry         (engine_asymmetry),
          .s_result_x                 (engine_x),
          .s_result_saturated         (engine_saturated),
          .s_result_calibrated        (engine_calibrated),
          .link_up                    (link_up[p]),
          .result_tag                 (result_tag[16*p+:16]),
          .result_flags               (flags),
          .result_theta               (result_theta[64*p+:64]),
          .result_d_ms                (result_d_ms[64*p+:64]),
          .result_rtt                 (result_rtt[64*p+:64]),
          .result_asymmetry           (result_asymmetry[64*p+:64]),
          .m_part_valid               (part_valid),
          .m_part_tag                 (part_tag),
          .m_part_x                   (part_x),
          .m_part_generation          (part_generation),
          .m_part_station_generation  (part_station_generation),
          .accepted_event             (count_events[18*p+15]),
          .outlier_event              (count_events[18*p+14]),
          .up_event                   (link_up_event),
          .down_event                 (link_down_event)
      );

      assign result_flags[3*p+:3] = flags;

      // CALIBRATION
      skd_twt_cal u_cal (
          .clk                          (clk),
          .rst                          (rst),
          .enable                       (enable[p]),
          .cal_enable                   (cal_enable[p]),
          .k_setting                    (k_setting[5*p+:5]),
          .cal_gate                     (cal_gate[32*p+:32]),
          .gnss_bias                    (gnss_bias[32*p+:32]),
          .a0_load                      (a0_load[p]),
          .a0_load_value                (a0_load_value[64*p+:64]),
          .s_exchange_valid             (part_valid),
          .s_exchange_tag               (part_tag),
          .s_exchange_x                 (part_x),
          .s_exchange_generation        (part_generation),
          .s_exchange_station_generation(part_station_generation),
          .s_station_valid              (decision_valid & decision_reading_flags[0]),
          .s_station_tag                (decision_reading_tag),
          .s_station_value              (decision_reading_value),
          .s_station_generation         (decision_reading_generation),
          .s_station_usable             (decision_station_status[0]),
          .s_reading_valid              (s_reading_valid),
          .s_reading_tag                (s_reading_tag),
          .s_reading_value              (s_reading_value),
          .s_reading_generation         (s_reading_generation),
          .s_reading_usable             (s_reading_usable),
          .m_sample_valid               (sample_valid[p]),
          .m_sample_ready               (sample_ready[p]),
          .m_sample_exchange            (sample_exchange[DIFF_W*p+:DIFF_W]),
          .m_sample_station             (sample_station[DIFF_W*p+:DIFF_W]),
          .m_sample_ours                (sample_ours[DIFF_W*p+:DIFF_W]),
          .m_sample_bias                (sample_bias[32*p+:32]),
          .s_sample_valid               (sample_result_valid && (sample_result_port == PORT)),
          .s_sample_value               (sample_result_value),
          .s_sample_out_of_range        (sample_result_out_of_range),
          .a0                           (a0[64*p+:64]),
          .calibrated                   (calibrated[p]),
          .sum_phase                    (sum_phase[p]),
          .sum_count                    (sum_count[8*p+:8]),
          .part_overflow                (part_overflow[p]),
          .sample_event                 (count_events[18*p+16]),
          .reject_event                 (count_events[18*p+17]),
          .done_event                   (cal_done_event),
          .restart_event                (cal_restart_event)
      );

      assign irq_events[4*p+:4] = {
        cal_restart_event, cal_done_event, link_down_event, link_up_event
      };
    end
  endgenerate

  // ENGINE
  skd_twt_engine #(
      .N_FIB(N_FIB)
  ) u_engine (
      .clk                          (clk),
      .rst                          (rst),
      .s_exchange_valid             (exchange_valid),
      .s_exchange_tag               (exchange_tag),
      .s_exchange_t1                (exchange_t1),
      .s_exchange_t2                (exchange_t2),
      .s_exchange_t3                (exchange_t3),
      .s_exchange_t4                (exchange_t4),
      .s_exchange_generation        (exchange_generation),
      .s_exchange_station_generation(exchange_station_generation),
      .s_exchange_ratio             (ratio),
      .s_exchange_a0                (a0),
      .s_exchange_calibrated        (calibrated),
      .s_exchange_ready             (exchange_ready),
      .s_sample_valid               (sample_valid),
      .s_sample_ready               (sample_ready),
      .s_sample_exchange            (sample_exchange),
      .s_sample_station             (sample_station),
      .s_sample_ours                (sample_ours),
      .s_sample_bias                (sample_bias),
      .m_check_rtt                  (check_rtt),
      .m_exchange_valid             (result_valid),
      .m_exchange_port              (result_port),
      .m_exchange_tag               (engine_tag),
      .m_exchange_generation        (engine_generation),
      .m_exchange_station_generation(engine_station_generation),
      .m_exchange_theta             (engine_theta),
      .m_exchange_d_ms              (engine_d_ms),
      .m_exchange_rtt               (engine_rtt),
      .m_exchange_asymmetry         (engine_asymmetry),
      .m_exchange_x                 (engine_x),
      .m_exchange_saturated         (engine_saturated),
      .m_exchange_calibrated        (engine_calibrated),
      .m_sample_valid               (sample_result_valid),
      .m_sample_port                (sample_result_port),
      .m_sample_value               (sample_result_value),
      .m_sample_out_of_range        (sample_result_out_of_range)
  );

  // REGISTERS
  skd_twt_regs #(
      .N_FIB(N_FIB)
  ) u_regs (
      .clk             (clk),
      .rst             (rst),
      .epoch_tick      (epoch_tick),
      .s_reg_req       (s_reg_req),
      .s_reg_write     (s_reg_write),
      .s_reg_addr      (s_reg_addr),
      .s_reg_wdata     (s_reg_wdata),
      .s_reg_ack       (reg_ack),
      .s_reg_rdata     (s_reg_rdata),
      .s_reg_err       (s_reg_err),
      .enable          (enable),
      .cal_enable      (cal_enable),
      .k_setting       (k_setting),
      .phase_written   (phase_written),
      .tx_delay        (tx_delay),
      .ratio           (ratio),
      .gnss_bias       (gnss_bias),
      .a0_load         (a0_load),
      .a0_load_value   (a0_load_value),
      .win_before      (win_before),
      .win_after       (win_after),
      .rtt_gate        (rtt_gate),
      .cal_gate        (cal_gate),
      .link_timeout    (link_timeout),
      .link_up         (link_up),
      .calibrated      (calibrated),
      .sum_phase       (sum_phase),
      .sum_count       (sum_count),
      .last_mark_tag   (last_mark_tag),
      .a0              (a0),
      .result_tag      (result_tag),
      .result_flags    (result_flags),
      .result_theta    (result_theta),
      .result_d_ms     (result_d_ms),
      .result_rtt      (result_rtt),
      .result_asymmetry(result_asymmetry),
      .count_events    (count_events),
      .mark_unpaired   (mark_unpaired),
      .irq_events      (irq_events),
      .fiber_event     (fiber_pulse)
  );

endmodule
