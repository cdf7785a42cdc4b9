// Synchronous FIFO in flops with a show-ahead output.
module skd_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 16
) (
    input wire clk,
    input wire rst,

    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,

    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,

    output wire [$clog2(DEPTH):0] level
);

    localparam ADDR_W = $clog2(DEPTH);
    localparam LEVEL_W = ADDR_W + 1;
    localparam [ADDR_W-1:0] LAST = DEPTH[ADDR_W-1:0] - 1'b1;
    localparam [LEVEL_W-1:0] ONE_LEFT = DEPTH[LEVEL_W-1:0] - 1'b1;

    // DEPTH CHECK
    // A depth below 2 stops elaboration here on a module that does not exist.
    generate
        if (DEPTH < 2) begin : g_depth_check
            skd_fifo_depth_must_be_at_least_2 u_depth_check ();
        end
    endgenerate

    reg  [  WIDTH-1:0] storage                  [0:DEPTH-1];
    reg  [ ADDR_W-1:0] wr_ptr_reg;
    reg  [ ADDR_W-1:0] rd_ptr_reg;
    reg  [LEVEL_W-1:0] level_reg;
    reg                full_reg;
    reg                empty_reg;

    wire               store = s_valid & ~full_reg;
    wire               take = ~empty_reg & m_ready;

    // HANDSHAKES
    // Both sides are held off during reset so that no transfer is taken
    // against pointers that are still being cleared.
    assign s_ready = ~full_reg & ~rst;
    assign m_valid = ~empty_reg & ~rst;
    assign m_data  = storage[rd_ptr_reg];
    assign level   = level_reg;

    // STORAGE
    // The write enable leaves out the reset term of s_ready, which keeps rst
    // off the enable of every word. A word written during reset is never
    // read, because reset clears the pointers and the empty flag.
    always @(posedge clk) begin
        if (store) begin
            storage[wr_ptr_reg] <= s_data;
        end
    end

    // POINTERS AND LEVEL
    // A pointer at DEPTH - 1 steps back to 0, so the depth need not be a
    // power of two. Out of reset a push is a store and a pop a take, so the
    // reset terms of the handshakes stay off the pointer and level adders.
    always @(posedge clk) begin
        if (rst) begin
            wr_ptr_reg <= {ADDR_W{1'b0}};
            rd_ptr_reg <= {ADDR_W{1'b0}};
            level_reg  <= {LEVEL_W{1'b0}};
            full_reg   <= 1'b0;
            empty_reg  <= 1'b1;
        end else begin
            if (store) begin
                wr_ptr_reg <= (wr_ptr_reg == LAST) ? {ADDR_W{1'b0}} : wr_ptr_reg + 1'b1;
            end
            if (take) begin
                rd_ptr_reg <= (rd_ptr_reg == LAST) ? {ADDR_W{1'b0}} : rd_ptr_reg + 1'b1;
            end
            if (store & ~take) begin
                level_reg <= level_reg + 1'b1;
                full_reg  <= (level_reg == ONE_LEFT);
                empty_reg <= 1'b0;
            end else if (take & ~store) begin
                level_reg <= level_reg - 1'b1;
                full_reg  <= 1'b0;
                empty_reg <= (level_reg == {{ADDR_W{1'b0}}, 1'b1});
            end
        end
    end

endmodule
