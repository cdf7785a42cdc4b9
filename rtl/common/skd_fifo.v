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

    // DEPTH CHECK
    // The pointers wrap at 2^ADDR_W and full rises there, so only a power of
    // two from 2 up works. Any other depth stops elaboration here on a module
    // that does not exist.
    generate
        if (DEPTH < 2 || (1 << ADDR_W) != DEPTH) begin : g_depth_check
            skd_fifo_depth_must_be_a_power_of_two_from_2 u_depth_check ();
        end
    endgenerate

    reg  [  WIDTH-1:0] storage                  [0:DEPTH-1];
    reg  [ ADDR_W-1:0] wr_ptr_reg;
    reg  [ ADDR_W-1:0] rd_ptr_reg;
    reg  [LEVEL_W-1:0] level_reg;
    reg                full_reg;
    reg                empty_reg;

    wire               push = s_valid & s_ready;
    wire               pop = m_valid & m_ready;

    // HANDSHAKES
    // Both sides are held off during reset so that no transfer is taken
    // against pointers that are still being cleared.
    assign s_ready = ~full_reg & ~rst;
    assign m_valid = ~empty_reg & ~rst;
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
            full_reg   <= 1'b0;
            empty_reg  <= 1'b1;
        end else begin
            if (push) begin
                wr_ptr_reg <= wr_ptr_reg + 1'b1;
            end
            if (pop) begin
                rd_ptr_reg <= rd_ptr_reg + 1'b1;
            end
            if (push & ~pop) begin
                level_reg <= level_reg + 1'b1;
                full_reg  <= (level_reg == {1'b0, {ADDR_W{1'b1}}});
                empty_reg <= 1'b0;
            end else if (pop & ~push) begin
                level_reg <= level_reg - 1'b1;
                full_reg  <= 1'b0;
                empty_reg <= (level_reg == {{ADDR_W{1'b0}}, 1'b1});
            end
        end
    end

endmodule
