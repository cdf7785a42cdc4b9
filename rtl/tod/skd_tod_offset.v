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

  localparam [29:0] NS_PER_SEC = 30'd1000000000;
  localparam [29:0] NS_LAST = 30'd999999999;

  // STAGE A
  reg [15:0] a_frac_reg;
  reg a_frac_carry_reg;
  reg [30:0] a_ns_reg;
  reg [24:0] a_sec_lo_reg;
  reg [23:0] a_sec_hi_reg;

  // STAGE B
  reg [15:0] b_frac_reg;
  reg [29:0] b_ns_reg;
  reg b_ns_carry_reg;
  reg [24:0] b_sec_lo_reg;
  reg [23:0] b_sec_hi_reg;

  // STAGE C
  reg [15:0] c_frac_reg;
  reg [29:0] c_ns_reg;
  reg [23:0] c_sec_lo_reg;
  reg c_sec_carry_reg;
  reg [23:0] c_sec_hi_reg;

  // STAGE D
  reg [15:0] d_frac_reg;
  reg [29:0] d_ns_reg;
  reg [23:0] d_sec_lo_reg;
  reg [23:0] d_sec_hi_reg;

  wire [16:0] frac_sum = {1'b0, time_frac} + {1'b0, offset_frac};
  wire [30:0] ns_sum = {1'b0, time_ns} + {1'b0, offset_ns};
  wire [24:0] sec_lo_sum = {1'b0, time_sec[23:0]} + {1'b0, offset_sec[23:0]};
  wire [23:0] sec_hi_sum = time_sec[47:24] + offset_sec[47:24];

  // The wrap is decided on the stage register, beside the add, and the
  // wrapped value is the same sum taken modulo 2^30 less 10^9.
  wire ns_wrap = a_frac_carry_reg ? (a_ns_reg >= {1'b0, NS_LAST}) :
      (a_ns_reg >= {1'b0, NS_PER_SEC});
  wire [29:0] ns_plain = a_ns_reg[29:0] + {29'd0, a_frac_carry_reg};
  wire [29:0] ns_wrapped = ns_plain - NS_PER_SEC;

  wire [24:0] sec_lo_carried = {1'b0, b_sec_lo_reg[23:0]} + {24'd0, b_ns_carry_reg};

  always @(posedge clk) begin
    if (rst) begin
      a_frac_reg       <= RESET_FRAC_A;
      a_frac_carry_reg <= 1'b0;
      a_ns_reg         <= {1'b0, RESET_NS_A};
      a_sec_lo_reg     <= 25'd0;
      a_sec_hi_reg     <= 24'd0;
      b_frac_reg       <= RESET_FRAC_B;
      b_ns_reg         <= RESET_NS_B;
      b_ns_carry_reg   <= 1'b0;
      b_sec_lo_reg     <= 25'd0;
      b_sec_hi_reg     <= 24'd0;
      c_frac_reg       <= RESET_FRAC_C;
      c_ns_reg         <= RESET_NS_C;
      c_sec_lo_reg     <= 24'd0;
      c_sec_carry_reg  <= 1'b0;
      c_sec_hi_reg     <= 24'd0;
      d_frac_reg       <= RESET_FRAC_D;
      d_ns_reg         <= RESET_NS_D;
      d_sec_lo_reg     <= 24'd0;
      d_sec_hi_reg     <= 24'd0;
    end else begin
      a_frac_reg       <= frac_sum[15:0];
      a_frac_carry_reg <= frac_sum[16];
      a_ns_reg         <= ns_sum;
      a_sec_lo_reg     <= sec_lo_sum;
      a_sec_hi_reg     <= sec_hi_sum;

      b_frac_reg       <= a_frac_reg;
      b_ns_reg         <= ns_wrap ? ns_wrapped : ns_plain;
      b_ns_carry_reg   <= ns_wrap;
      b_sec_lo_reg     <= a_sec_lo_reg;
      b_sec_hi_reg     <= a_sec_hi_reg;

      c_frac_reg       <= b_frac_reg;
      c_ns_reg         <= b_ns_reg;
      c_sec_lo_reg     <= sec_lo_carried[23:0];
      c_sec_carry_reg  <= b_sec_lo_reg[24] | sec_lo_carried[24];
      c_sec_hi_reg     <= b_sec_hi_reg;

      d_frac_reg       <= c_frac_reg;
      d_ns_reg         <= c_ns_reg;
      d_sec_lo_reg     <= c_sec_lo_reg;
      d_sec_hi_reg     <= c_sec_hi_reg + {23'd0, c_sec_carry_reg};
    end
  end

  assign sum_sec  = {d_sec_hi_reg, d_sec_lo_reg};
  assign sum_ns   = d_ns_reg;
  assign sum_frac = d_frac_reg;

endmodule
