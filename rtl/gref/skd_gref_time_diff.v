// Difference of two times of day in signed fine units, three stages.
`include "skd_defines.vh"

module skd_gref_time_diff (
    input  wire                   clk,
    input  wire [`SKD_TIME_W-1:0] time_a,
    input  wire [`SKD_TIME_W-1:0] time_b,
    output wire [           47:0] diff,
    output wire                   far
);

  localparam SEC_LOW_W = 32;
  localparam SEC_QUARTER_W = 16;
  localparam SEC_HIGH_W = `SKD_SEC_W - SEC_LOW_W;
  localparam [31:0] NS_PER_SEC = 32'd1000000000;

  wire [`SKD_SEC_W-1:0] sec_a = time_a[`SKD_TIME_SEC_LSB+:`SKD_SEC_W];
  wire [`SKD_SEC_W-1:0] sec_b = time_b[`SKD_TIME_SEC_LSB+:`SKD_SEC_W];
  wire [`SKD_NS_W-1:0] ns_a = time_a[`SKD_TIME_NS_LSB+:`SKD_NS_W];
  wire [`SKD_NS_W-1:0] ns_b = time_b[`SKD_TIME_NS_LSB+:`SKD_NS_W];
  wire [`SKD_FRAC_W-1:0] frac_a = time_a[`SKD_TIME_FRAC_LSB+:`SKD_FRAC_W];
  wire [`SKD_FRAC_W-1:0] frac_b = time_b[`SKD_TIME_FRAC_LSB+:`SKD_FRAC_W];

  // FIELD DIFFERENCES
  // The low seconds are subtracted as two quarters with their own borrows,
  // which join in the next stage. A borrow select within this stage was
  // built as one ripple chain of 32 bits.
  wire [SEC_QUARTER_W:0] sec_lower = {1'b0, sec_a[SEC_QUARTER_W-1:0]} -
      {1'b0, sec_b[SEC_QUARTER_W-1:0]};
  wire [SEC_QUARTER_W:0] sec_upper = {1'b0, sec_a[SEC_LOW_W-1:SEC_QUARTER_W]} -
      {1'b0, sec_b[SEC_LOW_W-1:SEC_QUARTER_W]};

  reg [SEC_QUARTER_W:0] sec_lower_reg;
  reg [SEC_QUARTER_W:0] sec_upper_reg;
  reg [SEC_HIGH_W-1:0] sec_high_a_reg;
  reg [SEC_HIGH_W-1:0] sec_high_b_reg;
  reg [31:0] ns_reg;
  reg [16:0] frac_reg;

  always @(posedge clk) begin
    sec_lower_reg <= sec_lower;
    sec_upper_reg <= sec_upper;
    sec_high_a_reg <= sec_a[`SKD_SEC_W-1:SEC_LOW_W];
    sec_high_b_reg <= sec_b[`SKD_SEC_W-1:SEC_LOW_W];
    ns_reg <= {2'b00, ns_a} - {2'b00, ns_b};
    frac_reg <= {1'b0, frac_a} - {1'b0, frac_b};
  end

  // NANOSECOND CANDIDATES
  // The fraction borrow enters each candidate as a carry-in, so every
  // candidate is a single 32-bit add.
  wire no_borrow = ~frac_reg[16];

  wire lower_borrow = sec_lower_reg[SEC_QUARTER_W];
  wire upper_zero = (sec_upper_reg[SEC_QUARTER_W-1:0] == {SEC_QUARTER_W{1'b0}});
  wire low_borrow = sec_upper_reg[SEC_QUARTER_W] | (upper_zero & lower_borrow);
  wire [SEC_QUARTER_W-1:0] sec_upper_fixed = sec_upper_reg[SEC_QUARTER_W-1:0] -
      {{(SEC_QUARTER_W - 1) {1'b0}}, lower_borrow};

  reg [SEC_HIGH_W-1:0] sec_high_reg;
  reg [SEC_LOW_W-1:0] sec_low_pass_reg;
  reg [31:0] ns_same_reg;
  reg [31:0] ns_plus_reg;
  reg [31:0] ns_minus_reg;
  reg [15:0] frac_pass_reg;

  always @(posedge clk) begin
    sec_high_reg     <= sec_high_a_reg - sec_high_b_reg - {{(SEC_HIGH_W - 1) {1'b0}}, low_borrow};
    sec_low_pass_reg <= {sec_upper_fixed, sec_lower_reg[SEC_QUARTER_W-1:0]};
    ns_same_reg      <= ns_reg + 32'hFFFF_FFFF + {31'd0, no_borrow};
    ns_plus_reg      <= ns_reg + (NS_PER_SEC - 32'd1) + {31'd0, no_borrow};
    ns_minus_reg     <= ns_reg + (32'd0 - NS_PER_SEC - 32'd1) + {31'd0, no_borrow};
    frac_pass_reg    <= frac_reg[15:0];
  end

  // SECOND SELECT
  wire sec_zero = (sec_high_reg == {SEC_HIGH_W{1'b0}}) && (sec_low_pass_reg == {SEC_LOW_W{1'b0}});
  wire sec_plus = (sec_high_reg == {SEC_HIGH_W{1'b0}}) && (sec_low_pass_reg == {{(SEC_LOW_W - 1) {1'b0}}, 1'b1});
  wire sec_minus = (sec_high_reg == {SEC_HIGH_W{1'b1}}) && (sec_low_pass_reg == {SEC_LOW_W{1'b1}});

  reg [47:0] diff_reg;
  reg far_reg;

  always @(posedge clk) begin
    far_reg <= ~(sec_zero | sec_plus | sec_minus);
    if (sec_plus) begin
      diff_reg <= {ns_plus_reg, frac_pass_reg};
    end else if (sec_minus) begin
      diff_reg <= {ns_minus_reg, frac_pass_reg};
    end else begin
      diff_reg <= {ns_same_reg, frac_pass_reg};
    end
  end

  assign diff = diff_reg;
  assign far  = far_reg;

endmodule
