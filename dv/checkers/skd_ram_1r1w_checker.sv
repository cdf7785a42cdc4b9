// Bound checker for the port rules of skd_ram_1r1w.
module skd_ram_1r1w_checker #(
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

    // CONTROL
    a_enables_known :
    assert property (@(posedge clk) !$isunknown({wr_en, rd_en}));
    a_write_known :
    assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr));
    a_read_known :
    assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr));

    // ADDRESS
    a_write_in_range :
    assert property (@(posedge clk) wr_en |-> wr_addr < DEPTH);
    a_read_in_range :
    assert property (@(posedge clk) rd_en |-> rd_addr < DEPTH);

endmodule
