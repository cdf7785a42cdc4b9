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
    // defined. The macro is the one with the smallest footprint over all
    // tiles, counting a 2 um halo on each side and a fixed 400 um^2 a macro
    // for the routing around it. Dimensions are in units of 0.1 um.
    localparam MACRO_KINDS = 4;

    function integer macro_depth(input integer kind);
        case (kind)
            0:       macro_depth = 2048;  // fakeram7_2048x39
            1:       macro_depth = 256;  // fakeram_256x64
            2:       macro_depth = 256;  // fakeram7_256x32
            default: macro_depth = 64;  // fakeram7_64x21
        endcase
    endfunction

    function integer macro_width(input integer kind);
        case (kind)
            0:       macro_width = 39;
            1:       macro_width = 64;
            2:       macro_width = 32;
            default: macro_width = 21;
        endcase
    endfunction

    function integer macro_area(input integer kind);
        case (kind)
            0:       macro_area = (203 + 40) * (1666 + 40);
            1:       macro_area = (167 + 40) * (420 + 40);
            2:       macro_area = (84 + 40) * (420 + 40);
            default: macro_area = (55 + 40) * (112 + 40);
        endcase
    endfunction

    function integer macro_cost(input integer kind);
        macro_cost = ((DEPTH + macro_depth(kind) - 1) / macro_depth(kind)) *
            ((WIDTH + macro_width(kind) - 1) / macro_width(kind)) * (macro_area(kind) + 40000);
    endfunction

    function integer best_macro(input integer unused);
        integer kind;
        begin
            best_macro = 0;
            for (kind = 1; kind < MACRO_KINDS; kind = kind + 1) begin
                if (macro_cost(kind) < macro_cost(best_macro)) begin
                    best_macro = kind;
                end
            end
        end
    endfunction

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

            localparam KIND = best_macro(0);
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
                    if (KIND == 0) begin : g_2048x39
                        fakeram7_2048x39 u_macro (
                            .clk(clk),
                            .ce_in(row_en),
                            .we_in(write),
                            .addr_in(tile_addr),
                            .wd_in(tile_wdata),
                            .rd_out(tile_out)
                        );
                    end else if (KIND == 1) begin : g_256x64
                        fakeram_256x64 u_macro (
                            .clk(clk),
                            .ce_in(row_en),
                            .we_in(write),
                            .addr_in(tile_addr),
                            .wd_in(tile_wdata),
                            .rd_out(tile_out)
                        );
                    end else if (KIND == 2) begin : g_256x32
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
