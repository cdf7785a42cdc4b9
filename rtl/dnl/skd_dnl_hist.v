// Hit queue and read-modify-write histogram of interpolator codes.
`include "skd_defines.vh"

module skd_dnl_hist #(
    parameter N_CH        = 18,
    parameter CODE_W      = `SKD_CODE_W,
    parameter BIN_W       = 21,
    parameter QUEUE_DEPTH = 16,
    parameter CH_ADDR_W   = $clog2(N_CH)
) (
    input wire clk,
    input wire rst,

    // ACCEPTED HITS
    input  wire                 s_hit_valid,
    output wire                 s_hit_ready,
    input  wire [CH_ADDR_W-1:0] s_hit_channel,
    input  wire [   CODE_W-1:0] s_hit_code,

    // SWEEP OPERATIONS
    input  wire                 sweep_valid,
    input  wire                 sweep_build,
    input  wire [CH_ADDR_W-1:0] sweep_channel,
    input  wire [   CODE_W-1:0] sweep_code,
    output wire                 sweep_issue,
    output wire                 sweep_pending,

    // RESULTS
    output wire                 hit_done,
    output wire [CH_ADDR_W-1:0] hit_done_channel,
    output wire                 bin_valid,
    output wire [    BIN_W-1:0] bin_count
);

  localparam ADDR_W = CH_ADDR_W + CODE_W;
  localparam DEPTH = N_CH << CODE_W;

  localparam [1:0] OP_HIT = 2'd0;
  localparam [1:0] OP_CLEAR = 2'd1;
  localparam [1:0] OP_BUILD = 2'd2;

  // HIT QUEUE
  wire                         queue_valid;
  wire [           ADDR_W-1:0] queue_addr;
  wire                         queue_pop;
  wire [$clog2(QUEUE_DEPTH):0] unused_queue_level;

  skd_fifo #(
      .WIDTH(ADDR_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_hit_valid),
      .s_ready(s_hit_ready),
      .s_data ({s_hit_channel, s_hit_code}),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_addr),
      .level  (unused_queue_level)
  );

  // ISSUE
  // Every operation reads its bin at issue and writes it two cycles later,
  // so a read may issue only in a cycle without a write. Queued hits go
  // before sweep operations.
  reg               p1_valid_reg;
  reg  [       1:0] p1_op_reg;
  reg  [ADDR_W-1:0] p1_addr_reg;
  reg               p2_valid_reg;
  reg  [       1:0] p2_op_reg;
  reg  [ADDR_W-1:0] p2_addr_reg;
  reg  [ BIN_W-1:0] p2_count_reg;

  wire              issue_free = ~p2_valid_reg;
  assign queue_pop   = issue_free & queue_valid;
  assign sweep_issue = issue_free & ~queue_valid & sweep_valid;

  wire              issue_valid = queue_pop | sweep_issue;
  wire [       1:0] issue_op = queue_pop ? OP_HIT : sweep_build ? OP_BUILD : OP_CLEAR;
  wire [ADDR_W-1:0] issue_addr = queue_pop ? queue_addr : {sweep_channel, sweep_code};

  // RAM PORT
  // The stage registers start from any value, so the port is closed while
  // rst is high to keep a drawn address and count out of the array.
  wire [ BIN_W-1:0] p2_wdata = (p2_op_reg == OP_HIT) ? p2_count_reg + 1'b1 : {BIN_W{1'b0}};
  wire [ BIN_W-1:0] ram_rdata;

  skd_ram_1rw #(
      .DEPTH (DEPTH),
      .WIDTH (BIN_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .en   ((issue_valid | p2_valid_reg) & ~rst),
      .write(p2_valid_reg),
      .addr (p2_valid_reg ? p2_addr_reg : issue_addr),
      .wdata(p2_wdata),
      .rdata(ram_rdata)
  );

  // READ STAGE
  // A read that issued one cycle after another to the same bin misses that
  // write, which lands in this cycle, so the written value is forwarded.
  wire forward = p2_valid_reg & (p2_addr_reg == p1_addr_reg);
  wire [BIN_W-1:0] p1_count = forward ? p2_wdata : ram_rdata;

  always @(posedge clk) begin
    if (rst) begin
      p1_valid_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= issue_valid;
      p2_valid_reg <= p1_valid_reg;
    end
    p1_op_reg    <= issue_op;
    p1_addr_reg  <= issue_addr;
    p2_op_reg    <= p1_op_reg;
    p2_addr_reg  <= p1_addr_reg;
    p2_count_reg <= p1_count;
  end

  // RESULTS
  assign sweep_pending = (p1_valid_reg & (p1_op_reg != OP_HIT)) |
      (p2_valid_reg & (p2_op_reg != OP_HIT));
  assign hit_done = p2_valid_reg & (p2_op_reg == OP_HIT);
  assign hit_done_channel = p2_addr_reg[ADDR_W-1:CODE_W];
  assign bin_valid = p2_valid_reg & (p2_op_reg == OP_BUILD);
  assign bin_count = p2_count_reg;

endmodule
