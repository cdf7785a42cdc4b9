// Serial division by twelve, one hexadecimal digit per cycle.
module skd_tod_div12 #(
    parameter DIGITS = 11
) (
    input  wire                clk,
    input  wire                rst,
    input  wire                start,
    input  wire [DIGITS*4-1:0] dividend,
    output wire [DIGITS*4-1:0] quotient,
    output wire [         3:0] remainder,
    output wire                done
);

  localparam WIDTH = DIGITS * 4;
  localparam COUNT_W = 5;

  reg [WIDTH-1:0] work_reg;
  reg [WIDTH-1:0] work_next;
  reg [3:0] rem_reg;
  reg [3:0] rem_next;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg done_reg;
  reg done_next;

  // DIGIT STEP
  // The partial remainder times sixteen plus the next digit is below 192,
  // so four conditional subtractions of 96, 48, 24 and 12 give the digit.
  wire [7:0] partial = {rem_reg, work_reg[WIDTH-1-:4]};
  wire q3 = (partial >= 8'd96);
  wire [6:0] less96 = partial[6:0] - 7'd96;
  wire [6:0] step3 = q3 ? less96 : partial[6:0];
  wire q2 = (step3 >= 7'd48);
  wire [5:0] less48 = step3[5:0] - 6'd48;
  wire [5:0] step2 = q2 ? less48 : step3[5:0];
  wire q1 = (step2 >= 6'd24);
  wire [4:0] less24 = step2[4:0] - 5'd24;
  wire [4:0] step1 = q1 ? less24 : step2[4:0];
  wire q0 = (step1 >= 5'd12);
  wire [3:0] less12 = step1[3:0] - 4'd12;
  wire [3:0] step0 = q0 ? less12 : step1[3:0];

  always @(*) begin
    work_next  = work_reg;
    rem_next   = rem_reg;
    count_next = count_reg;
    done_next  = 1'b0;
    if (start) begin
      work_next  = dividend;
      rem_next   = 4'd0;
      count_next = DIGITS[COUNT_W-1:0];
    end else if (count_reg != {COUNT_W{1'b0}}) begin
      work_next  = {work_reg[WIDTH-5:0], q3, q2, q1, q0};
      rem_next   = step0;
      count_next = count_reg - 1'b1;
      done_next  = (count_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1});
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      work_reg  <= {WIDTH{1'b0}};
      rem_reg   <= 4'd0;
      count_reg <= {COUNT_W{1'b0}};
      done_reg  <= 1'b0;
    end else begin
      work_reg  <= work_next;
      rem_reg   <= rem_next;
      count_reg <= count_next;
      done_reg  <= done_next;
    end
  end

  assign quotient  = work_reg;
  assign remainder = rem_reg;
  assign done      = done_reg;

endmodule
