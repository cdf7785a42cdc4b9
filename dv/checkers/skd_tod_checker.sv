// Bound checker for skd_tod: monotonic time, slew bound, step spacing, bus rules and link marks.
module skd_tod_checker #(
    parameter N_OUT = 8,
    parameter N_FIB = 4
) (
    input logic             clk,
    input logic             rst,
    input logic [     93:0] tod_time,
    input logic [     31:0] coarse_count,
    input logic             epoch_tick,
    input logic [     19:0] interval_us,
    input logic [     19:0] interval_next_us,
    input logic             interval_changed,
    input logic [     51:0] inc_selected,
    input logic [     51:0] inc_base,
    input logic [     47:0] bound,
    input logic             s_reg_req,
    input logic             s_reg_ack,
    input logic             s_reg_err,
    input logic             s_ls_rd,
    input logic [     63:0] s_ls_rdata,
    input logic [N_OUT-1:0] pps_pulse,
    input logic             step_done,
    input logic [      7:0] tod_generation,
    input logic             slew_edge,       // stage 0 of the counter
    input logic [N_FIB-1:0] fib_mark_pulse,
    input logic [N_FIB-1:0] mark_valid,
    input logic [16*N_FIB-1:0] mark_tag
);

  // Increments in units of 2^-48/12 ns, 2 ns included
  localparam longint unsigned TWO_NS_UNITS = 64'd2 * 64'd12 * (64'd1 << 48);
  localparam int STEP_SPACING = 1024;

  logic [63:0] inc_units;
  logic [63:0] base_units;
  logic [51:0] inc_base_used;
  logic [63:0] deviation;
  logic        after_reset;
  logic [ 3:0] ls_rd_history;
  logic [ 4:0] open_requests;
  logic [19:0] next_before;
  logic        step_seen;
  logic [10:0] since_step;  // saturates at STEP_SPACING

  assign inc_units  = TWO_NS_UNITS + 64'd12 * inc_selected[47:0] + inc_selected[51:48];
  assign base_units = TWO_NS_UNITS + 64'd12 * inc_base_used[47:0] + inc_base_used[51:48];
  assign deviation  = (inc_units > base_units) ? inc_units - base_units : base_units - inc_units;

  // The selected increment was picked from the values of the cycle before.
  always_ff @(posedge clk) begin
    inc_base_used <= inc_base;
  end

  always_ff @(posedge clk) begin
    next_before <= interval_next_us;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      after_reset   <= 1'b0;
      ls_rd_history <= '0;
      open_requests <= '0;
      step_seen     <= 1'b0;
      since_step    <= '0;
    end else begin
      after_reset   <= 1'b1;
      ls_rd_history <= {ls_rd_history[2:0], s_ls_rd};
      open_requests <= open_requests + 5'(s_reg_req) - 5'(s_reg_ack);
      if (step_done) begin
        step_seen  <= 1'b1;
        since_step <= 11'd1;
      end else if (since_step < 11'(STEP_SPACING)) begin
        since_step <= since_step + 11'd1;
      end
    end
  end

  // TIME
  // Time moves on by one increment (2 to 4 ns) a cycle, plus less than
  // 2^47 s in the cycle in which a step shows. The advance is taken in fine
  // units modulo the 2^48 s wrap of the seconds, where a stall shows as zero
  // and a move back as an advance far above either limit.
  localparam logic [95:0] FINE_PER_SEC = 96'd65_536_000_000_000;
  localparam logic [95:0] TIME_WRAP = FINE_PER_SEC << 48;
  localparam logic [95:0] INC_LIMIT = 96'd4 << 16;  // 4 ns
  localparam logic [95:0] STEP_LIMIT = (FINE_PER_SEC << 47) + INC_LIMIT;

  function automatic logic [95:0] fine_count(logic [93:0] value);
    return {48'd0, value[93:46]} * FINE_PER_SEC + {50'd0, value[45:16], 16'd0} + {80'd0, value[15:0]};
  endfunction

  function automatic logic [95:0] time_ahead(logic [93:0] later, logic [93:0] earlier);
    logic [95:0] later_fine;
    logic [95:0] earlier_fine;
    later_fine   = fine_count(later);
    earlier_fine = fine_count(earlier);
    return later_fine >= earlier_fine ? later_fine - earlier_fine
        : later_fine + TIME_WRAP - earlier_fine;
  endfunction

  logic [ 6:0] step_shows_pipe;  // step_done delayed to cycle C+7
  logic [95:0] advance_limit;

  always_ff @(posedge clk) begin
    step_shows_pipe <= rst ? 7'd0 : {step_shows_pipe[5:0], step_done};
  end

  assign advance_limit = step_shows_pipe[6] ? STEP_LIMIT : INC_LIMIT;

  a_time_advances :
  assert property (@(posedge clk) disable iff (rst)
      after_reset |-> time_ahead(tod_time, $past(tod_time)) inside {[96'd1 : advance_limit]});
  a_coarse_counts :
  assert property (@(posedge clk) disable iff (rst) after_reset |-> coarse_count == $past(
      coarse_count
  ) + 32'd1);
  a_time_zero_after_reset :
  assert property (@(posedge clk) $fell(rst) |-> tod_time == '0 && coarse_count == '0);

  // SLEW BOUND
  a_slew_bound :
  assert property (@(posedge clk) disable iff (rst) after_reset |-> deviation <= {16'd0, bound});
  a_digit_range :
  assert property (@(posedge clk) disable iff (rst) inc_selected[51:48] < 4'd12);

  // REGISTER BUS
  a_ack_answers_request :
  assert property (@(posedge clk) disable iff (rst) s_reg_ack |-> open_requests != 5'd0);
  a_err_with_ack :
  assert property (@(posedge clk) disable iff (rst) s_reg_err |-> s_reg_ack);
  a_no_ack_in_reset :
  assert property (@(posedge clk) rst |-> !s_reg_ack);
  a_no_ack_after_reset :
  assert property (@(posedge clk) rst |=> !s_reg_ack);

  // STEP SPACING
  a_step_spacing :
  assert property (@(posedge clk) disable iff (rst) step_done && step_seen |->
      since_step >= 11'(STEP_SPACING));

  // LOAD/STORE READ DATA ONLY TWO CYCLES AFTER A READ
  a_ls_quiet :
  assert property (@(posedge clk) disable iff (rst) !ls_rd_history[1] |-> s_ls_rdata == '0);

  // ANNOUNCED INTERVAL
  // The interval of the next epoch is known from the tick before it, so every
  // tick puts in force the interval shown since the previous one.
  a_next_with_tick :
  assert property (@(posedge clk) disable iff (rst)
      after_reset && interval_next_us != next_before |-> epoch_tick);
  a_tick_takes_next :
  assert property (@(posedge clk) disable iff (rst)
      after_reset && epoch_tick |-> interval_us == next_before);
  a_change_with_tick :
  assert property (@(posedge clk) disable iff (rst) interval_changed |-> epoch_tick);

  // GENERATION
  // A step shows in the time seven cycles after its tick, and a slew edge
  // reaches the output stage 16 cycles after stage 0. Nothing else moves
  // the generation, and each moves it by one.
  localparam int SLEW_EDGE_LEAD = 16;
  logic [4:0] since_reset;
  logic [SLEW_EDGE_LEAD-1:0] slew_edge_pipe;
  logic [6:0] step_pipe;
  logic [7:0] generation_delta;

  always_ff @(posedge clk) begin
    slew_edge_pipe <= {slew_edge_pipe[SLEW_EDGE_LEAD-2:0], slew_edge};
    step_pipe      <= {step_pipe[5:0], step_done};
    if (rst) begin
      since_reset <= '0;
    end else if (since_reset != 5'd31) begin
      since_reset <= since_reset + 5'd1;
    end
  end

  assign generation_delta = 8'(step_pipe[6]) + 8'(slew_edge_pipe[SLEW_EDGE_LEAD-1]);

  a_generation_zero_after_reset :
  assert property (@(posedge clk) $fell(rst) |-> tod_generation == 8'd0);
  a_generation_moves_on_events :
  assert property (@(posedge clk) disable iff (rst)
      since_reset > 5'd20 |-> tod_generation == $past(tod_generation) + generation_delta);

  // LINK MARKS
  // A mark is one cycle wide, its record follows seven cycles later, and
  // no two marks of a port in a row carry the same tick's tag.
  genvar fib;
  generate
    for (fib = 0; fib < N_FIB; fib++) begin : g_fib
      logic        tag_seen;
      logic [15:0] last_tag;

      always_ff @(posedge clk) begin
        if (rst) begin
          tag_seen <= 1'b0;
        end else if (mark_valid[fib]) begin
          tag_seen <= 1'b1;
          last_tag <= mark_tag[16*fib+:16];
        end
      end

      a_mark_one_cycle :
      assert property (@(posedge clk) disable iff (rst) fib_mark_pulse[fib] |=> !fib_mark_pulse[fib]);
      a_mark_record_follows :
      assert property (@(posedge clk) disable iff (rst)
          since_reset > 5'd8 |-> mark_valid[fib] == $past(fib_mark_pulse[fib], 7));
      a_mark_once_per_tick :
      assert property (@(posedge clk) disable iff (rst)
          mark_valid[fib] && tag_seen |-> mark_tag[16*fib+:16] != last_tag);
    end
  endgenerate

  a_no_mark_in_reset :
  assert property (@(posedge clk) rst |-> fib_mark_pulse == '0 && mark_valid == '0);

  // NO PULSE IN RESET
  a_no_pulse_in_reset :
  assert property (@(posedge clk) rst |-> pps_pulse == '0);
  a_no_pulse_after_reset :
  assert property (@(posedge clk) rst |=> pps_pulse == '0);

endmodule
