// Per-channel calibration state, hit acceptance and table selection.
`include "skd_defines.vh"

module skd_dnl_ctrl #(
    parameter N_CH      = 18,
    parameter CODE_W    = `SKD_CODE_W,
    parameter COUNT_W   = 21,
    parameter CH_ADDR_W = $clog2(N_CH)
) (
    input wire clk,
    input wire rst,
    input wire run,

    // CALIBRATION HITS
    input wire                 s_hit_valid,
    input wire [`SKD_CH_W-1:0] s_hit_channel,
    input wire [   CODE_W-1:0] s_hit_code,

    // HIT QUEUE
    output wire                 push_valid,
    input  wire                 push_ready,
    output wire [CH_ADDR_W-1:0] push_channel,
    output wire [   CODE_W-1:0] push_code,
    input  wire                 hit_done,
    input  wire [CH_ADDR_W-1:0] hit_done_channel,

    // HOST COMMANDS
    input wire                 start_valid,
    input wire [     N_CH-1:0] start_mask,
    input wire [          2:0] start_k_index,
    input wire [          7:0] start_m_minus_1,
    input wire                 abort_valid,
    input wire [     N_CH-1:0] abort_mask,
    input wire                 swap_valid,
    input wire [CH_ADDR_W-1:0] swap_channel,

    // SWEEP EVENTS
    input wire                 sweep_start,
    input wire                 sweep_end,
    input wire                 sweep_build,
    input wire [CH_ADDR_W-1:0] sweep_channel,
    input wire                 sweep_bank,
    input wire                 sweep_ok,

    // CHANNEL STATE
    output wire [        N_CH-1:0] clear_ready,
    output wire [        N_CH-1:0] build_ready,
    output wire [      3*N_CH-1:0] k_index,
    output wire [        N_CH-1:0] bank,
    output wire [        N_CH-1:0] uncal,
    output wire [        N_CH-1:0] calibrating,
    output wire [        N_CH-1:0] building,
    output wire [        N_CH-1:0] calibrated,
    output wire [        N_CH-1:0] busy,
    output wire [N_CH*COUNT_W-1:0] hit_count,

    // FRONT ENDS AND EVENTS
    output wire [N_CH-1:0] fe_cal_sel,
    output wire [N_CH-1:0] cal_active,
    output wire            hit_drop,
    output wire            cal_done,
    output wire            cal_error
);

  localparam FLIGHT_W = 5;
  localparam [2:0] LAST_SHIFT = 3'd5;  // COUNT_W - 16

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_CLEAR_WAIT = 3'd1;
  localparam [2:0] S_CLEARING = 3'd2;
  localparam [2:0] S_COUNT = 3'd3;
  localparam [2:0] S_FULL = 3'd4;
  localparam [2:0] S_BUILDING = 3'd5;

  // HIT STAGE
  reg                 hit_valid_reg;
  reg [`SKD_CH_W-1:0] hit_channel_reg;
  reg [   CODE_W-1:0] hit_code_reg;

  always @(posedge clk) begin
    if (rst) begin
      hit_valid_reg <= 1'b0;
    end else begin
      hit_valid_reg <= s_hit_valid & run;
    end
    hit_channel_reg <= s_hit_channel;
    hit_code_reg    <= s_hit_code;
  end

  wire [N_CH-1:0] counting;
  wire [N_CH-1:0] take;
  wire [N_CH-1:0] last;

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

  wire [CH_ADDR_W-1:0] hit_index = hit_channel_reg[CH_ADDR_W-1:0];
  wire hit_in_range = ({{(32 - `SKD_CH_W) {1'b0}}, hit_channel_reg} < N_CH);
  wire hit_counted = hit_valid_reg & hit_in_range & channel_bit(counting, hit_index);

  assign push_valid   = hit_counted & channel_bit(take, hit_index);
  assign push_channel = hit_index;
  assign push_code    = hit_code_reg;
  wire hit_accept = push_valid & push_ready;

  // SWEEP END OUTCOME
  wire [N_CH-1:0] good_vector;
  wire [N_CH-1:0] bad_vector;
  reg cal_done_reg;
  reg cal_error_reg;
  reg hit_drop_reg;

  // CHANNELS
  genvar ch;
  generate
    for (ch = 0; ch < N_CH; ch = ch + 1) begin : g_channel
      reg [2:0] state_reg;
      reg [2:0] state_next;
      reg abort_reg;
      reg [2:0] k_index_reg;
      reg [7:0] m_minus_1_reg;
      reg [7:0] prescale_reg;
      reg [COUNT_W-1:0] count_reg;
      reg [FLIGHT_W-1:0] in_flight_reg;
      reg bank_reg;
      reg uncal_reg;
      reg calibrated_reg;

      wire hit_here = hit_counted & (hit_index == ch);
      wire accept_here = hit_accept & (hit_index == ch);
      wire done_here = hit_done & (hit_done_channel == ch);
      wire start_here = start_valid & start_mask[ch] & (state_reg == S_IDLE);
      wire abort_here = abort_valid & abort_mask[ch];
      wire sweep_here = sweep_channel == ch;
      wire end_here = sweep_end & sweep_here;
      wire build_kept = end_here & ~abort_reg & ~abort_here & (state_reg == S_BUILDING);
      wire build_good = build_kept & sweep_ok;
      wire build_bad = build_kept & ~sweep_ok;
      wire [COUNT_W-1:0] count_last = {COUNT_W{1'b1}} >> (LAST_SHIFT - k_index_reg);

      assign counting[ch] = (state_reg == S_COUNT);
      assign take[ch]     = (prescale_reg == m_minus_1_reg);
      assign last[ch]     = (count_reg == count_last);

      always @(*) begin
        state_next = state_reg;
        case (state_reg)
          S_IDLE: begin
            if (start_here) begin
              state_next = S_CLEAR_WAIT;
            end
          end
          S_CLEAR_WAIT: begin
            if (abort_here) begin
              state_next = S_IDLE;
            end else if (sweep_start & sweep_here & ~sweep_build) begin
              state_next = S_CLEARING;
            end
          end
          S_CLEARING: begin
            if (end_here) begin
              state_next = (abort_reg | abort_here) ? S_IDLE : S_COUNT;
            end
          end
          S_COUNT: begin
            if (abort_here) begin
              state_next = S_IDLE;
            end else if (accept_here & last[ch]) begin
              state_next = S_FULL;
            end
          end
          S_FULL: begin
            if (abort_here) begin
              state_next = S_IDLE;
            end else if (sweep_start & sweep_here & sweep_build) begin
              state_next = S_BUILDING;
            end
          end
          S_BUILDING: begin
            if (end_here) begin
              state_next = S_IDLE;
            end
          end
          default: begin
            state_next = S_IDLE;
          end
        endcase
      end

      always @(posedge clk) begin
        if (rst) begin
          state_reg      <= S_IDLE;
          abort_reg      <= 1'b0;
          k_index_reg    <= 3'd0;
          m_minus_1_reg  <= 8'd0;
          prescale_reg   <= 8'd0;
          count_reg      <= {COUNT_W{1'b0}};
          in_flight_reg  <= {FLIGHT_W{1'b0}};
          bank_reg       <= 1'b0;
          uncal_reg      <= 1'b1;
          calibrated_reg <= 1'b0;
        end else begin
          state_reg     <= state_next;
          in_flight_reg <= in_flight_reg + accept_here - done_here;

          // An abort of a channel that is being swept takes effect at the
          // end of the sweep, which must run to the last bin.
          if (state_next == S_IDLE) begin
            abort_reg <= 1'b0;
          end else if (abort_here & ((state_reg == S_CLEARING) | (state_reg == S_BUILDING))) begin
            abort_reg <= 1'b1;
          end

          if (start_here) begin
            k_index_reg    <= start_k_index;
            m_minus_1_reg  <= start_m_minus_1;
            prescale_reg   <= 8'd0;
            count_reg      <= {COUNT_W{1'b0}};
            calibrated_reg <= 1'b0;
          end else if (hit_here) begin
            prescale_reg <= take[ch] ? 8'd0 : prescale_reg + 1'b1;
            if (accept_here) begin
              count_reg <= count_reg + 1'b1;
            end
          end

          if (build_good) begin
            bank_reg       <= sweep_bank;
            uncal_reg      <= 1'b0;
            calibrated_reg <= 1'b1;
          end else if (swap_valid & (swap_channel == ch) & (state_reg == S_IDLE)) begin
            bank_reg  <= ~bank_reg;
            uncal_reg <= 1'b0;
          end
        end
      end

      assign clear_ready[ch] = (state_reg == S_CLEAR_WAIT) & (in_flight_reg == 0);
      assign build_ready[ch] = (state_reg == S_FULL) & (in_flight_reg == 0);
      assign k_index[3*ch+:3] = k_index_reg;
      assign bank[ch] = bank_reg;
      assign uncal[ch] = uncal_reg;
      assign calibrating[ch] = (state_reg != S_IDLE) & (state_reg != S_BUILDING);
      assign building[ch] = (state_reg == S_BUILDING);
      assign calibrated[ch] = calibrated_reg;
      assign busy[ch] = (state_reg != S_IDLE);
      assign hit_count[COUNT_W*ch+:COUNT_W] = count_reg;
      assign fe_cal_sel[ch] = (state_reg == S_COUNT) & ~rst;
      assign cal_active[ch] = (state_reg != S_IDLE);
      assign good_vector[ch] = build_good;
      assign bad_vector[ch] = build_bad;
    end
  endgenerate

  // EVENTS
  always @(posedge clk) begin
    if (rst) begin
      cal_done_reg  <= 1'b0;
      cal_error_reg <= 1'b0;
      hit_drop_reg  <= 1'b0;
    end else begin
      cal_done_reg  <= |good_vector;
      cal_error_reg <= |bad_vector;
      hit_drop_reg  <= push_valid & ~push_ready;
    end
  end

  assign cal_done  = cal_done_reg & ~rst;
  assign cal_error = cal_error_reg & ~rst;
  assign hit_drop  = hit_drop_reg;

endmodule
