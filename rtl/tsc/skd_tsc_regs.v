// Host register window of the capture and reorder unit.
`include "skd_defines.vh"

module skd_tsc_regs #(
    parameter N_IN          = 16,
    parameter N_FIB         = 4,
    parameter REORDER_DEPTH = 128,
    parameter CODE_DEPTH    = 4
) (
    input wire clk,
    input wire rst,

    // HOST REGISTERS
    input  wire                       s_reg_req,
    input  wire                       s_reg_write,
    input  wire [`SKD_REG_ADDR_W-1:0] s_reg_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`SKD_REG_DATA_W-1:0] s_reg_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       s_reg_ack,
    output wire [`SKD_REG_DATA_W-1:0] s_reg_rdata,
    output wire                       s_reg_err,

    // CONTROLS
    output wire [N_IN+N_FIB+1:0] channel_enable,
    output wire                  gnss_stream,
    output wire [     N_FIB-1:0] fiber_stream,

    // EVENTS
    input wire [             N_IN+N_FIB+1:0] drop,
    input wire                               count_stream,
    input wire                               count_hit,
    input wire                               count_bedge,
    input wire                               count_gnss,
    input wire                               count_discard,
    input wire                               count_sample,
    input wire                               count_collide,
    input wire                               count_missing,
    input wire [$clog2(REORDER_DEPTH+1)-1:0] reorder_level,
    input wire                               reorder_overflow,
    input wire                               late,
    input wire                               stray,
    input wire                               flight_overflow,
    input wire                               group_overflow,

    output wire capture_drop
);

  localparam N_CH = N_IN + 2 + N_FIB;
  localparam DATA_W = `SKD_REG_DATA_W;
  localparam ADDR_W = `SKD_REG_ADDR_W;
  localparam LEVEL_W = $clog2(REORDER_DEPTH + 1);
  localparam DROP_W = 16;
  localparam COUNT_W = 32;
  localparam N_COUNT = 8;
  localparam STATUS_W = 5;

  // REGISTER OFFSETS
  localparam [ADDR_W-1:0] ADDR_ENABLE = 10'h000;
  localparam [ADDR_W-1:0] ADDR_CONTROL = 10'h004;
  localparam [ADDR_W-1:0] ADDR_LEVEL = 10'h008;
  localparam [ADDR_W-1:0] ADDR_STATUS = 10'h00C;
  localparam [ADDR_W-1:0] ADDR_CONFIG = 10'h010;
  localparam [ADDR_W-1:0] ADDR_COUNT_BASE = 10'h020;
  localparam [ADDR_W-1:0] ADDR_DROP_BASE = 10'h100;

  localparam [ADDR_W-3:0] COUNT_WORDS = N_COUNT;
  localparam integer DROP_WORDS_NUMBER = N_CH;
  localparam [ADDR_W-3:0] DROP_WORDS = DROP_WORDS_NUMBER[ADDR_W-3:0];

  // STATUS BITS
  localparam STATUS_OVERFLOW = 0;
  localparam STATUS_LATE = 1;
  localparam STATUS_STRAY = 2;
  localparam STATUS_FLIGHT = 3;
  localparam STATUS_GROUP = 4;

  localparam integer CONFIG_CHANNELS_NUMBER = N_CH;
  localparam integer CONFIG_DEPTH_NUMBER = REORDER_DEPTH;
  localparam integer CONFIG_CODE_NUMBER = CODE_DEPTH;
  localparam [7:0] CONFIG_CHANNELS = CONFIG_CHANNELS_NUMBER[7:0];
  localparam [7:0] CONFIG_DEPTH = CONFIG_DEPTH_NUMBER[7:0];
  localparam [3:0] CONFIG_CODE_DEPTH = CONFIG_CODE_NUMBER[3:0];

  // CONTROL FIELDS
  localparam CONTROL_GNSS_STREAM = 0;
  localparam CONTROL_FIBER_STREAM = 8;

  localparam integer B_NUMBER = `SKD_CH_B(N_IN);
  localparam [N_CH-1:0] ENABLE_RESET = {{(N_CH - 1) {1'b0}}, 1'b1} << B_NUMBER;

  // REQUEST DECODE
  // Requests are ignored in reset and in the cycle after it.
  reg               settled_reg;
  wire              request = s_reg_req & settled_reg;
  wire              write = request & s_reg_write;
  wire              aligned = (s_reg_addr[1:0] == 2'b00);
  wire [ADDR_W-3:0] word = s_reg_addr[ADDR_W-1:2];
  wire              hit_enable = aligned & (s_reg_addr == ADDR_ENABLE);
  wire              hit_control = aligned & (s_reg_addr == ADDR_CONTROL);
  wire              hit_level = aligned & (s_reg_addr == ADDR_LEVEL);
  wire              hit_status = aligned & (s_reg_addr == ADDR_STATUS);
  wire              hit_config = aligned & (s_reg_addr == ADDR_CONFIG);
  wire [ADDR_W-3:0] count_index = word - ADDR_COUNT_BASE[ADDR_W-1:2];
  wire [ADDR_W-3:0] drop_index = word - ADDR_DROP_BASE[ADDR_W-1:2];
  wire              hit_count = aligned & (count_index < COUNT_WORDS);
  wire              hit_drop = aligned & (drop_index < DROP_WORDS);

  always @(posedge clk) begin
    settled_reg <= ~rst;
  end

  // CONTROLS
  reg [ N_CH-1:0] enable_reg;
  reg             gnss_stream_reg;
  reg [N_FIB-1:0] fiber_stream_reg;

  always @(posedge clk) begin
    if (rst) begin
      enable_reg       <= ENABLE_RESET;
      gnss_stream_reg  <= 1'b0;
      fiber_stream_reg <= {N_FIB{1'b0}};
    end else begin
      if (write && hit_enable) begin
        enable_reg <= s_reg_wdata[N_CH-1:0];
      end
      if (write && hit_control) begin
        gnss_stream_reg  <= s_reg_wdata[CONTROL_GNSS_STREAM];
        fiber_stream_reg <= s_reg_wdata[CONTROL_FIBER_STREAM+:N_FIB];
      end
    end
  end

  assign channel_enable = enable_reg;
  assign gnss_stream    = gnss_stream_reg;
  assign fiber_stream   = fiber_stream_reg;

  // REORDER LEVEL AND STATUS
  reg  [ LEVEL_W-1:0] high_water_reg;
  reg  [STATUS_W-1:0] status_reg;
  wire [STATUS_W-1:0] status_set;

  assign status_set[STATUS_OVERFLOW] = reorder_overflow;
  assign status_set[STATUS_LATE]     = late;
  assign status_set[STATUS_STRAY]    = stray;
  assign status_set[STATUS_FLIGHT]   = flight_overflow;
  assign status_set[STATUS_GROUP]    = group_overflow;

  always @(posedge clk) begin
    if (rst) begin
      high_water_reg <= {LEVEL_W{1'b0}};
      status_reg     <= {STATUS_W{1'b0}};
    end else begin
      if (write && hit_level) begin
        high_water_reg <= reorder_level;
      end else if (reorder_level > high_water_reg) begin
        high_water_reg <= reorder_level;
      end
      if (write && hit_status) begin
        status_reg <= (status_reg & ~s_reg_wdata[STATUS_W-1:0]) | status_set;
      end else begin
        status_reg <= status_reg | status_set;
      end
    end
  end

  // RECORD COUNTERS
  wire [N_COUNT-1:0] count_event = {
    count_missing,
    count_collide,
    count_sample,
    count_discard,
    count_gnss,
    count_bedge,
    count_hit,
    count_stream
  };
  wire [COUNT_W-1:0] count_value[0:N_COUNT-1];

  genvar count_number;
  generate
    for (count_number = 0; count_number < N_COUNT; count_number = count_number + 1) begin : g_count
      localparam [ADDR_W-3:0] COUNT_WORD = count_number;

      skd_event_counter #(
          .WIDTH     (COUNT_W),
          .CLEAR_RULE("CLEAR_WINS")
      ) u_count (
          .clk  (clk),
          .rst  (rst),
          .clear(write && hit_count && count_index == COUNT_WORD),
          .step (count_event[count_number]),
          .count(count_value[count_number])
      );
    end
  endgenerate

  // CAPTURE DROP COUNTERS
  wire [DROP_W-1:0] drop_value       [0:N_CH-1];
  reg               capture_drop_reg;

  genvar drop_number;
  generate
    for (drop_number = 0; drop_number < N_CH; drop_number = drop_number + 1) begin : g_drop
      localparam [ADDR_W-3:0] DROP_WORD = drop_number;

      skd_event_counter #(
          .WIDTH     (DROP_W),
          .CLEAR_RULE("CLEAR_WINS")
      ) u_drop (
          .clk  (clk),
          .rst  (rst),
          .clear(write && hit_drop && drop_index == DROP_WORD),
          .step (drop[drop_number]),
          .count(drop_value[drop_number])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      capture_drop_reg <= 1'b0;
    end else begin
      capture_drop_reg <= |drop;
    end
  end

  assign capture_drop = capture_drop_reg;

  // READ DATA
  reg     [DATA_W-1:0] read_data;
  reg                  read_error;
  integer              read_index;

  always @(*) begin
    read_data  = {DATA_W{1'b0}};
    read_error = 1'b0;
    if (hit_enable) begin
      read_data[N_CH-1:0] = enable_reg;
    end else if (hit_control) begin
      read_data[CONTROL_GNSS_STREAM] = gnss_stream_reg;
      read_data[CONTROL_FIBER_STREAM+:N_FIB] = fiber_stream_reg;
    end else if (hit_level) begin
      read_data[0+:LEVEL_W]  = reorder_level;
      read_data[16+:LEVEL_W] = high_water_reg;
    end else if (hit_status) begin
      read_data[STATUS_W-1:0] = status_reg;
    end else if (hit_config) begin
      read_data[7:0]   = CONFIG_CHANNELS;
      read_data[15:8]  = CONFIG_DEPTH;
      read_data[19:16] = CONFIG_CODE_DEPTH;
      read_error       = s_reg_write;
    end else if (hit_count) begin
      read_data = count_value[count_index[$clog2(N_COUNT)-1:0]];
    end else if (hit_drop) begin
      for (read_index = 0; read_index < N_CH; read_index = read_index + 1) begin
        if (drop_index == read_index[ADDR_W-3:0]) begin
          read_data[DROP_W-1:0] = drop_value[read_index];
        end
      end
    end else begin
      read_error = 1'b1;
    end
  end

  reg              ack_reg;
  reg [DATA_W-1:0] rdata_reg;
  reg              err_reg;

  always @(posedge clk) begin
    if (rst) begin
      ack_reg   <= 1'b0;
      rdata_reg <= {DATA_W{1'b0}};
      err_reg   <= 1'b0;
    end else begin
      ack_reg   <= request;
      rdata_reg <= (request & ~s_reg_write) ? read_data : {DATA_W{1'b0}};
      err_reg   <= request & read_error;
    end
  end

  assign s_reg_ack   = ack_reg & ~rst;
  assign s_reg_rdata = rdata_reg;
  assign s_reg_err   = err_reg;

endmodule
