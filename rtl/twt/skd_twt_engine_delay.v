// Data delay line of the engine, DEPTH registers long.
module skd_twt_engine_delay #(
    parameter WIDTH = 8,
    parameter DEPTH = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] in,
    output wire [WIDTH-1:0] out
);

  reg [WIDTH-1:0] stage_reg[0:DEPTH-1];

  integer i;
  always @(posedge clk) begin
    stage_reg[0] <= in;
    for (i = 1; i < DEPTH; i = i + 1) begin
      stage_reg[i] <= stage_reg[i-1];
    end
  end

  assign out = stage_reg[DEPTH-1];

endmodule
