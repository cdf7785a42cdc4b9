// Interpolator capture: arming, per-channel code FIFOs and the group FIFO.
`include "skd_defines.vh"

module skd_tsc_capture #(
    parameter N_CH        = 18,
    parameter CODE_DEPTH  = 4,
    parameter GROUP_DEPTH = 72
) (
    input wire clk,
    input wire rst,

    // INTERPOLATORS
    input wire [            N_CH-1:0] tdc_valid,
    input wire [N_CH*`SKD_CODE_W-1:0] tdc_code,
    input wire [   `SKD_COARSE_W-1:0] coarse_count,
    input wire [            N_CH-1:0] armed,
    input wire [            N_CH-1:0] cal_active,

    // GROUP HEAD
    output wire                     m_group_valid,
    input  wire                     m_group_ready,
    output wire [`SKD_COARSE_W-1:0] m_group_coarse,
    output wire [         N_CH-1:0] m_group_hits,

    // CODE HEADS, {cal, code} per channel
    output wire [N_CH*(`SKD_CODE_W+1)-1:0] code_head,
    input  wire [                N_CH-1:0] code_pop,

    // STATUS
    output wire [N_CH-1:0] drop,
    output wire            busy,
    output wire            group_overflow
);

  localparam CODE_W = `SKD_CODE_W;
  localparam ENTRY_W = CODE_W + 1;
  localparam GROUP_W = `SKD_COARSE_W + N_CH;
  localparam CAPTURE_DELAY = 3;
  localparam SETTLE_W = 2;

  // The interpolator reports three cycles after the sampling edge, so the
  // first three strobes after reset belong to edges before it and are ignored.
  reg  [SETTLE_W-1:0] settle_reg;
  wire                live = (settle_reg == CAPTURE_DELAY);

  always @(posedge clk) begin
    if (rst) begin
      settle_reg <= {SETTLE_W{1'b0}};
    end else if (!live) begin
      settle_reg <= settle_reg + 1'b1;
    end
  end

  // INPUT STAGE
  reg [            N_CH-1:0] in_valid_reg;
  reg [            N_CH-1:0] in_cal_reg;
  reg [N_CH*`SKD_CODE_W-1:0] in_code_reg;
  reg [   `SKD_COARSE_W-1:0] in_coarse_reg;

  always @(posedge clk) begin
    if (rst) begin
      in_valid_reg <= {N_CH{1'b0}};
    end else begin
      in_valid_reg <= tdc_valid & armed & {N_CH{live}};
    end
  end

  always @(posedge clk) begin
    in_cal_reg    <= cal_active;
    in_code_reg   <= tdc_code;
    in_coarse_reg <= coarse_count - CAPTURE_DELAY;
  end

  // CODE FIFOS
  wire [N_CH-1:0] code_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [N_CH-1:0] code_valid;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire [N_CH-1:0] code_room;
  wire [N_CH-1:0] accepted = in_valid_reg & code_room;

  genvar ch;
  generate
    for (ch = 0; ch < N_CH; ch = ch + 1) begin : g_code
      wire [$clog2(CODE_DEPTH):0] level;

      skd_fifo #(
          .WIDTH(ENTRY_W),
          .DEPTH(CODE_DEPTH)
      ) u_code_fifo (
          .clk    (clk),
          .rst    (rst),
          .s_valid(in_valid_reg[ch]),
          .s_ready(code_ready[ch]),
          .s_data ({in_cal_reg[ch], in_code_reg[ch*CODE_W+:CODE_W]}),
          .m_valid(code_valid[ch]),
          .m_ready(code_pop[ch]),
          .m_data (code_head[ch*ENTRY_W+:ENTRY_W]),
          .level  (level)
      );

      // The group takes the room from the level, which is a register, rather
      // than from the FIFO's ready, whose reset term would otherwise reach
      // the write of every group word. In reset the group FIFO's pointers are
      // cleared, so a group written there is never read.
      assign code_room[ch] = (level != CODE_DEPTH[$clog2(CODE_DEPTH):0]);
    end
  endgenerate

  assign drop = in_valid_reg & ~code_ready & {N_CH{~rst}};

  // GROUP FIFO
  // Every group holds at least one code that stays in its code FIFO until
  // the record leaves the merge, so CODE_DEPTH x N_CH entries never refuse a
  // group (asserted by the bound checker).
  wire                         group_push = |accepted;
  wire                         group_ready;
  wire [          GROUP_W-1:0] group_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(GROUP_DEPTH):0] group_level;
  /* verilator lint_on UNUSEDSIGNAL */

  skd_fifo #(
      .WIDTH(GROUP_W),
      .DEPTH(GROUP_DEPTH)
  ) u_group_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(group_push),
      .s_ready(group_ready),
      .s_data ({in_coarse_reg, accepted}),
      .m_valid(m_group_valid),
      .m_ready(m_group_ready),
      .m_data (group_head),
      .level  (group_level)
  );

  assign m_group_coarse = group_head[N_CH+:`SKD_COARSE_W];
  assign m_group_hits   = group_head[0+:N_CH];

  assign busy           = (|in_valid_reg) | m_group_valid;
  assign group_overflow = group_push & ~group_ready & ~rst;

endmodule
