// RAM with one read and one write port and a read latency of one cycle.
module skd_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 8,
    parameter ADDR_W = 6
) (
    input wire clk,

    input wire              wr_en,
    input wire [ADDR_W-1:0] wr_addr,
    input wire [ WIDTH-1:0] wr_data,

    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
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
            reg [WIDTH-1:0] rd_data_reg;
            wire collide = wr_en & rd_en & (wr_addr == rd_addr);

            always @(posedge clk) begin
                if (wr_en) begin
                    storage[wr_addr] <= wr_data;
                end
                if (rd_en) begin
                    rd_data_reg <= collide ? {WIDTH{1'bx}} : storage[rd_addr];
                end
            end

            assign rd_data = rd_data_reg;

        end else begin : g_macros

            localparam KIND = best_macro(MACRO_FAKEREGFILE_64X64, MACRO_FAKEREGFILE_32X46);
            localparam MACRO_D = macro_depth(KIND);
            localparam MACRO_W = macro_width(KIND);
            localparam MACRO_AW = $clog2(MACRO_D);
            localparam ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
            localparam COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
            localparam ROW_BITS = COLUMNS * MACRO_W;
            localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
            localparam ADDR_PAD = MACRO_AW + ROW_W;

            wire [ADDR_PAD-1:0] wr_addr_wide;
            wire [ADDR_PAD-1:0] rd_addr_wide;
            wire [MACRO_AW-1:0] wr_tile_addr = wr_addr_wide[MACRO_AW-1:0];
            wire [MACRO_AW-1:0] rd_tile_addr = rd_addr_wide[MACRO_AW-1:0];
            wire [ROW_W-1:0] wr_row = (ROWS > 1) ? wr_addr_wide[ADDR_PAD-1:MACRO_AW] : {ROW_W{1'b0}};
            wire [ROW_W-1:0] rd_row = (ROWS > 1) ? rd_addr_wide[ADDR_PAD-1:MACRO_AW] : {ROW_W{1'b0}};
            wire [ROW_BITS-1:0] wr_data_wide = {{(ROW_BITS - WIDTH) {1'b0}}, wr_data};
            wire [(1<<ROW_W)*ROW_BITS-1:0] tile_rdata;

            reg [ROW_W-1:0] row_reg;
            reg read_reg;
            reg [WIDTH-1:0] hold_reg;
            wire [ROW_BITS-1:0] row_rdata = tile_rdata[row_reg*ROW_BITS+:ROW_BITS];

            if (ADDR_PAD > ADDR_W) begin : g_addr_pad
                assign wr_addr_wide = {{(ADDR_PAD - ADDR_W) {1'b0}}, wr_addr};
                assign rd_addr_wide = {{(ADDR_PAD - ADDR_W) {1'b0}}, rd_addr};
            end else begin : g_addr_cut
                assign wr_addr_wide = wr_addr[ADDR_PAD-1:0];
                assign rd_addr_wide = rd_addr[ADDR_PAD-1:0];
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
                wire row_wen = wr_en & (wr_row == ROW_INDEX);
                wire row_ren = rd_en & (rd_row == ROW_INDEX);
                for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
                    wire [MACRO_W-1:0] tile_wdata = wr_data_wide[c*MACRO_W+:MACRO_W];
                    wire [MACRO_W-1:0] tile_out;
                    assign tile_rdata[r*ROW_BITS+c*MACRO_W+:MACRO_W] = tile_out;
                    if (KIND == MACRO_FAKEREGFILE_64X64) begin : g_64x64
                        fakeregfile_64x64 u_macro (
                            .wclk(clk),
                            .wen_in(row_wen),
                            .waddr_in(wr_tile_addr),
                            .wdata_in(tile_wdata),
                            .wmask_in({MACRO_W{1'b1}}),
                            .rclk(clk),
                            .ren_in(row_ren),
                            .raddr_in(rd_tile_addr),
                            .rdata_out(tile_out)
                        );
                    end else begin : g_32x46
                        fakeregfile_32x46 u_macro (
                            .wclk(clk),
                            .wen_in(row_wen),
                            .waddr_in(wr_tile_addr),
                            .wdata_in(tile_wdata),
                            .wmask_in({MACRO_W{1'b1}}),
                            .rclk(clk),
                            .ren_in(row_ren),
                            .raddr_in(rd_tile_addr),
                            .rdata_out(tile_out)
                        );
                    end
                end
            end

            // READ DATA HOLD
            // The macros give no read data in a cycle without a read, so the
            // last read word is held here until the next read.
            always @(posedge clk) begin
                if (rd_en) begin
                    row_reg <= rd_row;
                end
                read_reg <= rd_en;
                if (read_reg) begin
                    hold_reg <= row_rdata[WIDTH-1:0];
                end
            end

            assign rd_data = read_reg ? row_rdata[WIDTH-1:0] : hold_reg;

        end
    endgenerate

endmodule
