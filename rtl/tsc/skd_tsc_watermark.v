// Reorder watermark from the oldest record that can still arrive.
`include "skd_defines.vh"

module skd_tsc_watermark #(
    parameter FLIGHT_DEPTH = 32
) (
    input wire clk,
    input wire rst,

    input wire [`SKD_TIME_W-1:0] tod_time,
    input wire [ `SKD_LAT_W-1:0] lat_max,

    // RECORD PIPELINE STATE
    input wire                   emit_valid,
    input wire [`SKD_TIME_W-1:0] emit_time,
    input wire                   arrive,
    input wire                   upstream_busy,

    output wire [31:0] watermark,
    output wire        flight_overflow
);

  localparam KEY_W = 32;
  localparam TOD_DELAY = 3;
  // One coarse period for the fine time and four for the loopback gate.
  localparam [KEY_W-1:0] MARGIN = 5 * 136533;

  // RECORDS BETWEEN EMIT AND ARRIVAL
  wire [             KEY_W-1:0] emit_key;
  wire                          flight_ready;
  wire                          flight_valid;
  wire [             KEY_W-1:0] flight_key;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(FLIGHT_DEPTH):0] flight_level;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  skd_tsc_key u_emit_key (
      .time_value(emit_time),
      .key       (emit_key)
  );

  skd_fifo #(
      .WIDTH(KEY_W),
      .DEPTH(FLIGHT_DEPTH)
  ) u_flight_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(emit_valid),
      .s_ready(flight_ready),
      .s_data (emit_key),
      .m_valid(flight_valid),
      .m_ready(arrive),
      .m_data (flight_key),
      .level  (flight_level)
  );

  assign flight_overflow = emit_valid & ~flight_ready & ~rst;

  // TIME OF DAY THREE CYCLES AGO
  wire    [KEY_W-1:0] tod_key;
  reg     [KEY_W-1:0] tod_delay_reg[0:TOD_DELAY-1];
  integer             stage;

  skd_tsc_key u_tod_key (
      .time_value(tod_time),
      .key       (tod_key)
  );

  always @(posedge clk) begin
    if (rst) begin
      for (stage = 0; stage < TOD_DELAY; stage = stage + 1) begin
        tod_delay_reg[stage] <= {KEY_W{1'b0}};
      end
    end else begin
      tod_delay_reg[0] <= tod_key;
      for (stage = 1; stage < TOD_DELAY; stage = stage + 1) begin
        tod_delay_reg[stage] <= tod_delay_reg[stage-1];
      end
    end
  end

  // FLOOR
  // The merge delivers records in coarse order and T never runs backward,
  // so T(C) of the oldest record not yet arrived bounds every later one.
  reg [KEY_W-1:0] floor_reg;
  reg [KEY_W-1:0] floor_next;

  always @(*) begin
    if (flight_valid) begin
      floor_next = flight_key;
    end else if (emit_valid) begin
      floor_next = emit_key;
    end else if (upstream_busy) begin
      floor_next = floor_reg;
    end else begin
      floor_next = tod_delay_reg[TOD_DELAY-1];
    end
  end

  // WATERMARK
  reg [KEY_W-1:0] base_reg;
  reg [KEY_W-1:0] latency_reg;
  reg [KEY_W-1:0] watermark_reg;

  always @(posedge clk) begin
    if (rst) begin
      floor_reg     <= {KEY_W{1'b0}};
      base_reg      <= {KEY_W{1'b0}};
      latency_reg   <= {KEY_W{1'b0}};
      watermark_reg <= {KEY_W{1'b0}};
    end else begin
      floor_reg     <= floor_next;
      base_reg      <= floor_reg - MARGIN;
      latency_reg   <= {{(KEY_W - `SKD_LAT_W) {1'b0}}, lat_max};
      watermark_reg <= base_reg - latency_reg;
    end
  end

  assign watermark = watermark_reg;

endmodule
