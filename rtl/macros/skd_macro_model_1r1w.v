// Simulation model of a one-read, one-write PDK register file macro.
module skd_macro_model_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 8,
    parameter ADDR_W = 6
) (
    input  wire              wclk,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in,
    input  wire              rclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output reg  [ WIDTH-1:0] rdata_out
);

    reg     [WIDTH-1:0] storage[0:DEPTH-1];
    integer             index;

    // WRITE
    // Only the bits set in the mask are written. An unknown enable or address
    // corrupts the whole array.
    always @(posedge wclk) begin
        if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
            storage[waddr_in] <= (wdata_in & wmask_in) | (storage[waddr_in] & ~wmask_in);
        end else if (wen_in !== 1'b0) begin
            for (index = 0; index < DEPTH; index = index + 1) begin
                storage[index] <= {WIDTH{1'bx}};
            end
        end
    end

    // READ
    // A read of the word written on the same edge, and any cycle without a
    // read, leave the output unknown.
    always @(posedge rclk) begin
        if (ren_in === 1'b1 && ^raddr_in !== 1'bx && !(wen_in !== 1'b0 && waddr_in === raddr_in)) begin
            rdata_out <= storage[raddr_in];
        end else begin
            rdata_out <= {WIDTH{1'bx}};
        end
    end

endmodule
