// Group merge and stamp: one record per cycle in (coarse, channel) order.
`include "skd_defines.vh"

module skd_tsc_merge #(
    parameter N_CH = 18
) (
    input wire clk,
    input wire rst,

    // GROUP HEAD
    input  wire                     s_group_valid,
    output wire                     s_group_ready,
    input  wire [`SKD_COARSE_W-1:0] s_group_coarse,
    input  wire [         N_CH-1:0] s_group_hits,

    // CODE HEADS
    input  wire [N_CH*(`SKD_CODE_W+1)-1:0] code_head,
    output wire [                N_CH-1:0] code_pop,

    // TOD HISTORY
    output wire                        hist_rd_en,
    output wire [`SKD_HIST_ADDR_W-1:0] hist_rd_addr,
    input  wire [     `SKD_TIME_W-1:0] hist_rd_data,

    // STAMPED RECORDS
    output wire                     m_stamp_valid,
    output wire [    `SKD_CH_W-1:0] m_stamp_channel,
    output wire [  `SKD_CODE_W-1:0] m_stamp_code,
    output wire                     m_stamp_cal,
    output wire [`SKD_COARSE_W-1:0] m_stamp_coarse,
    output wire [  `SKD_TIME_W-1:0] m_stamp_time,

    // EMIT STAGE, for the watermark
    output wire                     emit_valid,
    output wire [  `SKD_TIME_W-1:0] emit_time,
    output wire [`SKD_COARSE_W-1:0] emit_coarse,
    output wire                     busy
);

  localparam CODE_W = `SKD_CODE_W;
  localparam ENTRY_W = CODE_W + 1;
  localparam CH_W = `SKD_CH_W;

  // HEAD STAGE
  reg                      head_valid_reg;
  reg  [`SKD_COARSE_W-1:0] head_coarse_reg;
  reg  [         N_CH-1:0] head_hits_reg;

  // FETCH STAGE (history read in flight)
  reg                      fetch_valid_reg;
  reg                      fetch_fresh_reg;
  reg  [`SKD_COARSE_W-1:0] fetch_coarse_reg;
  reg  [         N_CH-1:0] fetch_hits_reg;
  reg  [  `SKD_TIME_W-1:0] fetch_time_reg;

  // EMIT STAGE
  reg                      emit_valid_reg;
  reg  [`SKD_COARSE_W-1:0] emit_coarse_reg;
  reg  [         N_CH-1:0] emit_rest_reg;
  reg  [  `SKD_TIME_W-1:0] emit_time_reg;

  // LOWEST REMAINING CHANNEL
  wire [         N_CH-1:0] select = emit_rest_reg & ~(emit_rest_reg - 1'b1);
  wire [         N_CH-1:0] rest_after = emit_rest_reg & ~select;
  wire                     emit_last = (rest_after == {N_CH{1'b0}});
  wire                     emit_free = ~emit_valid_reg | emit_last;

  wire                     fetch_move = fetch_valid_reg & emit_free;
  wire                     fetch_free = ~fetch_valid_reg | fetch_move;
  wire                     head_move = head_valid_reg & fetch_free;
  wire                     head_free = ~head_valid_reg | head_move;

  wire [  `SKD_TIME_W-1:0] fetch_time = fetch_fresh_reg ? hist_rd_data : fetch_time_reg;

  assign s_group_ready = head_free & ~rst;
  assign hist_rd_en    = head_move;
  assign hist_rd_addr  = head_coarse_reg[`SKD_HIST_ADDR_W-1:0];
  assign code_pop      = select & {N_CH{emit_valid_reg}};

  always @(posedge clk) begin
    if (rst) begin
      head_valid_reg  <= 1'b0;
      fetch_valid_reg <= 1'b0;
      fetch_fresh_reg <= 1'b0;
      emit_valid_reg  <= 1'b0;
      emit_rest_reg   <= {N_CH{1'b0}};
    end else begin
      if (head_free) begin
        head_valid_reg <= s_group_valid;
      end
      if (fetch_free) begin
        fetch_valid_reg <= head_valid_reg;
      end
      fetch_fresh_reg <= head_move;
      if (emit_free) begin
        emit_valid_reg <= fetch_valid_reg;
        emit_rest_reg  <= fetch_valid_reg ? fetch_hits_reg : {N_CH{1'b0}};
      end else begin
        emit_rest_reg <= rest_after;
      end
    end
  end

  always @(posedge clk) begin
    if (head_free) begin
      head_coarse_reg <= s_group_coarse;
      head_hits_reg   <= s_group_hits;
    end
    if (head_move) begin
      fetch_coarse_reg <= head_coarse_reg;
      fetch_hits_reg   <= head_hits_reg;
    end
    fetch_time_reg <= fetch_time;
    if (fetch_move) begin
      emit_coarse_reg <= fetch_coarse_reg;
      emit_time_reg   <= fetch_time;
    end
  end

  // ONE-HOT CODE MUX AND CHANNEL NUMBER
  reg     [ENTRY_W-1:0] entry;
  reg     [   CH_W-1:0] channel;
  integer               index;

  always @(*) begin
    entry   = {ENTRY_W{1'b0}};
    channel = {CH_W{1'b0}};
    for (index = 0; index < N_CH; index = index + 1) begin
      entry   = entry | (code_head[index*ENTRY_W+:ENTRY_W] & {ENTRY_W{select[index]}});
      channel = channel | (index[CH_W-1:0] & {CH_W{select[index]}});
    end
  end

  // STAMP OUTPUT
  reg                     stamp_valid_reg;
  reg [         CH_W-1:0] stamp_channel_reg;
  reg [       CODE_W-1:0] stamp_code_reg;
  reg                     stamp_cal_reg;
  reg [`SKD_COARSE_W-1:0] stamp_coarse_reg;
  reg [  `SKD_TIME_W-1:0] stamp_time_reg;

  always @(posedge clk) begin
    if (rst) begin
      stamp_valid_reg <= 1'b0;
    end else begin
      stamp_valid_reg <= emit_valid_reg;
    end
  end

  always @(posedge clk) begin
    stamp_channel_reg <= channel;
    stamp_code_reg    <= entry[CODE_W-1:0];
    stamp_cal_reg     <= entry[CODE_W];
    stamp_coarse_reg  <= emit_coarse_reg;
    stamp_time_reg    <= emit_time_reg;
  end

  assign m_stamp_valid   = stamp_valid_reg & ~rst;
  assign m_stamp_channel = stamp_channel_reg;
  assign m_stamp_code    = stamp_code_reg;
  assign m_stamp_cal     = stamp_cal_reg;
  assign m_stamp_coarse  = stamp_coarse_reg;
  assign m_stamp_time    = stamp_time_reg;

  assign emit_valid      = emit_valid_reg;
  assign emit_time       = emit_time_reg;
  assign emit_coarse     = emit_coarse_reg;
  assign busy            = head_valid_reg | fetch_valid_reg;

endmodule
