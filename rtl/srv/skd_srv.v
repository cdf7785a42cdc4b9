// Servo hardware: configuration, program state, actuation words and the EFC DAC.
`include "skd_defines.vh"

module skd_srv (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       epoch_tick,
    input  wire [               19:0] interval_us,
    input  wire [               19:0] interval_next_us,
    input  wire                       tod_slewing,
    output wire [    `SKD_RATE_W-1:0] loop_rate,
    output wire                       loop_rate_enable,
    output wire                       loop_step_valid,
    output wire [    `SKD_TIME_W-1:0] loop_step_amount,
    output wire                       loop_slew_valid,
    output wire                       loop_slew_negative,
    output wire [               31:0] loop_slew_count,
    output wire [    `SKD_SLEW_W-1:0] loop_slew_rem,
    output wire                       dac_sclk,
    output wire                       dac_mosi,
    output wire                       dac_cs_n,
    output wire                       dac_limit,
    input  wire                       s_reg_req,
    input  wire                       s_reg_write,
    input  wire [`SKD_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`SKD_REG_DATA_W-1:0] s_reg_wdata,
    output wire                       s_reg_ack,
    output wire [`SKD_REG_DATA_W-1:0] s_reg_rdata,
    output wire                       s_reg_err,
    input  wire                       s_ls_rd,
    input  wire                       s_ls_wr,
    input  wire [ `SKD_LS_ADDR_W-1:0] s_ls_addr,
    input  wire [ `SKD_LS_DATA_W-1:0] s_ls_wdata,
    output wire [ `SKD_LS_DATA_W-1:0] s_ls_rdata
);

  localparam DATA_W = `SKD_LS_DATA_W;
  localparam REG_W = `SKD_REG_DATA_W;
  localparam CODE_W = 20;
  localparam DIV_W = 8;
  localparam COUNT_W = 32;
  localparam STATE_WORDS = 64;
  localparam STATE_ADDR_W = 6;
  localparam [`SKD_LS_ADDR_W-1:0] LS_BASE = `SKD_LS_BASE_SRV;

  // LOAD/STORE WORDS (offset in the window)
  localparam [7:0] LS_LOOP = 8'h00;
  localparam [7:0] LS_EFC_GAIN = 8'h01;
  localparam [7:0] LS_DAC_MIN = 8'h02;
  localparam [7:0] LS_DAC_MAX = 8'h03;
  localparam [7:0] LS_DAC_BASE = 8'h04;
  localparam [7:0] LS_SLEW_BOUND = 8'h05;
  localparam [7:0] LS_ACQ_THRESHOLD = 8'h06;
  localparam [7:0] LS_INTERVAL = 8'h07;
  localparam [7:0] LS_STATUS = 8'h08;
  localparam [7:0] LS_DAC_CODE = 8'h09;
  localparam [7:0] LS_RATE_READ = 8'h0A;
  localparam [7:0] LS_INTERVAL_NEXT = 8'h0B;
  localparam [7:0] LS_RATE = 8'h10;
  localparam [7:0] LS_DAC = 8'h11;
  localparam [7:0] LS_STEP = 8'h12;
  localparam [7:0] LS_SLEW_COUNT = 8'h13;
  localparam [7:0] LS_SLEW_GO = 8'h14;
  localparam [7:0] LS_READY = 8'h15;
  localparam [7:0] LS_LOOP_STATE = 8'h16;
  localparam [7:0] LS_STATE_FIRST = 8'h40;

  // HOST REGISTER OFFSETS
  localparam [`SKD_REG_ADDR_W-1:0] REG_CTRL = 10'h000;
  localparam [`SKD_REG_ADDR_W-1:0] REG_LOOP = 10'h004;
  localparam [`SKD_REG_ADDR_W-1:0] REG_EFC_GAIN = 10'h008;
  localparam [`SKD_REG_ADDR_W-1:0] REG_DAC_MIN = 10'h00C;
  localparam [`SKD_REG_ADDR_W-1:0] REG_DAC_MAX = 10'h010;
  localparam [`SKD_REG_ADDR_W-1:0] REG_DAC_BASE = 10'h014;
  localparam [`SKD_REG_ADDR_W-1:0] REG_SLEW_BOUND_LOW = 10'h018;
  localparam [`SKD_REG_ADDR_W-1:0] REG_SLEW_BOUND_HIGH = 10'h01C;
  localparam [`SKD_REG_ADDR_W-1:0] REG_ACQ_THRESHOLD = 10'h020;
  localparam [`SKD_REG_ADDR_W-1:0] REG_SPI_DIV = 10'h024;
  localparam [`SKD_REG_ADDR_W-1:0] REG_STATUS = 10'h030;
  localparam [`SKD_REG_ADDR_W-1:0] REG_DAC_CODE = 10'h034;
  localparam [`SKD_REG_ADDR_W-1:0] REG_RATE = 10'h038;
  localparam [`SKD_REG_ADDR_W-1:0] REG_DAC_LIMIT_COUNT = 10'h03C;
  localparam [`SKD_REG_ADDR_W-1:0] REG_DAC_UPDATE_COUNT = 10'h040;
  localparam [`SKD_REG_ADDR_W-1:0] REG_STEP_COUNT = 10'h044;
  localparam [`SKD_REG_ADDR_W-1:0] REG_SLEW_COUNT = 10'h048;

  // RESET VALUES
  localparam [3:0] RESET_TC_LOG2 = 4'd6;
  localparam [3:0] RESET_FIT_LOG2 = 4'd6;
  localparam [REG_W-1:0] RESET_EFC_GAIN = 32'd1844674;  // 1e-13 per LSB in 2^-64
  localparam [CODE_W-1:0] RESET_DAC_MIN = 20'h00000;
  localparam [CODE_W-1:0] RESET_DAC_MAX = 20'hFFFFF;
  localparam [CODE_W-1:0] RESET_DAC_BASE = 20'h80000;
  localparam [`SKD_SLEW_W-1:0] RESET_SLEW_BOUND = 48'd1 << 36;
  localparam [REG_W-1:0] RESET_ACQ_THRESHOLD = 32'd65536;  // 1 ns
  localparam [DIV_W-1:0] RESET_SPI_DIV = 8'd4;

  // STATUS BITS
  localparam STATUS_SLEWING = 0;
  localparam STATUS_DAC_BUSY = 1;
  localparam STATUS_DAC_LIMIT = 2;
  localparam STATUS_HOLDOVER = 3;
  localparam STATUS_HELD = 4;
  localparam STATUS_READY = 5;

  reg after_reset_reg;

  always @(posedge clk) begin
    after_reset_reg <= rst;
  end

  // HOST ACCESS
  wire                   host_req = s_reg_req && !rst && !after_reset_reg;
  wire                   host_write = host_req && s_reg_write;

  // SHADOW CONFIGURATION
  // Host writes land in the shadow registers, and the loop takes them over
  // at the next tick, so one epoch never runs with a mixed configuration.
  reg                    enable_shadow_reg;
  reg  [            3:0] tc_log2_shadow_reg;
  reg  [            3:0] fit_log2_shadow_reg;
  reg  [      REG_W-1:0] efc_gain_shadow_reg;
  reg  [     CODE_W-1:0] dac_min_shadow_reg;
  reg  [     CODE_W-1:0] dac_max_shadow_reg;
  reg  [     CODE_W-1:0] dac_base_shadow_reg;
  reg  [`SKD_SLEW_W-1:0] slew_bound_shadow_reg;
  reg  [      REG_W-1:0] acq_threshold_shadow_reg;
  reg  [      DIV_W-1:0] spi_div_shadow_reg;

  reg                    enable_reg;
  reg  [            3:0] tc_log2_reg;
  reg  [            3:0] fit_log2_reg;
  reg  [      REG_W-1:0] efc_gain_reg;
  reg  [     CODE_W-1:0] dac_min_reg;
  reg  [     CODE_W-1:0] dac_max_reg;
  reg  [     CODE_W-1:0] dac_base_reg;
  reg  [`SKD_SLEW_W-1:0] slew_bound_reg;
  reg  [      REG_W-1:0] acq_threshold_reg;
  reg  [      DIV_W-1:0] spi_div_reg;
  reg  [           19:0] interval_reg;
  reg  [           19:0] interval_next_reg;

  always @(posedge clk) begin
    if (rst) begin
      enable_shadow_reg        <= 1'b0;
      tc_log2_shadow_reg       <= RESET_TC_LOG2;
      fit_log2_shadow_reg      <= RESET_FIT_LOG2;
      efc_gain_shadow_reg      <= RESET_EFC_GAIN;
      dac_min_shadow_reg       <= RESET_DAC_MIN;
      dac_max_shadow_reg       <= RESET_DAC_MAX;
      dac_base_shadow_reg      <= RESET_DAC_BASE;
      slew_bound_shadow_reg    <= RESET_SLEW_BOUND;
      acq_threshold_shadow_reg <= RESET_ACQ_THRESHOLD;
      spi_div_shadow_reg       <= RESET_SPI_DIV;
    end else if (host_write) begin
      case (s_reg_addr)
        REG_CTRL: enable_shadow_reg <= s_reg_wdata[0];
        REG_LOOP: begin
          tc_log2_shadow_reg  <= s_reg_wdata[3:0];
          fit_log2_shadow_reg <= s_reg_wdata[11:8];
        end
        REG_EFC_GAIN: efc_gain_shadow_reg <= s_reg_wdata;
        REG_DAC_MIN: dac_min_shadow_reg <= s_reg_wdata[CODE_W-1:0];
        REG_DAC_MAX: dac_max_shadow_reg <= s_reg_wdata[CODE_W-1:0];
        REG_DAC_BASE: dac_base_shadow_reg <= s_reg_wdata[CODE_W-1:0];
        REG_SLEW_BOUND_LOW: slew_bound_shadow_reg[31:0] <= s_reg_wdata;
        REG_SLEW_BOUND_HIGH: slew_bound_shadow_reg[47:32] <= s_reg_wdata[15:0];
        REG_ACQ_THRESHOLD: acq_threshold_shadow_reg <= s_reg_wdata;
        REG_SPI_DIV: spi_div_shadow_reg <= s_reg_wdata[DIV_W-1:0];
        default: begin
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      enable_reg        <= 1'b0;
      tc_log2_reg       <= RESET_TC_LOG2;
      fit_log2_reg      <= RESET_FIT_LOG2;
      efc_gain_reg      <= RESET_EFC_GAIN;
      dac_min_reg       <= RESET_DAC_MIN;
      dac_max_reg       <= RESET_DAC_MAX;
      dac_base_reg      <= RESET_DAC_BASE;
      slew_bound_reg    <= RESET_SLEW_BOUND;
      acq_threshold_reg <= RESET_ACQ_THRESHOLD;
      spi_div_reg       <= RESET_SPI_DIV;
      interval_reg      <= 20'd0;
      interval_next_reg <= 20'd0;
    end else if (epoch_tick) begin
      enable_reg        <= enable_shadow_reg;
      tc_log2_reg       <= tc_log2_shadow_reg;
      fit_log2_reg      <= fit_log2_shadow_reg;
      efc_gain_reg      <= efc_gain_shadow_reg;
      dac_min_reg       <= dac_min_shadow_reg;
      dac_max_reg       <= dac_max_shadow_reg;
      dac_base_reg      <= dac_base_shadow_reg;
      slew_bound_reg    <= slew_bound_shadow_reg;
      acq_threshold_reg <= acq_threshold_shadow_reg;
      spi_div_reg       <= spi_div_shadow_reg;
      interval_reg      <= interval_us;
      interval_next_reg <= interval_next_us;
    end
  end

  // SLEW SEEN
  // The pulse that e_T measures lies near the tick, on either side of it,
  // and tod_slewing falls some cycles before the slew's last increment, so
  // the program sees a slew in any cycle from the previous tick on.
  reg slew_epoch_reg;  // since the last tick, the tick included
  reg slew_last_reg;  // over the epoch before it

  always @(posedge clk) begin
    if (rst) begin
      slew_epoch_reg <= 1'b0;
      slew_last_reg  <= 1'b0;
    end else if (epoch_tick) begin
      slew_epoch_reg <= tod_slewing;
      slew_last_reg  <= slew_epoch_reg;
    end else begin
      slew_epoch_reg <= slew_epoch_reg || tod_slewing;
    end
  end

  wire slew_seen = slew_epoch_reg || slew_last_reg || tod_slewing;

  // INTERVAL MOVED
  // Compared with the value sampled at the previous tick rather than taken
  // from interval_changed, which also pulses when the host rewrites the
  // interval in force.
  reg  interval_moved_reg;

  always @(posedge clk) begin
    if (rst) begin
      interval_moved_reg <= 1'b0;
    end else if (epoch_tick) begin
      interval_moved_reg <= (interval_us != interval_reg);
    end
  end

  // LOAD/STORE DECODE
  wire ls_open = !rst && !after_reset_reg;
  wire ls_in_window = (s_ls_addr[`SKD_LS_ADDR_W-1:8] == LS_BASE[`SKD_LS_ADDR_W-1:8]);
  wire [7:0] ls_offset = s_ls_addr[7:0];
  wire ls_read = ls_open && s_ls_rd && ls_in_window;
  wire ls_write = ls_open && s_ls_wr && ls_in_window;
  wire ls_state = (ls_offset >= LS_STATE_FIRST) && (ls_offset < LS_STATE_FIRST + STATE_WORDS);
  wire [DATA_W-1:0] wdata = s_ls_wdata;

  // ACTUATION
  reg [`SKD_RATE_W-1:0] rate_reg;
  reg [CODE_W-1:0] request_reg;
  reg request_pending_reg;
  reg [CODE_W-1:0] code_reg;
  reg dac_limit_reg;
  reg dac_limit_seen_reg;
  reg step_valid_reg;
  reg [`SKD_TIME_W-1:0] step_amount_reg;
  reg [31:0] slew_count_reg;
  reg slew_valid_reg;
  reg slew_negative_reg;
  reg [`SKD_SLEW_W-1:0] slew_rem_reg;
  reg ready_reg;
  reg holdover_reg;
  reg held_reg;
  wire [COUNT_W-1:0] dac_limit_count;
  wire [COUNT_W-1:0] dac_update_count;
  wire [COUNT_W-1:0] step_count;
  wire [COUNT_W-1:0] slew_request_count;
  wire spi_busy;

  // The code written by the program is signed and is clamped here, so a
  // program that runs past the range cannot wrap the DAC.
  wire signed [DATA_W-1:0] code_written = wdata;
  wire signed [DATA_W-1:0] code_min = {{(DATA_W - CODE_W) {1'b0}}, dac_min_reg};
  wire signed [DATA_W-1:0] code_max = {{(DATA_W - CODE_W) {1'b0}}, dac_max_reg};
  wire code_low = code_written < code_min;
  wire code_high = code_written > code_max;
  wire [CODE_W-1:0] code_clamped = code_low ? dac_min_reg : (code_high ? dac_max_reg :
                                                            wdata[CODE_W-1:0]);
  wire dac_write = ls_write && (ls_offset == LS_DAC);
  wire spi_start = epoch_tick && request_pending_reg && !spi_busy;

  // The step amount is below one second, so its nanoseconds and fraction
  // are bit fields of the fine-unit value.
  wire [`SKD_TIME_W-1:0] step_amount = {{`SKD_SEC_W{1'b0}}, wdata[`SKD_NS_W+`SKD_FRAC_W-1:0]};

  always @(posedge clk) begin
    if (rst) begin
      rate_reg            <= {`SKD_RATE_W{1'b0}};
      request_reg         <= RESET_DAC_BASE;
      request_pending_reg <= 1'b1;
      code_reg            <= RESET_DAC_BASE;
      dac_limit_reg       <= 1'b0;
      step_valid_reg      <= 1'b0;
      step_amount_reg     <= {`SKD_TIME_W{1'b0}};
      slew_count_reg      <= 32'd0;
      slew_valid_reg      <= 1'b0;
      slew_negative_reg   <= 1'b0;
      slew_rem_reg        <= {`SKD_SLEW_W{1'b0}};
      ready_reg           <= 1'b0;
      holdover_reg        <= 1'b0;
      held_reg            <= 1'b0;
    end else begin
      dac_limit_reg  <= dac_write && (code_low || code_high);
      step_valid_reg <= ls_write && (ls_offset == LS_STEP);
      slew_valid_reg <= ls_write && (ls_offset == LS_SLEW_GO);
      if (ls_write && (ls_offset == LS_RATE)) begin
        rate_reg <= wdata[`SKD_RATE_W-1:0];
      end
      if (ls_write && (ls_offset == LS_STEP)) begin
        step_amount_reg <= step_amount;
      end
      if (ls_write && (ls_offset == LS_SLEW_COUNT)) begin
        slew_count_reg <= wdata[31:0];
      end
      if (ls_write && (ls_offset == LS_SLEW_GO)) begin
        slew_rem_reg      <= wdata[`SKD_SLEW_W-1:0];
        slew_negative_reg <= wdata[DATA_W-1];
      end
      if (ls_write && (ls_offset == LS_READY)) begin
        ready_reg <= 1'b1;
      end
      if (ls_write && (ls_offset == LS_LOOP_STATE)) begin
        holdover_reg <= wdata[0];
        held_reg     <= wdata[1];
      end

      // a write in the tick cycle waits for the next tick
      if (spi_start) begin
        code_reg <= request_reg;
      end
      if (dac_write) begin
        request_reg         <= code_clamped;
        request_pending_reg <= 1'b1;
      end else if (spi_start) begin
        request_pending_reg <= 1'b0;
      end
    end
  end

  skd_srv_spi #(
      .CODE_W(CODE_W),
      .DIV_W (DIV_W)
  ) u_spi (
      .clk        (clk),
      .rst        (rst),
      .start      (spi_start),
      .code       (request_reg),
      .half_period(spi_div_reg),
      .busy       (spi_busy),
      .dac_sclk   (dac_sclk),
      .dac_mosi   (dac_mosi),
      .dac_cs_n   (dac_cs_n)
  );

  assign loop_rate = rate_reg;
  assign loop_rate_enable = enable_reg;
  // Pulse registers start from any value, so they are held low while rst
  // is high.
  assign loop_step_valid = step_valid_reg & ~rst;
  assign loop_step_amount = step_amount_reg;
  assign loop_slew_valid = slew_valid_reg & ~rst;
  assign loop_slew_negative = slew_negative_reg;
  assign loop_slew_count = slew_count_reg;
  assign loop_slew_rem = slew_rem_reg;
  assign dac_limit = dac_limit_reg & ~rst;

  // PROGRAM STATE
  wire [DATA_W-1:0] state_rdata;

  skd_ram_1rw #(
      .DEPTH (STATE_WORDS),
      .WIDTH (DATA_W),
      .ADDR_W(STATE_ADDR_W)
  ) u_state (
      .clk  (clk),
      .en   ((ls_read || ls_write) && ls_state),
      .write(ls_write),
      .addr (ls_offset[STATE_ADDR_W-1:0]),
      .wdata(wdata),
      .rdata(state_rdata)
  );

  // LOAD/STORE READ
  reg              read_reg;
  reg              read_state_reg;
  reg [       7:0] read_offset_reg;
  reg [DATA_W-1:0] ls_rdata_reg;
  reg [DATA_W-1:0] read_value;

  always @(*) begin
    case (read_offset_reg)
      LS_LOOP:
      read_value = {43'd0, ready_reg, 3'd0, enable_reg, 4'd0, fit_log2_reg, 4'd0, tc_log2_reg};
      LS_EFC_GAIN: read_value = {32'd0, efc_gain_reg};
      LS_DAC_MIN: read_value = {44'd0, dac_min_reg};
      LS_DAC_MAX: read_value = {44'd0, dac_max_reg};
      LS_DAC_BASE: read_value = {44'd0, dac_base_reg};
      LS_SLEW_BOUND: read_value = {16'd0, slew_bound_reg};
      LS_ACQ_THRESHOLD: read_value = {32'd0, acq_threshold_reg};
      LS_INTERVAL: read_value = {44'd0, interval_reg};
      LS_INTERVAL_NEXT: read_value = {44'd0, interval_next_reg};
      LS_STATUS: read_value = {62'd0, interval_moved_reg, slew_seen};
      LS_DAC_CODE: read_value = {44'd0, request_reg};
      LS_RATE_READ: read_value = {{(DATA_W - `SKD_RATE_W) {rate_reg[`SKD_RATE_W-1]}}, rate_reg};
      default: read_value = {DATA_W{1'b0}};
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      read_reg       <= 1'b0;
      read_state_reg <= 1'b0;
      ls_rdata_reg   <= {DATA_W{1'b0}};
    end else begin
      read_reg       <= ls_read;
      read_state_reg <= ls_read && ls_state;
      if (read_state_reg) begin
        ls_rdata_reg <= state_rdata;
      end else if (read_reg) begin
        ls_rdata_reg <= read_value;
      end else begin
        ls_rdata_reg <= {DATA_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    read_offset_reg <= ls_offset;
  end

  assign s_ls_rdata = ls_rdata_reg;

  // HOST STATUS
  always @(posedge clk) begin
    if (rst) begin
      dac_limit_seen_reg <= 1'b0;
    end else begin
      if (dac_limit_reg) begin
        dac_limit_seen_reg <= 1'b1;
      end else if (host_write && (s_reg_addr == REG_STATUS) && s_reg_wdata[STATUS_DAC_LIMIT]) begin
        dac_limit_seen_reg <= 1'b0;
      end
    end
  end

  // HOST COUNTERS
  skd_event_counter #(
      .WIDTH     (COUNT_W),
      .CLEAR_RULE("EVENT_WINS")
  ) u_dac_limit_count (
      .clk  (clk),
      .rst  (rst),
      .clear(host_write && (s_reg_addr == REG_DAC_LIMIT_COUNT)),
      .step (dac_limit_reg),
      .count(dac_limit_count)
  );

  skd_event_counter #(
      .WIDTH     (COUNT_W),
      .CLEAR_RULE("EVENT_WINS")
  ) u_dac_update_count (
      .clk  (clk),
      .rst  (rst),
      .clear(host_write && (s_reg_addr == REG_DAC_UPDATE_COUNT)),
      .step (spi_start),
      .count(dac_update_count)
  );

  skd_event_counter #(
      .WIDTH     (COUNT_W),
      .CLEAR_RULE("EVENT_WINS")
  ) u_step_count (
      .clk  (clk),
      .rst  (rst),
      .clear(host_write && (s_reg_addr == REG_STEP_COUNT)),
      .step (step_valid_reg),
      .count(step_count)
  );

  skd_event_counter #(
      .WIDTH     (COUNT_W),
      .CLEAR_RULE("EVENT_WINS")
  ) u_slew_request_count (
      .clk  (clk),
      .rst  (rst),
      .clear(host_write && (s_reg_addr == REG_SLEW_COUNT)),
      .step (slew_valid_reg),
      .count(slew_request_count)
  );

  // HOST READ
  reg [REG_W-1:0] host_value;
  reg             host_unmapped;

  always @(*) begin
    host_unmapped = 1'b0;
    host_value    = {REG_W{1'b0}};
    case (s_reg_addr)
      REG_CTRL:             host_value[0] = enable_shadow_reg;
      REG_LOOP:             host_value = {20'd0, fit_log2_shadow_reg, 4'd0, tc_log2_shadow_reg};
      REG_EFC_GAIN:         host_value = efc_gain_shadow_reg;
      REG_DAC_MIN:          host_value = {12'd0, dac_min_shadow_reg};
      REG_DAC_MAX:          host_value = {12'd0, dac_max_shadow_reg};
      REG_DAC_BASE:         host_value = {12'd0, dac_base_shadow_reg};
      REG_SLEW_BOUND_LOW:   host_value = slew_bound_shadow_reg[31:0];
      REG_SLEW_BOUND_HIGH:  host_value = {16'd0, slew_bound_shadow_reg[47:32]};
      REG_ACQ_THRESHOLD:    host_value = acq_threshold_shadow_reg;
      REG_SPI_DIV:          host_value = {24'd0, spi_div_shadow_reg};
      REG_STATUS: begin
        host_value[STATUS_SLEWING]   = tod_slewing;
        host_value[STATUS_DAC_BUSY]  = spi_busy;
        host_value[STATUS_DAC_LIMIT] = dac_limit_seen_reg;
        host_value[STATUS_HOLDOVER]  = holdover_reg;
        host_value[STATUS_HELD]      = held_reg;
        host_value[STATUS_READY]     = ready_reg;
      end
      REG_DAC_CODE:         host_value = {12'd0, code_reg};
      REG_RATE:             host_value = rate_reg;
      REG_DAC_LIMIT_COUNT:  host_value = dac_limit_count;
      REG_DAC_UPDATE_COUNT: host_value = dac_update_count;
      REG_STEP_COUNT:       host_value = step_count;
      REG_SLEW_COUNT:       host_value = slew_request_count;
      default:              host_unmapped = 1'b1;
    endcase
  end

  reg             reg_ack_reg;
  reg             reg_err_reg;
  reg [REG_W-1:0] reg_rdata_reg;

  always @(posedge clk) begin
    if (rst) begin
      reg_ack_reg   <= 1'b0;
      reg_err_reg   <= 1'b0;
      reg_rdata_reg <= {REG_W{1'b0}};
    end else begin
      reg_ack_reg   <= host_req;
      reg_err_reg   <= host_req && host_unmapped;
      reg_rdata_reg <= (host_req && !s_reg_write) ? host_value : {REG_W{1'b0}};
    end
  end

  // The acknowledge register starts from any value, so it is held low
  // while rst is high, its first cycle included.
  assign s_reg_ack   = reg_ack_reg & ~rst;
  assign s_reg_err   = reg_err_reg;
  assign s_reg_rdata = reg_rdata_reg;

endmodule
