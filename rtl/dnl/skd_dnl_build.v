// Bin sweeps for clearing and for building code-to-time tables.
`include "skd_defines.vh"

module skd_dnl_build #(
    parameter N_CH         = 18,
    parameter CODE_W       = `SKD_CODE_W,
    parameter BIN_W        = 21,
    parameter CH_ADDR_W    = $clog2(N_CH),
    parameter TABLE_ADDR_W = CH_ADDR_W + CODE_W
) (
    input wire clk,
    input wire rst,

    // CHANNEL REQUESTS
    input wire [  N_CH-1:0] clear_ready,
    input wire [  N_CH-1:0] build_ready,
    input wire [3*N_CH-1:0] k_index,
    input wire [  N_CH-1:0] bank,

    // SWEEP EVENTS
    output wire                 sweep_start,
    output wire                 sweep_end,
    output wire                 sweep_build,
    output wire [CH_ADDR_W-1:0] sweep_channel,
    output wire                 sweep_bank,
    output wire                 sweep_ok,

    // HISTOGRAM PORT
    output wire              hist_valid,
    output wire [CODE_W-1:0] hist_code,
    input  wire              hist_issue,
    input  wire              hist_pending,
    input  wire              bin_valid,
    input  wire [ BIN_W-1:0] bin_count,

    // TABLE WRITES
    output wire                    table_valid,
    output wire                    table_bank,
    output wire [TABLE_ADDR_W-1:0] table_addr,
    output wire [ `SKD_FINE_W-1:0] table_wdata,
    input  wire                    table_grant
);

  localparam FINE_W = `SKD_FINE_W;
  localparam [FINE_W-1:0] PERIOD_FINE = `SKD_PERIOD_FINE;
  localparam [4:0] K_BASE = 5'd16;
  localparam SUM_W = BIN_W + 1;
  localparam X_W = SUM_W + 2;
  localparam X_LO_W = 16;
  localparam X_HI_W = X_W - X_LO_W;
  localparam P_LO_W = 13;
  localparam PP_LO_W = X_LO_W + P_LO_W;
  localparam PP_HI_W = X_HI_W + P_LO_W;
  localparam HI_W = X_W + 3;
  localparam PP_TOP_W = PP_LO_W - X_LO_W;
  localparam WRITE_DEPTH = 16;
  localparam CREDIT_W = $clog2(WRITE_DEPTH) + 1;
  localparam [CODE_W-1:0] LAST_CODE = {CODE_W{1'b1}};

  // P_f is 2^17 + P_LO, so x * P_f = 2^16 (2x + x * P_LO / 2^16) with one
  // 16-bit and one short partial product of x * P_LO.
  localparam [FINE_W-1:0] P_LO_FULL = PERIOD_FINE - 18'd131072;
  localparam [P_LO_W-1:0] P_LO = P_LO_FULL[P_LO_W-1:0];

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_SWEEP = 3'd1;
  localparam [2:0] S_DRAIN = 3'd2;
  localparam [2:0] S_END = 3'd3;

  // CHANNEL SELECTION
  // Clears go first, because a channel waits for its clear before it counts.
  wire [N_CH-1:0] clear_pick = clear_ready & ~(clear_ready - 1'b1);
  wire [N_CH-1:0] build_pick = build_ready & ~(build_ready - 1'b1);
  wire use_clear = |clear_ready;
  wire [N_CH-1:0] pick = use_clear ? clear_pick : build_pick;

  // Channel selects compare the index with every channel, so an index past
  // the last channel reads zero instead of a bit beyond the vector.
  function channel_bit;
    input [N_CH-1:0] vector;
    input [CH_ADDR_W-1:0] index;
    integer channel;
    begin
      channel_bit = 1'b0;
      for (channel = 0; channel < N_CH; channel = channel + 1) begin
        if ({{(32 - CH_ADDR_W) {1'b0}}, index} == channel) channel_bit = vector[channel];
      end
    end
  endfunction

  function [2:0] channel_k;
    input [3*N_CH-1:0] vector;
    input [CH_ADDR_W-1:0] index;
    integer channel;
    begin
      channel_k = 3'd0;
      for (channel = 0; channel < N_CH; channel = channel + 1) begin
        if ({{(32 - CH_ADDR_W) {1'b0}}, index} == channel) channel_k = vector[3*channel+:3];
      end
    end
  endfunction

  reg [CH_ADDR_W-1:0] pick_index;
  integer i;
  always @(*) begin
    pick_index = {CH_ADDR_W{1'b0}};
    for (i = 0; i < N_CH; i = i + 1) begin
      if (pick[i]) begin
        pick_index = i[CH_ADDR_W-1:0];
      end
    end
  end

  // SWEEP SEQUENCER
  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg build_reg;
  reg [CH_ADDR_W-1:0] channel_reg;
  reg [2:0] k_index_reg;
  reg write_bank_reg;
  reg [CODE_W-1:0] code_reg;
  reg [CREDIT_W-1:0] in_flight_reg;

  wire [$clog2(WRITE_DEPTH):0] write_level;
  wire credit_ok = ({1'b0, in_flight_reg} + write_level) < WRITE_DEPTH;
  wire math_empty;
  wire write_empty;

  assign hist_valid = (state_reg == S_SWEEP) & (~build_reg | credit_ok);
  assign hist_code  = code_reg;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: begin
        if (|clear_ready | |build_ready) begin
          state_next = S_SWEEP;
        end
      end
      S_SWEEP: begin
        if (hist_issue & (code_reg == LAST_CODE)) begin
          state_next = S_DRAIN;
        end
      end
      S_DRAIN: begin
        if (~hist_pending & math_empty & write_empty) begin
          state_next = S_END;
        end
      end
      default: begin
        state_next = S_IDLE;
      end
    endcase
  end

  wire build_issue = hist_issue & build_reg;
  wire write_push;

  always @(posedge clk) begin
    if (rst) begin
      state_reg     <= S_IDLE;
      code_reg      <= {CODE_W{1'b0}};
      in_flight_reg <= {CREDIT_W{1'b0}};
    end else begin
      state_reg <= state_next;
      if (state_reg == S_IDLE) begin
        code_reg <= {CODE_W{1'b0}};
      end else if (hist_issue) begin
        code_reg <= code_reg + 1'b1;
      end
      in_flight_reg <= in_flight_reg + build_issue - write_push;
    end
    if (state_reg == S_IDLE) begin
      build_reg      <= ~use_clear;
      channel_reg    <= pick_index;
      k_index_reg    <= channel_k(k_index, pick_index);
      write_bank_reg <= ~channel_bit(bank, pick_index);
    end
  end

  assign sweep_start   = (state_reg == S_IDLE) & (state_next == S_SWEEP);
  assign sweep_end     = (state_reg == S_END);
  assign sweep_build   = sweep_start ? ~use_clear : build_reg;
  assign sweep_channel = sweep_start ? pick_index : channel_reg;
  assign sweep_bank    = write_bank_reg;

  // BIN SUMS
  // sum_reg holds S_c, the hits below the current code. An overflow of the
  // sum can only come from corrupt bins, and it fails the check.
  reg               a_valid_reg;
  reg  [ BIN_W-1:0] a_count_reg;
  reg  [CODE_W-1:0] a_code_reg;
  reg  [ SUM_W-1:0] sum_reg;
  reg               overflow_reg;

  wire [   SUM_W:0] sum_next = {1'b0, sum_reg} + {2'b00, bin_count};

  always @(posedge clk) begin
    if (rst) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= bin_valid;
    end
    a_count_reg <= bin_count;
    if (sweep_start) begin
      sum_reg      <= {SUM_W{1'b0}};
      overflow_reg <= 1'b0;
    end else if (bin_valid) begin
      sum_reg      <= sum_next[SUM_W-1:0];
      overflow_reg <= overflow_reg | sum_next[SUM_W];
    end
    if (sweep_start) begin
      a_code_reg <= {CODE_W{1'b0}};
    end else if (a_valid_reg) begin
      a_code_reg <= a_code_reg + 1'b1;
    end
  end

  // STAGE A: x = 2 S_c + h_c
  // a_count_reg is h_c and sum_reg has already moved on to S_c + h_c.
  wire [           X_W-1:0] a_x = {1'b0, sum_reg, 1'b0} - {{(X_W - BIN_W) {1'b0}}, a_count_reg};

  reg                       m1_valid_reg;
  reg  [           X_W-1:0] m1_x_reg;
  reg  [        CODE_W-1:0] m1_code_reg;

  // STAGE M1: LOW PARTIAL PRODUCT
  reg                       m2_valid_reg;
  reg  [           X_W-1:0] m2_x_reg;
  reg  [      PP_TOP_W-1:0] m2_pp_lo_reg;
  reg  [        CODE_W-1:0] m2_code_reg;

  // STAGE M2: HIGH PARTIAL PRODUCT
  reg                       m3_valid_reg;
  reg  [           X_W-1:0] m3_x_reg;
  reg  [      PP_TOP_W-1:0] m3_pp_lo_reg;
  reg  [       PP_HI_W-1:0] m3_pp_hi_reg;
  reg  [        CODE_W-1:0] m3_code_reg;

  // STAGE M3: 2x + HIGH PRODUCT
  reg                       m4_valid_reg;
  reg  [          HI_W-1:0] m4_partial_reg;
  reg  [PP_LO_W-X_LO_W-1:0] m4_pp_lo_top_reg;
  reg  [        CODE_W-1:0] m4_code_reg;

  // STAGE M4: PRODUCT / 2^16
  reg                       m5_valid_reg;
  reg  [          HI_W-1:0] m5_product_reg;
  reg  [        CODE_W-1:0] m5_code_reg;

  // STAGE M5: SHIFT BY K - 15
  reg                       m6_valid_reg;
  reg  [          HI_W-1:0] m6_time_reg;
  reg  [        CODE_W-1:0] m6_code_reg;

  // The low 16 bits of x * P_LO never reach the table, because the result is
  // shifted right by at least 17 and they add nothing above bit 15.
  wire [       PP_LO_W-1:0] m1_pp_lo = m1_x_reg[X_LO_W-1:0] * P_LO;
  wire [        X_LO_W-1:0] unused_pp_lo_bits = m1_pp_lo[X_LO_W-1:0];

  wire [          HI_W-1:0] m5_shifted = m5_product_reg >> (k_index_reg + 1'b1);

  always @(posedge clk) begin
    if (rst) begin
      m1_valid_reg <= 1'b0;
      m2_valid_reg <= 1'b0;
      m3_valid_reg <= 1'b0;
      m4_valid_reg <= 1'b0;
      m5_valid_reg <= 1'b0;
      m6_valid_reg <= 1'b0;
    end else begin
      m1_valid_reg <= a_valid_reg;
      m2_valid_reg <= m1_valid_reg;
      m3_valid_reg <= m2_valid_reg;
      m4_valid_reg <= m3_valid_reg;
      m5_valid_reg <= m4_valid_reg;
      m6_valid_reg <= m5_valid_reg;
    end
    m1_x_reg         <= a_x;
    m1_code_reg      <= a_code_reg;
    m2_x_reg         <= m1_x_reg;
    m2_pp_lo_reg     <= m1_pp_lo[PP_LO_W-1:X_LO_W];
    m2_code_reg      <= m1_code_reg;
    m3_x_reg         <= m2_x_reg;
    m3_pp_lo_reg     <= m2_pp_lo_reg;
    m3_pp_hi_reg     <= m2_x_reg[X_W-1:X_LO_W] * P_LO;
    m3_code_reg      <= m2_code_reg;
    m4_partial_reg   <= {2'b00, m3_x_reg, 1'b0} + {{(HI_W - PP_HI_W) {1'b0}}, m3_pp_hi_reg};
    m4_pp_lo_top_reg <= m3_pp_lo_reg;
    m4_code_reg      <= m3_code_reg;
    m5_product_reg   <= m4_partial_reg + {{(HI_W - PP_TOP_W) {1'b0}}, m4_pp_lo_top_reg};
    m5_code_reg      <= m4_code_reg;
    m6_time_reg      <= m5_shifted;
    m6_code_reg      <= m5_code_reg;
  end

  // STAGE M6: CLAMP TO ONE PERIOD
  wire [FINE_W-1:0] m6_clamped = (m6_time_reg > {{(HI_W - FINE_W) {1'b0}}, PERIOD_FINE}) ? PERIOD_FINE :
      m6_time_reg[FINE_W-1:0];

  assign write_push = m6_valid_reg;
  assign math_empty = ~(a_valid_reg | m1_valid_reg | m2_valid_reg | m3_valid_reg |
      m4_valid_reg | m5_valid_reg | m6_valid_reg);

  // TABLE WRITE QUEUE
  // Lookups may hold off table writes for any number of cycles, so the
  // sweep issues a bin only while the queue has room for every bin in the
  // pipeline.
  wire              write_valid;
  wire              unused_write_ready;
  wire [CODE_W-1:0] write_code;

  skd_fifo #(
      .WIDTH(CODE_W + FINE_W),
      .DEPTH(WRITE_DEPTH)
  ) u_write_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(write_push),
      .s_ready(unused_write_ready),
      .s_data ({m6_code_reg, m6_clamped}),
      .m_valid(write_valid),
      .m_ready(table_grant),
      .m_data ({write_code, table_wdata}),
      .level  (write_level)
  );

  assign write_empty = ~write_valid;
  assign table_valid = write_valid;
  assign table_bank  = write_bank_reg;
  assign table_addr  = {channel_reg, write_code};

  // CHECK
  // The bins must add up to exactly 2^K.
  wire [SUM_W-1:0] target = {{(SUM_W - 1) {1'b0}}, 1'b1} << (K_BASE + {2'b00, k_index_reg});
  assign sweep_ok = build_reg & ~overflow_reg & (sum_reg == target);

endmodule
