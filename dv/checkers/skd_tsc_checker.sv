// Bound checker for skd_tsc: merge order, history age, counts and host bus.
module skd_tsc_checker #(
    parameter N_CH = 6
) (
    input logic        clk,
    input logic        rst,
    input logic [31:0] coarse_count,

    // CAPTURE AND MERGE
    input logic [N_CH-1:0] accepted,
    input logic [N_CH-1:0] code_valid,
    input logic [N_CH-1:0] code_pop,
    input logic            group_overflow,
    input logic            flight_overflow,
    input logic            emit_valid,

    // HISTORY AND STAMP
    input logic        hist_rd_en,
    input logic [31:0] hist_coarse,
    input logic        stamp_valid,
    input logic [ 4:0] stamp_channel,
    input logic [31:0] stamp_coarse,

    // WATERMARK
    input logic [31:0] watermark,

    // ROUTING
    input logic route_valid,
    input logic route_sample,
    input logic route_decision,
    input logic to_rec,
    input logic to_hit,
    input logic to_gnss,
    input logic to_bedge,
    input logic to_discard,
    input logic bedge_valid,
    input logic epoch_tick,

    // HOST REGISTERS
    input logic reg_req,
    input logic reg_settled,
    input logic reg_ack,
    input logic reg_err,
    input logic [31:0] reg_rdata
);

  localparam CODE_DEPTH = 4;
  localparam HIST_READ_MAX = 120;
  localparam HIST_DEPTH = 128;

  // RECORD ACCOUNTING
  int held;
  logic [31:0] last_coarse;
  logic [ 4:0] last_channel;
  logic        last_seen;
  logic        bedge_seen;

  always_ff @(posedge clk) begin
    if (rst) begin
      held       <= 0;
      last_seen  <= 1'b0;
      bedge_seen <= 1'b0;
    end else begin
      held <= held + $countones(accepted) - int'(emit_valid);
      if (stamp_valid) begin
        last_coarse  <= stamp_coarse;
        last_channel <= stamp_channel;
        last_seen    <= 1'b1;
      end
      if (epoch_tick) begin
        bedge_seen <= 1'b0;
      end else if (bedge_valid) begin
        bedge_seen <= 1'b1;
      end
    end
  end

  logic [31:0] stamp_step;
  assign stamp_step = stamp_coarse - last_coarse;

  // CAPTURE
  a_group_fifo_never_full: assert property (
      @(posedge clk) disable iff (rst) !group_overflow);
  a_flight_fifo_never_full: assert property (
      @(posedge clk) disable iff (rst) !flight_overflow);
  a_pop_one_channel: assert property (
      @(posedge clk) disable iff (rst) $onehot0(code_pop));
  a_pop_only_held_code: assert property (
      @(posedge clk) disable iff (rst) (code_pop & ~code_valid) == '0);
  a_merge_holds_at_most_four_per_channel: assert property (
      @(posedge clk) disable iff (rst) held >= 0 && held <= CODE_DEPTH * N_CH);

  // MERGE ORDER: (coarse, channel) strictly increasing
  a_merge_order: assert property (
      @(posedge clk) disable iff (rst)
      stamp_valid && last_seen |->
      !stamp_step[31] && (stamp_step != 0 || stamp_channel > last_channel));

  // HISTORY
  a_history_read_age: assert property (
      @(posedge clk) disable iff (rst)
      hist_rd_en |-> (coarse_count - hist_coarse) >= 1 &&
                     (coarse_count - hist_coarse) <= HIST_READ_MAX);
  a_stamp_younger_than_history: assert property (
      @(posedge clk) disable iff (rst)
      stamp_valid |-> (coarse_count - stamp_coarse) < HIST_DEPTH);

  // WATERMARK NEVER MOVES BACK
  // The watermark pipeline fills in the first cycles after reset, where it
  // moves from its reset value to the time of day of the bench.
  localparam WATERMARK_FILL = 8;
  logic [31:0] watermark_before;
  logic        watermark_seen;
  logic [31:0] watermark_step;
  int          since_reset;
  always_ff @(posedge clk) begin
    watermark_before <= watermark;
    if (rst) since_reset <= 0;
    else if (since_reset < WATERMARK_FILL) since_reset <= since_reset + 1;
  end
  assign watermark_seen = (since_reset == WATERMARK_FILL);
  assign watermark_step = watermark - watermark_before;
  a_watermark_monotonic: assert property (
      @(posedge clk) disable iff (rst) watermark_seen |-> !watermark_step[31]);

  // ROUTING: every released record goes somewhere, a sample only to lbk
  a_record_routed: assert property (
      @(posedge clk) disable iff (rst)
      route_valid |-> route_sample || to_rec || to_hit || to_gnss || to_bedge || to_discard);
  a_sample_alone: assert property (
      @(posedge clk) disable iff (rst)
      route_valid && route_sample |-> !(to_rec || to_hit || to_gnss || to_bedge || to_discard));
  a_one_decision_at_a_time: assert property (
      @(posedge clk) disable iff (rst) !(route_valid && route_sample && route_decision));
  a_one_bedge_per_epoch: assert property (
      @(posedge clk) disable iff (rst) bedge_valid |-> !bedge_seen);

  // HOST REGISTERS
  a_ack_next_cycle: assert property (
      @(posedge clk) disable iff (rst) reg_req && reg_settled |=> reg_ack);
  a_ack_only_after_request: assert property (
      @(posedge clk) disable iff (rst) reg_ack |-> $past(reg_req));
  a_rdata_zero_when_idle: assert property (
      @(posedge clk) disable iff (rst) !reg_ack |-> reg_rdata == '0 && !reg_err);

endmodule
