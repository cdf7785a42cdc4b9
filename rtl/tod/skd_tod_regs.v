// Host register window and microprogram load/store window of the time-of-day unit.
`include "skd_defines.vh"

module skd_tod_regs #(
    parameter N_OUT = 8
) (
    input wire clk,
    input wire rst,

    // HOST REGISTER BUS
    input  wire                       s_reg_req,
    input  wire                       s_reg_write,
    input  wire [`SKD_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`SKD_REG_DATA_W-1:0] s_reg_wdata,
    output wire                       s_reg_ack,
    output wire [`SKD_REG_DATA_W-1:0] s_reg_rdata,
    output wire                       s_reg_err,

    // MICROPROGRAM LOAD/STORE
    input  wire                      s_ls_rd,
    // The window is read only, so writes are not decoded.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                      s_ls_wr,
    input  wire [`SKD_LS_ADDR_W-1:0] s_ls_addr,
    input  wire [`SKD_LS_DATA_W-1:0] s_ls_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`SKD_LS_DATA_W-1:0] s_ls_rdata,

    // TIME FOR THE SNAPSHOT
    input wire [`SKD_COARSE_W-1:0] coarse_count,
    input wire [  `SKD_TIME_W-1:0] tod_time,

    // STATUS
    input wire        slewing,
    input wire        host_step_pending,
    input wire        loop_step_pending,
    input wire        interval_pending,
    input wire        rate_from_loop,
    input wire        bound_pending,
    input wire        slew_pending,
    input wire        event_config_error,
    input wire        event_step_refused,
    input wire        event_step_done,
    input wire        event_pulse_skipped,
    input wire [ 3:0] skipped_outputs,
    input wire [19:0] interval_request,
    input wire [19:0] active_us,
    input wire [29:0] active_ns,
    input wire [16:0] active_eps,
    input wire [31:0] active_rate,
    input wire [47:0] active_bound,
    input wire [63:0] epoch_number,
    input wire [47:0] grid_sec,
    input wire [29:0] grid_ns,
    input wire [31:0] slew_left,

    // REQUESTS
    output wire        interval_write,
    output wire [19:0] interval_value,
    output wire [31:0] host_rate,
    output wire        bound_write,
    output wire [47:0] bound_value,
    output wire        step_go,
    output wire [47:0] step_sec,
    output wire [16:0] step_intervals,
    output wire [29:0] step_ns,
    output wire [15:0] step_frac,
    output wire        slew_go,
    output wire [31:0] slew_count,
    output wire [47:0] slew_rem,
    output wire        slew_negative,

    // PULSE OUTPUTS
    output wire [   N_OUT-1:0] out_period_write,
    output wire [   N_OUT-1:0] out_phase_ns_write,
    output wire [   N_OUT-1:0] out_phase_frac_write,
    output wire [   N_OUT-1:0] out_width_write,
    output wire [   N_OUT-1:0] out_enable_write,
    output wire [   N_OUT-1:0] out_skip_clear,
    output wire [        31:0] out_write_data,
    input  wire [N_OUT*30-1:0] out_period,
    input  wire [N_OUT*30-1:0] out_phase_ns,
    input  wire [N_OUT*16-1:0] out_phase_frac,
    input  wire [N_OUT*16-1:0] out_width,
    input  wire [   N_OUT-1:0] out_enable,
    input  wire [N_OUT*32-1:0] out_skip_count
);

  // REGISTER OFFSETS
  localparam [9:0] REG_CONTROL = 10'h000;
  localparam [9:0] REG_STATUS = 10'h004;
  localparam [9:0] REG_EVENTS = 10'h008;
  localparam [9:0] REG_SNAP_COARSE = 10'h010;
  localparam [9:0] REG_SNAP_SEC_LO = 10'h014;
  localparam [9:0] REG_SNAP_SEC_HI = 10'h018;
  localparam [9:0] REG_SNAP_NS = 10'h01C;
  localparam [9:0] REG_SNAP_FRAC = 10'h020;
  localparam [9:0] REG_INTERVAL = 10'h030;
  localparam [9:0] REG_INTERVAL_ACTIVE = 10'h034;
  localparam [9:0] REG_RATE = 10'h038;
  localparam [9:0] REG_RATE_ACTIVE = 10'h03C;
  localparam [9:0] REG_BOUND_LO = 10'h040;
  localparam [9:0] REG_BOUND_HI = 10'h044;
  localparam [9:0] REG_BOUND_ACTIVE_LO = 10'h048;
  localparam [9:0] REG_BOUND_ACTIVE_HI = 10'h04C;
  localparam [9:0] REG_STEP_SEC_LO = 10'h050;
  localparam [9:0] REG_STEP_SEC_HI = 10'h054;
  localparam [9:0] REG_STEP_INTERVALS = 10'h058;
  localparam [9:0] REG_STEP_NS = 10'h05C;
  localparam [9:0] REG_STEP_FRAC = 10'h060;
  localparam [9:0] REG_SLEW_COUNT = 10'h068;
  localparam [9:0] REG_SLEW_REM_LO = 10'h06C;
  localparam [9:0] REG_SLEW_REM_HI = 10'h070;
  localparam [9:0] REG_SKIP_TOTAL = 10'h078;
  localparam [9:0] OUT_BASE = 10'h100;
  localparam OUT_STRIDE_W = 5;  // 32 bytes an output

  localparam [3:0] OUT_PERIOD = 4'h0;
  localparam [3:0] OUT_PHASE_NS = 4'h1;
  localparam [3:0] OUT_PHASE_FRAC = 4'h2;
  localparam [3:0] OUT_WIDTH = 4'h3;
  localparam [3:0] OUT_ENABLE = 4'h4;
  localparam [3:0] OUT_SKIPPED = 4'h5;

  // CONTROL BITS
  localparam CONTROL_SNAPSHOT = 0;
  localparam CONTROL_STEP = 1;
  localparam CONTROL_SLEW = 2;

  // EVENT BITS
  localparam EVENT_CONFIG_ERROR = 0;
  localparam EVENT_STEP_REFUSED = 1;
  localparam EVENT_STEP_DONE = 2;
  localparam EVENT_PULSE_SKIPPED = 3;

  // LOAD/STORE WORDS
  localparam [5:0] LS_INTERVAL_US = 6'h00;
  localparam [5:0] LS_INTERVAL_FINE = 6'h01;
  localparam [5:0] LS_EPOCHS_PER_SEC = 6'h02;
  localparam [5:0] LS_EPOCH_NUMBER = 6'h03;
  localparam [5:0] LS_GRID_SEC = 6'h04;
  localparam [5:0] LS_GRID_NS = 6'h05;
  localparam [5:0] LS_SLEW_STATUS = 6'h06;
  localparam [5:0] LS_SLEW_BOUND = 6'h07;
  localparam [5:0] LS_RATE = 6'h08;
  localparam [`SKD_LS_ADDR_W-1:0] LS_BASE = `SKD_LS_BASE_TOD;
  localparam [`SKD_LS_ADDR_W-7:0] LS_BASE_BLOCK = LS_BASE[`SKD_LS_ADDR_W-1:6];

  // REQUEST STAGE
  reg live_reg;
  reg req_reg;
  reg write_reg;
  reg [9:0] addr_reg;
  reg [31:0] wdata_reg;
  reg ack_reg;
  reg [31:0] rdata_reg;
  reg err_reg;

  // HOST REGISTERS
  reg [31:0] rate_reg;
  reg [31:0] bound_lo_reg;
  reg [15:0] bound_hi_reg;
  reg [31:0] step_sec_lo_reg;
  reg [15:0] step_sec_hi_reg;
  reg [16:0] step_intervals_reg;
  reg [29:0] step_ns_reg;
  reg [15:0] step_frac_reg;
  reg [31:0] slew_count_reg;
  reg [31:0] slew_rem_lo_reg;
  reg [15:0] slew_rem_hi_reg;
  reg slew_negative_reg;
  reg [3:0] events_reg;
  wire [31:0] skip_total;

  // SNAPSHOT
  reg [31:0] snap_coarse_reg;
  reg [`SKD_TIME_W-1:0] snap_time_reg;

  // STROBES
  reg interval_write_reg;
  reg bound_write_reg;
  reg step_go_reg;
  reg slew_go_reg;

  // LOAD/STORE
  reg ls_rd_reg;
  reg [5:0] ls_word_reg;
  reg [63:0] ls_rdata_reg;

  // DECODE
  wire access = req_reg & live_reg;
  wire do_write = access & write_reg;
  wire out_space = (addr_reg >= OUT_BASE);
  wire [9:0] out_offset = addr_reg - OUT_BASE;
  wire [9-OUT_STRIDE_W:0] out_index = out_offset[9:OUT_STRIDE_W];
  wire [3:0] out_field = {1'b0, out_offset[OUT_STRIDE_W-1:2]};
  wire out_aligned = (out_offset[1:0] == 2'b00);
  wire out_index_ok = out_space && ({{(32 - (10 - OUT_STRIDE_W)) {1'b0}}, out_index} < N_OUT) && out_aligned && (out_field <= OUT_SKIPPED);

  reg [31:0] read_value;
  reg read_ok;
  reg [31:0] out_read_value;

  integer out_sel;

  always @(*) begin
    out_read_value = 32'd0;
    for (out_sel = 0; out_sel < N_OUT; out_sel = out_sel + 1) begin
      if ({{(32 - (10 - OUT_STRIDE_W)) {1'b0}}, out_index} == out_sel) begin
        case (out_field)
          OUT_PERIOD:     out_read_value = {2'd0, out_period[out_sel*30+:30]};
          OUT_PHASE_NS:   out_read_value = {2'd0, out_phase_ns[out_sel*30+:30]};
          OUT_PHASE_FRAC: out_read_value = {16'd0, out_phase_frac[out_sel*16+:16]};
          OUT_WIDTH:      out_read_value = {16'd0, out_width[out_sel*16+:16]};
          OUT_ENABLE:     out_read_value = {31'd0, out_enable[out_sel]};
          default:        out_read_value = out_skip_count[out_sel*32+:32];
        endcase
      end
    end
  end

  always @(*) begin
    read_ok    = 1'b1;
    read_value = 32'd0;
    if (out_space) begin
      read_ok    = out_index_ok;
      read_value = out_read_value;
    end else begin
      case (addr_reg)
        REG_CONTROL: read_value = 32'd0;
        REG_STATUS:
        read_value = {
          25'd0,
          slew_pending,
          bound_pending,
          rate_from_loop,
          interval_pending,
          loop_step_pending,
          host_step_pending,
          slewing
        };
        REG_EVENTS: read_value = {28'd0, events_reg};
        REG_SNAP_COARSE: read_value = snap_coarse_reg;
        REG_SNAP_SEC_LO: read_value = snap_time_reg[`SKD_TIME_SEC_LSB+:32];
        REG_SNAP_SEC_HI: read_value = {16'd0, snap_time_reg[`SKD_TIME_W-1-:16]};
        REG_SNAP_NS: read_value = {2'd0, snap_time_reg[`SKD_TIME_NS_LSB+:`SKD_NS_W]};
        REG_SNAP_FRAC: read_value = {16'd0, snap_time_reg[`SKD_FRAC_W-1:0]};
        REG_INTERVAL: read_value = {12'd0, interval_request};
        REG_INTERVAL_ACTIVE: read_value = {12'd0, active_us};
        REG_RATE: read_value = rate_reg;
        REG_RATE_ACTIVE: read_value = active_rate;
        REG_BOUND_LO: read_value = bound_lo_reg;
        REG_BOUND_HI: read_value = {16'd0, bound_hi_reg};
        REG_BOUND_ACTIVE_LO: read_value = active_bound[31:0];
        REG_BOUND_ACTIVE_HI: read_value = {16'd0, active_bound[47:32]};
        REG_STEP_SEC_LO: read_value = step_sec_lo_reg;
        REG_STEP_SEC_HI: read_value = {16'd0, step_sec_hi_reg};
        REG_STEP_INTERVALS: read_value = {15'd0, step_intervals_reg};
        REG_STEP_NS: read_value = {2'd0, step_ns_reg};
        REG_STEP_FRAC: read_value = {16'd0, step_frac_reg};
        REG_SLEW_COUNT: read_value = slew_count_reg;
        REG_SLEW_REM_LO: read_value = slew_rem_lo_reg;
        REG_SLEW_REM_HI: read_value = {slew_negative_reg, 15'd0, slew_rem_hi_reg};
        REG_SKIP_TOTAL: read_value = skip_total;
        default: read_ok = 1'b0;
      endcase
    end
  end

  // OUTPUT WRITE STROBES
  genvar out_gen;
  generate
    for (out_gen = 0; out_gen < N_OUT; out_gen = out_gen + 1) begin : g_out
      wire hit = do_write & out_index_ok & (out_index == out_gen);
      assign out_period_write[out_gen]     = hit & (out_field == OUT_PERIOD);
      assign out_phase_ns_write[out_gen]   = hit & (out_field == OUT_PHASE_NS);
      assign out_phase_frac_write[out_gen] = hit & (out_field == OUT_PHASE_FRAC);
      assign out_width_write[out_gen]      = hit & (out_field == OUT_WIDTH);
      assign out_enable_write[out_gen]     = hit & (out_field == OUT_ENABLE);
      assign out_skip_clear[out_gen]       = hit & (out_field == OUT_SKIPPED);
    end
  endgenerate

  // SKIPPED TARGETS OF ALL OUTPUTS
  // skipped_outputs is nonzero exactly when event_pulse_skipped is high.
  skd_event_counter #(
      .WIDTH     (32),
      .STEP_W    (4),
      .CLEAR_RULE("CLEAR_WINS")
  ) u_skip_total (
      .clk  (clk),
      .rst  (rst),
      .clear(do_write && addr_reg == REG_SKIP_TOTAL),
      .step (skipped_outputs),
      .count(skip_total)
  );

  // LOAD/STORE READ
  reg [63:0] ls_value;
  always @(*) begin
    case (ls_word_reg)
      LS_INTERVAL_US:    ls_value = {44'd0, active_us};
      LS_INTERVAL_FINE:  ls_value = {18'd0, active_ns, 16'd0};
      LS_EPOCHS_PER_SEC: ls_value = {47'd0, active_eps};
      LS_EPOCH_NUMBER:   ls_value = epoch_number;
      LS_GRID_SEC:       ls_value = {16'd0, grid_sec};
      LS_GRID_NS:        ls_value = {34'd0, grid_ns};
      LS_SLEW_STATUS:    ls_value = {slew_left, 31'd0, slewing};
      LS_SLEW_BOUND:     ls_value = {16'd0, active_bound};
      LS_RATE:           ls_value = {{32{active_rate[31]}}, active_rate};
      default:           ls_value = 64'd0;
    endcase
  end

  wire ls_hit = s_ls_rd & live_reg & (s_ls_addr[`SKD_LS_ADDR_W-1:6] == LS_BASE_BLOCK);

  always @(posedge clk) begin
    if (rst) begin
      live_reg           <= 1'b0;
      req_reg            <= 1'b0;
      write_reg          <= 1'b0;
      addr_reg           <= 10'd0;
      wdata_reg          <= 32'd0;
      ack_reg            <= 1'b0;
      rdata_reg          <= 32'd0;
      err_reg            <= 1'b0;
      rate_reg           <= 32'd0;
      bound_lo_reg       <= 32'd0;
      bound_hi_reg       <= 16'd0;
      step_sec_lo_reg    <= 32'd0;
      step_sec_hi_reg    <= 16'd0;
      step_intervals_reg <= 17'd0;
      step_ns_reg        <= 30'd0;
      step_frac_reg      <= 16'd0;
      slew_count_reg     <= 32'd0;
      slew_rem_lo_reg    <= 32'd0;
      slew_rem_hi_reg    <= 16'd0;
      slew_negative_reg  <= 1'b0;
      events_reg         <= 4'd0;
      snap_coarse_reg    <= 32'd0;
      snap_time_reg      <= {`SKD_TIME_W{1'b0}};
      interval_write_reg <= 1'b0;
      bound_write_reg    <= 1'b0;
      step_go_reg        <= 1'b0;
      slew_go_reg        <= 1'b0;
      ls_rd_reg          <= 1'b0;
      ls_word_reg        <= 6'd0;
      ls_rdata_reg       <= 64'd0;
    end else begin
      live_reg  <= 1'b1;
      req_reg   <= s_reg_req & live_reg;
      write_reg <= s_reg_write;
      if (s_reg_req) begin
        addr_reg  <= s_reg_addr;
        wdata_reg <= s_reg_wdata;
      end

      // ACKNOWLEDGE
      ack_reg <= access;
      rdata_reg <= (access && !write_reg && read_ok) ? read_value : 32'd0;
      err_reg <= access & ~read_ok;

      // WRITES
      interval_write_reg <= do_write && read_ok && (addr_reg == REG_INTERVAL);
      bound_write_reg <= do_write && read_ok && (addr_reg == REG_BOUND_HI);
      step_go_reg <= do_write && read_ok && (addr_reg == REG_CONTROL) && wdata_reg[CONTROL_STEP];
      slew_go_reg <= do_write && read_ok && (addr_reg == REG_CONTROL) && wdata_reg[CONTROL_SLEW];
      if (do_write && read_ok && !out_space) begin
        case (addr_reg)
          REG_RATE:           rate_reg <= wdata_reg;
          REG_BOUND_LO:       bound_lo_reg <= wdata_reg;
          REG_BOUND_HI:       bound_hi_reg <= wdata_reg[15:0];
          REG_STEP_SEC_LO:    step_sec_lo_reg <= wdata_reg;
          REG_STEP_SEC_HI:    step_sec_hi_reg <= wdata_reg[15:0];
          REG_STEP_INTERVALS: step_intervals_reg <= wdata_reg[16:0];
          REG_STEP_NS:        step_ns_reg <= wdata_reg[29:0];
          REG_STEP_FRAC:      step_frac_reg <= wdata_reg[15:0];
          REG_SLEW_COUNT:     slew_count_reg <= wdata_reg;
          REG_SLEW_REM_LO:    slew_rem_lo_reg <= wdata_reg;
          REG_SLEW_REM_HI: begin
            slew_rem_hi_reg   <= wdata_reg[15:0];
            slew_negative_reg <= wdata_reg[31];
          end
          default:            ;
        endcase
      end
      if (do_write && (addr_reg == REG_CONTROL) && wdata_reg[CONTROL_SNAPSHOT]) begin
        snap_coarse_reg <= coarse_count;
        snap_time_reg   <= tod_time;
      end

      // EVENTS AND COUNTERS
      // A write of one clears an event bit, and an event in the same cycle
      // sets it again.
      events_reg <= events_reg & ~((do_write && addr_reg == REG_EVENTS) ? wdata_reg[3:0] : 4'd0);
      if (event_config_error) events_reg[EVENT_CONFIG_ERROR] <= 1'b1;
      if (event_step_refused) events_reg[EVENT_STEP_REFUSED] <= 1'b1;
      if (event_step_done) events_reg[EVENT_STEP_DONE] <= 1'b1;
      if (event_pulse_skipped) events_reg[EVENT_PULSE_SKIPPED] <= 1'b1;

      // LOAD/STORE
      ls_rd_reg    <= ls_hit;
      ls_word_reg  <= s_ls_addr[5:0];
      ls_rdata_reg <= ls_rd_reg ? ls_value : 64'd0;
    end
  end

  assign s_reg_ack      = ack_reg & ~rst;
  assign s_reg_rdata    = rdata_reg;
  assign s_reg_err      = err_reg;
  assign s_ls_rdata     = ls_rdata_reg;
  assign interval_write = interval_write_reg;
  assign interval_value = (wdata_reg[31:20] == 12'd0) ? wdata_reg[19:0] : 20'd0;
  assign host_rate      = rate_reg;
  assign bound_write    = bound_write_reg;
  assign bound_value    = {bound_hi_reg, bound_lo_reg};
  assign step_go        = step_go_reg;
  assign step_sec       = {step_sec_hi_reg, step_sec_lo_reg};
  assign step_intervals = step_intervals_reg;
  assign step_ns        = step_ns_reg;
  assign step_frac      = step_frac_reg;
  assign slew_go        = slew_go_reg;
  assign slew_count     = slew_count_reg;
  assign slew_rem       = {slew_rem_hi_reg, slew_rem_lo_reg};
  assign slew_negative  = slew_negative_reg;
  assign out_write_data = wdata_reg;

endmodule
