// Host registers, shadowed window configuration and the load/store window.
`include "skd_defines.vh"

module skd_gref_regs (
    input wire clk,
    input wire rst,
    input wire active,

    // HOST REGISTERS
    input  wire                       s_reg_req,
    input  wire                       s_reg_write,
    input  wire [`SKD_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`SKD_REG_DATA_W-1:0] s_reg_wdata,
    output reg                        s_reg_ack,
    output reg  [`SKD_REG_DATA_W-1:0] s_reg_rdata,
    output reg                        s_reg_err,

    // MICROPROGRAM LOAD/STORE
    input  wire                      s_ls_rd,
    input  wire                      s_ls_wr,
    input  wire [`SKD_LS_ADDR_W-1:0] s_ls_addr,
    input  wire [`SKD_LS_DATA_W-1:0] s_ls_wdata,
    output reg  [`SKD_LS_DATA_W-1:0] s_ls_rdata,

    // CONFIGURATION IN FORCE
    input  wire        apply,
    input  wire [31:0] interval_cycles,
    output reg  [31:0] cfg_window,
    output reg  [31:0] cfg_gate,
    output reg  [31:0] cfg_growth,
    output reg  [31:0] cfg_deadline,
    output reg  [ 7:0] cfg_hold_count,
    output reg  [ 7:0] cfg_lock_count,
    output reg  [31:0] cfg_close,
    output reg  [31:0] cfg_start_minus1,
    output reg  [31:0] cfg_acq_end,

    // PREDICTION AND CONTROL
    output reg  [63:0] predicted,
    output reg         force_acquire,
    input  wire        force_taken,
    output wire        corr_push,
    output wire [31:0] corr_data,
    input  wire [ 4:0] corr_level,

    // STATE AND RESULTS
    input wire [ 1:0] mode,
    input wire [47:0] hold_extra,
    input wire        decide_done,
    input wire [63:0] result_offset,
    input wire [63:0] result_residual,
    input wire [63:0] result_innovation,
    input wire [63:0] result_status,

    // EVENTS
    input wire early_event,
    input wire duplicate_event,
    input wire missing_event,
    input wire no_corr_event,
    input wire outlier_event,
    input wire stale_event,
    input wire full_event,
    input wire lost_event
);

  // HOST OFFSETS
  localparam [9:0] REG_CTRL = 10'h000;
  localparam [9:0] REG_STATUS = 10'h004;
  localparam [9:0] REG_CORRECTION = 10'h008;
  localparam [9:0] REG_START = 10'h00C;
  localparam [9:0] REG_WINDOW = 10'h010;
  localparam [9:0] REG_GATE = 10'h014;
  localparam [9:0] REG_GROWTH = 10'h018;
  localparam [9:0] REG_DEADLINE = 10'h01C;
  localparam [9:0] REG_LATENCY = 10'h020;
  localparam [9:0] REG_COUNTS = 10'h024;
  localparam [9:0] REG_COUNTER_BASE = 10'h030;  // eight counters, 0x030 to 0x04C
  localparam [9:0] REG_OFFSET_LOW = 10'h050;
  localparam [9:0] REG_OFFSET_HIGH = 10'h054;
  localparam [9:0] REG_RESIDUAL_LOW = 10'h058;
  localparam [9:0] REG_RESIDUAL_HIGH = 10'h05C;

  // LOAD/STORE WORDS
  localparam [11:0] LS_STATUS = 12'h040;
  localparam [11:0] LS_OFFSET = 12'h041;
  localparam [11:0] LS_RESIDUAL = 12'h042;
  localparam [11:0] LS_PREDICTED = 12'h043;
  localparam [11:0] LS_INNOVATION = 12'h044;
  localparam [11:0] LS_HOLD_EXTRA = 12'h045;
  localparam [11:0] LS_COUNTER_BASE = 12'h048;

  // RESET VALUES
  localparam [31:0] RESET_WINDOW = 32'd6553600;  // 100 ns
  localparam [31:0] RESET_GATE = 32'd1310720;  // 20 ns
  localparam [31:0] RESET_GROWTH = 32'd65536;  // 1 ns per epoch
  localparam [29:0] RESET_DEADLINE = 30'd1000;
  localparam [15:0] RESET_LATENCY = 16'd200;
  localparam [7:0] RESET_HOLD = 8'd4;
  localparam [7:0] RESET_LOCK = 8'd4;

  // START OFFSET
  // The decision and the hand-over to phase measurement take DECIDE_CYCLES
  // after the close, and the window end is rounded up because a coarse
  // period is a little over 2^17 fine units.
  localparam [31:0] DECIDE_CYCLES = 32'd96;
  localparam [31:0] PROGRAM_CYCLES = 32'd3200;
  localparam [31:0] WINDOW_MARGIN = 32'd4;
  localparam [31:0] RESET_CLOSE = 32'd1000;
  localparam [31:0] RESET_START = RESET_CLOSE + DECIDE_CYCLES;
  localparam [31:0] RESET_ACQ_END = RESET_CLOSE - 32'd200;

  localparam NUM_COUNTERS = 8;
  localparam [2:0] SETTLE_CYCLES = 3'd7;

  // SHADOW CONFIGURATION
  reg  [31:0] window_reg;
  reg  [31:0] gate_reg;
  reg  [31:0] growth_reg;
  reg  [29:0] deadline_reg;
  reg  [15:0] latency_reg;
  reg  [ 7:0] hold_reg;
  reg  [ 7:0] lock_reg;
  reg         pending_reg;
  reg  [ 2:0] settle_reg;
  reg         full_error_reg;
  reg         config_error_reg;
  reg  [31:0] start_reg;
  reg         last_valid_reg;

  wire        host_req = active & s_reg_req;
  wire        host_write = host_req & s_reg_write;
  wire [ 9:0] host_addr = {s_reg_addr[9:2], 2'b00};
  wire        unused_byte_bits = ^s_reg_addr[1:0];  // whole words only
  wire        config_write = host_write && (host_addr >= REG_WINDOW) && (host_addr <= REG_COUNTS);

  assign corr_push = host_write && (host_addr == REG_CORRECTION);
  assign corr_data = s_reg_wdata;

  // CANDIDATE START OFFSET
  reg [31:0] window_cycles_reg;
  reg [31:0] window_end_reg;
  reg [31:0] close_cand_reg;
  reg [31:0] start_cand_reg;
  reg [31:0] acq_end_cand_reg;
  reg [31:0] limit_cand_reg;
  reg [31:0] start_m1_cand_reg;

  always @(posedge clk) begin
    window_cycles_reg <= {17'd0, window_reg[31:17]} + WINDOW_MARGIN;
    window_end_reg <= window_cycles_reg + {16'd0, latency_reg};
    close_cand_reg    <= ({2'b00, deadline_reg} > window_end_reg) ? {2'b00, deadline_reg} : window_end_reg;
    start_cand_reg <= close_cand_reg + DECIDE_CYCLES;
    acq_end_cand_reg <= close_cand_reg - {16'd0, latency_reg};
    limit_cand_reg <= start_cand_reg + PROGRAM_CYCLES;
    start_m1_cand_reg <= start_cand_reg - 32'd1;
  end

  wire config_fits = (limit_cand_reg <= interval_cycles);
  wire apply_now = apply & pending_reg & (settle_reg == 3'd0);

  always @(posedge clk) begin
    if (rst) begin
      window_reg       <= RESET_WINDOW;
      gate_reg         <= RESET_GATE;
      growth_reg       <= RESET_GROWTH;
      deadline_reg     <= RESET_DEADLINE;
      latency_reg      <= RESET_LATENCY;
      hold_reg         <= RESET_HOLD;
      lock_reg         <= RESET_LOCK;
      pending_reg      <= 1'b0;
      settle_reg       <= 3'd0;
      cfg_window       <= RESET_WINDOW;
      cfg_gate         <= RESET_GATE;
      cfg_growth       <= RESET_GROWTH;
      cfg_deadline     <= {2'b00, RESET_DEADLINE};
      cfg_hold_count   <= RESET_HOLD;
      cfg_lock_count   <= RESET_LOCK;
      cfg_close        <= RESET_CLOSE;
      cfg_start_minus1 <= RESET_START - 32'd1;
      cfg_acq_end      <= RESET_ACQ_END;
      start_reg        <= RESET_START;
      config_error_reg <= 1'b0;
    end else begin
      if (config_write) begin
        pending_reg <= 1'b1;
        settle_reg  <= SETTLE_CYCLES;
        case (host_addr)
          REG_WINDOW:   window_reg <= s_reg_wdata;
          REG_GATE:     gate_reg <= s_reg_wdata;
          REG_GROWTH:   growth_reg <= s_reg_wdata;
          REG_DEADLINE: deadline_reg <= s_reg_wdata[29:0];
          REG_LATENCY:  latency_reg <= s_reg_wdata[15:0];
          default: begin
            hold_reg <= s_reg_wdata[7:0];
            lock_reg <= s_reg_wdata[15:8];
          end
        endcase
      end else begin
        if (settle_reg != 3'd0) begin
          settle_reg <= settle_reg - 3'd1;
        end
        if (apply_now) begin
          pending_reg <= 1'b0;
          if (config_fits) begin
            cfg_window       <= window_reg;
            cfg_gate         <= gate_reg;
            cfg_growth       <= growth_reg;
            cfg_deadline     <= {2'b00, deadline_reg};
            cfg_hold_count   <= hold_reg;
            cfg_lock_count   <= lock_reg;
            cfg_close        <= close_cand_reg;
            cfg_start_minus1 <= start_m1_cand_reg;
            cfg_acq_end      <= acq_end_cand_reg;
            start_reg        <= start_cand_reg;
          end
        end
      end
      if (apply_now && !config_write && !config_fits) begin
        config_error_reg <= 1'b1;
      end else if (host_write && host_addr == REG_STATUS && s_reg_wdata[9]) begin
        config_error_reg <= 1'b0;
      end
    end
  end

  // CONTROL AND STICKY STATUS
  always @(posedge clk) begin
    if (rst) begin
      force_acquire  <= 1'b0;
      full_error_reg <= 1'b0;
      last_valid_reg <= 1'b0;
    end else begin
      if (host_write && host_addr == REG_CTRL && s_reg_wdata[0]) begin
        force_acquire <= 1'b1;
      end else if (force_taken) begin
        force_acquire <= 1'b0;
      end
      if (full_event) begin
        full_error_reg <= 1'b1;
      end else if (host_write && host_addr == REG_STATUS && s_reg_wdata[8]) begin
        full_error_reg <= 1'b0;
      end
      if (decide_done) begin
        last_valid_reg <= result_status[2];
      end
    end
  end

  // COUNTERS
  // A clear and an event in the same cycle leave the counter at one.
  wire [NUM_COUNTERS-1:0] events = {
    lost_event,
    full_event,
    stale_event,
    outlier_event,
    no_corr_event,
    missing_event,
    duplicate_event,
    early_event
  };

  wire [31:0] counter[0:NUM_COUNTERS-1];

  genvar i;
  generate
    for (i = 0; i < NUM_COUNTERS; i = i + 1) begin : g_counter
      localparam [9:0] COUNTER_ADDR = REG_COUNTER_BASE + 10'd4 * i;

      skd_event_counter #(
          .WIDTH     (32),
          .CLEAR_RULE("COUNT_AFTER_CLEAR")
      ) u_counter (
          .clk  (clk),
          .rst  (rst),
          .clear(host_write && host_addr == COUNTER_ADDR),
          .step (events[i]),
          .count(counter[i])
      );
    end
  endgenerate

  // PREDICTED PHASE
  wire ls_write = active & s_ls_wr;

  always @(posedge clk) begin
    if (rst) begin
      predicted <= 64'd0;
    end else if (ls_write && s_ls_addr == LS_PREDICTED) begin
      predicted <= s_ls_wdata;
    end
  end

  // HOST READ
  reg        read_pending_reg;
  reg  [9:0] read_addr_reg;

  wire       counter_addr = (read_addr_reg >= REG_COUNTER_BASE) && (read_addr_reg < REG_OFFSET_LOW);
  wire [2:0] counter_index = read_addr_reg[4:2] - REG_COUNTER_BASE[4:2];

  always @(posedge clk) begin
    if (rst) begin
      read_pending_reg <= 1'b0;
      read_addr_reg    <= 10'd0;
      s_reg_ack        <= 1'b0;
      s_reg_rdata      <= 32'd0;
      s_reg_err        <= 1'b0;
    end else begin
      read_pending_reg <= host_req;
      if (host_req) begin
        read_addr_reg <= host_addr;
      end
      s_reg_ack   <= read_pending_reg;
      s_reg_err   <= 1'b0;
      s_reg_rdata <= 32'd0;
      if (read_pending_reg) begin
        if (counter_addr) begin
          s_reg_rdata <= counter[counter_index];
        end else begin
          case (read_addr_reg)
            REG_CTRL: s_reg_rdata <= {31'd0, force_acquire};
            REG_STATUS:
            s_reg_rdata <= {
              11'd0,
              corr_level,
              6'd0,
              config_error_reg,
              full_error_reg,
              4'd0,
              pending_reg,
              last_valid_reg,
              mode
            };
            REG_CORRECTION: s_reg_rdata <= 32'd0;
            REG_START: s_reg_rdata <= start_reg;
            REG_WINDOW: s_reg_rdata <= window_reg;
            REG_GATE: s_reg_rdata <= gate_reg;
            REG_GROWTH: s_reg_rdata <= growth_reg;
            REG_DEADLINE: s_reg_rdata <= {2'b00, deadline_reg};
            REG_LATENCY: s_reg_rdata <= {16'd0, latency_reg};
            REG_COUNTS: s_reg_rdata <= {16'd0, lock_reg, hold_reg};
            REG_OFFSET_LOW: s_reg_rdata <= result_offset[31:0];
            REG_OFFSET_HIGH: s_reg_rdata <= result_offset[63:32];
            REG_RESIDUAL_LOW: s_reg_rdata <= result_residual[31:0];
            REG_RESIDUAL_HIGH: s_reg_rdata <= result_residual[63:32];
            default: s_reg_err <= 1'b1;
          endcase
        end
      end
    end
  end

  // LOAD/STORE READ
  reg         ls_read_reg;
  reg  [11:0] ls_addr_reg;

  wire [ 2:0] ls_counter_index = ls_addr_reg[2:0];

  always @(posedge clk) begin
    if (rst) begin
      ls_read_reg <= 1'b0;
      ls_addr_reg <= 12'd0;
      s_ls_rdata  <= 64'd0;
    end else begin
      ls_read_reg <= active & s_ls_rd & (s_ls_addr >= LS_STATUS) & (s_ls_addr < LS_STATUS + 12'h040);
      ls_addr_reg <= s_ls_addr;
      s_ls_rdata <= 64'd0;
      if (ls_read_reg) begin
        if (ls_addr_reg >= LS_COUNTER_BASE && ls_addr_reg < LS_COUNTER_BASE + NUM_COUNTERS) begin
          s_ls_rdata <= {32'd0, counter[ls_counter_index]};
        end else begin
          case (ls_addr_reg)
            LS_STATUS:     s_ls_rdata <= result_status;
            LS_OFFSET:     s_ls_rdata <= result_offset;
            LS_RESIDUAL:   s_ls_rdata <= result_residual;
            LS_PREDICTED:  s_ls_rdata <= predicted;
            LS_INNOVATION: s_ls_rdata <= result_innovation;
            LS_HOLD_EXTRA: s_ls_rdata <= {16'd0, hold_extra};
            default:       s_ls_rdata <= 64'd0;
          endcase
        end
      end
    end
  end

endmodule
