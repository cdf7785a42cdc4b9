// Increment former: the base from the rate and the slew increments from the bound and the remainder.
module skd_tod_inc_formal (
    input logic        clk,
    input logic        start,
    input logic [31:0] rate,
    input logic [47:0] bound,
    input logic [47:0] slew_rem,
    input logic        slew_negative
);

  localparam logic [47:0] BOUND_CAP = 48'd1717986918400;

  logic rst;
  logic busy;
  logic commit;
  logic [51:0] inc_base;
  logic [51:0] inc_plus;
  logic [51:0] inc_minus;
  logic [51:0] inc_rem;
  logic started;
  logic [31:0] rate_taken;
  logic [47:0] bound_taken;
  logic [47:0] rem_taken;
  logic negative_taken;
  logic first_cycle = 1'b1;
  logic committed;

  skd_tod_inc u_inc (
      .clk          (clk),
      .rst          (rst),
      .start        (start),
      .rate         (rate),
      .bound        (bound),
      .slew_rem     (slew_rem),
      .slew_negative(slew_negative),
      .busy         (busy),
      .commit       (commit),
      .inc_base     (inc_base),
      .inc_plus     (inc_plus),
      .inc_minus    (inc_minus),
      .inc_rem      (inc_rem)
  );

  assign rst = first_cycle;


  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    if (rst) begin
      started <= 1'b0;
    end else if (start && !busy && !started) begin
      started        <= 1'b1;
      rate_taken     <= rate;
      bound_taken    <= bound;
      rem_taken      <= slew_rem;
      negative_taken <= slew_negative;
    end
  end

  // INPUTS: one start, a bound up to the cap and a remainder below it
  always_comb begin
    assume (bound <= BOUND_CAP);
    assume (slew_rem < bound || bound == 48'd0 && slew_rem == 48'd0);
    if (started || rst) assume (!start);
  end

  // EXPECTED INCREMENTS
  // The script cuts the dividers' registers, so the quotients and remainders
  // are free here, and the checks hold for any of them. The divider harness
  // proves that they satisfy 12 q + r = dividend. Each value below is the
  // whole-width mixed-radix sum {frac, digit} + {q, r} that the former builds
  // in two 24-bit halves, so that the slew terms are exactly +b, -b and the
  // signed remainder in units of 2^-48/12 ns.
  localparam logic [47:0] BASE_FRAC = 48'd22906492245333;

  logic [47:0] rate_q;
  logic [47:0] bound_q;
  logic [47:0] rem_q;
  logic [ 3:0] rate_r;
  logic [ 3:0] bound_r;
  logic [ 3:0] rem_r;
  logic [51:0] base_want;
  logic [51:0] plus_want;
  logic [51:0] minus_want;
  logic [51:0] rem_want;

  function automatic logic [51:0] radix_add(input logic [51:0] value, input logic [47:0] quotient,
                                            input logic [3:0] digit);
    logic [4:0] sum;
    logic carry;
    begin
      sum = {1'b0, value[51:48]} + {1'b0, digit};
      carry = (sum >= 5'd12);
      radix_add = {carry ? sum[3:0] - 4'd12 : sum[3:0], value[47:0] + quotient + {47'd0, carry}};
    end
  endfunction

  function automatic logic [51:0] radix_sub(input logic [51:0] value, input logic [47:0] quotient,
                                            input logic [3:0] digit);
    logic borrow;
    begin
      borrow = (value[51:48] < digit);
      radix_sub = {
        borrow ? value[51:48] + 4'd12 - digit : value[51:48] - digit,
        value[47:0] - quotient - {47'd0, borrow}
      };
    end
  endfunction

  always_ff @(posedge clk) begin
    if (u_inc.state_reg == 4'd5) begin
      rate_q  <= {4'd0, u_inc.rate_quot};
      bound_q <= {4'd0, u_inc.bound_quot};
      rem_q   <= {4'd0, u_inc.rem_quot};
      rate_r  <= u_inc.rate_mod;
      bound_r <= u_inc.bound_mod;
      rem_r   <= u_inc.rem_mod;
    end
  end

  always_comb begin
    if (!rst && u_inc.state_reg >= 4'd5) begin
      assume (u_inc.rate_mod < 4'd12 && u_inc.bound_mod < 4'd12 && u_inc.rem_mod < 4'd12);
      assume (u_inc.rate_quot < 44'd1 << 40 && u_inc.bound_quot < 44'd1 << 40 &&
              u_inc.rem_quot < 44'd1 << 40);
    end
    if (!rst && u_inc.state_reg >= 4'd6) begin
      assume ({4'd0, u_inc.rate_quot} == rate_q && u_inc.rate_mod == rate_r);
      assume ({4'd0, u_inc.bound_quot} == bound_q && u_inc.bound_mod == bound_r);
      assume ({4'd0, u_inc.rem_quot} == rem_q && u_inc.rem_mod == rem_r);
    end
  end

  assign base_want = radix_add({4'd4, BASE_FRAC}, rate_q, rate_r);
  assign plus_want = radix_add(base_want, bound_q, bound_r);
  assign minus_want = radix_sub(base_want, bound_q, bound_r);
  assign rem_want = negative_taken ? radix_sub(
      base_want, rem_q, rem_r
  ) : radix_add(
      base_want, rem_q, rem_r
  );

  always_ff @(posedge clk) begin
    if (!rst && started && u_inc.state_reg == 4'd3) begin
      assert ({20'd0, u_inc.biased_reg} ==
              {{32{rate_taken[31]}}, rate_taken} * 64'd25 + 64'd3 * (64'd1 << 41));
    end
    if (rst) begin
      committed <= 1'b0;
    end else if (started && commit) begin
      committed <= 1'b1;
    end
    if (!rst && started && commit) begin
      assert (inc_base == base_want);
      assert (inc_plus == plus_want);
      assert (inc_minus == minus_want);
      assert (inc_rem == rem_want);
      assert (inc_base[51:48] < 4'd12 && inc_plus[51:48] < 4'd12);
      assert (inc_minus[51:48] < 4'd12 && inc_rem[51:48] < 4'd12);
    end
  end

  // The commit is reached within the depth, so the checks above are not vacuous.
  always_comb begin
    if (!rst) cover (committed);
  end

endmodule
