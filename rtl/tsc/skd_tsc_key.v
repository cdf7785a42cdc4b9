// Sort key of a time of day: nanoseconds mod 2^16 and the fraction.
`include "skd_defines.vh"

module skd_tsc_key (
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`SKD_TIME_W-1:0] time_value,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [           31:0] key
);

  localparam KEY_NS_W = 16;
  localparam SEC_LOW_W = 7;
  localparam SEC_NS_FACTOR = 7'd101;  // 1e9 mod 2^16 = 101 x 512
  localparam SEC_NS_SHIFT = 9;

  wire [SEC_LOW_W-1:0] sec_low = time_value[`SKD_TIME_SEC_LSB+:SEC_LOW_W];
  wire [ KEY_NS_W-1:0] ns_low = time_value[`SKD_TIME_NS_LSB+:KEY_NS_W];
  wire [SEC_LOW_W-1:0] sec_term = sec_low * SEC_NS_FACTOR;
  wire [ KEY_NS_W-1:0] ns_linear;

  // Adding the whole seconds mod 2^16 ns keeps the key continuous across
  // a second boundary, where the nanosecond field itself jumps back.
  assign ns_linear = ns_low + {sec_term, {SEC_NS_SHIFT{1'b0}}};
  assign key = {ns_linear, time_value[`SKD_TIME_FRAC_LSB+:`SKD_FRAC_W]};

endmodule
