// Step generation of the time of day and the first coarse count it covers.
`include "skd_defines.vh"

module skd_tsc_step #(
    parameter GEN_W = 2
) (
    input wire clk,
    input wire rst,

    input wire                     time_step,
    input wire [`SKD_COARSE_W-1:0] coarse_count,

    output wire [`SKD_COARSE_W-1:0] boundary,
    output wire [        GEN_W-1:0] generation,
    output wire                     recent,
    output wire [        GEN_W-1:0] tod_generation
);

  // The first stepped time of day is T(C+7) for a step pulse in cycle C.
  localparam [`SKD_COARSE_W-1:0] STEP_DELAY = 7;
  // Records older than the boundary leave the unit within a few hundred
  // cycles, so the boundary is only consulted for this long. After that every
  // coarse count is taken as the current generation, which also keeps the
  // 32-bit compare away from its wrap.
  localparam RECENT_CYCLES = 1024;
  localparam RECENT_W = $clog2(RECENT_CYCLES + 1);

  // CARRY-SELECT ADD
  `include "skd_select_add.vh"

  // The carry out of the boundary is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       SELECT_W:0] boundary_sum = select_add(coarse_count, STEP_DELAY, 1'b0);
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [`SKD_COARSE_W-1:0] boundary_reg;
  reg  [        GEN_W-1:0] generation_reg;
  reg  [     RECENT_W-1:0] recent_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      boundary_reg     <= {`SKD_COARSE_W{1'b0}};
      generation_reg   <= {GEN_W{1'b0}};
      recent_count_reg <= {RECENT_W{1'b0}};
    end else if (time_step) begin
      boundary_reg     <= boundary_sum[SELECT_W-1:0];
      generation_reg   <= generation_reg + 1'b1;
      recent_count_reg <= RECENT_CYCLES[RECENT_W-1:0];
    end else if (recent_count_reg != {RECENT_W{1'b0}}) begin
      recent_count_reg <= recent_count_reg - 1'b1;
    end
  end

  // GENERATION OF THE TIME OF DAY
  // The step pulse is delayed to the cycle before C+7, so that this register
  // holds the new generation from the first stepped time on. It needs no
  // compare on the coarse count, which keeps the output port off the adder.
  localparam PULSE_DELAY = 6;

  reg [PULSE_DELAY-1:0] pulse_reg;
  reg [      GEN_W-1:0] tod_generation_reg;

  always @(posedge clk) begin
    if (rst) begin
      pulse_reg          <= {PULSE_DELAY{1'b0}};
      tod_generation_reg <= {GEN_W{1'b0}};
    end else begin
      pulse_reg <= {pulse_reg[PULSE_DELAY-2:0], time_step};
      if (pulse_reg[PULSE_DELAY-1]) begin
        tod_generation_reg <= tod_generation_reg + 1'b1;
      end
    end
  end

  assign boundary       = boundary_reg;
  assign generation     = generation_reg;
  assign recent         = (recent_count_reg != {RECENT_W{1'b0}});
  assign tod_generation = tod_generation_reg;

endmodule
