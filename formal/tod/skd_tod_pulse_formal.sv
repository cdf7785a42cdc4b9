// Pulse output: the segmented compare and the fine code against the full differences.
module skd_tod_pulse_formal (
    input logic        clk,
    input logic [15:0] time_sec,
    input logic [29:0] time_ns,
    input logic [15:0] time_frac,
    input logic        stepped,
    input logic [15:0] tod_sec,
    input logic [15:0] shift_sec_less,
    input logic [29:0] shift_neg_ns,
    input logic        period_write,
    input logic        phase_ns_write,
    input logic        phase_frac_write,
    input logic        width_write,
    input logic        enable_write,
    input logic        skip_clear,
    input logic [31:0] write_data
);

  localparam logic [29:0] NS_PER_SEC = 30'd1000000000;
  localparam logic [63:0] CODE_K = 64'd64424667;

  logic rst;
  logic first_cycle = 1'b1;
  logic [2:0] valid = 3'd0;
  logic [29:0] period;
  logic [29:0] phase_ns;
  logic [15:0] phase_frac;
  logic [15:0] width;
  logic enable;
  logic [31:0] skip_count;
  logic config_error;
  logic skipped;
  logic before_tick;
  logic pulse;
  logic [7:0] fine;

  // Target and time as the compare stage saw them, one and two cycles back
  logic [15:0] sec_diff_d1;
  logic [15:0] sec_diff_d2;
  logic signed [31:0] ns_diff_d1;
  logic signed [31:0] ns_diff_d2;
  logic signed [16:0] frac_diff_d1;
  logic signed [16:0] frac_diff_d2;
  logic [17:0] lead_d1;
  logic [17:0] lead_d2;
  logic [17:0] lead_d3;

  skd_tod_pulse u_pulse (
      .clk             (clk),
      .rst             (rst),
      .time_sec        (time_sec),
      .time_ns         (time_ns),
      .time_frac       (time_frac),
      .stepped         (stepped),
      .tod_sec         (tod_sec),
      .shift_sec_less  (shift_sec_less),
      .shift_neg_ns    (shift_neg_ns),
      .period_write    (period_write),
      .phase_ns_write  (phase_ns_write),
      .phase_frac_write(phase_frac_write),
      .width_write     (width_write),
      .enable_write    (enable_write),
      .skip_clear      (skip_clear),
      .write_data      (write_data),
      .period          (period),
      .phase_ns        (phase_ns),
      .phase_frac      (phase_frac),
      .width           (width),
      .enable          (enable),
      .skip_count      (skip_count),
      .config_error    (config_error),
      .load_valid      (1'b0),
      .load_sec        (16'd0),
      .load_ns         (30'd0),
      .tick            (1'b0),
      .before_tick     (before_tick),
      .skipped         (skipped),
      .pulse           (pulse),
      .fine            (fine)
  );

  assign rst = first_cycle;

  // REFERENCE
  // The target registers and the lead are cut free, and the reference takes
  // the full difference target - time, with 10^9 ns added when the target
  // second is the next one.
  logic [15:0] sec_diff_now;
  logic signed [31:0] ns_diff_now;
  logic signed [16:0] frac_diff_now;
  logic signed [31:0] ns_ref;
  logic signed [19:0] small_ref;
  logic [63:0] code_product;
  logic [7:0] code_ref;

  assign sec_diff_now = u_pulse.target_sec_reg - time_sec;
  assign ns_diff_now = $signed(
      {2'b0, u_pulse.target_ns_reg}
  ) - $signed(
      {2'b0, time_ns}
  ) + ((sec_diff_now == 16'd1) ? $signed(
      {2'b0, NS_PER_SEC}
  ) : 32'sd0);
  assign frac_diff_now = $signed({1'b0, u_pulse.target_frac_reg}) - $signed({1'b0, time_frac});
  assign ns_ref = ns_diff_d2;
  assign small_ref = $signed({ns_ref[2], ns_ref[2:0], 16'd0}) + 20'(frac_diff_d2);
  assign code_product = (64'd512 * {46'd0, lead_d3} + 64'd341) * CODE_K;
  assign code_ref = (code_product[63:44] > 64'd255) ? 8'd255 : code_product[51:44];

  always_ff @(posedge clk) begin
    first_cycle  <= 1'b0;
    valid        <= rst ? 3'd0 : {valid[1:0], 1'b1};
    sec_diff_d1  <= sec_diff_now;
    sec_diff_d2  <= sec_diff_d1;
    ns_diff_d1   <= ns_diff_now;
    ns_diff_d2   <= ns_diff_d1;
    frac_diff_d1 <= frac_diff_now;
    frac_diff_d2 <= frac_diff_d1;
    lead_d1      <= u_pulse.lead_s12_reg;
    lead_d2      <= lead_d1;
    lead_d3      <= lead_d2;
  end

  // INPUTS: nanoseconds below 10^9
  always_comb begin
    assume (time_ns < NS_PER_SEC);
    assume (u_pulse.target_ns_reg < NS_PER_SEC);
  end

  // COMPARE, TWO CYCLES AFTER THE INPUTS
  always_ff @(posedge clk) begin
    if (valid[1]) begin
      assert (u_pulse.eq_s10_reg == (sec_diff_d2 == 16'd0 || sec_diff_d2 == 16'd1));
      assert (u_pulse.lt_s10_reg == sec_diff_d2[15]);
      if (u_pulse.eq_s10_reg) begin
        assert (u_pulse.ns_low_s10_reg == (ns_ref <= -32'sd2));
        assert (u_pulse.ns_high_s10_reg == (ns_ref >= 32'sd4));
        if (ns_ref > -32'sd2 && ns_ref < 32'sd4) begin
          assert (u_pulse.small_s10_reg == small_ref);
        end
      end
    end
  end

  // CODE, THREE CYCLES AFTER THE LEAD
  always_ff @(posedge clk) begin
    if (valid[2] && !u_pulse.big_s15_reg) begin
      assert (u_pulse.code_now == code_ref);
    end
  end

endmodule
