// Simulation model of a single-port PDK macro without a write mask.
module skd_macro_model_1rw #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 8,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output reg  [ WIDTH-1:0] rd_out
);

    reg [WIDTH-1:0] storage[0:DEPTH-1];
    integer index;

    wire address_known = (^addr_in !== 1'bx);
    wire clean_read = (ce_in === 1'b1) && (we_in === 1'b0) && address_known;
    wire clean_write = (ce_in === 1'b1) && (we_in === 1'b1) && address_known;
    wire idle = (ce_in === 1'b0);
    wire any_read = (ce_in === 1'b1) && (we_in === 1'b0);

    // The output is unknown after any cycle that is not a read, so that a
    // wrapper which relies on the macro holding its data fails in simulation.
    // An unknown enable, write strobe or write address corrupts the whole array.
    always @(posedge clk) begin
        if (clean_read) begin
            rd_out <= storage[addr_in];
        end else begin
            rd_out <= {WIDTH{1'bx}};
        end

        if (clean_write) begin
            storage[addr_in] <= wd_in;
        end else if (!idle && !any_read) begin
            for (index = 0; index < DEPTH; index = index + 1) begin
                storage[index] <= {WIDTH{1'bx}};
            end
        end
    end

endmodule
