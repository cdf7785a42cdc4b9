// Bound checker for skd_twt_engine: queue room, one issue per cycle and the result limit.
module skd_twt_engine_checker #(
    parameter N_FIB = 4
) (
    input logic             clk,
    input logic             rst,
    input logic [N_FIB-1:0] s_exchange_valid,
    input logic [N_FIB-1:0] s_exchange_ready,
    input logic [N_FIB-1:0] s_sample_valid,
    input logic [N_FIB-1:0] s_sample_ready,
    input logic             exchange_issue,
    input logic             sample_issue,
    input logic             m_exchange_valid,
    input logic [      1:0] m_exchange_port
);

  localparam int RESULT_LIMIT = 200;  // cycles from a decision to its result
  localparam int IN_FLIGHT = 16;  // exchanges of one port that the ring can hold

  // QUEUES AND ISSUE
  a_one_issue :
  assert property (@(posedge clk) disable iff (rst) !(exchange_issue && sample_issue));
  a_one_sample_taken :
  assert property (@(posedge clk) disable iff (rst) $onehot0(s_sample_ready));
  a_sample_taken_when_offered :
  assert property (@(posedge clk) disable iff (rst) (s_sample_ready & ~s_sample_valid) == '0);

  // RESULT LIMIT
  // Results of one port leave in the order of its decisions, so a ring of
  // decision cycles per port gives the age of each result.
  int unsigned now;
  always_ff @(posedge clk) begin
    if (rst) begin
      now <= 0;
    end else begin
      now <= now + 1;
    end
  end

  genvar p;
  generate
    for (p = 0; p < N_FIB; p = p + 1) begin : g_port
      int unsigned decided[IN_FLIGHT];
      int unsigned head;
      int unsigned tail;
      logic result_here;

      assign result_here = m_exchange_valid && (m_exchange_port == p);

      a_queue_room :
      assert property (@(posedge clk) disable iff (rst) s_exchange_valid[p] |-> s_exchange_ready[p]);

      always_ff @(posedge clk) begin
        if (rst) begin
          head <= 0;
          tail <= 0;
        end else begin
          if (s_exchange_valid[p] && s_exchange_ready[p]) begin
            decided[tail%IN_FLIGHT] <= now;
            tail <= tail + 1;
          end
          if (result_here) begin
            head <= head + 1;
          end
        end
      end

      a_result_expected :
      assert property (@(posedge clk) disable iff (rst) result_here |-> head != tail);
      a_result_in_time :
      assert property (@(posedge clk) disable iff (rst)
          result_here |-> now - decided[head%IN_FLIGHT] < RESULT_LIMIT);
      a_nothing_overdue :
      assert property (@(posedge clk) disable iff (rst)
          head != tail |-> now - decided[head%IN_FLIGHT] < RESULT_LIMIT);
    end
  endgenerate

endmodule
