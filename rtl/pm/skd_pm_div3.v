// Floor quotient and remainder by three of a small signed value, five stages.
module skd_pm_div3 (
    input  wire        clk,
    input  wire [16:0] value,
    output wire [17:0] quotient,
    output wire [ 1:0] remainder
);

  // The value is biased by 3 x 2^16, which keeps it positive and leaves the
  // remainder unchanged. The quotient then comes from an exact division, a
  // multiply by the inverse of three modulo 2^18.
  localparam [17:0] BIAS = 18'd196608;
  localparam [15:0] INVERSE_LOW = 16'hAAAB;  // 0x2AAAB is 1/3 modulo 2^18

  function [1:0] mod3_small;
    input [4:0] sum;
    begin
      case (sum)
        5'd0, 5'd3, 5'd6, 5'd9, 5'd12, 5'd15, 5'd18, 5'd21, 5'd24, 5'd27, 5'd30: mod3_small = 2'd0;
        5'd1, 5'd4, 5'd7, 5'd10, 5'd13, 5'd16, 5'd19, 5'd22, 5'd25, 5'd28, 5'd31: mod3_small = 2'd1;
        default: mod3_small = 2'd2;
      endcase
    end
  endfunction

  // BIAS
  reg [17:0] biased_reg;

  always @(posedge clk) begin
    biased_reg <= {value[16], value} + BIAS;
  end

  // REMAINDER
  // Even bits weigh 1 and odd bits weigh 2 modulo three.
  reg [4:0] weight_sum;
  integer i;

  always @(*) begin
    weight_sum = 5'd0;
    for (i = 0; i < 18; i = i + 2) begin
      weight_sum = weight_sum + {4'd0, biased_reg[i]} + {3'd0, biased_reg[i+1], 1'b0};
    end
  end

  reg [17:0] biased2_reg;
  reg [ 1:0] remainder_reg;

  always @(posedge clk) begin
    biased2_reg   <= biased_reg;
    remainder_reg <= mod3_small(weight_sum);
  end

  // EXACT DIVISION
  reg [17:0] multiple_reg;
  reg [ 1:0] remainder2_reg;

  always @(posedge clk) begin
    multiple_reg   <= biased2_reg - {16'd0, remainder_reg};
    remainder2_reg <= remainder_reg;
  end

  // Only the low 16 bits of the multiple need a real product. Its upper bits
  // and bit 0 times 2^17 add whole multiples of 2^16 (the cross term), and
  // the cross term also takes off the bias, whose third is 2^16.
  wire [31:0] product = multiple_reg[15:0] * INVERSE_LOW;
  wire [13:0] unused_product_bits = product[31:18];

  reg  [17:0] product_reg;
  reg  [ 1:0] cross_reg;
  reg  [ 1:0] remainder3_reg;

  always @(posedge clk) begin
    product_reg    <= product[17:0];
    cross_reg      <= (multiple_reg[17:16] * 2'd3) + {multiple_reg[0], 1'b0} - 2'd1;
    remainder3_reg <= remainder2_reg;
  end

  reg [17:0] quotient_reg;
  reg [ 1:0] remainder4_reg;

  always @(posedge clk) begin
    quotient_reg   <= product_reg + {cross_reg, 16'd0};
    remainder4_reg <= remainder3_reg;
  end

  assign quotient  = quotient_reg;
  assign remainder = remainder4_reg;

endmodule
