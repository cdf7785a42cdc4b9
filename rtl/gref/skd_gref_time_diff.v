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
  localparam SEC_HIGH_W = `SKD_SEC_W - SEC_LOW_W;
  localparam [31:0] NS_PER_SEC = 32'd1000000000;

  wire [`SKD_SEC_W-1:0] sec_a = time_a[`SKD_TIME_SEC_LSB+:`SKD_SEC_W];
  wire [`SKD_SEC_W-1:0] sec_b = time_b[`SKD_TIME_SEC_LSB+:`SKD_SEC_W];
  wire [`SKD_NS_W-1:0] ns_a = time_a[`SKD_TIME_NS_LSB+:`SKD_NS_W];
  wire [`SKD_NS_W-1:0] ns_b = time_b[`SKD_TIME_NS_LSB+:`SKD_NS_W];
  wire [`SKD_FRAC_W-1:0] frac_a = time_a[`SKD_TIME_FRAC_LSB+:`SKD_FRAC_W];
  wire [`SKD_FRAC_W-1:0] frac_b = time_b[`SKD_TIME_FRAC_LSB+:`SKD_FRAC_W];

  // FIELD DIFFERENCES
  reg [SEC_LOW_W:0] sec_low_reg;
  reg [SEC_HIGH_W-1:0] sec_high_a_reg;
  reg [SEC_HIGH_W-1:0] sec_high_b_reg;
  reg [31:0] ns_reg;
  reg [16:0] frac_reg;

  always @(posedge clk) begin
    sec_low_reg    <= {1'b0, sec_a[SEC_LOW_W-1:0]} - {1'b0, sec_b[SEC_LOW_W-1:0]};
    sec_high_a_reg <= sec_a[`SKD_SEC_W-1:SEC_LOW_W];
    sec_high_b_reg <= sec_b[`SKD_SEC_W-1:SEC_LOW_W];
    ns_reg         <= {2'b00, ns_a} - {2'b00, ns_b};
    frac_reg       <= {1'b0, frac_a} - {1'b0, frac_b};
  end

  // NANOSECOND CANDIDATES
  // The fraction borrow enters each candidate as a carry-in, so every
  // candidate is a single 32-bit add.
  wire no_borrow = ~frac_reg[16];

  reg [SEC_HIGH_W-1:0] sec_high_reg;
  reg [SEC_LOW_W-1:0] sec_low_pass_reg;
  reg [31:0] ns_same_reg;
  reg [31:0] ns_plus_reg;
  reg [31:0] ns_minus_reg;
  reg [15:0] frac_pass_reg;

  always @(posedge clk) begin
    sec_high_reg     <= sec_high_a_reg - sec_high_b_reg - {{(SEC_HIGH_W - 1) {1'b0}}, sec_low_reg[SEC_LOW_W]};
    sec_low_pass_reg <= sec_low_reg[SEC_LOW_W-1:0];
    ns_same_reg <= ns_reg + 32'hFFFF_FFFF + {31'd0, no_borrow};
    ns_plus_reg <= ns_reg + (NS_PER_SEC - 32'd1) + {31'd0, no_borrow};
    ns_minus_reg <= ns_reg + (32'd0 - NS_PER_SEC - 32'd1) + {31'd0, no_borrow};
    frac_pass_reg <= frac_reg[15:0];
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
