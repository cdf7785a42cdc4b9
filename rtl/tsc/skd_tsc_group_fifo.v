// Group FIFO in flops, show-ahead, for a depth that need not be a power of two.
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

  localparam ADDR_W = $clog2(DEPTH);
  localparam LEVEL_W = $clog2(DEPTH + 1);
  localparam [ADDR_W-1:0] LAST = DEPTH[ADDR_W-1:0] - 1'b1;
  localparam [LEVEL_W-1:0] FULL = DEPTH[LEVEL_W-1:0];

  reg  [  WIDTH-1:0] storage                  [0:DEPTH-1];
  reg  [ ADDR_W-1:0] wr_ptr_reg;
  reg  [ ADDR_W-1:0] rd_ptr_reg;
  reg  [LEVEL_W-1:0] level_reg;

  wire               push = s_valid & s_ready;
  wire               pop = m_valid & m_ready;

  // HANDSHAKES
  assign s_ready = (level_reg != FULL) & ~rst;
  assign m_valid = (level_reg != {LEVEL_W{1'b0}}) & ~rst;
  assign m_data  = storage[rd_ptr_reg];
  assign level   = level_reg;

  // STORAGE
  always @(posedge clk) begin
    if (push) begin
      storage[wr_ptr_reg] <= s_data;
    end
  end

  // POINTERS AND LEVEL
  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {ADDR_W{1'b0}};
      rd_ptr_reg <= {ADDR_W{1'b0}};
      level_reg  <= {LEVEL_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST) ? {ADDR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= (rd_ptr_reg == LAST) ? {ADDR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      if (push & ~pop) begin
        level_reg <= level_reg + 1'b1;
      end else if (pop & ~push) begin
        level_reg <= level_reg - 1'b1;
      end
    end
  end

endmodule
