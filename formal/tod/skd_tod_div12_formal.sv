// The serial divider leaves a quotient and a remainder with 12 q + r equal to the dividend.
module skd_tod_div12_formal (
    input logic        clk,
    input logic        start,
    input logic [43:0] dividend
);

  logic rst;
  logic first_cycle = 1'b1;
  logic started;
  logic [43:0] taken;
  logic [43:0] quotient;
  logic [3:0] remainder;
  logic done;

  skd_tod_div12 #(
      .DIGITS(11)
  ) u_div (
      .clk      (clk),
      .rst      (rst),
      .start    (start),
      .dividend (dividend),
      .quotient (quotient),
      .remainder(remainder),
      .done     (done)
  );

  assign rst = first_cycle;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    if (rst) begin
      started <= 1'b0;
    end else if (start) begin
      started <= 1'b1;
      taken   <= dividend;
    end
  end

  always_comb begin
    if (started || rst) assume (!start);
  end

  always_ff @(posedge clk) begin
    if (!rst && started && done) begin
      assert (remainder < 4'd12);
      assert ({4'd0, quotient} * 48'd12 + {44'd0, remainder} == {4'd0, taken});
    end
  end

endmodule
