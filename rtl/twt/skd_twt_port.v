// Protocol front end of one fiber port.
`include "skd_defines.vh"

module skd_twt_port (
    input wire clk,
    input wire rst,

    // SETTINGS
    input wire        enable,
    input wire [15:0] win_before,
    input wire [15:0] win_after,
    input wire [31:0] tx_delay,

    // LINK MARKS
    input wire                   mark_valid,
    input wire [ `SKD_TAG_W-1:0] mark_tag,
    input wire [ `SKD_GEN_W-1:0] mark_generation,
    input wire                   mark_slewing,
    input wire [`SKD_TIME_W-1:0] mark_time,

    // TIME OF DAY AND DELIVERY BOUND
    input wire [    `SKD_TIME_W-1:0] tod_time,
    input wire [     `SKD_GEN_W-1:0] tod_generation,
    input wire                       tod_slewing,
    input wire                       epoch_tick,
    input wire [`SKD_STEP_GEN_W-1:0] step_generation,
    input wire [   `SKD_BOUND_W-1:0] delivery_bound,

    // RECEIVE MARKS
    input wire                       s_mark_valid,
    input wire [    `SKD_TIME_W-1:0] s_mark_time,
    input wire [`SKD_STEP_GEN_W-1:0] s_mark_generation,

    // TRANSMIT BYTE STREAM
    output wire                   m_tx_valid,
    output wire [`SKD_BYTE_W-1:0] m_tx_data,
    output wire                   m_tx_last,
    input  wire                   m_tx_ready,

    // RECEIVE BYTE STREAM
    input wire                   s_rx_valid,
    input wire [`SKD_BYTE_W-1:0] s_rx_data,
    input wire                   s_rx_first,
    input wire                   s_rx_last,
    input wire                   s_rx_error,

    // MASTER FRAME CONTENTS
    input wire [`SKD_BYTE_W-1:0] status,
    input wire [ `SKD_TAG_W-1:0] result_tag,
    input wire [`SKD_BYTE_W-1:0] result_flags,
    input wire [`SKD_DIFF_W-1:0] result_theta,
    input wire [`SKD_DIFF_W-1:0] result_d_ms,

    // DECISIONS
    output wire                   m_decision_valid,
    output wire                   m_decision_exchange,
    output wire [ `SKD_TAG_W-1:0] m_decision_tag,
    output wire [`SKD_TIME_W-1:0] m_decision_t1,
    output wire [`SKD_TIME_W-1:0] m_decision_t2,
    output wire [`SKD_TIME_W-1:0] m_decision_t3,
    output wire [`SKD_TIME_W-1:0] m_decision_t4,
    output wire [ `SKD_GEN_W-1:0] m_decision_generation,
    output wire [ `SKD_GEN_W-1:0] m_decision_station_generation,
    output wire [`SKD_BYTE_W-1:0] m_decision_station_status,
    output wire [ `SKD_TAG_W-1:0] m_decision_reading_tag,
    output wire [`SKD_BYTE_W-1:0] m_decision_reading_flags,
    output wire [ `SKD_GEN_W-1:0] m_decision_reading_generation,
    output wire [`SKD_DIFF_W-1:0] m_decision_reading_value,

    // COUNTED EVENTS
    output wire       event_tx_frame,
    output wire       event_tx_skip,
    output wire       event_rx_frame,
    output wire       event_rx_crc,
    output wire       event_rx_length,
    output wire       event_rx_type,
    output wire       event_rx_phy,
    output wire       event_rx_restart,
    output wire       event_queue_full,
    output wire       event_stale,
    output wire       event_duplicate,
    output wire       event_no_mark,
    output wire       event_multi_mark,
    output wire       event_stepped,
    output wire [2:0] event_mark_unpaired,

    output wire [`SKD_TAG_W-1:0] last_mark_tag
);

  // MASTER SIDE
  wire table_write;
  wire [`SKD_TAG_W-1:0] table_tag;
  wire [`SKD_TIME_W-1:0] table_t1;
  wire [`SKD_GEN_W-1:0] table_generation;
  wire table_slewing;
  wire table_skip;
  wire [3:0] table_skip_index;

  skd_twt_tx u_tx (
      .clk             (clk),
      .rst             (rst),
      .enable          (enable),
      .mark_valid      (mark_valid),
      .mark_tag        (mark_tag),
      .mark_generation (mark_generation),
      .mark_slewing    (mark_slewing),
      .mark_time       (mark_time),
      .tx_delay        (tx_delay),
      .status          (status),
      .result_tag      (result_tag),
      .result_flags    (result_flags),
      .result_theta    (result_theta),
      .result_d_ms     (result_d_ms),
      .m_tx_valid      (m_tx_valid),
      .m_tx_ready      (m_tx_ready),
      .m_tx_data       (m_tx_data),
      .m_tx_last       (m_tx_last),
      .table_write     (table_write),
      .table_tag       (table_tag),
      .table_t1        (table_t1),
      .table_generation(table_generation),
      .table_slewing   (table_slewing),
      .table_skip      (table_skip),
      .table_skip_index(table_skip_index),
      .event_tx_frame  (event_tx_frame),
      .event_tx_skip   (event_tx_skip),
      .last_mark_tag   (last_mark_tag)
  );

  // REPLY PARSER
  wire check_valid;
  wire fail_phy;
  wire fail_length;
  wire fail_type;
  wire fail_crc;
  wire [`SKD_BYTE_W-1:0] reply_status;
  wire [`SKD_TAG_W-1:0] reply_tag;
  wire [`SKD_TIME_W-1:0] reply_t2;
  wire [`SKD_TIME_W-1:0] reply_t3;
  wire [`SKD_GEN_W-1:0] reply_generation;
  wire [`SKD_TAG_W-1:0] reply_reading_tag;
  wire [`SKD_BYTE_W-1:0] reply_reading_flags;
  wire [`SKD_GEN_W-1:0] reply_reading_generation;
  wire [`SKD_DIFF_W-1:0] reply_reading_value;
  wire [`SKD_STEP_GEN_W-1:0] reply_sof_generation;
  wire [`SKD_TIME_W-1:0] window_start;
  wire [`SKD_TIME_W-1:0] window_end;
  wire [`SKD_TIME_W-1:0] window_far;
  wire [31:0] window_end_key;
  wire restart;
  wire restart_phy;

  skd_twt_rx u_rx (
      .clk                     (clk),
      .rst                     (rst),
      .enable                  (enable),
      .tod_time                (tod_time),
      .step_generation         (step_generation),
      .win_before              (win_before),
      .win_after               (win_after),
      .s_rx_valid              (s_rx_valid),
      .s_rx_data               (s_rx_data),
      .s_rx_first              (s_rx_first),
      .s_rx_last               (s_rx_last),
      .s_rx_error              (s_rx_error),
      .check_valid             (check_valid),
      .fail_phy                (fail_phy),
      .fail_length             (fail_length),
      .fail_type               (fail_type),
      .fail_crc                (fail_crc),
      .reply_status            (reply_status),
      .reply_tag               (reply_tag),
      .reply_t2                (reply_t2),
      .reply_t3                (reply_t3),
      .reply_generation        (reply_generation),
      .reply_reading_tag       (reply_reading_tag),
      .reply_reading_flags     (reply_reading_flags),
      .reply_reading_generation(reply_reading_generation),
      .reply_reading_value     (reply_reading_value),
      .reply_sof_generation    (reply_sof_generation),
      .window_start            (window_start),
      .window_end              (window_end),
      .window_far              (window_far),
      .window_end_key          (window_end_key),
      .event_restart           (restart),
      .event_restart_phy       (restart_phy)
  );

  // CHECKS AND PAIRING
  wire end_phy;

  skd_twt_pair u_pair (
      .clk                          (clk),
      .rst                          (rst),
      .enable                       (enable),
      .table_write                  (table_write),
      .table_tag                    (table_tag),
      .table_t1                     (table_t1),
      .table_generation             (table_generation),
      .table_slewing                (table_slewing),
      .table_skip                   (table_skip),
      .table_skip_index             (table_skip_index),
      .check_valid                  (check_valid),
      .fail_phy                     (fail_phy),
      .fail_length                  (fail_length),
      .fail_type                    (fail_type),
      .fail_crc                     (fail_crc),
      .reply_status                 (reply_status),
      .reply_tag                    (reply_tag),
      .reply_t2                     (reply_t2),
      .reply_t3                     (reply_t3),
      .reply_generation             (reply_generation),
      .reply_reading_tag            (reply_reading_tag),
      .reply_reading_flags          (reply_reading_flags),
      .reply_reading_generation     (reply_reading_generation),
      .reply_reading_value          (reply_reading_value),
      .reply_sof_generation         (reply_sof_generation),
      .window_start                 (window_start),
      .window_end                   (window_end),
      .window_far                   (window_far),
      .window_end_key               (window_end_key),
      .tod_time                     (tod_time),
      .tod_generation               (tod_generation),
      .tod_slewing                  (tod_slewing),
      .epoch_tick                   (epoch_tick),
      .step_generation              (step_generation),
      .delivery_bound               (delivery_bound),
      .s_mark_valid                 (s_mark_valid),
      .s_mark_time                  (s_mark_time),
      .s_mark_generation            (s_mark_generation),
      .m_decision_valid             (m_decision_valid),
      .m_decision_exchange          (m_decision_exchange),
      .m_decision_tag               (m_decision_tag),
      .m_decision_t1                (m_decision_t1),
      .m_decision_t2                (m_decision_t2),
      .m_decision_t3                (m_decision_t3),
      .m_decision_t4                (m_decision_t4),
      .m_decision_generation        (m_decision_generation),
      .m_decision_station_generation(m_decision_station_generation),
      .m_decision_station_status    (m_decision_station_status),
      .m_decision_reading_tag       (m_decision_reading_tag),
      .m_decision_reading_flags     (m_decision_reading_flags),
      .m_decision_reading_generation(m_decision_reading_generation),
      .m_decision_reading_value     (m_decision_reading_value),
      .event_rx_frame               (event_rx_frame),
      .event_rx_crc                 (event_rx_crc),
      .event_rx_length              (event_rx_length),
      .event_rx_type                (event_rx_type),
      .event_rx_phy                 (end_phy),
      .event_queue_full             (event_queue_full),
      .event_stale                  (event_stale),
      .event_duplicate              (event_duplicate),
      .event_no_mark                (event_no_mark),
      .event_multi_mark             (event_multi_mark),
      .event_stepped                (event_stepped),
      .event_mark_unpaired          (event_mark_unpaired)
  );

  // PHY COUNTS
  // A frame cut by a first byte is counted in the cycle after that byte, and
  // a frame that ends at its last byte two cycles after it, so the two never
  // meet in one cycle.
  assign event_rx_phy = (end_phy | restart_phy) & ~rst;
  assign event_rx_restart = restart & ~rst;

endmodule
