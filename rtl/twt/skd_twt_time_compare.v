// Order of two times of day by the sign of their exact difference, one stage.
`include "skd_defines.vh"

module skd_twt_time_compare (
    input  wire                   clk,
    input  wire [`SKD_TIME_W-1:0] time_a,
    input  wire [`SKD_TIME_W-1:0] time_b,
    output wire                   earlier,  // a lies before b
    output wire                   equal     // a equals b
);

  localparam PART_W = 16;  // seconds in three parts
  localparam NS_HALF_W = 15;  // nanoseconds in two halves

  wire [`SKD_SEC_W-1:0] sec_a = time_a[`SKD_TIME_SEC_LSB+:`SKD_SEC_W];
  wire [`SKD_SEC_W-1:0] sec_b = time_b[`SKD_TIME_SEC_LSB+:`SKD_SEC_W];
  wire [`SKD_NS_W-1:0] ns_a = time_a[`SKD_TIME_NS_LSB+:`SKD_NS_W];
  wire [`SKD_NS_W-1:0] ns_b = time_b[`SKD_TIME_NS_LSB+:`SKD_NS_W];
  wire [`SKD_FRAC_W-1:0] frac_a = time_a[`SKD_TIME_FRAC_LSB+:`SKD_FRAC_W];
  wire [`SKD_FRAC_W-1:0] frac_b = time_b[`SKD_TIME_FRAC_LSB+:`SKD_FRAC_W];

  // PARTS
  // The seconds are subtracted in three 16-bit parts whose borrows join
  // after the register, and the nanoseconds are compared in two halves.
  reg [PART_W:0] sec_low_reg;
  reg [PART_W:0] sec_mid_reg;
  reg [PART_W-1:0] sec_high_reg;
  reg ns_high_less_reg;
  reg ns_high_equal_reg;
  reg ns_low_less_reg;
  reg ns_low_equal_reg;
  reg frac_less_reg;
  reg frac_equal_reg;

  always @(posedge clk) begin
    sec_low_reg       <= {1'b0, sec_a[0+:PART_W]} - {1'b0, sec_b[0+:PART_W]};
    sec_mid_reg       <= {1'b0, sec_a[PART_W+:PART_W]} - {1'b0, sec_b[PART_W+:PART_W]};
    sec_high_reg      <= sec_a[2*PART_W+:PART_W] - sec_b[2*PART_W+:PART_W];
    ns_high_less_reg  <= ns_a[NS_HALF_W+:NS_HALF_W] < ns_b[NS_HALF_W+:NS_HALF_W];
    ns_high_equal_reg <= ns_a[NS_HALF_W+:NS_HALF_W] == ns_b[NS_HALF_W+:NS_HALF_W];
    ns_low_less_reg   <= ns_a[0+:NS_HALF_W] < ns_b[0+:NS_HALF_W];
    ns_low_equal_reg  <= ns_a[0+:NS_HALF_W] == ns_b[0+:NS_HALF_W];
    frac_less_reg     <= frac_a < frac_b;
    frac_equal_reg    <= frac_a == frac_b;
  end

  wire low_borrow = sec_low_reg[PART_W];
  wire [PART_W-1:0] sec_mid = sec_mid_reg[PART_W-1:0] - {{(PART_W - 1) {1'b0}}, low_borrow};
  wire mid_borrow = sec_mid_reg[PART_W] | ((sec_mid_reg[PART_W-1:0] == {PART_W{1'b0}}) & low_borrow);
  wire [PART_W-1:0] sec_high = sec_high_reg - {{(PART_W - 1) {1'b0}}, mid_borrow};
  wire sec_negative = sec_high[PART_W-1];
  wire sec_zero = (sec_high == {PART_W{1'b0}}) && (sec_mid == {PART_W{1'b0}}) &&
      (sec_low_reg[PART_W-1:0] == {PART_W{1'b0}});
  wire ns_less = ns_high_less_reg | (ns_high_equal_reg & ns_low_less_reg);
  wire ns_equal = ns_high_equal_reg & ns_low_equal_reg;

  assign earlier = sec_negative | (sec_zero & (ns_less | (ns_equal & frac_less_reg)));
  assign equal   = sec_zero & ns_equal & frac_equal_reg;

endmodule
