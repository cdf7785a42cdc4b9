// Per-epoch decision: correction, residual, innovation gate and mode.
`include "skd_defines.vh"

module skd_gref_decide (
    input wire clk,
    input wire rst,

    // EPOCH CLOSE AND CANDIDATE PULSE
    input wire                     start,
    input wire                     cand_found,
    input wire [             47:0] cand_offset,
    input wire                     cand_shift,
    input wire [              1:0] cand_nearest,
    input wire [  `SKD_TIME_W-1:0] cand_time,
    input wire [`SKD_COARSE_W-1:0] cand_coarse,
    input wire [  `SKD_FINE_W-1:0] cand_fine,
    input wire [   `SKD_LAT_W-1:0] cand_latency,
    input wire [              7:0] epoch_tag,

    // CONFIGURATION AND PREDICTION
    input  wire [63:0] predicted,
    input  wire [31:0] window,
    input  wire [31:0] growth,
    input  wire [47:0] gate_used,
    input  wire [47:0] interval_fine,
    input  wire [ 7:0] hold_count,
    input  wire [ 7:0] lock_count,
    input  wire        force_acquire,
    output wire        force_taken,

    // CORRECTION MATCH
    output wire        match_req,
    output wire [ 7:0] match_tag,
    input  wire        match_done,
    input  wire        match_found,
    input  wire [23:0] match_value,
    output wire        close_set,
    output wire [ 7:0] close_tag,

    // STATE
    output wire [ 1:0] mode,
    output wire [47:0] hold_extra,
    output wire        done,

    // RESULTS
    output wire [63:0] result_offset,
    output wire [63:0] result_residual,
    output wire [63:0] result_innovation,
    output wire [63:0] result_status,
    output wire        missing_event,
    output wire        no_corr_event,
    output wire        outlier_event,
    output wire        lock_event,
    output wire        holdover_event,

    // ACCEPTED REFERENCE
    output reg                     m_ref_valid,
    output reg [`SKD_COARSE_W-1:0] m_ref_coarse,
    output reg [`SKD_OFFSET_W-1:0] m_ref_offset,
    output reg [  `SKD_TIME_W-1:0] m_ref_time
);

  localparam [1:0] MODE_TRACK = 2'd0;
  localparam [1:0] MODE_ACQUIRE = 2'd1;
  localparam [1:0] MODE_HOLDOVER = 2'd2;

  localparam STEP_W = 4;
  localparam [STEP_W-1:0] STEP_DECIDE = 4'd7;
  localparam [31:0] NS_PER_SEC = 32'd1000000000;

  // CANDIDATE
  reg                      busy_reg;
  reg                      waiting_reg;
  reg                      found_reg;
  reg  [             47:0] offset_reg;
  reg                      shift_reg;
  reg  [              1:0] nearest_reg;
  reg  [  `SKD_TIME_W-1:0] time_reg;
  reg  [`SKD_COARSE_W-1:0] coarse_reg;
  reg  [             24:0] fine_latency_reg;
  reg  [              7:0] tag_reg;
  reg                      req_reg;

  // Taking the candidate from the next window moves its reference one grid
  // time later, so its nearest-grid index drops by one.
  wire [              1:0] nearest_used = found_reg ? nearest_reg - {1'b0, shift_reg} : 2'b00;
  wire [              7:0] expected_tag = tag_reg + {{6{nearest_used[1]}}, nearest_used};

  always @(posedge clk) begin
    if (start) begin
      found_reg        <= cand_found;
      offset_reg       <= cand_offset;
      shift_reg        <= cand_shift;
      nearest_reg      <= cand_nearest;
      time_reg         <= cand_time;
      coarse_reg       <= cand_coarse;
      fine_latency_reg <= {7'd0, cand_fine} + {1'b0, cand_latency};
      tag_reg          <= epoch_tag;
    end
  end

  // STEP SEQUENCE
  reg  [STEP_W-1:0] step_reg;
  reg               stepping_reg;
  reg  [      23:0] corr_reg;
  reg               corr_found_reg;

  wire              decide_now = stepping_reg & (step_reg == STEP_DECIDE);

  always @(posedge clk) begin
    if (rst) begin
      busy_reg       <= 1'b0;
      waiting_reg    <= 1'b0;
      req_reg        <= 1'b0;
      stepping_reg   <= 1'b0;
      step_reg       <= {STEP_W{1'b0}};
      corr_reg       <= 24'd0;
      corr_found_reg <= 1'b0;
    end else begin
      req_reg <= start;
      if (start) begin
        busy_reg    <= 1'b1;
        waiting_reg <= 1'b1;
      end
      if (waiting_reg && match_done) begin
        waiting_reg    <= 1'b0;
        stepping_reg   <= 1'b1;
        step_reg       <= {STEP_W{1'b0}};
        corr_reg       <= match_value;
        corr_found_reg <= match_found;
      end else if (decide_now) begin
        stepping_reg <= 1'b0;
        busy_reg     <= 1'b0;
      end else if (stepping_reg) begin
        step_reg <= step_reg + 1'b1;
      end
    end
  end

  assign match_req = req_reg;
  assign match_tag = expected_tag;

  // ARITHMETIC
  // Operands are held in registers, so every sum settles two cycles after
  // its operands and stays until the next epoch.
  wire [63:0] offset_wide = {{16{offset_reg[47]}}, offset_reg};
  wire [63:0] interval_wide = {16'd0, interval_fine};
  wire [63:0] corr_wide = {{40{corr_reg[23]}}, corr_reg};
  wire [63:0] shifted_offset;
  wire [63:0] corrected_offset;
  wire [63:0] residual;
  wire [63:0] innovation;
  wire [63:0] gate_low;
  wire [63:0] gate_high;
  wire [63:0] lock_low;
  wire [63:0] lock_high;
  wire [47:0] time_sum;
  wire [47:0] sec_sum;
  wire [47:0] hold_sum;

  skd_gref_add u_shift (
      .clk(clk),
      .a  (offset_wide),
      .b  (shift_reg ? interval_wide : 64'd0),
      .sub(1'b1),
      .sum(shifted_offset)
  );

  skd_gref_add u_corrected (
      .clk(clk),
      .a  (shifted_offset),
      .b  (corr_wide),
      .sub(1'b0),
      .sum(corrected_offset)
  );

  // The residual's interval and sign are registered, so that the candidate
  // flags reach no carry chain. They settle a cycle after the candidate,
  // well before the corrected offset does.
  reg [63:0] residual_interval_reg;
  reg residual_sub_reg;

  always @(posedge clk) begin
    residual_interval_reg <= (nearest_used == 2'b00) ? 64'd0 : interval_wide;
    residual_sub_reg      <= ~nearest_used[1];
  end

  skd_gref_add u_residual (
      .clk(clk),
      .a  (corrected_offset),
      .b  (residual_interval_reg),
      .sub(residual_sub_reg),
      .sum(residual)
  );

  skd_gref_add u_innovation (
      .clk(clk),
      .a  (corrected_offset),
      .b  (predicted),
      .sub(1'b1),
      .sum(innovation)
  );

  skd_gref_add u_gate_low (
      .clk(clk),
      .a  ({16'd0, gate_used}),
      .b  (innovation),
      .sub(1'b1),
      .sum(gate_low)
  );

  skd_gref_add u_gate_high (
      .clk(clk),
      .a  ({16'd0, gate_used}),
      .b  (innovation),
      .sub(1'b0),
      .sum(gate_high)
  );

  skd_gref_add u_lock_low (
      .clk(clk),
      .a  ({32'd0, window}),
      .b  (residual),
      .sub(1'b1),
      .sum(lock_low)
  );

  skd_gref_add u_lock_high (
      .clk(clk),
      .a  ({32'd0, window}),
      .b  (residual),
      .sub(1'b0),
      .sum(lock_high)
  );

  // CORRECTED TIME OF DAY
  // The corrected nanoseconds lie within one second of the field, so the
  // three candidates are formed modulo 2^30 and picked one stage later.
  localparam NS_W = `SKD_NS_W;
  localparam SEC_W = `SKD_SEC_W;

  wire [45:0] ns_frac = time_reg[`SKD_TIME_NS_LSB+NS_W-1:0];

  skd_gref_add #(
      .WIDTH(48)
  ) u_time (
      .clk(clk),
      .a  ({2'b00, ns_frac}),
      .b  (corr_wide[47:0]),
      .sub(1'b0),
      .sum(time_sum)
  );

  wire [    31:0] time_ns = time_sum[47:16];

  reg             time_neg_reg;
  reg             time_over_reg;
  reg  [NS_W-1:0] ns_same_reg;
  reg  [NS_W-1:0] ns_plus_reg;
  reg  [NS_W-1:0] ns_minus_reg;
  reg  [NS_W-1:0] ns_fixed_reg;

  always @(posedge clk) begin
    time_neg_reg  <= time_ns[31];
    time_over_reg <= ~time_ns[31] && (time_ns >= NS_PER_SEC);
    ns_same_reg   <= time_ns[NS_W-1:0];
    ns_plus_reg   <= time_ns[NS_W-1:0] + NS_PER_SEC[NS_W-1:0];
    ns_minus_reg  <= time_ns[NS_W-1:0] - NS_PER_SEC[NS_W-1:0];
    if (time_neg_reg) begin
      ns_fixed_reg <= ns_plus_reg;
    end else if (time_over_reg) begin
      ns_fixed_reg <= ns_minus_reg;
    end else begin
      ns_fixed_reg <= ns_same_reg;
    end
  end

  skd_gref_add #(
      .WIDTH(SEC_W)
  ) u_sec (
      .clk(clk),
      .a  (time_reg[`SKD_TIME_SEC_LSB+:SEC_W]),
      .b  ({{(SEC_W - 1) {1'b0}}, time_neg_reg | time_over_reg}),
      .sub(time_neg_reg),
      .sum(sec_sum)
  );

  reg [`SKD_OFFSET_W-1:0] ref_offset_reg;

  always @(posedge clk) begin
    ref_offset_reg <= {1'b0, fine_latency_reg} - {{2{corr_reg[23]}}, corr_reg};
  end

  // MODE STATE
  reg [ 1:0] mode_reg;
  reg [ 7:0] good_reg;
  reg [ 7:0] bad_reg;
  reg [47:0] hold_extra_reg;
  reg [15:0] hold_epochs_reg;

  skd_gref_add #(
      .WIDTH(48)
  ) u_hold (
      .clk(clk),
      .a  (hold_extra_reg),
      .b  ({16'd0, growth}),
      .sub(1'b0),
      .sum(hold_sum)
  );

  wire        gate_ok = ~gate_low[63] & ~gate_high[63];
  wire        lock_ok = ~lock_low[63] & ~lock_high[63];
  wire        acquiring = (mode_reg == MODE_ACQUIRE);
  wire        epoch_valid = found_reg & corr_found_reg & (acquiring | gate_ok);
  wire        good_done = ({1'b0, good_reg} + 9'd1) >= {1'b0, lock_count};
  wire        bad_done = ({1'b0, bad_reg} + 9'd1) >= {1'b0, hold_count};
  wire [47:0] hold_grown = (hold_extra_reg[47:46] != 2'b00) ? hold_extra_reg : hold_sum;

  reg  [ 1:0] mode_next;
  reg  [ 7:0] good_next;
  reg  [ 7:0] bad_next;
  reg  [47:0] hold_extra_next;
  reg  [15:0] hold_epochs_next;
  reg         lock_next;
  reg         holdover_next;

  always @(*) begin
    mode_next        = mode_reg;
    good_next        = good_reg;
    bad_next         = bad_reg;
    hold_extra_next  = hold_extra_reg;
    hold_epochs_next = hold_epochs_reg;
    lock_next        = 1'b0;
    holdover_next    = 1'b0;
    case (mode_reg)
      MODE_ACQUIRE: begin
        if (epoch_valid && lock_ok) begin
          if (good_done) begin
            mode_next = MODE_TRACK;
            good_next = 8'd0;
            bad_next  = 8'd0;
            lock_next = 1'b1;
          end else begin
            good_next = good_reg + 8'd1;
          end
        end else begin
          good_next = 8'd0;
        end
      end
      MODE_HOLDOVER: begin
        hold_extra_next = hold_grown;
        hold_epochs_next = (hold_epochs_reg == 16'hFFFF) ? hold_epochs_reg : hold_epochs_reg + 16'd1;
        if (epoch_valid) begin
          if (good_done) begin
            mode_next       = MODE_ACQUIRE;
            good_next       = 8'd0;
            hold_extra_next = 48'd0;
          end else begin
            good_next = good_reg + 8'd1;
          end
        end else begin
          good_next = 8'd0;
        end
      end
      default: begin
        if (epoch_valid) begin
          bad_next = 8'd0;
        end else if (bad_done) begin
          mode_next        = MODE_HOLDOVER;
          good_next        = 8'd0;
          bad_next         = 8'd0;
          hold_extra_next  = {16'd0, growth};
          hold_epochs_next = 16'd0;
          holdover_next    = 1'b1;
        end else begin
          bad_next = bad_reg + 8'd1;
        end
      end
    endcase
    if (force_acquire) begin
      mode_next       = MODE_ACQUIRE;
      good_next       = 8'd0;
      bad_next        = 8'd0;
      hold_extra_next = 48'd0;
      lock_next       = 1'b0;
      holdover_next   = 1'b0;
    end
  end

  // Force acquisition is the reset state, so the block starts by searching
  // the whole interval.
  always @(posedge clk) begin
    if (rst) begin
      mode_reg        <= MODE_ACQUIRE;
      good_reg        <= 8'd0;
      bad_reg         <= 8'd0;
      hold_extra_reg  <= 48'd0;
      hold_epochs_reg <= 16'd0;
    end else if (decide_now) begin
      mode_reg        <= mode_next;
      good_reg        <= good_next;
      bad_reg         <= bad_next;
      hold_extra_reg  <= hold_extra_next;
      hold_epochs_reg <= hold_epochs_next;
    end
  end

  // RESULTS
  reg [63:0] offset_out_reg;
  reg [63:0] residual_out_reg;
  reg [63:0] innovation_out_reg;
  reg [63:0] status_out_reg;
  reg        done_reg;
  reg        missing_reg;
  reg        no_corr_reg;
  reg        outlier_reg;
  reg        lock_event_reg;
  reg        holdover_event_reg;

  always @(posedge clk) begin
    if (rst) begin
      offset_out_reg     <= 64'd0;
      residual_out_reg   <= 64'd0;
      innovation_out_reg <= 64'd0;
      status_out_reg     <= 64'd0;
      done_reg           <= 1'b0;
      missing_reg        <= 1'b0;
      no_corr_reg        <= 1'b0;
      outlier_reg        <= 1'b0;
      lock_event_reg     <= 1'b0;
      holdover_event_reg <= 1'b0;
      m_ref_valid        <= 1'b0;
      m_ref_coarse       <= {`SKD_COARSE_W{1'b0}};
      m_ref_offset       <= {`SKD_OFFSET_W{1'b0}};
      m_ref_time         <= {`SKD_TIME_W{1'b0}};
    end else begin
      done_reg           <= decide_now;
      missing_reg        <= decide_now & ~found_reg;
      no_corr_reg        <= decide_now & found_reg & ~corr_found_reg;
      outlier_reg        <= decide_now & found_reg & corr_found_reg & ~acquiring & ~gate_ok;
      lock_event_reg     <= decide_now & lock_next;
      holdover_event_reg <= decide_now & holdover_next;
      m_ref_valid        <= decide_now & epoch_valid;
      if (decide_now) begin
        offset_out_reg <= found_reg ? corrected_offset : 64'd0;
        residual_out_reg <= found_reg ? residual : 64'd0;
        innovation_out_reg <= found_reg ? innovation : 64'd0;
        status_out_reg <= {
          bad_next,
          good_next,
          hold_epochs_next,
          8'd0,
          expected_tag,
          6'd0,
          mode_reg,
          1'b0,
          lock_ok & found_reg,
          gate_ok & found_reg,
          corr_found_reg,
          found_reg,
          epoch_valid,
          mode_next
        };
        m_ref_coarse <= coarse_reg;
        m_ref_offset <= ref_offset_reg;
        m_ref_time <= {sec_sum, ns_fixed_reg, time_sum[15:0]};
      end
    end
  end

  // Only the signs of the window and gate sums are used, and the busy flag
  // is watched by the bound checker.
  wire [251:0] unused_sum_bits = {gate_low[62:0], gate_high[62:0], lock_low[62:0], lock_high[62:0]};
  wire unused_busy = busy_reg;

  assign force_taken       = decide_now & force_acquire;
  assign close_set         = decide_now;
  assign close_tag         = acquiring ? tag_reg - 8'd1 : tag_reg;
  assign mode              = mode_reg;
  assign hold_extra        = hold_extra_reg;
  assign done              = done_reg;
  assign result_offset     = offset_out_reg;
  assign result_residual   = residual_out_reg;
  assign result_innovation = innovation_out_reg;
  assign result_status     = status_out_reg;
  assign missing_event     = missing_reg;
  assign no_corr_event     = no_corr_reg;
  assign outlier_event     = outlier_reg;
  assign lock_event        = lock_event_reg;
  assign holdover_event    = holdover_event_reg;

endmodule
