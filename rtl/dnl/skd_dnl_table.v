// Two banks of code-to-time tables with record lookups first.
`include "skd_defines.vh"

module skd_dnl_table #(
    parameter N_CH         = 18,
    parameter CODE_W       = `SKD_CODE_W,
    parameter TABLE_ADDR_W = $clog2(N_CH) + CODE_W
) (
    input wire clk,
    input wire rst,

    // RECORD LOOKUP
    input  wire                    lookup_valid,
    input  wire                    lookup_bank,
    input  wire [TABLE_ADDR_W-1:0] lookup_addr,
    output wire [ `SKD_FINE_W-1:0] rdata0,
    output wire [ `SKD_FINE_W-1:0] rdata1,

    // HOST ACCESS
    input  wire                    host_valid,
    input  wire                    host_bank,
    input  wire                    host_write,
    input  wire [TABLE_ADDR_W-1:0] host_addr,
    input  wire [ `SKD_FINE_W-1:0] host_wdata,
    output wire                    host_grant,

    // BUILDER WRITES
    input  wire                    build_valid,
    input  wire                    build_bank,
    input  wire [TABLE_ADDR_W-1:0] build_addr,
    input  wire [ `SKD_FINE_W-1:0] build_wdata,
    output wire                    build_grant
);

  localparam FINE_W = `SKD_FINE_W;
  localparam DEPTH = N_CH << CODE_W;

  // ARBITRATION
  // A lookup always wins its bank. The host comes next, and the builder
  // takes what is left.
  wire [1:0] lookup_on = {lookup_valid & lookup_bank, lookup_valid & ~lookup_bank};
  wire [1:0] host_on = {host_valid & host_bank, host_valid & ~host_bank} & ~lookup_on;
  wire [1:0] build_on = {build_valid & build_bank, build_valid & ~build_bank} &
      ~lookup_on & ~host_on;

  assign host_grant  = |host_on;
  assign build_grant = |build_on;

  // BANKS
  wire [FINE_W-1:0] bank_rdata[0:1];

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      // The requests come from flops that the first reset edge has not yet
      // cleared, so reset holds the banks idle.
      wire bank_en = (lookup_on[b] | host_on[b] | build_on[b]) & ~rst;
      wire bank_write = ~lookup_on[b] & (host_on[b] ? host_write : build_on[b]);
      wire [TABLE_ADDR_W-1:0] bank_addr = lookup_on[b] ? lookup_addr :
          host_on[b] ? host_addr : build_addr;
      wire [FINE_W-1:0] bank_wdata = host_on[b] ? host_wdata : build_wdata;

      skd_ram_1rw #(
          .DEPTH (DEPTH),
          .WIDTH (FINE_W),
          .ADDR_W(TABLE_ADDR_W)
      ) u_ram (
          .clk  (clk),
          .en   (bank_en),
          .write(bank_write),
          .addr (bank_addr),
          .wdata(bank_wdata),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  assign rdata0 = bank_rdata[0];
  assign rdata1 = bank_rdata[1];

endmodule
