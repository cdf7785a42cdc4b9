// Sequential equivalence of a unit and its mutant, from a common reset.
module skd_equiv_harness (
    input logic clk,
    input logic rst_free
);

  // Both copies are reset in the first cycle, and reset stays free after
  // it. The miter's other inputs are left open and become free inputs.
  logic first = 1'b1;
  logic trigger;

  always_ff @(posedge clk) first <= 1'b0;

  skd_miter u_miter (
      .in_clk (clk),
      .in_rst (first | rst_free),
      .trigger(trigger)
  );

  // Outputs may differ only in the reset cycle, where they show the
  // unknown start state of each copy.
  always_comb begin
    if (!first) assert (!trigger);
  end

endmodule
