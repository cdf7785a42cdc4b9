// Reorder watermark from the oldest record that can still arrive.
`include "skd_defines.vh"

module skd_tsc_watermark #(
    parameter FLIGHT_DEPTH = 32,
    parameter GEN_W        = 2
) (
    input wire clk,
    input wire rst,

    input wire [`SKD_TIME_W-1:0] tod_time,
    input wire [      GEN_W-1:0] tod_generation,
    input wire [ `SKD_LAT_W-1:0] lat_max,

    // RECORD PIPELINE STATE
    input wire                   emit_valid,
    input wire [`SKD_TIME_W-1:0] emit_time,
    input wire [      GEN_W-1:0] emit_generation,
    input wire                   arrive,
    input wire                   upstream_busy,

    output wire [GEN_W+31:0] watermark,
    output wire              flight_overflow
);

  localparam KEY_W = 32;
  localparam ORDER_W = GEN_W + KEY_W;
  localparam TOD_DELAY = 3;
  localparam FILL_CYCLES = 8;  // reset to the first watermark formed from T(0)
  localparam FILL_W = $clog2(FILL_CYCLES + 1);
  // One coarse period for the fine time and four for the loopback gate.
  localparam [KEY_W-1:0] MARGIN = 5 * 136533;

  // RECORDS BETWEEN EMIT AND ARRIVAL
  wire [             KEY_W-1:0] emit_key;
  wire                          flight_ready;
  wire                          flight_valid;
  wire [           ORDER_W-1:0] flight_key;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(FLIGHT_DEPTH):0] flight_level;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  skd_tsc_key u_emit_key (
      .time_value(emit_time),
      .key       (emit_key)
  );

  skd_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(FLIGHT_DEPTH)
  ) u_flight_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(emit_valid),
      .s_ready(flight_ready),
      .s_data ({emit_generation, emit_key}),
      .m_valid(flight_valid),
      .m_ready(arrive),
      .m_data (flight_key),
      .level  (flight_level)
  );

  assign flight_overflow = emit_valid & ~flight_ready & ~rst;

  // TIME OF DAY THREE CYCLES AGO
  wire    [  KEY_W-1:0] tod_key;
  reg     [ORDER_W-1:0] tod_delay_reg[0:TOD_DELAY-1];
  integer               stage;

  skd_tsc_key u_tod_key (
      .time_value(tod_time),
      .key       (tod_key)
  );

  always @(posedge clk) begin
    if (rst) begin
      for (stage = 0; stage < TOD_DELAY; stage = stage + 1) begin
        tod_delay_reg[stage] <= {ORDER_W{1'b0}};
      end
    end else begin
      tod_delay_reg[0] <= {tod_generation, tod_key};
      for (stage = 1; stage < TOD_DELAY; stage = stage + 1) begin
        tod_delay_reg[stage] <= tod_delay_reg[stage-1];
      end
    end
  end

  // FLOOR
  // The merge delivers records in coarse order and T never runs backward
  // within a generation, so T(C) of the oldest record not yet arrived bounds
  // every later one.
  reg [ORDER_W-1:0] floor_reg;
  reg [ORDER_W-1:0] floor_next;

  always @(*) begin
    if (flight_valid) begin
      floor_next = flight_key;
    end else if (emit_valid) begin
      floor_next = {emit_generation, emit_key};
    end else if (upstream_busy) begin
      floor_next = floor_reg;
    end else begin
      floor_next = tod_delay_reg[TOD_DELAY-1];
    end
  end

  // WATERMARK
  // The bound of this cycle, then the larger of it and the watermark, so
  // that a rise of lat_max holds the watermark instead of moving it back.
  reg [ORDER_W-1:0] base_reg;
  reg [KEY_W-1:0] latency_reg;
  reg [ORDER_W-1:0] bound_reg;
  reg [ORDER_W-1:0] watermark_reg;
  reg [FILL_W-1:0] fill_reg;
  wire [KEY_W-1:0] bound_key = base_reg[KEY_W-1:0] - latency_reg;
  wire [KEY_W-1:0] bound_lead = bound_reg[KEY_W-1:0] - watermark_reg[KEY_W-1:0];
  wire [GEN_W-1:0] bound_gen_lead = bound_reg[KEY_W+:GEN_W] - watermark_reg[KEY_W+:GEN_W];
  wire               bound_ahead = (bound_gen_lead == {GEN_W{1'b0}}) ? ~bound_lead[KEY_W-1]
                                                                     : ~bound_gen_lead[GEN_W-1];
  wire filled = (fill_reg == FILL_CYCLES[FILL_W-1:0]);

  always @(posedge clk) begin
    if (rst) begin
      floor_reg     <= {ORDER_W{1'b0}};
      base_reg      <= {ORDER_W{1'b0}};
      latency_reg   <= {KEY_W{1'b0}};
      bound_reg     <= {ORDER_W{1'b0}};
      watermark_reg <= {ORDER_W{1'b0}};
      fill_reg      <= {FILL_W{1'b0}};
    end else begin
      floor_reg   <= floor_next;
      base_reg    <= {floor_reg[KEY_W+:GEN_W], floor_reg[KEY_W-1:0] - MARGIN};
      latency_reg <= {{(KEY_W - `SKD_LAT_W) {1'b0}}, lat_max};
      bound_reg   <= {base_reg[KEY_W+:GEN_W], bound_key};
      if (bound_ahead || !filled) begin
        watermark_reg <= bound_reg;
      end
      if (!filled) begin
        fill_reg <= fill_reg + 1'b1;
      end
    end
  end

  assign watermark = watermark_reg;

endmodule
