// Grid time one interval after the current one, five stages.
`include "skd_defines.vh"

module skd_gref_grid (
    input  wire                   clk,
    input  wire [`SKD_TIME_W-1:0] grid_time,
    input  wire [  `SKD_NS_W-1:0] interval_ns,
    output wire [`SKD_TIME_W-1:0] next_grid
);

  localparam [31:0] NS_PER_SEC = 32'd1000000000;

  // Both nanosecond candidates are formed in one stage and picked in the
  // next, so no add feeds a wide select.
  localparam SEC_W = `SKD_SEC_W;
  localparam NS_W = `SKD_NS_W;
  localparam FRAC_W = `SKD_FRAC_W;

  wire [  NS_W-1:0] grid_ns = grid_time[`SKD_TIME_NS_LSB+:NS_W];
  reg  [  NS_W-1:0] interval_rest_reg;  // one second less the interval
  reg  [  NS_W-1:0] next_ns_sum_reg;
  reg  [    NS_W:0] next_ns_wrap_reg;  // signed
  reg  [ SEC_W-1:0] grid_sec_reg;
  reg  [FRAC_W-1:0] grid_frac_reg;
  reg  [  NS_W-1:0] next_ns_reg;
  reg               next_carry_reg;
  reg  [ SEC_W-1:0] grid_sec2_reg;
  reg  [  NS_W-1:0] next_ns_hold_reg;
  reg  [  NS_W-1:0] next_ns_hold2_reg;
  reg  [FRAC_W-1:0] grid_frac2_reg;
  reg  [FRAC_W-1:0] next_frac_reg;
  wire [ SEC_W-1:0] next_sec;

  always @(posedge clk) begin
    interval_rest_reg <= NS_PER_SEC[NS_W-1:0] - interval_ns;
    next_ns_sum_reg <= grid_ns + interval_ns;
    next_ns_wrap_reg <= {1'b0, grid_ns} - {1'b0, interval_rest_reg};
    grid_sec_reg <= grid_time[`SKD_TIME_SEC_LSB+:SEC_W];
    grid_frac_reg <= grid_time[`SKD_TIME_FRAC_LSB+:FRAC_W];
    next_carry_reg <= ~next_ns_wrap_reg[NS_W];
    next_ns_reg <= next_ns_wrap_reg[NS_W] ? next_ns_sum_reg : next_ns_wrap_reg[NS_W-1:0];
    grid_sec2_reg <= grid_sec_reg;
    grid_frac2_reg <= grid_frac_reg;
    next_ns_hold_reg <= next_ns_reg;
    next_ns_hold2_reg <= next_ns_hold_reg;
    next_frac_reg <= grid_frac2_reg;
  end

  skd_gref_add #(
      .WIDTH(SEC_W)
  ) u_next_sec (
      .clk(clk),
      .a  (grid_sec2_reg),
      .b  ({{(SEC_W - 1) {1'b0}}, next_carry_reg}),
      .sub(1'b0),
      .sum(next_sec)
  );

  assign next_grid = {next_sec, next_ns_hold2_reg, next_frac_reg};

endmodule
