// Time of day plus a signed offset in fine units, two stages.
`include "skd_defines.vh"

module skd_twt_time_add #(
    parameter OFFSET_W = 34
) (
    input  wire                   clk,
    input  wire [`SKD_TIME_W-1:0] time_in,
    input  wire [   OFFSET_W-1:0] offset,   // within one second
    output wire [`SKD_TIME_W-1:0] sum
);

  localparam [31:0] NS_PER_SEC = 32'd1000000000;
  localparam OFFSET_NS_W = OFFSET_W - `SKD_FRAC_W;

  wire [`SKD_SEC_W-1:0] sec = time_in[`SKD_TIME_SEC_LSB+:`SKD_SEC_W];
  wire [`SKD_NS_W-1:0] ns = time_in[`SKD_TIME_NS_LSB+:`SKD_NS_W];
  wire [`SKD_FRAC_W-1:0] frac = time_in[`SKD_TIME_FRAC_LSB+:`SKD_FRAC_W];

  // OFFSET
  wire [OFFSET_NS_W-1:0] offset_ns = offset[OFFSET_W-1:`SKD_FRAC_W];
  wire [31:0] offset_ns_wide = {{(32 - OFFSET_NS_W) {offset_ns[OFFSET_NS_W-1]}}, offset_ns};

  // STAGE A
  // The fraction and the two halves of the nanoseconds are added apart, and
  // the low half of the seconds is stepped both ways, so that no add is
  // wider than 25 bits.
  reg [`SKD_FRAC_W-1:0] a_frac_reg;
  reg a_frac_carry_reg;
  reg [16:0] a_ns_low_reg;  // with its carry
  reg [15:0] a_ns_high_reg;
  reg [`SKD_SEC_W-1:0] a_sec_reg;
  reg [24:0] a_sec_up_reg;
  reg [24:0] a_sec_down_reg;

  wire [`SKD_FRAC_W:0] frac_sum = {1'b0, frac} + {1'b0, offset[`SKD_FRAC_W-1:0]};

  always @(posedge clk) begin
    a_frac_reg       <= frac_sum[`SKD_FRAC_W-1:0];
    a_frac_carry_reg <= frac_sum[`SKD_FRAC_W];
    a_ns_low_reg     <= {1'b0, ns[15:0]} + {1'b0, offset_ns_wide[15:0]};
    a_ns_high_reg    <= {2'b00, ns[`SKD_NS_W-1:16]} + offset_ns_wide[31:16];
    a_sec_reg        <= sec;
    a_sec_up_reg     <= {1'b0, sec[23:0]} + 25'd1;
    a_sec_down_reg   <= {1'b0, sec[23:0]} - 25'd1;
  end

  // STAGE B
  // Three nanosecond candidates, the sum as it is, one second less and one
  // second more, with the fraction's carry as carry-in. Each is formed as a
  // low half and a high half for either carry of the low half, so every add
  // is at most 17 bits.
  function automatic [31:0] candidate(input [16:0] low, input [15:0] high, input carry_in,
                                      input [31:0] constant);
    reg [16:0] low_sum;
    reg [15:0] high_plain;
    reg [15:0] high_carried;
    begin
      low_sum = {1'b0, low[15:0]} + {1'b0, constant[15:0]} + {16'd0, carry_in};
      high_plain = high + constant[31:16] + {15'd0, low[16]};
      high_carried = high + (constant[31:16] + 16'd1) + {15'd0, low[16]};
      candidate = {low_sum[16] ? high_carried : high_plain, low_sum[15:0]};
    end
  endfunction

  reg [`SKD_FRAC_W-1:0] b_frac_reg;
  // Bits 31 (sign) and 29:0 of the candidates are read.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] b_same_reg;
  reg [31:0] b_less_reg;
  reg [31:0] b_more_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`SKD_SEC_W-1:0] b_sec_reg;
  reg [`SKD_SEC_W-1:0] b_sec_up_reg;
  reg [`SKD_SEC_W-1:0] b_sec_down_reg;

  always @(posedge clk) begin
    b_frac_reg <= a_frac_reg;
    b_same_reg <= candidate(a_ns_low_reg, a_ns_high_reg, a_frac_carry_reg, 32'd0);
    b_less_reg <= candidate(a_ns_low_reg, a_ns_high_reg, a_frac_carry_reg, 32'd0 - NS_PER_SEC);
    b_more_reg <= candidate(a_ns_low_reg, a_ns_high_reg, a_frac_carry_reg, NS_PER_SEC);
    b_sec_reg <= a_sec_reg;
    b_sec_up_reg <= {a_sec_reg[47:24] + {23'd0, a_sec_up_reg[24]}, a_sec_up_reg[23:0]};
    b_sec_down_reg <= {a_sec_reg[47:24] - {23'd0, a_sec_down_reg[24]}, a_sec_down_reg[23:0]};
  end

  // SELECT
  // A negative sum borrows a second, a sum at or past 10^9 carries one.
  wire borrow = b_same_reg[31];
  wire carry = ~b_less_reg[31];

  assign sum = borrow ? {b_sec_down_reg, b_more_reg[`SKD_NS_W-1:0], b_frac_reg} :
      carry ? {b_sec_up_reg, b_less_reg[`SKD_NS_W-1:0], b_frac_reg} :
      {b_sec_reg, b_same_reg[`SKD_NS_W-1:0], b_frac_reg};

endmodule
