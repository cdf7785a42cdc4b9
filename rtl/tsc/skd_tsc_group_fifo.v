// Group FIFO of any depth, on the shared FIFO rounded up to a power of two.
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

  localparam STORE_DEPTH = (DEPTH < 2) ? 2 : (1 << $clog2(DEPTH));
  localparam STORE_LEVEL_W = $clog2(STORE_DEPTH) + 1;
  localparam LEVEL_W = $clog2(DEPTH + 1);
  localparam [STORE_LEVEL_W-1:0] FULL = DEPTH[STORE_LEVEL_W-1:0];

  // The store may have room past DEPTH, but the FIFO refuses a group there so
  // that its overflow flag keeps the bound of DEPTH groups.
  wire                     store_ready;
  wire [STORE_LEVEL_W-1:0] store_level;

  skd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(STORE_DEPTH)
  ) u_store (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid & s_ready),
      .s_ready(store_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .level  (store_level)
  );

  assign s_ready = store_ready & (store_level != FULL);
  assign level   = store_level[LEVEL_W-1:0];

endmodule
