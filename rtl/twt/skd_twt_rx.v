// Reply parser of one fiber port.
`include "skd_defines.vh"

module skd_twt_rx (
    input wire clk,
    input wire rst,
    input wire enable,

    input wire [    `SKD_TIME_W-1:0] tod_time,
    input wire [`SKD_STEP_GEN_W-1:0] step_generation,
    input wire [               15:0] win_before,
    input wire [               15:0] win_after,

    input wire                   s_rx_valid,
    input wire [`SKD_BYTE_W-1:0] s_rx_data,
    input wire                   s_rx_first,
    input wire                   s_rx_last,
    input wire                   s_rx_error,

    // ENDED FRAME
    // At most one fail flag is high, that of the first failing check.
    output wire check_valid,
    output wire fail_phy,
    output wire fail_length,
    output wire fail_type,
    output wire fail_crc,

    output wire [    `SKD_BYTE_W-1:0] reply_status,
    output wire [     `SKD_TAG_W-1:0] reply_tag,
    output wire [    `SKD_TIME_W-1:0] reply_t2,
    output wire [    `SKD_TIME_W-1:0] reply_t3,
    output wire [     `SKD_GEN_W-1:0] reply_generation,
    output wire [     `SKD_TAG_W-1:0] reply_reading_tag,
    output wire [    `SKD_BYTE_W-1:0] reply_reading_flags,
    output wire [     `SKD_GEN_W-1:0] reply_reading_generation,
    output wire [    `SKD_DIFF_W-1:0] reply_reading_value,
    output wire [`SKD_STEP_GEN_W-1:0] reply_sof_generation,
    output wire [    `SKD_TIME_W-1:0] window_start,
    output wire [    `SKD_TIME_W-1:0] window_end,
    output wire [    `SKD_TIME_W-1:0] window_far,                // window end + 2^31 fine units
    output wire [               31:0] window_end_key,

    // RESTARTS
    output wire event_restart,
    output wire event_restart_phy
);

  localparam DATA_BYTES = `SKD_TWT_REPLY_LEN - 5;  // bytes 1 to 40, before the CRC
  localparam DATA_W = 8 * DATA_BYTES;
  localparam [5:0] REPLY_LEN = `SKD_TWT_REPLY_LEN;
  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam [31:0] CRC_RESIDUE = 32'hDEBB_20E3;  // register after a good frame and its CRC
  localparam [15:0] FAR_NS = 16'd32768;  // 2^31 fine units

  wire take = s_rx_valid & enable;
  wire starts = take & s_rx_first;

  reg in_frame_reg;
  reg ended_reg;
  reg [5:0] count_reg;  // bytes of the frame, held at 63
  reg phy_reg;
  reg [`SKD_BYTE_W-1:0] type_reg;
  reg [31:0] crc_reg;
  reg [DATA_W-1:0] data_reg;
  reg [`SKD_TIME_W-1:0] sof_time_reg;
  reg [`SKD_STEP_GEN_W-1:0] sof_generation_reg;
  reg [15:0] win_before_reg;
  reg [15:0] win_after_reg;

  wire continues = take & ~s_rx_first & in_frame_reg;

  wire [31:0] crc_start;
  wire [31:0] crc_more;

  skd_twt_crc u_crc_start (
      .crc_in (CRC_INIT),
      .data   (s_rx_data),
      .crc_out(crc_start)
  );

  skd_twt_crc u_crc_more (
      .crc_in (crc_reg),
      .data   (s_rx_data),
      .crc_out(crc_more)
  );

  always @(posedge clk) begin
    if (rst || !enable) begin
      in_frame_reg <= 1'b0;
      ended_reg    <= 1'b0;
    end else begin
      ended_reg <= (starts | continues) & s_rx_last;
      if (starts) begin
        in_frame_reg <= ~s_rx_last;
      end else if (continues && s_rx_last) begin
        in_frame_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (starts) begin
      count_reg          <= 6'd1;
      phy_reg            <= s_rx_error;
      type_reg           <= s_rx_data;
      crc_reg            <= crc_start;
      sof_time_reg       <= tod_time;
      sof_generation_reg <= step_generation;
      win_before_reg     <= win_before;
      win_after_reg      <= win_after;
    end else if (continues) begin
      if (count_reg != 6'd63) begin
        count_reg <= count_reg + 6'd1;
      end
      phy_reg <= phy_reg | s_rx_error;
      crc_reg <= crc_more;
      if (count_reg <= DATA_BYTES[5:0]) begin
        data_reg <= {data_reg[DATA_W-9:0], s_rx_data};
      end
    end
  end

  // FRAME CHECKS
  wire bad_length = count_reg != REPLY_LEN;
  wire bad_type = type_reg != `SKD_TWT_REPLY_TYPE;
  wire bad_crc = crc_reg != CRC_RESIDUE;

  assign check_valid = ended_reg;
  assign fail_phy = phy_reg;
  assign fail_length = ~phy_reg & bad_length;
  assign fail_type = ~phy_reg & ~bad_length & bad_type;
  assign fail_crc = ~phy_reg & ~bad_length & ~bad_type & bad_crc;

  // FIELDS
  // Byte k of the reply (1 to 40) sits at bits 8 x (40 - k). A time field
  // has 6 bytes of seconds, 4 of nanoseconds (the low 30 bits are taken) and
  // 2 of fraction.
  function automatic [7:0] data_byte(input [DATA_W-1:0] data, input integer k);
    data_byte = data[8*(DATA_BYTES-k)+:8];
  endfunction

  function automatic [`SKD_TIME_W-1:0] time_field(input [DATA_W-1:0] data, input integer k);
    time_field = {
      data[8*(DATA_BYTES-k-5)+:48], data[8*(DATA_BYTES-k-9)+:30], data[8*(DATA_BYTES-k-11)+:16]
    };
  endfunction

  assign reply_status = data_byte(data_reg, 1);
  assign reply_tag = {data_byte(data_reg, 2), data_byte(data_reg, 3)};
  assign reply_t2 = time_field(data_reg, 4);
  assign reply_t3 = time_field(data_reg, 16);
  assign reply_generation = data_byte(data_reg, 28);
  assign reply_reading_tag = {data_byte(data_reg, 29), data_byte(data_reg, 30)};
  assign reply_reading_flags = data_byte(data_reg, 31);
  assign reply_reading_generation = data_byte(data_reg, 32);
  assign reply_reading_value = data_reg[63:0];
  assign reply_sof_generation = sof_generation_reg;

  // WINDOW LIMITS
  // The limits are formed from T_sof and the windows of the first byte's
  // cycle, ready two cycles after it and held for the rest of the frame.
  wire [33:0] before_offset = {-{2'b00, win_before_reg}, 16'd0};
  wire [33:0] after_offset = {2'b00, win_after_reg, 16'd0};
  wire [33:0] far_offset = {1'b0, {1'b0, win_after_reg} + {1'b0, FAR_NS}, 16'd0};

  skd_twt_time_add #(
      .OFFSET_W(34)
  ) u_start (
      .clk    (clk),
      .time_in(sof_time_reg),
      .offset (before_offset),
      .sum    (window_start)
  );

  skd_twt_time_add #(
      .OFFSET_W(34)
  ) u_end (
      .clk    (clk),
      .time_in(sof_time_reg),
      .offset (after_offset),
      .sum    (window_end)
  );

  skd_twt_time_add #(
      .OFFSET_W(34)
  ) u_far (
      .clk    (clk),
      .time_in(sof_time_reg),
      .offset (far_offset),
      .sum    (window_far)
  );

  wire [31:0] end_key;
  reg  [31:0] end_key_reg;

  skd_tsc_key u_end_key (
      .time_value(window_end),
      .key       (end_key)
  );

  always @(posedge clk) begin
    end_key_reg <= end_key;
  end

  assign window_end_key = end_key_reg;

  // RESTARTS
  reg restart_reg;
  reg restart_phy_reg;

  always @(posedge clk) begin
    if (rst) begin
      restart_reg     <= 1'b0;
      restart_phy_reg <= 1'b0;
    end else begin
      restart_reg     <= starts & in_frame_reg & ~phy_reg;
      restart_phy_reg <= starts & in_frame_reg & phy_reg;
    end
  end

  assign event_restart = restart_reg;
  assign event_restart_phy = restart_phy_reg;

endmodule
