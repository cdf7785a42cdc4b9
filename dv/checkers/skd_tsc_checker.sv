// Bound checker for skd_tsc: merge order, history age, counts and host bus.
module skd_tsc_checker #(
    parameter N_CH = 6
) (
    input logic        clk,
    input logic        rst,
    input logic [31:0] coarse_count,

    // CAPTURE AND MERGE
    input logic [  N_CH-1:0] accepted,
    input logic [  N_CH-1:0] code_valid,
    input logic [  N_CH-1:0] code_pop,
    input logic [N_CH*8-1:0] accept_code,
    input logic [  N_CH-1:0] accept_cal,
    input logic [      31:0] accept_coarse,
    input logic              group_overflow,
    input logic [       7:0] group_level,
    input logic              flight_overflow,
    input logic              emit_valid,

    // HISTORY AND STAMP
    input logic        hist_rd_en,
    input logic [31:0] hist_coarse,
    input logic        stamp_valid,
    input logic [ 4:0] stamp_channel,
    input logic [ 7:0] stamp_code,
    input logic        stamp_cal,
    input logic [31:0] stamp_coarse,

    // WATERMARK AND LATE ARRIVALS
    input logic [33:0] watermark,
    input logic        arrive,
    input logic [33:0] arrive_key,
    input logic        place,
    input logic [33:0] place_key,
    input logic        late,

    // ROUTING
    input logic route_valid,
    input logic route_sample,
    input logic route_decision,
    input logic to_rec,
    input logic to_hit,
    input logic to_gnss,
    input logic to_bedge,
    input logic to_discard,
    input logic to_fib,
    input logic bedge_valid,
    input logic decision_valid,
    input logic hit_valid,
    input logic gnss_valid,
    input logic rec_valid,
    input logic fib_valid,
    input logic epoch_tick,

    // DELIVERY BOUND
    input logic        release_valid,
    input logic [33:0] release_key,
    input logic [33:0] delivery_bound,
    input logic [ 1:0] step_generation,
    input logic [ 1:0] tod_generation,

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
  int          held;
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
  logic [SHADOW_W-1:0] shadow      [N_CH] [CODE_DEPTH + 2];
  int                  shadow_head [N_CH];
  int                  shadow_count[N_CH];
  int                  waited      [N_CH];
  logic [SHADOW_W-1:0] stamp_word;
  logic                stamp_known;
  logic                stamp_match;
  assign stamp_word = {stamp_coarse, stamp_cal, stamp_code};
  always_comb begin
    stamp_known = stamp_channel < N_CH && shadow_count[stamp_channel] > 0;
    stamp_match = stamp_known && shadow[stamp_channel][shadow_head[stamp_channel]] == stamp_word;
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
          shadow[ch][(shadow_head[ch]+shadow_count[ch])%RING] <= {
            accept_coarse, accept_cal[ch], accept_code[ch*8+:8]
          };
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
  a_stamp_is_oldest_hit :
  assert property (@(posedge clk) disable iff (rst) stamp_valid |-> stamp_match);
  a_merge_progress :
  assert property (@(posedge clk) disable iff (rst) merge_wait < MERGE_WAIT_MAX);

  // CAPTURE
  a_group_fifo_never_full :
  assert property (@(posedge clk) disable iff (rst) !group_overflow);
  // Each group in the FIFO holds at least one code not yet merged.
  a_group_level_within_codes :
  assert property (@(posedge clk) disable iff (rst) int'(group_level) <= held);
  a_flight_fifo_never_full :
  assert property (@(posedge clk) disable iff (rst) !flight_overflow);
  a_pop_one_channel :
  assert property (@(posedge clk) disable iff (rst) $onehot0(code_pop));
  a_pop_only_held_code :
  assert property (@(posedge clk) disable iff (rst) (code_pop & ~code_valid) == '0);
  a_merge_holds_at_most_four_per_channel :
  assert property (@(posedge clk) disable iff (rst) held >= 0 && held <= CODE_DEPTH * N_CH);

  // MERGE ORDER: (coarse, channel) strictly increasing
  a_merge_order :
  assert property (
      @(posedge clk) disable iff (rst)
      stamp_valid && last_seen |->
      !stamp_step[31] && (stamp_step != 0 || stamp_channel > last_channel));

  // HISTORY
  a_history_read_age :
  assert property (
      @(posedge clk) disable iff (rst)
      hist_rd_en |-> (coarse_count - hist_coarse) >= 1 &&
                     (coarse_count - hist_coarse) <= HIST_READ_MAX);
  a_stamp_younger_than_history :
  assert property (
      @(posedge clk) disable iff (rst)
      stamp_valid |-> (coarse_count - stamp_coarse) < HIST_DEPTH);

  // WATERMARK NEVER MOVES BACK
  // Order of {generation, key}: a generation one step ahead modulo 4 comes
  // after every key of the older one.
  function automatic logic at_or_before(logic [33:0] a, logic [33:0] b);
    logic [31:0] difference;
    logic [ 1:0] gen_ahead;
    difference = b[31:0] - a[31:0];
    gen_ahead  = b[33:32] - a[33:32];
    return gen_ahead == 2'd0 ? !difference[31] : !gen_ahead[1];
  endfunction

  // The watermark pipeline fills in the first cycles after reset, where it
  // moves from its reset value to the time of day of the bench.
  localparam WATERMARK_FILL = 10;
  logic [33:0] watermark_before;
  logic        watermark_seen;
  int          since_reset;
  always_ff @(posedge clk) begin
    watermark_before <= watermark;
    if (rst) since_reset <= 0;
    else if (since_reset < WATERMARK_FILL) since_reset <= since_reset + 1;
  end
  assign watermark_seen = (since_reset == WATERMARK_FILL);
  a_watermark_monotonic :
  assert property (@(posedge clk) disable iff (rst) watermark_seen |-> at_or_before(
      watermark_before, watermark
  ));
  a_generations_adjacent :
  assert property (
      @(posedge clk) disable iff (rst)
      watermark_seen && arrive |-> arrive_key[33:32] - watermark[33:32] != 2'd2);

  // LATE ARRIVALS: counted, and placed at the watermark
  a_late_flagged :
  assert property (@(posedge clk) disable iff (rst) arrive |=> late == !at_or_before(
      watermark_before, $past(arrive_key)
  ));
  a_late_only_on_arrival :
  assert property (@(posedge clk) disable iff (rst) late |-> place);
  a_place_at_or_after_watermark :
  assert property (@(posedge clk) disable iff (rst) watermark_seen && place |-> at_or_before(
      watermark_before, place_key
  ));

  // ROUTING: every released record goes somewhere, a sample only to lbk
  a_record_routed :
  assert property (
      @(posedge clk) disable iff (rst)
      route_valid |-> route_sample || to_rec || to_hit || to_gnss || to_bedge || to_discard
          || to_fib);
  a_sample_alone :
  assert property (
      @(posedge clk) disable iff (rst)
      route_valid && route_sample |-> !(to_rec || to_hit || to_gnss || to_bedge || to_discard
          || to_fib));
  a_fiber_not_hit :
  assert property (@(posedge clk) disable iff (rst) !(to_fib && (to_hit || to_gnss || to_bedge)));
  a_one_decision_at_a_time :
  assert property (
      @(posedge clk) disable iff (rst) !(route_valid && route_sample && route_decision));
  a_one_bedge_per_epoch :
  assert property (@(posedge clk) disable iff (rst) bedge_valid |-> !bedge_seen);

  // DELIVERY BOUND
  // A released record reaches the routing output two cycles after it leaves
  // the buffer. No record may show there keyed below the bound of its
  // cycle, and the bound never moves back or passes the watermark.
  localparam BOUND_FILL = 16;
  localparam ROUTE_STAGES = 2;
  logic        routed_valid [ROUTE_STAGES];
  logic [33:0] routed_key   [ROUTE_STAGES];
  logic [33:0] bound_before;
  always_ff @(posedge clk) begin
    bound_before <= delivery_bound;
    for (int stage = 0; stage < ROUTE_STAGES; stage++) begin
      routed_valid[stage] <= rst ? 1'b0 : (stage == 0 ? release_valid : routed_valid[stage-1]);
      routed_key[stage]   <= stage == 0 ? release_key : routed_key[stage-1];
    end
  end

  int bound_age;
  always_ff @(posedge clk) begin
    if (rst) bound_age <= 0;
    else if (bound_age < BOUND_FILL) bound_age <= bound_age + 1;
  end

  a_delivery_bound_kept :
  assert property (
      @(posedge clk) disable iff (rst)
      bound_age == BOUND_FILL && routed_valid[ROUTE_STAGES-1] |->
      at_or_before(
      delivery_bound, routed_key[ROUTE_STAGES-1]
  ));
  a_delivery_bound_monotonic :
  assert property (@(posedge clk) disable iff (rst) bound_age == BOUND_FILL |-> at_or_before(
      bound_before, delivery_bound
  ));
  a_delivery_bound_behind_watermark :
  assert property (@(posedge clk) disable iff (rst) bound_age == BOUND_FILL |-> at_or_before(
      delivery_bound, watermark
  ));

  // The exported generation is counted from delayed step pulses, the internal
  // one taken from the coarse count, which runs on by one a cycle from reset.
  a_step_generation_of_tod :
  assert property (@(posedge clk) disable iff (rst) step_generation == tod_generation);

  // RESET
  logic outputs_quiet;

  assign outputs_quiet = !stamp_valid && !decision_valid && !hit_valid && !bedge_valid
      && !gnss_valid && !rec_valid && !fib_valid && !reg_ack;

  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> outputs_quiet);
  a_quiet_after_reset :
  assert property (@(posedge clk) rst |=> outputs_quiet);

  // HOST REGISTERS
  a_ack_next_cycle :
  assert property (@(posedge clk) disable iff (rst) reg_req && reg_settled |=> reg_ack);
  a_ack_only_after_request :
  assert property (@(posedge clk) disable iff (rst) reg_ack |-> $past(reg_req));
  a_rdata_zero_when_idle :
  assert property (@(posedge clk) disable iff (rst) !reg_ack |-> reg_rdata == '0 && !reg_err);

endmodule
