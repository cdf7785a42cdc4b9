// Bound checker for the port rules of skd_ram_1rw.
module skd_ram_1rw_checker #(
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input logic              clk,
    input logic              en,
    input logic              write,
    input logic [ADDR_W-1:0] addr
);

    // CONTROL
    a_enable_known :
    assert property (@(posedge clk) !$isunknown(en));
    a_access_known :
    assert property (@(posedge clk) en |-> !$isunknown({write, addr}));

    // ADDRESS
    a_address_in_range :
    assert property (@(posedge clk) en |-> addr < DEPTH);

endmodule
