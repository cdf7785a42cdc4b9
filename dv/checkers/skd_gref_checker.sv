// Bound checker for skd_gref.
module skd_gref_checker (
    input logic        clk,
    input logic        rst,
    input logic        active,
    input logic        s_reg_req,
    input logic        s_reg_ack,
    input logic        s_ls_rd,
    input logic [63:0] s_ls_rdata,
    input logic        m_ref_valid,
    input logic        program_start,
    input logic        lock_event,
    input logic        holdover_event,
    input logic        in_push,
    input logic        in_ready,
    input logic        busy,
    input logic        decide_busy,
    input logic [ 1:0] mode,
    input logic        close_now,
    input logic        epoch_tick,
    input logic        s_gnss_valid,
    input logic        lost_event
);

  localparam int MIN_GAP = 8;  // cycles between records that never fill the queue
  localparam int BUSY_LIMIT = 40;  // cycles that a decision holds the queue

  // RESET
  a_quiet_in_reset :
  assert property (
        @(posedge clk) rst |-> !m_ref_valid && !program_start && !s_reg_ack && !lock_event && !holdover_event);

  // HOST AND LOAD/STORE PORTS
  a_ack_after_two :
  assert property (@(posedge clk) disable iff (rst) active && s_reg_req |-> ##2 s_reg_ack);
  a_no_ack_unasked :
  assert property (@(posedge clk) disable iff (rst) s_reg_ack |-> $past(active && s_reg_req, 2));
  a_ls_zero_when_idle :
  assert property (@(posedge clk) disable iff (rst) !$past(s_ls_rd, 2) |-> s_ls_rdata == 64'd0);

  // PULSES
  a_ref_one_cycle :
  assert property (@(posedge clk) disable iff (rst) m_ref_valid |=> !m_ref_valid);
  a_start_one_cycle :
  assert property (@(posedge clk) disable iff (rst) program_start |=> !program_start);
  a_events_apart :
  assert property (@(posedge clk) disable iff (rst) !(lock_event && holdover_event));

  // QUEUE AND DECISION
  // The close marker always finds room, and every decision is finished
  // before the program that reads it starts.
  a_queue_room :
  assert property (@(posedge clk) disable iff (rst) in_push |-> in_ready);
  a_decided_before_start :
  assert property (@(posedge clk) disable iff (rst) program_start |-> !busy && !decide_busy);
  a_close_not_busy :
  assert property (@(posedge clk) disable iff (rst) close_now |-> !busy);
  // QUEUE OVERFLOW
  // A decision holds the input queue for at most BUSY_LIMIT cycles, so
  // records at least MIN_GAP cycles apart, well above the rated spacing of
  // 32 cycles, never find the seven free entries taken.
  logic [3:0] gap_reg;
  logic       rated_reg;
  logic [6:0] busy_cycles_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      gap_reg         <= 4'hF;
      rated_reg       <= 1'b1;
      busy_cycles_reg <= '0;
    end else begin
      if (active && s_gnss_valid) begin
        rated_reg <= rated_reg & (gap_reg >= MIN_GAP);
        gap_reg   <= 4'd1;
      end else if (gap_reg != 4'hF) begin
        gap_reg <= gap_reg + 4'd1;
      end
      busy_cycles_reg <= busy ? busy_cycles_reg + 7'd1 : 7'd0;
    end
  end

  a_busy_bounded :
  assert property (@(posedge clk) disable iff (rst) busy_cycles_reg <= BUSY_LIMIT);
  a_no_loss_at_rated_spacing :
  assert property (@(posedge clk) disable iff (rst) lost_event |-> !(rated_reg && gap_reg >= MIN_GAP));

  a_mode_legal :
  assert property (@(posedge clk) disable iff (rst) mode != 2'd3);

  // The mode moves only with a decision, which the fiber unit relies on.
  logic mode_past_valid;
  always_ff @(posedge clk) mode_past_valid <= !rst;

  a_mode_at_decision :
  assert property (@(posedge clk) disable iff (rst)
      mode_past_valid && mode != $past(mode) |-> $past(decide_busy));

endmodule
