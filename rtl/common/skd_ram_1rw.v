// Single-port RAM with a read latency of one cycle.
module skd_ram_1rw #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 8,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              en,
    input  wire              write,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

    // MACRO SELECTION
    // Arrays over 4,096 bits are built from PDK macros when SKD_RAM_MACROS is
    // defined, picked by the footprint rule of the shared macro table.
`include "skd_ram_macros.vh"

`ifdef SKD_RAM_MACROS
    localparam USE_MACROS = (DEPTH * WIDTH > 4096);
`else
    localparam USE_MACROS = 0;
`endif

    generate
        if (!USE_MACROS) begin : g_flops

            // FLOP ARRAY
            reg [WIDTH-1:0] storage[0:DEPTH-1];
            reg [WIDTH-1:0] rdata_reg;

            always @(posedge clk) begin
                if (en) begin
                    if (write) begin
                        storage[addr] <= wdata;
                        rdata_reg     <= {WIDTH{1'bx}};
                    end else begin
                        rdata_reg <= storage[addr];
                    end
                end
            end

            assign rdata = rdata_reg;

        end else begin : g_macros

            localparam KIND = best_macro(MACRO_FAKERAM7_2048X39, MACRO_FAKERAM7_64X21);
            localparam MACRO_D = macro_depth(KIND);
            localparam MACRO_W = macro_width(KIND);
            localparam MACRO_AW = $clog2(MACRO_D);
            localparam ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
            localparam COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
            localparam ROW_BITS = COLUMNS * MACRO_W;
            localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
            localparam ADDR_PAD = MACRO_AW + ROW_W;

            wire [ADDR_PAD-1:0] addr_wide;
            wire [MACRO_AW-1:0] tile_addr = addr_wide[MACRO_AW-1:0];
            wire [ROW_W-1:0] row = (ROWS > 1) ? addr_wide[ADDR_PAD-1:MACRO_AW] : {ROW_W{1'b0}};
            wire [ROW_BITS-1:0] wdata_wide = {{(ROW_BITS - WIDTH) {1'b0}}, wdata};
            wire [(1<<ROW_W)*ROW_BITS-1:0] tile_rdata;

            reg [ROW_W-1:0] row_reg;
            reg read_reg;
            reg [WIDTH-1:0] hold_reg;
            wire [ROW_BITS-1:0] row_rdata = tile_rdata[row_reg*ROW_BITS+:ROW_BITS];

            if (ADDR_PAD > ADDR_W) begin : g_addr_pad
                assign addr_wide = {{(ADDR_PAD - ADDR_W) {1'b0}}, addr};
            end else begin : g_addr_cut
                assign addr_wide = addr[ADDR_PAD-1:0];
            end

            // Rows past the last macro row read as zero, so that the row
            // select never indexes past the end of the vector.
            if ((1 << ROW_W) > ROWS) begin : g_row_pad
                assign tile_rdata[(1<<ROW_W)*ROW_BITS-1:ROWS*ROW_BITS] = {((1 << ROW_W) - ROWS) * ROW_BITS{1'b0}};
            end

            // TILES
            genvar r, c;
            for (r = 0; r < ROWS; r = r + 1) begin : g_row
                localparam [ROW_W-1:0] ROW_INDEX = r;
                wire row_en = en & (row == ROW_INDEX);
                for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
                    wire [MACRO_W-1:0] tile_wdata = wdata_wide[c*MACRO_W+:MACRO_W];
                    wire [MACRO_W-1:0] tile_out;
                    assign tile_rdata[r*ROW_BITS+c*MACRO_W+:MACRO_W] = tile_out;
                    if (KIND == MACRO_FAKERAM7_2048X39) begin : g_2048x39
                        fakeram7_2048x39 u_macro (
                            .clk(clk),
                            .ce_in(row_en),
                            .we_in(write),
                            .addr_in(tile_addr),
                            .wd_in(tile_wdata),
                            .rd_out(tile_out)
                        );
                    end else if (KIND == MACRO_FAKERAM_256X64) begin : g_256x64
                        fakeram_256x64 u_macro (
                            .clk(clk),
                            .ce_in(row_en),
                            .we_in(write),
                            .addr_in(tile_addr),
                            .wd_in(tile_wdata),
                            .rd_out(tile_out)
                        );
                    end else if (KIND == MACRO_FAKERAM7_256X32) begin : g_256x32
                        fakeram7_256x32 u_macro (
                            .clk(clk),
                            .ce_in(row_en),
                            .we_in(write),
                            .addr_in(tile_addr),
                            .wd_in(tile_wdata),
                            .rd_out(tile_out)
                        );
                    end else begin : g_64x21
                        fakeram7_64x21 u_macro (
                            .clk(clk),
                            .ce_in(row_en),
                            .we_in(write),
                            .addr_in(tile_addr),
                            .wd_in(tile_wdata),
                            .rd_out(tile_out)
                        );
                    end
                end
            end

            // READ DATA HOLD
            // The macros give no read data in a cycle without a read, so the
            // last read word is held here until the next access.
            always @(posedge clk) begin
                if (en) begin
                    row_reg <= row;
                end
                read_reg <= en & ~write;
                if (en & write) begin
                    hold_reg <= {WIDTH{1'bx}};
                end else if (read_reg) begin
                    hold_reg <= row_rdata[WIDTH-1:0];
                end
            end

            assign rdata = read_reg ? row_rdata[WIDTH-1:0] : hold_reg;

        end
    endgenerate

endmodule
