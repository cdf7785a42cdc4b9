// Order and value of the builder's product in the split form of its multiply.
module skd_dnl_scale_formal (
    input logic        clk,
    input logic [23:0] x_a,
    input logic [23:0] x_b,
    input logic [12:0] fraction_a,
    input logic [12:0] fraction_b,
    input logic [20:0] high_free,
    input logic [28:0] low_free
);

  localparam logic [12:0] P_LO = 13'd5461;  // P_f - 2^17

`ifdef EXACT_HALVES
  // INPUT SPLIT AT BIT 16
  wire [41:0] x_wide = {18'd0, x_a};
  wire [41:0] high_wide = {34'd0, x_a[23:16]} * P_LO;
  wire [41:0] low_wide = {26'd0, x_a[15:0]} * P_LO;

  always_comb begin
    a_halves : assert (x_wide * P_LO == (high_wide << 16) + low_wide);
  end

`elsif EXACT_SUM
  // SPLIT FORM AGAINST x (2^17 + P_LO) / 2^16
  // The two partial products are free values, as the halves task allows.
  wire [41:0] x_wide = {18'd0, x_a};
  wire [41:0] whole = ((x_wide << 17) + ({21'd0, high_free} << 16) + {13'd0, low_free}) >> 16;
  wire [26:0] split = {2'b00, x_a, 1'b0} + {6'd0, high_free} + {14'd0, low_free[28:16]};

  always_comb begin
    a_sum : assert (whole == {15'd0, split});
  end

`elsif FRACTION
  // LOW PARTIAL PRODUCT
  // floor(r P_lo / 2^16) for the low 16 bits r of the input.
  wire [28:0] low_a = x_a[15:0] * P_LO;
  wire [28:0] low_b = x_b[15:0] * P_LO;

  always_comb begin
    a_fraction_monotonic : assert (x_a[15:0] > x_b[15:0] || low_a[28:16] <= low_b[28:16]);
    a_fraction_below_p_lo : assert (low_a[28:16] < P_LO);
  end

`else
  // WHOLE PRODUCT
  // The fractions are free values that keep the two facts of the fraction
  // task, so no 16-bit multiply is needed here. The cases of equal and of
  // different high bytes are split because together they take the solver
  // several minutes and apart well under one.
  wire [20:0] high_a = x_a[23:16] * P_LO;
  wire [20:0] high_b = x_b[23:16] * P_LO;
  wire [26:0] product_a = {2'b00, x_a, 1'b0} + {6'd0, high_a} + {14'd0, fraction_a};
  wire [26:0] product_b = {2'b00, x_b, 1'b0} + {6'd0, high_b} + {14'd0, fraction_b};

  always_comb begin
    assume (x_a[15:0] > x_b[15:0] || fraction_a <= fraction_b);
    assume (x_b[15:0] > x_a[15:0] || fraction_b <= fraction_a);
    assume (fraction_a < P_LO);
    assume (fraction_b < P_LO);
`ifdef SAME_HIGH
    assume (x_a[23:16] == x_b[23:16]);
`else
    assume (x_a[23:16] != x_b[23:16]);
`endif
    a_product_monotonic : assert (x_a > x_b || product_a <= product_b);
  end

`endif

endmodule
