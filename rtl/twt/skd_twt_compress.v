// Four rows to two by two rows of full adders, in carry-save form.
module skd_twt_compress #(
    parameter WIDTH = 80
) (
    input  wire [WIDTH-1:0] row_0,
    input  wire [WIDTH-1:0] row_1,
    input  wire [WIDTH-1:0] row_2,
    input  wire [WIDTH-1:0] row_3,
    output wire [WIDTH-1:0] sum,
    output wire [WIDTH-1:0] carry
);

  // Carries out of the top bit are dropped: the rows are added modulo 2^WIDTH.
  wire [WIDTH-1:0] first_sum = row_0 ^ row_1 ^ row_2;
  wire [WIDTH-1:0] first_carry = {
    (row_0[WIDTH-2:0] & row_1[WIDTH-2:0]) | (row_0[WIDTH-2:0] & row_2[WIDTH-2:0]) |
        (row_1[WIDTH-2:0] & row_2[WIDTH-2:0]),
    1'b0
  };

  assign sum = first_sum ^ first_carry ^ row_3;
  assign carry = {
    (first_sum[WIDTH-2:0] & first_carry[WIDTH-2:0]) | (first_sum[WIDTH-2:0] & row_3[WIDTH-2:0]) |
        (first_carry[WIDTH-2:0] & row_3[WIDTH-2:0]),
    1'b0
  };

endmodule
