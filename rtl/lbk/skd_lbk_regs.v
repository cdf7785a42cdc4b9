// Host register window of the loopback unit, with shadows and counters.
`include "skd_defines.vh"

module skd_lbk_regs #(
    parameter N_CH = 18
) (
    input wire clk,
    input wire rst,
    input wire accept,
    input wire epoch_tick,

    // HOST REGISTER BUS
    input  wire                       s_reg_req,
    input  wire                       s_reg_write,
    input  wire [`SKD_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`SKD_REG_DATA_W-1:0] s_reg_wdata,
    output reg                        s_reg_ack,
    output reg  [`SKD_REG_DATA_W-1:0] s_reg_rdata,
    output reg                        s_reg_err,

    // CONFIGURATION IN FORCE
    output wire [           N_CH-1:0] enable_next,
    output reg  [                3:0] gain_alpha_shift,
    output reg  [                3:0] gain_beta_shift,
    output reg  [               19:0] gate_half,
    output reg  [               15:0] guard,
    output wire [N_CH*`SKD_LAT_W-1:0] path_flat,
    output wire [        N_CH*32-1:0] window_start_flat,
    output wire [        N_CH*32-1:0] window_length_flat,

    // INITIAL LATENCY LOAD
    output wire                  load_valid,
    output wire [ `SKD_CH_W-1:0] load_channel,
    output wire [`SKD_LAT_W-1:0] load_value,

    // STATE AND STATUS
    input wire [        N_CH*32-1:0] estimate_flat,
    input wire [        N_CH*32-1:0] drift_flat,
    input wire [N_CH*`SKD_LAT_W-1:0] lat_use_flat,
    input wire [           N_CH-1:0] lat_range_flat,
    input wire [     `SKD_LAT_W-1:0] lat_max,
    input wire                       gate_active,
    input wire                       open,
    input wire [      `SKD_CH_W-1:0] open_channel,

    // COUNTED EVENTS
    input wire       count_sample,
    input wire       count_collide,
    input wire       count_missing,
    input wire [5:0] count_skip
);

  localparam ADDR_W = `SKD_REG_ADDR_W;
  localparam SEL_W = $clog2(N_CH);
  localparam integer CH_COUNT_INDEX = N_CH;
  localparam [`SKD_CH_W-1:0] CH_COUNT = CH_COUNT_INDEX[`SKD_CH_W-1:0];
  localparam DATA_W = `SKD_REG_DATA_W;
  localparam LAT_W = `SKD_LAT_W;
  localparam [19:0] GATE_HALF_MAX = 20'd273066;  // total gate of four coarse periods

  // REGISTER MAP (bits 9:7 pick the block, bits 6:2 the register or channel)
  localparam [2:0] BLOCK_GLOBAL = 3'd0;
  localparam [2:0] BLOCK_PATH = 3'd1;
  localparam [2:0] BLOCK_START = 3'd2;
  localparam [2:0] BLOCK_LENGTH = 3'd3;
  localparam [2:0] BLOCK_INIT = 3'd4;
  localparam [2:0] BLOCK_ESTIMATE = 3'd5;
  localparam [2:0] BLOCK_DRIFT = 3'd6;
  localparam [2:0] BLOCK_LAT_USE = 3'd7;

  localparam [4:0] REG_ENABLE = 5'h00;
  localparam [4:0] REG_GAIN = 5'h01;
  localparam [4:0] REG_GATE_HALF = 5'h02;
  localparam [4:0] REG_GUARD = 5'h03;
  localparam [4:0] REG_STATUS = 5'h04;
  localparam [4:0] REG_LAT_MAX = 5'h05;
  localparam [4:0] REG_SAMPLES = 5'h08;
  localparam [4:0] REG_COLLISIONS = 5'h09;
  localparam [4:0] REG_MISSING = 5'h0A;
  localparam [4:0] REG_SKIPPED = 5'h0B;

  localparam [3:0] RESET_ALPHA_SHIFT = 4'd2;
  localparam [3:0] RESET_BETA_SHIFT = 4'd5;
  localparam [19:0] RESET_GATE_HALF = 20'd136533;
  localparam [15:0] RESET_GUARD = 16'd64;

  wire tick;

  assign tick = epoch_tick && accept;

  // REQUEST
  reg               request_reg;
  reg               write_reg;
  reg  [ADDR_W-1:0] addr_reg;
  reg  [DATA_W-1:0] wdata_reg;
  wire [       2:0] block;
  wire [       4:0] index;
  wire              aligned;
  wire              channel_ok;
  wire              global_read_ok;
  wire              global_write_ok;
  wire              mapped;
  wire              writable;
  wire              write_hit;

  assign block = addr_reg[9:7];
  assign index = addr_reg[6:2];
  assign aligned = addr_reg[1:0] == 2'b00;
  assign channel_ok = index < CH_COUNT;
  assign global_write_ok = index == REG_ENABLE || index == REG_GAIN || index == REG_GATE_HALF ||
      index == REG_GUARD || index == REG_SAMPLES || index == REG_COLLISIONS ||
      index == REG_MISSING || index == REG_SKIPPED;
  assign global_read_ok = global_write_ok || index == REG_STATUS || index == REG_LAT_MAX;
  assign mapped = aligned && ((block == BLOCK_GLOBAL) ? global_read_ok : channel_ok);
  assign writable = (block == BLOCK_GLOBAL) ? global_write_ok :
      (block == BLOCK_PATH || block == BLOCK_START || block == BLOCK_LENGTH || block == BLOCK_INIT);
  assign write_hit = request_reg && write_reg && mapped && writable;

  // INITIAL LATENCY LOAD
  // A load of INIT is decoded from the bus and registered with the request,
  // because in the tracker it selects the rise test and the value for the
  // latency in use of every channel.
  reg load_valid_reg;
  wire request_load = s_reg_req && accept && s_reg_write && s_reg_addr[1:0] == 2'b00 &&
      s_reg_addr[9:7] == BLOCK_INIT && s_reg_addr[6:2] < CH_COUNT;

  assign load_valid   = load_valid_reg;
  assign load_channel = index;
  assign load_value   = wdata_reg[LAT_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      request_reg    <= 1'b0;
      write_reg      <= 1'b0;
      addr_reg       <= {ADDR_W{1'b0}};
      wdata_reg      <= {DATA_W{1'b0}};
      load_valid_reg <= 1'b0;
    end else begin
      request_reg    <= s_reg_req && accept;
      load_valid_reg <= request_load;
      if (s_reg_req && accept) begin
        write_reg <= s_reg_write;
        addr_reg  <= s_reg_addr;
        wdata_reg <= s_reg_wdata;
      end
    end
  end

  // SHADOWED CONFIGURATION
  reg     [ N_CH-1:0] enable_shadow_reg;
  reg     [      3:0] alpha_shadow_reg;
  reg     [      3:0] beta_shadow_reg;
  reg     [     19:0] gate_half_shadow_reg;
  reg     [     15:0] guard_shadow_reg;
  reg     [LAT_W-1:0] path_shadow_reg      [0:N_CH-1];
  reg     [LAT_W-1:0] path_reg             [0:N_CH-1];
  reg     [     31:0] start_shadow_reg     [0:N_CH-1];
  reg     [     31:0] start_reg            [0:N_CH-1];
  reg     [     31:0] length_shadow_reg    [0:N_CH-1];
  reg     [     31:0] length_reg           [0:N_CH-1];
  reg     [LAT_W-1:0] init_reg             [0:N_CH-1];
  wire                global_write;
  integer             channel;

  assign enable_next  = enable_shadow_reg;
  assign global_write = write_hit && block == BLOCK_GLOBAL;

  genvar flat_index;
  generate
    for (flat_index = 0; flat_index < CH_COUNT; flat_index = flat_index + 1) begin : g_flat
      assign path_flat[flat_index*LAT_W+:LAT_W]    = path_reg[flat_index];
      assign window_start_flat[flat_index*32+:32]  = start_reg[flat_index];
      assign window_length_flat[flat_index*32+:32] = length_reg[flat_index];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      enable_shadow_reg    <= {N_CH{1'b0}};
      alpha_shadow_reg     <= RESET_ALPHA_SHIFT;
      beta_shadow_reg      <= RESET_BETA_SHIFT;
      gate_half_shadow_reg <= RESET_GATE_HALF;
      guard_shadow_reg     <= RESET_GUARD;
      gain_alpha_shift     <= RESET_ALPHA_SHIFT;
      gain_beta_shift      <= RESET_BETA_SHIFT;
      gate_half            <= RESET_GATE_HALF;
      guard                <= RESET_GUARD;
      for (channel = 0; channel < N_CH; channel = channel + 1) begin
        path_shadow_reg[channel]   <= {LAT_W{1'b0}};
        path_reg[channel]          <= {LAT_W{1'b0}};
        start_shadow_reg[channel]  <= 32'd0;
        start_reg[channel]         <= 32'd0;
        length_shadow_reg[channel] <= 32'd0;
        length_reg[channel]        <= 32'd0;
        init_reg[channel]          <= {LAT_W{1'b0}};
      end
    end else begin
      if (global_write && index == REG_ENABLE) begin
        enable_shadow_reg <= wdata_reg[N_CH-1:0];
      end
      if (global_write && index == REG_GAIN) begin
        alpha_shadow_reg <= wdata_reg[3:0];
        beta_shadow_reg  <= wdata_reg[11:8];
      end
      if (global_write && index == REG_GATE_HALF) begin
        gate_half_shadow_reg <= (wdata_reg > {12'd0, GATE_HALF_MAX}) ? GATE_HALF_MAX : wdata_reg[19:0];
      end
      if (global_write && index == REG_GUARD) begin
        guard_shadow_reg <= wdata_reg[15:0];
      end
      if (write_hit && block == BLOCK_PATH) begin
        path_shadow_reg[index[SEL_W-1:0]] <= wdata_reg[LAT_W-1:0];
      end
      if (write_hit && block == BLOCK_START) begin
        start_shadow_reg[index[SEL_W-1:0]] <= wdata_reg;
      end
      if (write_hit && block == BLOCK_LENGTH) begin
        length_shadow_reg[index[SEL_W-1:0]] <= wdata_reg;
      end
      if (load_valid) begin
        init_reg[index[SEL_W-1:0]] <= wdata_reg[LAT_W-1:0];
      end

      // apply at the tick
      if (tick) begin
        gain_alpha_shift <= alpha_shadow_reg;
        gain_beta_shift  <= beta_shadow_reg;
        gate_half        <= gate_half_shadow_reg;
        guard            <= guard_shadow_reg;
        for (channel = 0; channel < N_CH; channel = channel + 1) begin
          path_reg[channel]   <= path_shadow_reg[channel];
          start_reg[channel]  <= start_shadow_reg[channel];
          length_reg[channel] <= length_shadow_reg[channel];
        end
      end
    end
  end

  // COUNTERS
  // A clearing write wins over an event in the same cycle.
  wire [DATA_W-1:0] samples;
  wire [DATA_W-1:0] collisions;
  wire [DATA_W-1:0] missing;
  wire [DATA_W-1:0] skipped;

  skd_event_counter #(
      .WIDTH     (DATA_W),
      .STEP_W    (1),
      .CLEAR_RULE("CLEAR_WINS")
  ) u_samples (
      .clk  (clk),
      .rst  (rst),
      .clear(global_write && index == REG_SAMPLES),
      .step (count_sample),
      .count(samples)
  );

  skd_event_counter #(
      .WIDTH     (DATA_W),
      .STEP_W    (1),
      .CLEAR_RULE("CLEAR_WINS")
  ) u_collisions (
      .clk  (clk),
      .rst  (rst),
      .clear(global_write && index == REG_COLLISIONS),
      .step (count_collide),
      .count(collisions)
  );

  skd_event_counter #(
      .WIDTH     (DATA_W),
      .STEP_W    (1),
      .CLEAR_RULE("CLEAR_WINS")
  ) u_missing (
      .clk  (clk),
      .rst  (rst),
      .clear(global_write && index == REG_MISSING),
      .step (count_missing),
      .count(missing)
  );

  skd_event_counter #(
      .WIDTH     (DATA_W),
      .STEP_W    (6),
      .CLEAR_RULE("CLEAR_WINS")
  ) u_skipped (
      .clk  (clk),
      .rst  (rst),
      .clear(global_write && index == REG_SKIPPED),
      .step (count_skip),
      .count(skipped)
  );

  // READ DATA
  reg     [DATA_W-1:0] global_data;
  reg     [DATA_W-1:0] channel_data;
  reg     [DATA_W-1:0] selected;
  reg     [DATA_W-1:0] read_data;
  integer              select;

  always @* begin
    case (index)
      REG_ENABLE:     global_data = {{(DATA_W - N_CH) {1'b0}}, enable_shadow_reg};
      REG_GAIN:       global_data = {20'd0, beta_shadow_reg, 4'd0, alpha_shadow_reg};
      REG_GATE_HALF:  global_data = {12'd0, gate_half_shadow_reg};
      REG_GUARD:      global_data = {16'd0, guard_shadow_reg};
      REG_STATUS:     global_data = {19'd0, open_channel, 6'd0, open, gate_active};
      REG_LAT_MAX:    global_data = {{(DATA_W - LAT_W) {1'b0}}, lat_max};
      REG_SAMPLES:    global_data = samples;
      REG_COLLISIONS: global_data = collisions;
      REG_MISSING:    global_data = missing;
      REG_SKIPPED:    global_data = skipped;
      default:        global_data = {DATA_W{1'b0}};
    endcase
    channel_data = {DATA_W{1'b0}};
    for (select = 0; select < N_CH; select = select + 1) begin
      case (block)
        BLOCK_PATH: selected = {{(DATA_W - LAT_W) {1'b0}}, path_shadow_reg[select]};
        BLOCK_START: selected = start_shadow_reg[select];
        BLOCK_LENGTH: selected = length_shadow_reg[select];
        BLOCK_INIT: selected = {{(DATA_W - LAT_W) {1'b0}}, init_reg[select]};
        BLOCK_ESTIMATE: selected = estimate_flat[select*DATA_W+:DATA_W];
        BLOCK_DRIFT: selected = drift_flat[select*DATA_W+:DATA_W];
        BLOCK_LAT_USE: begin
          selected = {
            lat_range_flat[select], {(DATA_W - 1 - LAT_W) {1'b0}}, lat_use_flat[select*LAT_W+:LAT_W]
          };
        end
        default: selected = {DATA_W{1'b0}};
      endcase
      channel_data = channel_data | (selected & {DATA_W{index == select[4:0]}});
    end
    read_data = (block == BLOCK_GLOBAL) ? global_data : channel_data;
  end

  // ACKNOWLEDGE
  always @(posedge clk) begin
    if (rst) begin
      s_reg_ack   <= 1'b0;
      s_reg_rdata <= {DATA_W{1'b0}};
      s_reg_err   <= 1'b0;
    end else begin
      s_reg_ack   <= request_reg;
      s_reg_err   <= request_reg && !(mapped && (!write_reg || writable));
      s_reg_rdata <= (request_reg && !write_reg && mapped) ? read_data : {DATA_W{1'b0}};
    end
  end

endmodule
