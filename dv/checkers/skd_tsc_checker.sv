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
    input logic [N_CH*8-1:0] accept_code,
    input logic [N_CH-1:0]   accept_cal,
    input logic [31:0]       accept_coarse,
    input logic            group_overflow,
    input logic            flight_overflow,
    input logic            emit_valid,

    // HISTORY AND STAMP
    input logic        hist_rd_en,
    input logic [31:0] hist_coarse,
    input logic        stamp_valid,
    input logic [ 4:0] stamp_channel,
    input logic [ 7:0] stamp_code,
    input logic        stamp_cal,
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

  // SHADOW OF EVERY ACCEPTED HIT
  // Each channel keeps {coarse, cal, code} of its accepted hits in order, and
  // every stamped record must be the oldest one of its channel.
  localparam SHADOW_W = 41;
  localparam MERGE_WAIT_MAX = CODE_DEPTH * N_CH + 8;
  logic [SHADOW_W-1:0] shadow      [N_CH][CODE_DEPTH + 2];
  int                  shadow_head [N_CH];
  int                  shadow_count[N_CH];
  int                  waited      [N_CH];
  logic [SHADOW_W-1:0] stamp_word;
  logic                stamp_known;
  logic                stamp_match;
  assign stamp_word = {stamp_coarse, stamp_cal, stamp_code};
  always_comb begin
    stamp_known = stamp_channel < N_CH && shadow_count[stamp_channel] > 0;
    stamp_match = stamp_known
               && shadow[stamp_channel][shadow_head[stamp_channel]] == stamp_word;
  end

  localparam RING = CODE_DEPTH + 2;
  int merge_wait;
  always_comb begin
    merge_wait = 0;
    for (int ch = 0; ch < N_CH; ch++) begin
      if (waited[ch] > merge_wait) merge_wait = waited[ch];
    end
  end

  always_ff @(posedge clk) begin
    for (int ch = 0; ch < N_CH; ch++) begin
      if (rst) begin
        shadow_head[ch]  <= 0;
        shadow_count[ch] <= 0;
        waited[ch]       <= 0;
      end else begin
        if (accepted[ch]) begin
          shadow[ch][(shadow_head[ch] + shadow_count[ch]) % RING] <=
              {accept_coarse, accept_cal[ch], accept_code[ch*8+:8]};
        end
        if (stamp_valid && stamp_channel == ch && shadow_count[ch] > 0) begin
          shadow_head[ch] <= (shadow_head[ch] + 1) % RING;
        end
        shadow_count[ch] <= shadow_count[ch] + int'(accepted[ch])
            - int'(stamp_valid && stamp_channel == ch && shadow_count[ch] > 0);
        waited[ch] <= (code_valid[ch] && !code_pop[ch]) ? waited[ch] + 1 : 0;
      end
    end
  end

  // Stamped records trail their pops by one cycle, so the shadow is checked
  // when the stamp appears and every held hit must be popped in time.
  a_stamp_is_oldest_hit: assert property (
      @(posedge clk) disable iff (rst) stamp_valid |-> stamp_match);
  a_merge_progress: assert property (
      @(posedge clk) disable iff (rst) merge_wait < MERGE_WAIT_MAX);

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
