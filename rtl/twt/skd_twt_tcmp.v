// Order of two times of day by the sign of their exact difference, with the
// seconds read as a signed 48-bit difference. One register stage: the
// outputs in cycle x + 1 compare the inputs of cycle x.
`include "skd_defines.vh"

module skd_twt_tcmp (
    input  wire                   clk,
    input  wire [`SKD_TIME_W-1:0] time_a,
    input  wire [`SKD_TIME_W-1:0] time_b,
    output wire                   earlier,  // a lies before b
    output wire                   equal     // a equals b
);

  localparam HALF_W = `SKD_SEC_W / 2;

  wire [`SKD_SEC_W-1:0] sec_a = time_a[`SKD_TIME_SEC_LSB+:`SKD_SEC_W];
  wire [`SKD_SEC_W-1:0] sec_b = time_b[`SKD_TIME_SEC_LSB+:`SKD_SEC_W];
  wire [`SKD_NS_W-1:0] ns_a = time_a[`SKD_TIME_NS_LSB+:`SKD_NS_W];
  wire [`SKD_NS_W-1:0] ns_b = time_b[`SKD_TIME_NS_LSB+:`SKD_NS_W];
  wire [`SKD_FRAC_W-1:0] frac_a = time_a[`SKD_TIME_FRAC_LSB+:`SKD_FRAC_W];
  wire [`SKD_FRAC_W-1:0] frac_b = time_b[`SKD_TIME_FRAC_LSB+:`SKD_FRAC_W];

  // The seconds are subtracted in two halves whose borrow joins after the
  // register, and the nanoseconds and fraction are compared apart.
  reg [HALF_W:0] sec_low_reg;
  reg [HALF_W-1:0] sec_high_reg;
  reg ns_less_reg;
  reg ns_equal_reg;
  reg frac_less_reg;
  reg frac_equal_reg;

  always @(posedge clk) begin
    sec_low_reg    <= {1'b0, sec_a[HALF_W-1:0]} - {1'b0, sec_b[HALF_W-1:0]};
    sec_high_reg   <= sec_a[`SKD_SEC_W-1:HALF_W] - sec_b[`SKD_SEC_W-1:HALF_W];
    ns_less_reg    <= ns_a < ns_b;
    ns_equal_reg   <= ns_a == ns_b;
    frac_less_reg  <= frac_a < frac_b;
    frac_equal_reg <= frac_a == frac_b;
  end

  wire [HALF_W-1:0] sec_high = sec_high_reg - {{(HALF_W - 1) {1'b0}}, sec_low_reg[HALF_W]};
  wire sec_negative = sec_high[HALF_W-1];
  wire sec_zero = (sec_high == {HALF_W{1'b0}}) && (sec_low_reg[HALF_W-1:0] == {HALF_W{1'b0}});

  assign earlier = sec_negative | (sec_zero & (ns_less_reg | (ns_equal_reg & frac_less_reg)));
  assign equal = sec_zero & ns_equal_reg & frac_equal_reg;

endmodule
