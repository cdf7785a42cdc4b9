// Per-channel alpha-beta latency tracker and the latency table in use.
`include "skd_defines.vh"

module skd_lbk_track #(
    parameter N_CH = 18
) (
    input wire clk,
    input wire rst,

    // GAINS (applied at the epoch tick)
    input wire [3:0] gain_alpha_shift,
    input wire [3:0] gain_beta_shift,

    // HOST LOAD OF AN INITIAL LATENCY
    input wire                  load_valid,    // a channel below N_CH
    input wire [ `SKD_CH_W-1:0] load_channel,
    input wire [`SKD_LAT_W-1:0] load_value,

    // MEASUREMENTS AND COASTS
    input wire                 sample_valid,
    input wire [`SKD_CH_W-1:0] sample_channel,
    input wire [         31:0] sample_value,
    input wire [     N_CH-1:0] coast_set,

    // STATE
    output wire [        N_CH*32-1:0] estimate_flat,
    output wire [        N_CH*32-1:0] drift_flat,
    output wire [N_CH*`SKD_LAT_W-1:0] lat_use_flat,
    output wire [           N_CH-1:0] lat_range_flat,
    output wire [N_CH*`SKD_LAT_W-1:0] lat_announce_flat,
    output reg                        lat_write,
    output reg  [     `SKD_LAT_W-1:0] lat_write_value
);

  localparam LAT_W = `SKD_LAT_W;
  localparam SEL_W = $clog2(N_CH);
  localparam CH_W = `SKD_CH_W;
  localparam WORD_W = 32;
  localparam WIDE_W = 34;
  localparam PART_W = 17;  // half of the wide word
  localparam [LAT_W-1:0] LAT_SPAN = 24'd2184528;  // 16 coarse periods
  localparam [WIDE_W-1:0] LAT_SPAN_WIDE = {{(WIDE_W - LAT_W) {1'b0}}, LAT_SPAN};
  localparam signed [WIDE_W-1:0] WORD_MAX = 34'sh0_7FFF_FFFF;
  localparam signed [WIDE_W-1:0] WORD_MIN = -34'sh0_8000_0000;

  // A record can reach the lookup up to 4 N_CH + 28 cycles after its strobe
  // (merge backlog, stamp, and the fine and latency stages within the
  // flight limit of skd_tsc). Watermark bounds formed more than that plus 21
  // cycles before a lookup lie at least 16 periods of time of day behind the
  // record, so only lat_max of the last RISE_HOLD cycles matters to it. The
  // hold keeps one cycle more.
  localparam integer STROBE_TO_LOOKUP = 4 * N_CH + 28;
  localparam integer RISE_HOLD = STROBE_TO_LOOKUP + 22;
  localparam ROUND_W = $clog2(RISE_HOLD);
  localparam [ROUND_W-1:0] ROUND_LAST = RISE_HOLD[ROUND_W-1:0] - 1'b1;
  localparam [LAT_W:0] RISE_SLACK = 25'd546132;  // 4 coarse periods of the bound's margin

  // STEPS OF ONE TRACKER OPERATION
  // The adder runs in every cycle. Steps 2, 4, 7, 8 and 10 are its adds, and
  // the step after each one reads the sum.
  localparam [3:0] STEP_DRIFT_SHIFT = 4'd1;
  localparam [3:0] STEP_PREDICT_SAT = 4'd3;
  localparam [3:0] STEP_RESIDUAL_SAT = 4'd5;
  localparam [3:0] STEP_GAIN_SHIFT = 4'd6;
  localparam [3:0] STEP_ESTIMATE = 4'd7;
  localparam [3:0] STEP_DRIFT = 4'd8;
  localparam [3:0] STEP_HALF_SHIFT = 4'd9;
  localparam [3:0] STEP_CLAMP = 4'd11;
  localparam [3:0] STEP_WRITE = 4'd12;

  // The operands are sign-extended 32-bit words, so the sum overflows the
  // word exactly when its top three bits differ, and no compare is needed.
  function [WORD_W-1:0] saturate;
    input [WIDE_W-1:0] value;
    begin
      if (value[WIDE_W-1:WORD_W-1] == {(WIDE_W - WORD_W + 1) {value[WIDE_W-1]}}) begin
        saturate = value[WORD_W-1:0];
      end else if (value[WIDE_W-1]) begin
        saturate = WORD_MIN[WORD_W-1:0];
      end else begin
        saturate = WORD_MAX[WORD_W-1:0];
      end
    end
  endfunction

  function signed [WIDE_W-1:0] widen;
    input [WORD_W-1:0] value;
    begin
      widen = {{(WIDE_W - WORD_W) {value[WORD_W-1]}}, value};
    end
  endfunction

  // rnd(x, s) = (x >>> s) + x[s-1], so the rounding bias becomes the carry
  // into the add that follows the shift.
  function [WIDE_W-1:0] shift_down;
    input [WORD_W-1:0] value;
    input [4:0] shift;
    begin
      shift_down = widen(value) >>> shift;
    end
  endfunction

  function round_bit;
    input [WORD_W-1:0] value;
    input [4:0] shift;
    begin
      round_bit = (shift == 5'd0) ? 1'b0 : value[shift-5'd1];
    end
  endfunction

  // CHANNEL STATE
  reg [WORD_W-1:0] estimate_reg[0:N_CH-1];
  reg [WORD_W-1:0] drift_reg   [0:N_CH-1];
  reg [ LAT_W-1:0] lat_use_reg [0:N_CH-1];
  reg [  N_CH-1:0] lat_range_reg;

  genvar channel;
  generate
    for (channel = 0; channel < N_CH; channel = channel + 1) begin : g_flat
      assign estimate_flat[channel*WORD_W+:WORD_W] = estimate_reg[channel];
      assign drift_flat[channel*WORD_W+:WORD_W]    = drift_reg[channel];
      assign lat_use_flat[channel*LAT_W+:LAT_W]    = lat_use_reg[channel];
    end
  endgenerate

  assign lat_range_flat = lat_range_reg;

  // WORK QUEUE
  reg     [  N_CH-1:0] coast_pending_reg;
  reg                  sample_pending_reg;
  reg     [  CH_W-1:0] sample_channel_reg;
  reg     [WORD_W-1:0] sample_value_reg;
  reg     [  N_CH-1:0] coast_lowest;
  reg     [  CH_W-1:0] coast_index;
  integer              scan;

  always @* begin
    coast_lowest = {N_CH{1'b0}};
    coast_index  = {CH_W{1'b0}};
    for (scan = N_CH - 1; scan >= 0; scan = scan - 1) begin
      if (coast_pending_reg[scan]) begin
        coast_lowest = {{(N_CH - 1) {1'b0}}, 1'b1} << scan;
        coast_index  = scan[CH_W-1:0];
      end
    end
  end

  // OPERATION REGISTERS
  reg                     op_active_reg;
  reg        [       3:0] step_reg;
  reg        [  CH_W-1:0] op_channel_reg;
  reg                     op_update_reg;
  reg                     op_killed_reg;
  reg        [       4:0] alpha_shift_reg;
  reg        [       4:0] beta_shift_reg;
  reg        [       4:0] half_shift_reg;
  reg        [WORD_W-1:0] measure_reg;
  reg        [WORD_W-1:0] old_estimate_reg;
  reg        [WORD_W-1:0] old_drift_reg;
  reg signed [WIDE_W-1:0] add_a_reg;
  reg signed [WIDE_W-1:0] add_b_reg;
  reg                     add_carry_reg;
  reg        [  PART_W:0] sum_low_reg;
  reg        [PART_W-1:0] sum_high_reg;
  reg        [PART_W-1:0] sum_high_carry_reg;
  wire       [WIDE_W-1:0] sum;
  reg        [WORD_W-1:0] predict_reg;
  reg        [WORD_W-1:0] residual_reg;
  reg        [WORD_W-1:0] new_estimate_reg;
  reg        [WORD_W-1:0] new_drift_reg;
  reg        [ LAT_W-1:0] new_lat_reg;
  reg                     new_range_reg;
  wire                    pick;
  wire                    pick_sample;
  wire       [  CH_W-1:0] pick_channel;
  wire                    write_back;
  wire                    kill;

  assign pick = !op_active_reg && (sample_pending_reg || coast_pending_reg != {N_CH{1'b0}});
  assign pick_sample = sample_pending_reg;
  assign pick_channel = pick_sample ? sample_channel_reg : coast_index;
  assign write_back = op_active_reg && step_reg == STEP_WRITE && !load_valid;
  assign kill = load_valid &&
      ((op_active_reg && load_channel == op_channel_reg) || (pick && load_channel == pick_channel));


  always @(posedge clk) begin
    if (rst) begin
      coast_pending_reg  <= {N_CH{1'b0}};
      sample_pending_reg <= 1'b0;
      sample_channel_reg <= {CH_W{1'b0}};
      sample_value_reg   <= {WORD_W{1'b0}};
      op_active_reg      <= 1'b0;
      step_reg           <= 4'd0;
      op_channel_reg     <= {CH_W{1'b0}};
      op_update_reg      <= 1'b0;
      op_killed_reg      <= 1'b0;
    end else begin
      coast_pending_reg <= (coast_pending_reg & ~((pick && !pick_sample) ? coast_lowest : {N_CH{1'b0}})) |
          coast_set;

      if (sample_valid) begin
        sample_pending_reg <= 1'b1;
        sample_channel_reg <= sample_channel;
        sample_value_reg   <= sample_value;
      end else if (pick && pick_sample) begin
        sample_pending_reg <= 1'b0;
      end

      if (pick) begin
        op_active_reg  <= 1'b1;
        step_reg       <= STEP_DRIFT_SHIFT;
        op_channel_reg <= pick_channel;
        op_update_reg  <= pick_sample;
        op_killed_reg  <= kill;
      end else if (op_active_reg) begin
        if (kill) begin
          op_killed_reg <= 1'b1;
        end
        if (step_reg == STEP_WRITE) begin
          if (!load_valid) begin
            op_active_reg <= 1'b0;
            step_reg      <= 4'd0;
          end
        end else begin
          step_reg <= step_reg + 4'd1;
        end
      end
    end
  end

  reg     [WORD_W-1:0] pick_estimate;
  reg     [WORD_W-1:0] pick_drift;
  integer              select;

  always @* begin
    pick_estimate = {WORD_W{1'b0}};
    pick_drift    = {WORD_W{1'b0}};
    for (select = 0; select < N_CH; select = select + 1) begin
      pick_estimate = pick_estimate | (estimate_reg[select] & {WORD_W{pick_channel == select[CH_W-1:0]}});
      pick_drift = pick_drift | (drift_reg[select] & {WORD_W{pick_channel == select[CH_W-1:0]}});
    end
  end

  // DATAPATH
  // One adder with registered operands serves every step. A step either
  // adds, or saturates, shifts and sets up the operands of the next add, so
  // no select or shift stands in front of the carry chain. The adder is
  // split in halves with both carries into the upper one, and the low carry
  // picks the upper half in the step that reads the sum.
  wire [WORD_W-1:0] sum_saturated;
  wire [WORD_W-1:0] drift_result;

  assign sum = {sum_low_reg[PART_W] ? sum_high_carry_reg : sum_high_reg, sum_low_reg[PART_W-1:0]};
  assign sum_saturated = saturate(sum);
  assign drift_result = op_update_reg ? sum_saturated : old_drift_reg;

  always @(posedge clk) begin
    sum_low_reg <= {1'b0, add_a_reg[PART_W-1:0]} + {1'b0, add_b_reg[PART_W-1:0]} +
        {{PART_W{1'b0}}, add_carry_reg};
    sum_high_reg <= add_a_reg[WIDE_W-1:PART_W] + add_b_reg[WIDE_W-1:PART_W];
    sum_high_carry_reg <= add_a_reg[WIDE_W-1:PART_W] + add_b_reg[WIDE_W-1:PART_W] +
        {{(PART_W - 1) {1'b0}}, 1'b1};

    if (pick) begin
      measure_reg      <= sample_value_reg;
      old_estimate_reg <= pick_estimate;
      old_drift_reg    <= pick_drift;
      alpha_shift_reg  <= {1'b0, gain_alpha_shift};
      beta_shift_reg   <= {1'b0, gain_beta_shift};
      half_shift_reg   <= {1'b0, gain_beta_shift} + 5'd1;
    end

    case (step_reg)
      STEP_DRIFT_SHIFT: begin
        add_a_reg     <= widen(old_estimate_reg);
        add_b_reg     <= shift_down(old_drift_reg, beta_shift_reg);
        add_carry_reg <= round_bit(old_drift_reg, beta_shift_reg);
      end
      STEP_PREDICT_SAT: begin
        predict_reg   <= sum_saturated;
        add_a_reg     <= widen(measure_reg);
        add_b_reg     <= ~widen(sum_saturated);
        add_carry_reg <= 1'b1;
      end
      STEP_RESIDUAL_SAT: residual_reg <= sum_saturated;
      STEP_GAIN_SHIFT: begin
        add_a_reg     <= widen(predict_reg);
        add_b_reg     <= shift_down(residual_reg, alpha_shift_reg);
        add_carry_reg <= round_bit(residual_reg, alpha_shift_reg);
      end
      STEP_ESTIMATE: begin
        add_a_reg     <= widen(old_drift_reg);
        add_b_reg     <= widen(residual_reg);
        add_carry_reg <= 1'b0;
      end
      STEP_DRIFT:        new_estimate_reg <= op_update_reg ? sum_saturated : predict_reg;
      STEP_HALF_SHIFT: begin
        new_drift_reg <= drift_result;
        add_a_reg     <= widen(new_estimate_reg);
        add_b_reg     <= shift_down(drift_result, half_shift_reg);
        add_carry_reg <= round_bit(drift_result, half_shift_reg);
      end
      STEP_CLAMP: begin
        if (sum[WIDE_W-1]) begin
          new_lat_reg   <= {LAT_W{1'b0}};
          new_range_reg <= 1'b1;
        end else if (sum > LAT_SPAN_WIDE) begin
          new_lat_reg   <= LAT_SPAN;
          new_range_reg <= 1'b1;
        end else begin
          new_lat_reg   <= sum[LAT_W-1:0];
          new_range_reg <= 1'b0;
        end
      end
      default: begin
      end
    endcase
  end

  // TABLE WRITES
  // A host load wins over a tracker write in the same cycle, and a load to
  // the channel of a running operation discards that operation's result.
  // Every write is announced to lat_max at once. It is put in use at once,
  // or later, when it lies at most RISE_SLACK above the smallest latency
  // announced for the channel over the last one to two rounds of RISE_HOLD
  // cycles.
  wire                track_write;
  wire                write_any;
  wire                load_range;
  wire    [LAT_W-1:0] load_lat;
  wire    [ CH_W-1:0] write_channel;
  wire    [LAT_W-1:0] write_lat;
  wire                write_range;
  wire    [  LAT_W:0] load_floor;
  wire    [  LAT_W:0] track_floor;
  wire    [ N_CH-1:0] at_once;
  reg                 write_at_once;
  integer             floor_index;
  integer             index;

  assign track_write = write_back && !op_killed_reg;
  assign write_any = load_valid || track_write;
  assign load_range = load_value > LAT_SPAN;
  assign load_lat = load_range ? LAT_SPAN : load_value;
  assign write_channel = load_valid ? load_channel : op_channel_reg;
  assign write_lat = load_valid ? load_lat : new_lat_reg;
  assign write_range = load_valid ? load_range : new_range_reg;

  // The floor of a write is formed for a load and for a tracker result, and
  // the load picks one after the adds.
  assign load_floor = {1'b0, load_value} + RISE_SLACK;
  assign track_floor = {1'b0, new_lat_reg} + RISE_SLACK;

  // ANNOUNCED LATENCIES AND THEIR FLOORS
  // Each floor holds the smallest announced latency of a round plus
  // RISE_SLACK. A write is folded into the recent floor one cycle later, so
  // the channel makes no decision in that cycle.
  reg  [  LAT_W-1:0] announce_reg       [0:N_CH-1];
  reg  [   N_CH-1:0] announce_range_reg;
  reg  [   N_CH-1:0] pending_reg;
  reg  [  LAT_W-1:0] recent_reg         [0:N_CH-1];
  reg  [  LAT_W-1:0] older_reg          [0:N_CH-1];
  reg  [ROUND_W-1:0] round_reg;
  reg                last_write_reg;
  reg  [   CH_W-1:0] last_channel_reg;
  reg  [    LAT_W:0] last_floor_reg;
  wire               round_end;
  wire [  LAT_W-1:0] folded             [0:N_CH-1];
  wire [   N_CH-1:0] settled;

  assign round_end = round_reg == ROUND_LAST;

  generate
    for (channel = 0; channel < N_CH; channel = channel + 1) begin : g_announce
      wire written_last = last_write_reg && last_channel_reg == channel;

      assign lat_announce_flat[channel*LAT_W+:LAT_W] = announce_reg[channel];
      assign folded[channel] = (written_last && last_floor_reg < {1'b0, recent_reg[channel]}) ?
          last_floor_reg[LAT_W-1:0] : recent_reg[channel];
      assign settled[channel] = !written_last && announce_reg[channel] <= recent_reg[channel] &&
          announce_reg[channel] <= older_reg[channel];

      // A load and a tracker result are each tested against the floors of
      // every channel, so that no select stands in front of the compares. A
      // load is tested before its clamp, and a clamped load that fails the
      // test only waits longer.
      wire load_fits = load_value <= recent_reg[channel] && load_value <= older_reg[channel];
      wire track_fits = new_lat_reg <= recent_reg[channel] && new_lat_reg <= older_reg[channel];

      assign at_once[channel] = !written_last && (load_valid ? load_fits : track_fits);
    end
  endgenerate

  // test of the written channel
  always @* begin
    write_at_once = 1'b0;
    for (floor_index = 0; floor_index < N_CH; floor_index = floor_index + 1) begin
      write_at_once = write_at_once ||
          (at_once[floor_index] && write_channel == floor_index[CH_W-1:0]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (index = 0; index < N_CH; index = index + 1) begin
        estimate_reg[index] <= {WORD_W{1'b0}};
        drift_reg[index]    <= {WORD_W{1'b0}};
        lat_use_reg[index]  <= {LAT_W{1'b0}};
        announce_reg[index] <= {LAT_W{1'b0}};
        recent_reg[index]   <= RISE_SLACK[LAT_W-1:0];
        older_reg[index]    <= RISE_SLACK[LAT_W-1:0];
      end
      lat_range_reg      <= {N_CH{1'b0}};
      announce_range_reg <= {N_CH{1'b0}};
      pending_reg        <= {N_CH{1'b0}};
      round_reg          <= {ROUND_W{1'b0}};
      last_write_reg     <= 1'b0;
      last_channel_reg   <= {CH_W{1'b0}};
      last_floor_reg     <= {(LAT_W + 1) {1'b0}};
      lat_write          <= 1'b0;
      lat_write_value    <= {LAT_W{1'b0}};
    end else begin
      lat_write        <= write_any && write_at_once;
      lat_write_value  <= write_lat;
      last_write_reg   <= write_any;
      last_channel_reg <= write_channel;
      last_floor_reg   <= load_valid ? load_floor : track_floor;
      round_reg        <= round_end ? {ROUND_W{1'b0}} : round_reg + 1'b1;

      if (load_valid) begin
        estimate_reg[load_channel[SEL_W-1:0]] <= {{(WORD_W - LAT_W) {1'b0}}, load_value};
        drift_reg[load_channel[SEL_W-1:0]]    <= {WORD_W{1'b0}};
      end else if (track_write) begin
        estimate_reg[op_channel_reg[SEL_W-1:0]] <= new_estimate_reg;
        drift_reg[op_channel_reg[SEL_W-1:0]]    <= new_drift_reg;
      end

      for (index = 0; index < N_CH; index = index + 1) begin
        if (write_any && write_channel == index[CH_W-1:0]) begin
          announce_reg[index]       <= write_lat;
          announce_range_reg[index] <= write_range;
          pending_reg[index]        <= !at_once[index];
          if (at_once[index]) begin
            lat_use_reg[index]   <= write_lat;
            lat_range_reg[index] <= write_range;
          end
        end else if (pending_reg[index] && settled[index]) begin
          lat_use_reg[index]   <= announce_reg[index];
          lat_range_reg[index] <= announce_range_reg[index];
          pending_reg[index]   <= 1'b0;
        end

        if (round_end) begin
          older_reg[index]  <= folded[index];
          recent_reg[index] <= announce_reg[index] + RISE_SLACK[LAT_W-1:0];
        end else begin
          recent_reg[index] <= folded[index];
        end
      end
    end
  end

endmodule
