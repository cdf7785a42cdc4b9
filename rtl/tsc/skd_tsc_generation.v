// Step generation of a coarse count.
`include "skd_defines.vh"

module skd_tsc_generation #(
    parameter GEN_W = 2
) (
    input  wire [`SKD_COARSE_W-1:0] coarse,
    input  wire [`SKD_COARSE_W-1:0] boundary,
    input  wire [        GEN_W-1:0] generation,
    input  wire                     recent,
    output wire [        GEN_W-1:0] coarse_generation
);

  /* verilator lint_off UNUSEDSIGNAL */
  wire [`SKD_COARSE_W-1:0] since_boundary = coarse - boundary;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                     before_boundary = recent & since_boundary[`SKD_COARSE_W-1];

  assign coarse_generation = generation - {{(GEN_W - 1) {1'b0}}, before_boundary};

endmodule
