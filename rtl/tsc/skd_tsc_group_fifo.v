// Group FIFO of any depth, from a head and a tail FIFO of power-of-two depths.
module skd_tsc_group_fifo #(
    parameter WIDTH = 50,
    parameter DEPTH = 72
) (
    input wire clk,
    input wire rst,

    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,

    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,

    output wire [$clog2(DEPTH+1)-1:0] level
);

  // A power of two takes one FIFO. Any other depth takes a tail of the
  // largest power of two below it and a head of the smallest power of two
  // that makes HEAD_DEPTH + TAIL_DEPTH > DEPTH (64 and 16 for 72 entries,
  // where one FIFO would need 128).
  localparam SINGLE = (DEPTH < 4) || ((1 << $clog2(DEPTH)) == DEPTH);
  localparam TAIL_DEPTH = SINGLE ? 2 : (1 << ($clog2(DEPTH) - 1));
  localparam HEAD_MIN = DEPTH + 1 - TAIL_DEPTH;
  localparam HEAD_DEPTH = SINGLE ? ((DEPTH < 2) ? 2 : (1 << $clog2(
      DEPTH
  ))) : (1 << $clog2(
      HEAD_MIN
  ));
  localparam HEAD_LEVEL_W = $clog2(HEAD_DEPTH) + 1;
  localparam TAIL_LEVEL_W = $clog2(TAIL_DEPTH) + 1;
  localparam LEVEL_W = $clog2(DEPTH + 1);
  localparam [LEVEL_W-1:0] FULL = DEPTH[LEVEL_W-1:0];

  // ROUTING
  // A group goes to the head while the tail is empty and the head has room,
  // and to the tail otherwise. The tail refills the head one group a cycle.
  // The tail grows only while the head is full, and the head then stays
  // within one group of full until the tail is empty. So the head is never
  // empty while the tail holds groups, and the tail holds at most
  // DEPTH - HEAD_DEPTH + 1 groups, below its depth.
  wire                    push = s_valid & s_ready;
  wire                    head_ready;
  wire                    tail_valid;
  wire                    tail_ready;
  wire [       WIDTH-1:0] tail_data;
  wire                    push_head = push & ~tail_valid & head_ready;
  wire                    push_tail = push & ~push_head;
  wire                    refill = tail_valid & head_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    tail_refused = push_tail & ~tail_ready;  // read by the bound checker
  wire [HEAD_LEVEL_W-1:0] head_level;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [     LEVEL_W-1:0] level_reg;

  skd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(HEAD_DEPTH)
  ) u_head (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push_head | refill),
      .s_ready(head_ready),
      .s_data (refill ? tail_data : s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .level  (head_level)
  );

  generate
    if (SINGLE) begin : g_single
      assign tail_valid = 1'b0;
      assign tail_ready = 1'b1;
      assign tail_data  = {WIDTH{1'b0}};
    end else begin : g_tail
      /* verilator lint_off UNUSEDSIGNAL */
      wire [TAIL_LEVEL_W-1:0] tail_level;
      /* verilator lint_on UNUSEDSIGNAL */

      skd_fifo #(
          .WIDTH(WIDTH),
          .DEPTH(TAIL_DEPTH)
      ) u_tail (
          .clk    (clk),
          .rst    (rst),
          .s_valid(push_tail),
          .s_ready(tail_ready),
          .s_data (s_data),
          .m_valid(tail_valid),
          .m_ready(refill),
          .m_data (tail_data),
          .level  (tail_level)
      );
    end
  endgenerate

  // LEVEL
  always @(posedge clk) begin
    if (rst) begin
      level_reg <= {LEVEL_W{1'b0}};
    end else if (push && !(m_valid && m_ready)) begin
      level_reg <= level_reg + 1'b1;
    end else if (!push && m_valid && m_ready) begin
      level_reg <= level_reg - 1'b1;
    end
  end

  assign s_ready = (level_reg != FULL) & ~rst;
  assign level   = level_reg;

endmodule
