// Bound checker for skd_twt_port: the transmit stream, reset, the reply and
// receive-mark queues, the source of each exchange's t1, single pairing of
// a receive mark and the delivery-bound conditions that make the bound
// compare exact (doc/units/twt.rst, "Window and bound compares").
module skd_twt_port_checker (
    input logic        clk,
    input logic        rst,
    input logic        enable,
    // Transmit stream
    input logic        m_tx_valid,
    input logic        m_tx_ready,
    input logic [ 7:0] m_tx_data,
    input logic        m_tx_last,
    // Outputs that must stay quiet in reset
    input logic        m_decision_valid,
    input logic        m_decision_exchange,
    input logic [15:0] m_decision_tag,
    input logic [93:0] m_decision_t1,
    input logic [13:0] events,
    input logic [ 2:0] event_mark_unpaired,
    // Outstanding table writes
    input logic        table_write,
    input logic [15:0] table_tag,
    input logic [93:0] table_t1,
    // Reply queue and decisions
    input logic [ 1:0] reply_slots,
    input logic        enqueue,
    input logic        decide,
    input logic        junk,
    input logic [ 2:0] window_count,
    input logic [ 3:0] window_marks,
    // Receive-mark queue
    input logic [ 3:0] mark_slots,
    input logic [ 3:0] mark_write,
    input logic        mark_arrive,
    // Registered bound inputs
    input logic [ 1:0] bound_generation,
    input logic [31:0] bound_key,
    input logic [ 1:0] now_generation,
    input logic [93:0] now_time,
    input logic [93:0] last_time
);

  // Sort key of skd_tsc: nanoseconds modulo 2^16 and the fraction.
  function automatic logic [31:0] sort_key(input logic [93:0] t);
    logic [6:0] sec_term;
    logic [15:0] ns_linear;
    sec_term  = t[52:46] * 7'd101;
    ns_linear = t[31:16] + {sec_term, 9'd0};
    return {ns_linear, t[15:0]};
  endfunction

  // TRANSMIT STREAM
  // Once offered, a byte and its last flag hold until the transfer.
  a_tx_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_tx_valid && !m_tx_ready |=> m_tx_valid && $stable(m_tx_data) && $stable(m_tx_last));

  // RESET: no byte, decision or count leaves while rst is high.
  a_quiet_in_reset :
  assert property (@(posedge clk)
      rst |-> !m_tx_valid && !m_decision_valid && events == '0 && event_mark_unpaired == '0);

  // REPLY QUEUE: never written when full, one decision per cycle.
  a_reply_queue_room :
  assert property (@(posedge clk) disable iff (rst) enqueue |-> reply_slots != 2'b11);
  a_one_decision :
  assert property (@(posedge clk) disable iff (rst) !(decide && junk));
  a_decide_waiting :
  assert property (@(posedge clk) disable iff (rst) decide |-> reply_slots != 2'b00);

  // RECEIVE-MARK QUEUE: a mark enters one free slot, and none when all four
  // are held.
  a_mark_free_slot :
  assert property (@(posedge clk) disable iff (rst)
      mark_write != '0 |-> $onehot(mark_write) && (mark_write & mark_slots) == '0);
  a_mark_full_drop :
  assert property (@(posedge clk) disable iff (rst)
      mark_arrive && mark_slots == 4'b1111 |-> mark_write == '0);
  a_disable_empties :
  assert property (@(posedge clk) disable iff (rst)
      !enable |=> reply_slots == 2'b00 && mark_slots == 4'b0000);

  // t1 OF AN EXCHANGE: the t1 last written to the entry of its own tag.
  // The copy is kept by entry with its whole tag, because a copy by whole
  // tag (65,536 entries) slowed every top-level run about fourfold. A
  // reply whose entry was written again since it was checked is skipped.
  logic [15:0] tag_of_entry[16];
  logic [93:0] t1_of_entry [16];

  always_ff @(posedge clk) begin
    if (table_write) begin
      tag_of_entry[table_tag[3:0]] <= table_tag;
      t1_of_entry[table_tag[3:0]]  <= table_t1;
    end
  end

  a_t1_own_tag :
  assert property (@(posedge clk) disable iff (rst)
      m_decision_valid && m_decision_exchange
      && tag_of_entry[m_decision_tag[3:0]] == m_decision_tag
      |-> m_decision_t1 == t1_of_entry[m_decision_tag[3:0]]);

  // A MARK PAIRS ONCE: a slot that paired is removed, and pairs again only
  // after a new mark is written into it.
  logic [3:0] paired_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      paired_reg <= '0;
    end else begin
      paired_reg <= (paired_reg & ~mark_write) | ((decide && window_count == 3'd1) ? window_marks : '0);
    end
  end

  a_pair_once :
  assert property (@(posedge clk) disable iff (rst)
      decide && window_count == 3'd1 |-> $onehot(window_marks) && (window_marks & paired_reg) == '0);
  a_pair_removes :
  assert property (@(posedge clk) disable iff (rst)
      decide && window_count != 3'd0 |=> (mark_slots & $past(window_marks)) == '0);

  // DELIVERY BOUND: while a reply waits, D's generation is that of the time
  // of day or one behind, and D lies less than 2^31 fine units behind the
  // time of day of its generation, which makes the bound compare exact.
  logic [31:0] lag_now;
  logic [31:0] lag_last;
  assign lag_now  = sort_key(now_time) - bound_key;
  assign lag_last = sort_key(last_time) - bound_key;

  a_bound_generation :
  assert property (@(posedge clk) disable iff (rst)
      reply_slots != 2'b00 |-> now_generation == bound_generation || now_generation == bound_generation + 2'd1);
  a_bound_lag :
  assert property (@(posedge clk) disable iff (rst)
      reply_slots != 2'b00 |-> ((now_generation == bound_generation) ? lag_now[31] : lag_last[31]) == 1'b0);

endmodule
