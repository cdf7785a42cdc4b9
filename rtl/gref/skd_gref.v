// GNSS reference: pulse windows, sawtooth corrections and holdover.
`include "skd_defines.vh"

module skd_gref (
    input wire clk,
    input wire rst,

    // GNSS CHANNEL RECORDS
    input wire                     s_gnss_valid,
    input wire [`SKD_COARSE_W-1:0] s_gnss_coarse,
    input wire [  `SKD_FINE_W-1:0] s_gnss_fine,
    input wire [   `SKD_LAT_W-1:0] s_gnss_latency,
    input wire [  `SKD_TIME_W-1:0] s_gnss_time,

    // TIME BASE
    input wire [`SKD_COARSE_W-1:0] coarse_count,
    input wire [  `SKD_TIME_W-1:0] tod_time,
    input wire                     epoch_tick,
    input wire [  `SKD_TIME_W-1:0] grid_time,
    input wire [              7:0] epoch_tag,
    input wire [             19:0] interval_us,

    // ACCEPTED REFERENCE
    output wire                     m_ref_valid,
    output wire [`SKD_COARSE_W-1:0] m_ref_coarse,
    output wire [`SKD_OFFSET_W-1:0] m_ref_offset,
    output wire [  `SKD_TIME_W-1:0] m_ref_time,

    // PROGRAM START AND EVENTS
    output wire program_start,
    output wire lock_event,
    output wire holdover_event,
    output wire [1:0] gnss_mode,

    // HOST REGISTERS
    input  wire                       s_reg_req,
    input  wire                       s_reg_write,
    input  wire [`SKD_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`SKD_REG_DATA_W-1:0] s_reg_wdata,
    output wire                       s_reg_ack,
    output wire [`SKD_REG_DATA_W-1:0] s_reg_rdata,
    output wire                       s_reg_err,

    // MICROPROGRAM LOAD/STORE
    input  wire                      s_ls_rd,
    input  wire                      s_ls_wr,
    input  wire [`SKD_LS_ADDR_W-1:0] s_ls_addr,
    input  wire [`SKD_LS_DATA_W-1:0] s_ls_wdata,
    output wire [`SKD_LS_DATA_W-1:0] s_ls_rdata
);

  localparam [1:0] MODE_ACQUIRE = 2'd1;
  localparam REC_W = 2 + `SKD_COARSE_W + `SKD_FINE_W + `SKD_LAT_W + `SKD_TIME_W;
  localparam IN_DEPTH = 8;
  localparam IN_LEVEL_W = 4;

  // RESET QUALIFIER
  // Inputs are ignored in reset and in the first cycle after it.
  reg active_reg;

  always @(posedge clk) begin
    active_reg <= ~rst;
  end

  wire active = active_reg & ~rst;

  // Registered handshakes and pulses start from any value, so each is held
  // low at the port while rst is high, its first cycle included.
  wire reg_ack;
  wire ref_valid;
  wire lock_pulse;
  wire holdover_pulse;

  assign s_reg_ack = reg_ack & ~rst;
  assign m_ref_valid = ref_valid & ~rst;
  assign lock_event = lock_pulse & ~rst;
  assign holdover_event = holdover_pulse & ~rst;

  // INTERVAL IN FINE UNITS AND CYCLES
  reg [29:0] interval_ns_part_reg;
  reg [29:0] interval_ns_reg;
  reg [31:0] interval_cycles_reg;
  reg [19:0] interval_us_reg;

  always @(posedge clk) begin
    interval_us_reg      <= interval_us;
    interval_ns_part_reg <= {interval_us, 10'd0} - {6'd0, interval_us, 4'd0};
    interval_ns_reg      <= interval_ns_part_reg - {7'd0, interval_us_reg, 3'd0};
    interval_cycles_reg  <= {3'd0, interval_us, 9'd0} - {7'd0, interval_us, 5'd0};
  end

  wire [47:0] interval_fine = {2'b00, interval_ns_reg, 16'd0};
  wire [47:0] interval_half = {3'b000, interval_ns_reg, 15'd0};

  // CONFIGURATION AND REGISTERS
  wire [31:0] cfg_window;
  wire [31:0] cfg_gate;
  wire [31:0] cfg_growth;
  wire [31:0] cfg_deadline;
  wire [ 7:0] cfg_hold_count;
  wire [ 7:0] cfg_lock_count;
  wire [31:0] cfg_close;
  wire [31:0] cfg_start_minus1;
  wire [31:0] cfg_acq_end;
  wire [63:0] predicted;
  wire        force_acquire;
  wire        force_taken;
  wire        corr_push;
  wire [31:0] corr_data;
  wire        corr_full_drop;
  wire [ 4:0] corr_level;
  wire        corr_stale;
  wire [ 1:0] mode;
  wire [47:0] hold_extra;
  wire [63:0] result_offset;
  wire [63:0] result_residual;
  wire [63:0] result_innovation;
  wire [63:0] result_status;
  wire        decide_done;
  wire        missing_event;
  wire        no_corr_event;
  wire        outlier_event;
  wire        early_event;
  wire        duplicate_event;
  wire        lost_event;
  reg         apply_reg;

  skd_gref_regs u_regs (
      .clk              (clk),
      .rst              (rst),
      .active           (active),
      .s_reg_req        (s_reg_req),
      .s_reg_write      (s_reg_write),
      .s_reg_addr       (s_reg_addr),
      .s_reg_wdata      (s_reg_wdata),
      .s_reg_ack        (reg_ack),
      .s_reg_rdata      (s_reg_rdata),
      .s_reg_err        (s_reg_err),
      .s_ls_rd          (s_ls_rd),
      .s_ls_wr          (s_ls_wr),
      .s_ls_addr        (s_ls_addr),
      .s_ls_wdata       (s_ls_wdata),
      .s_ls_rdata       (s_ls_rdata),
      .apply            (apply_reg),
      .interval_cycles  (interval_cycles_reg),
      .cfg_window       (cfg_window),
      .cfg_gate         (cfg_gate),
      .cfg_growth       (cfg_growth),
      .cfg_deadline     (cfg_deadline),
      .cfg_hold_count   (cfg_hold_count),
      .cfg_lock_count   (cfg_lock_count),
      .cfg_close        (cfg_close),
      .cfg_start_minus1 (cfg_start_minus1),
      .cfg_acq_end      (cfg_acq_end),
      .predicted        (predicted),
      .force_acquire    (force_acquire),
      .force_taken      (force_taken),
      .corr_push        (corr_push),
      .corr_data        (corr_data),
      .corr_level       (corr_level),
      .mode             (mode),
      .hold_extra       (hold_extra),
      .decide_done      (decide_done),
      .result_offset    (result_offset),
      .result_residual  (result_residual),
      .result_innovation(result_innovation),
      .result_status    (result_status),
      .early_event      (early_event),
      .duplicate_event  (duplicate_event),
      .missing_event    (missing_event),
      .no_corr_event    (no_corr_event),
      .outlier_event    (outlier_event),
      .stale_event      (corr_stale),
      .full_event       (corr_full_drop),
      .lost_event       (lost_event)
  );

  // EPOCH TIMING
  // The offset of a cycle is its distance from the last tick. It saturates,
  // so nothing fires before the first tick after reset.
  reg  [31:0] since_tick_reg;
  reg         ticked_reg;
  reg  [31:0] tick_coarse_reg;
  reg         apply_done_reg;
  reg         program_start_reg;

  wire [31:0] tick_offset = epoch_tick ? 32'd0 : since_tick_reg;
  wire        close_now = active & ticked_reg & ~epoch_tick & (since_tick_reg == cfg_close);
  wire        deadline_now = active & (ticked_reg | epoch_tick) & (tick_offset == cfg_deadline);

  always @(posedge clk) begin
    if (rst) begin
      since_tick_reg    <= 32'hFFFF_FFFF;
      ticked_reg        <= 1'b0;
      tick_coarse_reg   <= 32'd0;
      apply_reg         <= 1'b0;
      apply_done_reg    <= 1'b0;
      program_start_reg <= 1'b0;
    end else begin
      apply_reg      <= active & epoch_tick;
      apply_done_reg <= apply_reg;
      if (active && epoch_tick) begin
        since_tick_reg  <= 32'd1;
        ticked_reg      <= 1'b1;
        tick_coarse_reg <= coarse_count;
      end else if (since_tick_reg != 32'hFFFF_FFFF) begin
        since_tick_reg <= since_tick_reg + 32'd1;
      end
      program_start_reg <= active & ticked_reg & ~epoch_tick & (since_tick_reg == cfg_start_minus1);
    end
  end

  assign program_start = program_start_reg & ~rst;

  // NEXT GRID TIME
  wire [`SKD_TIME_W-1:0] next_grid;

  skd_gref_grid u_grid (
      .clk        (clk),
      .grid_time  (grid_time),
      .interval_ns(interval_ns_reg),
      .next_grid  (next_grid)
  );

  // INPUT QUEUE
  // The close of an epoch travels through the queue as a marker, so every
  // record that arrived before it is classified first. Pops stop from the
  // marker until the decision has set the next epoch's mode.
  wire [IN_LEVEL_W-1:0] in_level;
  wire in_ready;
  wire in_valid;
  wire [REC_W-1:0] in_data;
  reg busy_reg;
  wire in_room = (in_level < IN_DEPTH - 1);
  wire push_record = active & s_gnss_valid & in_room;
  wire in_push = push_record | close_now;
  wire in_pop = in_valid & ~busy_reg;

  assign lost_event = active & s_gnss_valid & ~in_room;

  // The close marker always finds room, and the pulse's own time of day
  // comes with its record, so tod_time is not needed.
  wire unused_inputs = ^{in_ready, tod_time};

  skd_fifo #(
      .WIDTH(REC_W),
      .DEPTH(IN_DEPTH)
  ) u_in_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(in_push),
      .s_ready(in_ready),
      .s_data ({close_now, push_record, s_gnss_coarse, s_gnss_fine, s_gnss_latency, s_gnss_time}),
      .m_valid(in_valid),
      .m_ready(in_pop),
      .m_data (in_data),
      .level  (in_level)
  );

  wire        pop_close = in_data[REC_W-1];
  wire        pop_record = in_data[REC_W-2];

  // WINDOW CONTEXT
  reg         tick_seen_reg;
  reg         end_prev_valid_reg;
  reg  [31:0] end_prev_reg;
  reg  [31:0] end_cur_reg;

  `include "skd_select_add.vh"

  /* verilator lint_off UNUSEDSIGNAL */
  wire [SELECT_W:0] end_select = select_add(tick_coarse_reg, cfg_acq_end, 1'b0);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] end_sum = end_select[31:0];

  always @(posedge clk) begin
    if (rst) begin
      busy_reg           <= 1'b0;
      tick_seen_reg      <= 1'b0;
      end_prev_valid_reg <= 1'b0;
      end_prev_reg       <= 32'd0;
      end_cur_reg        <= 32'd0;
    end else begin
      if (in_pop && pop_close) begin
        busy_reg <= 1'b1;
      end else if (decide_done) begin
        busy_reg <= 1'b0;
      end
      if (apply_done_reg) begin
        tick_seen_reg <= 1'b1;
        end_cur_reg   <= end_sum;
      end else if (in_pop && pop_close) begin
        tick_seen_reg      <= 1'b0;
        end_prev_valid_reg <= tick_seen_reg;
        end_prev_reg       <= end_cur_reg;
      end
    end
  end

  // CLASSIFY, STAGE 1
  reg                   s1_valid_reg;
  reg                   s1_close_reg;
  reg [      REC_W-3:0] s1_rec_reg;
  reg [`SKD_TIME_W-1:0] s1_grid_reg;
  reg [           31:0] s1_end_prev_reg;
  reg [           31:0] s1_end_cur_reg;
  reg                   s1_tick_seen_reg;
  reg                   s1_prev_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s1_close_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_pop & pop_record;
      s1_close_reg <= in_pop & pop_close;
    end
    s1_rec_reg        <= in_data[REC_W-3:0];
    s1_grid_reg       <= tick_seen_reg ? grid_time : next_grid;
    s1_end_prev_reg   <= end_prev_reg;
    s1_end_cur_reg    <= end_cur_reg;
    s1_tick_seen_reg  <= tick_seen_reg;
    s1_prev_valid_reg <= end_prev_valid_reg;
  end

  // Distances of the sampling count from the window ends, whose signs
  // place the record in acquisition.
  wire [`SKD_COARSE_W-1:0] s1_coarse = s1_rec_reg[REC_W-3-:`SKD_COARSE_W];
  wire [             31:0] prev_distance = s1_coarse - s1_end_prev_reg;
  wire [             31:0] cur_distance = s1_coarse - s1_end_cur_reg;
  wire [             61:0] unused_distance_bits = {prev_distance[30:0], cur_distance[30:0]};

  // OFFSET FROM THE GRID TIME
  wire [             47:0] offset;
  wire                     offset_far;

  skd_gref_time_diff u_offset (
      .clk   (clk),
      .time_a(s1_rec_reg[`SKD_TIME_W-1:0]),
      .time_b(s1_grid_reg),
      .diff  (offset),
      .far   (offset_far)
  );

  // STAGES 2 TO 4: CARRY ALONG
  localparam CARRY_W = 2 + (REC_W - 2) + 4;

  reg [CARRY_W-1:0] s2_reg;
  reg [CARRY_W-1:0] s3_reg;
  reg [CARRY_W-1:0] s4_reg;
  reg [CARRY_W-1:0] s5_reg;
  reg [CARRY_W-1:0] s6_reg;
  reg [47:0] s5_offset_reg;
  reg [47:0] s6_offset_reg;
  reg s5_far_reg;
  reg s6_far_reg;

  wire [CARRY_W-1:0] s1_carry = {
    s1_valid_reg,
    s1_close_reg,
    s1_rec_reg,
    s1_tick_seen_reg,
    s1_prev_valid_reg,
    prev_distance[31],
    cur_distance[31]
  };

  always @(posedge clk) begin
    if (rst) begin
      s2_reg[CARRY_W-1-:2] <= 2'b00;
      s3_reg[CARRY_W-1-:2] <= 2'b00;
      s4_reg[CARRY_W-1-:2] <= 2'b00;
      s5_reg[CARRY_W-1-:2] <= 2'b00;
      s6_reg[CARRY_W-1-:2] <= 2'b00;
    end else begin
      s2_reg[CARRY_W-1-:2] <= s1_carry[CARRY_W-1-:2];
      s3_reg[CARRY_W-1-:2] <= s2_reg[CARRY_W-1-:2];
      s4_reg[CARRY_W-1-:2] <= s3_reg[CARRY_W-1-:2];
      s5_reg[CARRY_W-1-:2] <= s4_reg[CARRY_W-1-:2];
      s6_reg[CARRY_W-1-:2] <= s5_reg[CARRY_W-1-:2];
    end
    s2_reg[CARRY_W-3:0] <= s1_carry[CARRY_W-3:0];
    s3_reg[CARRY_W-3:0] <= s2_reg[CARRY_W-3:0];
    s4_reg[CARRY_W-3:0] <= s3_reg[CARRY_W-3:0];
    s5_reg[CARRY_W-3:0] <= s4_reg[CARRY_W-3:0];
    s6_reg[CARRY_W-3:0] <= s5_reg[CARRY_W-3:0];
    s5_offset_reg       <= offset;
    s6_offset_reg       <= s5_offset_reg;
    s5_far_reg          <= offset_far;
    s6_far_reg          <= s5_far_reg;
  end

  // WINDOW AND NEAREST-GRID COMPARES
  wire [63:0] window_eff;
  wire [47:0] gate_used;
  wire [63:0] offset_wide = {{16{offset[47]}}, offset};
  wire [63:0] window_low;
  wire [63:0] window_high;
  wire [63:0] half_low;
  wire [63:0] half_high;

  skd_gref_add u_window_eff (
      .clk(clk),
      .a  ({32'd0, cfg_window}),
      .b  ({16'd0, hold_extra}),
      .sub(1'b0),
      .sum(window_eff)
  );

  skd_gref_add #(
      .WIDTH(48)
  ) u_gate_used (
      .clk(clk),
      .a  ({16'd0, cfg_gate}),
      .b  (hold_extra),
      .sub(1'b0),
      .sum(gate_used)
  );

  skd_gref_add u_window_low (
      .clk(clk),
      .a  (window_eff),
      .b  (offset_wide),
      .sub(1'b1),
      .sum(window_low)
  );

  skd_gref_add u_window_high (
      .clk(clk),
      .a  (window_eff),
      .b  (offset_wide),
      .sub(1'b0),
      .sum(window_high)
  );

  skd_gref_add u_half_low (
      .clk(clk),
      .a  (offset_wide),
      .b  ({16'd0, interval_half}),
      .sub(1'b0),
      .sum(half_low)
  );

  skd_gref_add u_half_high (
      .clk(clk),
      .a  (offset_wide),
      .b  ({16'd0, interval_half}),
      .sub(1'b1),
      .sum(half_high)
  );

  // Only the signs of the window sums are used.
  wire [    125:0] unused_window_bits = {window_low[62:0], window_high[62:0]};

  // CLASSIFY, STAGE 6
  wire             c_valid = s6_reg[CARRY_W-1];
  wire             c_close = s6_reg[CARRY_W-2];
  wire [REC_W-3:0] c_rec = s6_reg[CARRY_W-3-:(REC_W-2)];
  wire             c_tick_seen = s6_reg[3];
  wire             c_prev_valid = s6_reg[2];
  wire             c_prev_neg = s6_reg[1];
  wire             c_cur_neg = s6_reg[0];
  wire             acquiring = (mode == MODE_ACQUIRE);
  wire             after_prev = ~c_prev_valid | ~c_prev_neg;
  wire             in_acq_cur = acquiring & ~s6_far_reg & after_prev & (~c_tick_seen | c_cur_neg);
  wire             in_acq_next = acquiring & ~s6_far_reg & after_prev & c_tick_seen & ~c_cur_neg;
  wire             in_track = ~acquiring & ~s6_far_reg & ~window_low[63] & ~window_high[63];
  wire             in_cur = in_acq_cur | in_track;
  wire             near_prev = half_low[63] | (half_low == 64'd0);
  wire             near_next = ~half_high[63] & (half_high != 64'd0);
  wire [      1:0] nearest = ~acquiring ? 2'b00 : near_prev ? 2'b11 : near_next ? 2'b01 : 2'b00;

  // Slot layout: {offset, nearest, record}.
  localparam SLOT_W = 48 + 2 + REC_W - 2;

  reg               cur_valid_reg;
  reg               cur_shift_reg;
  reg  [SLOT_W-1:0] cur_reg;
  reg               next_valid_reg;
  reg  [SLOT_W-1:0] next_reg;

  wire [SLOT_W-1:0] c_slot = {s6_offset_reg, nearest, c_rec};
  wire              take_cur = c_valid & in_cur & ~cur_valid_reg;
  wire              take_next = c_valid & in_acq_next & ~next_valid_reg;
  wire              cand_found = cur_valid_reg | take_cur;
  wire [SLOT_W-1:0] cand_slot = cur_valid_reg ? cur_reg : c_slot;
  wire              cand_shift = cur_valid_reg & cur_shift_reg;

  assign early_event     = c_valid & ~in_cur & ~in_acq_next;
  assign duplicate_event = c_valid & ((in_cur & cur_valid_reg) | (in_acq_next & next_valid_reg));

  always @(posedge clk) begin
    if (rst) begin
      cur_valid_reg  <= 1'b0;
      cur_shift_reg  <= 1'b0;
      next_valid_reg <= 1'b0;
    end else if (c_close) begin
      cur_valid_reg  <= next_valid_reg | take_next;
      cur_shift_reg  <= 1'b1;
      next_valid_reg <= 1'b0;
    end else begin
      if (take_cur) begin
        cur_valid_reg <= 1'b1;
        cur_shift_reg <= 1'b0;
      end
      if (take_next) begin
        next_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (c_close) begin
      cur_reg <= next_valid_reg ? next_reg : c_slot;
    end else if (take_cur) begin
      cur_reg <= c_slot;
    end
    if (take_next) begin
      next_reg <= c_slot;
    end
  end

  // DECISION
  wire        match_req;
  wire [ 7:0] match_tag;
  wire        match_done;
  wire        match_found;
  wire [23:0] match_value;
  wire        close_set;
  wire [ 7:0] close_tag;

  skd_gref_decide u_decide (
      .clk              (clk),
      .rst              (rst),
      .start            (c_close),
      .cand_found       (cand_found),
      .cand_offset      (cand_slot[SLOT_W-1-:48]),
      .cand_shift       (cand_shift),
      .cand_nearest     (cand_slot[SLOT_W-49-:2]),
      .cand_time        (cand_slot[`SKD_TIME_W-1:0]),
      .cand_coarse      (cand_slot[REC_W-3-:`SKD_COARSE_W]),
      .cand_fine        (cand_slot[REC_W-3-`SKD_COARSE_W-:`SKD_FINE_W]),
      .cand_latency     (cand_slot[`SKD_TIME_W+:`SKD_LAT_W]),
      .epoch_tag        (epoch_tag),
      .predicted        (predicted),
      .window           (cfg_window),
      .growth           (cfg_growth),
      .gate_used        (gate_used),
      .interval_fine    (interval_fine),
      .hold_count       (cfg_hold_count),
      .lock_count       (cfg_lock_count),
      .force_acquire    (force_acquire),
      .force_taken      (force_taken),
      .match_req        (match_req),
      .match_tag        (match_tag),
      .match_done       (match_done),
      .match_found      (match_found),
      .match_value      (match_value),
      .close_set        (close_set),
      .close_tag        (close_tag),
      .mode             (mode),
      .hold_extra       (hold_extra),
      .done             (decide_done),
      .result_offset    (result_offset),
      .result_residual  (result_residual),
      .result_innovation(result_innovation),
      .result_status    (result_status),
      .missing_event    (missing_event),
      .no_corr_event    (no_corr_event),
      .outlier_event    (outlier_event),
      .lock_event       (lock_pulse),
      .holdover_event   (holdover_pulse),
      .m_ref_valid      (ref_valid),
      .m_ref_coarse     (m_ref_coarse),
      .m_ref_offset     (m_ref_offset),
      .m_ref_time       (m_ref_time)
  );

  // SAWTOOTH CORRECTIONS
  skd_gref_corr u_corr (
      .clk        (clk),
      .rst        (rst),
      .push_valid (corr_push),
      .push_data  (corr_data),
      .full_drop  (corr_full_drop),
      .level      (corr_level),
      .deadline   (deadline_now),
      .match_req  (match_req),
      .match_tag  (match_tag),
      .match_done (match_done),
      .match_found(match_found),
      .match_value(match_value),
      .close_set  (close_set),
      .close_tag  (close_tag),
      .stale_drop (corr_stale)
  );

  assign gnss_mode = mode;

endmodule
