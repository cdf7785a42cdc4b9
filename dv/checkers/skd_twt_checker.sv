// Bound checker for skd_twt: every exchange uses t1 of its own tag, and nothing leaves in reset.
module skd_twt_checker #(
    parameter N_FIB = 4
) (
    input logic                clk,
    input logic                rst,
    input logic [   N_FIB-1:0] mark_valid,
    input logic [16*N_FIB-1:0] mark_tag,
    input logic [94*N_FIB-1:0] mark_time,
    input logic [32*N_FIB-1:0] tx_delay,
    input logic [   N_FIB-1:0] decision_exchange,
    input logic [16*N_FIB-1:0] decision_tag,
    input logic [94*N_FIB-1:0] decision_t1,
    input logic [   N_FIB-1:0] m_fib_tx_valid,
    input logic                s_reg_ack,
    input logic                fiber_event
);

  localparam logic [127:0] FINE_PER_SEC = 128'd65536000000000;
  localparam logic [127:0] TIME_WRAP = FINE_PER_SEC << 48;

  function automatic logic [127:0] fine(input logic [93:0] value);
    return {80'd0, value[93:46]} * FINE_PER_SEC + {98'd0, value[45:16], 16'd0} + {112'd0, value[15:0]};
  endfunction

  // A fine count plus a signed delay, with the seconds taken modulo 2^48 as
  // the port forms t1.
  function automatic logic [127:0] wrapped(input logic [127:0] value);
    if (value[127]) return value + TIME_WRAP;
    if (value >= TIME_WRAP) return value - TIME_WRAP;
    return value;
  endfunction

  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> m_fib_tx_valid == '0 && !s_reg_ack && !fiber_event);

  // T1 OF ITS OWN TAG
  // The checker keeps its own table of t1 = M + TX_DELAY by tag mod 16,
  // with the delay in force at the mark.
  genvar p;
  generate
    for (p = 0; p < N_FIB; p = p + 1) begin : g_port
      logic [ 15:0] entry_tag  [16];
      logic [127:0] entry_t1   [16];
      logic [ 15:0] entry_valid;
      logic [ 15:0] tag;
      logic [ 15:0] decided_tag;

      assign tag = mark_tag[16*p+:16];
      assign decided_tag = decision_tag[16*p+:16];

      always_ff @(posedge clk) begin
        if (rst) begin
          entry_valid <= '0;
        end else if (mark_valid[p]) begin
          entry_valid[tag[3:0]] <= 1'b1;
          entry_tag[tag[3:0]] <= tag;
          entry_t1[tag[3:0]] <= wrapped(fine(mark_time[94*p+:94]) +
              {{96{tx_delay[32*p+31]}}, tx_delay[32*p+:32]});
        end
      end

      a_t1_of_its_tag :
      assert property (@(posedge clk) disable iff (rst)
          decision_exchange[p] |-> entry_valid[decided_tag[3:0]] &&
              entry_tag[decided_tag[3:0]] == decided_tag &&
              entry_t1[decided_tag[3:0]] == fine(decision_t1[94*p+:94]));
    end
  endgenerate

endmodule
