// Four-stage time adder that adds an offset to the free-running time.
module skd_tod_offset #(
    parameter [29:0] RESET_NS_A   = 30'd0,
    parameter [15:0] RESET_FRAC_A = 16'd0,
    parameter [29:0] RESET_NS_B   = 30'd0,
    parameter [15:0] RESET_FRAC_B = 16'd0,
    parameter [29:0] RESET_NS_C   = 30'd0,
    parameter [15:0] RESET_FRAC_C = 16'd0,
    parameter [29:0] RESET_NS_D   = 30'd0,
    parameter [15:0] RESET_FRAC_D = 16'd0
) (
    input  wire        clk,
    input  wire        rst,
    input  wire [47:0] time_sec,
    input  wire [29:0] time_ns,
    input  wire [15:0] time_frac,
    input  wire [47:0] offset_sec,
    input  wire [29:0] offset_ns,
    input  wire [15:0] offset_frac,
    output wire [47:0] sum_sec,
    output wire [29:0] sum_ns,
    output wire [15:0] sum_frac
);

  // 2^30 - 10^9, so that a sum at or past 10^9 carries into bit 30
  localparam [29:0] WRAP_BIAS = 30'd73741824;

  // STAGE A
  reg [15:0] a_frac_reg;
  reg a_frac_carry_reg;
  reg [15:0] a_ns_lo_reg;
  reg [15:0] a_ns_hi_reg;
  reg [24:0] a_sec_lo_reg;
  reg [23:0] a_sec_hi_reg;

  // STAGE B
  reg [15:0] b_frac_reg;
  reg [15:0] b_plain_lo_reg;
  reg [16:0] b_wrapped_lo_reg;
  reg [15:0] b_ns_hi_reg;
  reg [23:0] b_sec_lo_reg;
  reg [23:0] b_sec_hi_reg;

  // STAGE C
  reg [15:0] c_frac_reg;
  reg [29:0] c_ns_reg;
  reg c_ns_carry_reg;
  reg [23:0] c_sec_lo_reg;
  reg [23:0] c_sec_hi_reg;

  // STAGE D
  reg [15:0] d_frac_reg;
  reg [29:0] d_ns_reg;
  reg [23:0] d_sec_lo_reg;
  reg [23:0] d_sec_hi_reg;

  wire [16:0] frac_sum = {1'b0, time_frac} + {1'b0, offset_frac};
  wire [15:0] ns_lo_sum = {1'b0, time_ns[14:0]} + {1'b0, offset_ns[14:0]};
  wire [15:0] ns_hi_sum = {1'b0, time_ns[29:15]} + {1'b0, offset_ns[29:15]};
  wire [24:0] sec_lo_sum = {1'b0, time_sec[23:0]} + {1'b0, offset_sec[23:0]};
  wire [23:0] sec_hi_sum = time_sec[47:24] + offset_sec[47:24];

  // The nanoseconds are added in 15-bit halves, once as they are and once
  // with 2^30 - 10^9 added. Bit 30 of the second sum is the wrap, and it
  // then holds the wrapped value.
  wire [15:0] plain_lo = a_ns_lo_reg + {15'd0, a_frac_carry_reg};
  wire [16:0] wrapped_lo = {1'b0, a_ns_lo_reg} + {16'd0, a_frac_carry_reg} +
      {2'b0, WRAP_BIAS[14:0]};
  wire [14:0] plain_hi = b_ns_hi_reg[14:0] + {14'd0, b_plain_lo_reg[15]};
  wire [15:0] wrapped_hi = b_ns_hi_reg + {1'b0, WRAP_BIAS[29:15]} + {14'd0, b_wrapped_lo_reg[16:15]};
  wire ns_wrap = wrapped_hi[15];

  // The seconds take the wrap in the last stage, the high half when every
  // bit of the low half carries.
  wire [23:0] sec_lo_carried = c_sec_lo_reg + {23'd0, c_ns_carry_reg};
  wire [23:0] sec_hi_carried = c_sec_hi_reg + {23'd0, c_ns_carry_reg & (&c_sec_lo_reg)};

  always @(posedge clk) begin
    if (rst) begin
      a_frac_reg       <= RESET_FRAC_A;
      a_frac_carry_reg <= 1'b0;
      a_ns_lo_reg      <= {1'b0, RESET_NS_A[14:0]};
      a_ns_hi_reg      <= {1'b0, RESET_NS_A[29:15]};
      a_sec_lo_reg     <= 25'd0;
      a_sec_hi_reg     <= 24'd0;
      b_frac_reg       <= RESET_FRAC_B;
      b_plain_lo_reg   <= {1'b0, RESET_NS_B[14:0]};
      b_wrapped_lo_reg <= {2'b0, RESET_NS_B[14:0]} + {2'b0, WRAP_BIAS[14:0]};
      b_ns_hi_reg      <= {1'b0, RESET_NS_B[29:15]};
      b_sec_lo_reg     <= 24'd0;
      b_sec_hi_reg     <= 24'd0;
      c_frac_reg       <= RESET_FRAC_C;
      c_ns_reg         <= RESET_NS_C;
      c_ns_carry_reg   <= 1'b0;
      c_sec_lo_reg     <= 24'd0;
      c_sec_hi_reg     <= 24'd0;
      d_frac_reg       <= RESET_FRAC_D;
      d_ns_reg         <= RESET_NS_D;
      d_sec_lo_reg     <= 24'd0;
      d_sec_hi_reg     <= 24'd0;
    end else begin
      a_frac_reg <= frac_sum[15:0];
      a_frac_carry_reg <= frac_sum[16];
      a_ns_lo_reg <= ns_lo_sum;
      a_ns_hi_reg <= ns_hi_sum;
      a_sec_lo_reg <= sec_lo_sum;
      a_sec_hi_reg <= sec_hi_sum;

      b_frac_reg <= a_frac_reg;
      b_plain_lo_reg <= plain_lo;
      b_wrapped_lo_reg <= wrapped_lo;
      b_ns_hi_reg <= a_ns_hi_reg;
      b_sec_lo_reg <= a_sec_lo_reg[23:0];
      b_sec_hi_reg <= a_sec_hi_reg + {23'd0, a_sec_lo_reg[24]};

      c_frac_reg <= b_frac_reg;
      c_ns_reg         <= ns_wrap ? {wrapped_hi[14:0], b_wrapped_lo_reg[14:0]} :
          {plain_hi, b_plain_lo_reg[14:0]};
      c_ns_carry_reg <= ns_wrap;
      c_sec_lo_reg <= b_sec_lo_reg;
      c_sec_hi_reg <= b_sec_hi_reg;

      d_frac_reg <= c_frac_reg;
      d_ns_reg <= c_ns_reg;
      d_sec_lo_reg <= sec_lo_carried;
      d_sec_hi_reg <= sec_hi_carried;
    end
  end

  assign sum_sec  = {d_sec_hi_reg, d_sec_lo_reg};
  assign sum_ns   = d_ns_reg;
  assign sum_frac = d_frac_reg;

endmodule
