// Saturating counter of unpaired receive marks with a host clear.
module skd_twt_unpaired_counter #(
    parameter WIDTH  = 32,
    parameter STEP_W = 3
) (
    input  wire              clk,
    input  wire              rst,
    input  wire              clear,  // the count restarts from this cycle's step
    input  wire [STEP_W-1:0] step,
    output wire [ WIDTH-1:0] count
);

  // The step is gated by the reset in the front end, so it comes late. It is
  // added into the low STEP_W bits only, and their carry selects an
  // increment of the upper bits formed from the register, to keep the step
  // off the long carry chain.
  reg  [       WIDTH-1:0] count_reg;

  wire [        STEP_W:0] low_sum = {1'b0, count_reg[STEP_W-1:0]} + {1'b0, step};
  wire [WIDTH-STEP_W-1:0] upper = count_reg[WIDTH-1:STEP_W];
  wire [WIDTH-STEP_W-1:0] upper_next = upper + {{(WIDTH - STEP_W - 1) {1'b0}}, 1'b1};
  wire                    overflow = low_sum[STEP_W] & (&upper);

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {WIDTH{1'b0}};
    end else if (clear) begin
      count_reg <= {{(WIDTH - STEP_W) {1'b0}}, step};
    end else if (overflow) begin
      count_reg <= {WIDTH{1'b1}};
    end else if (low_sum[STEP_W]) begin
      count_reg <= {upper_next, low_sum[STEP_W-1:0]};
    end else begin
      count_reg <= {upper, low_sum[STEP_W-1:0]};
    end
  end

  assign count = count_reg;

endmodule
