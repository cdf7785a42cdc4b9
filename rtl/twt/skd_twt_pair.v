// Reply checks and pairing of one fiber port: the outstanding table, the
// reply queue (2 replies), the delivery-bound watch of each queued reply,
// the receive-mark queue and the pairing decision.
`include "skd_defines.vh"

module skd_twt_pair (
    input wire clk,
    input wire rst,
    input wire enable,

    // Outstanding table writes from the framer
    input wire                   table_write,
    input wire [ `SKD_TAG_W-1:0] table_tag,
    input wire [`SKD_TIME_W-1:0] table_t1,
    input wire [ `SKD_GEN_W-1:0] table_generation,
    input wire                   table_slewing,
    input wire                   table_skip,
    input wire [            3:0] table_skip_index,

    // The reply checked in this cycle
    input wire                        check_valid,
    input wire                        fail_phy,
    input wire                        fail_length,
    input wire                        fail_type,
    input wire                        fail_crc,
    input wire [    `SKD_BYTE_W-1:0]  reply_status,
    input wire [     `SKD_TAG_W-1:0]  reply_tag,
    input wire [    `SKD_TIME_W-1:0]  reply_t2,
    input wire [    `SKD_TIME_W-1:0]  reply_t3,
    input wire [     `SKD_GEN_W-1:0]  reply_generation,
    input wire [     `SKD_TAG_W-1:0]  reply_reading_tag,
    input wire [    `SKD_BYTE_W-1:0]  reply_reading_flags,
    input wire [     `SKD_GEN_W-1:0]  reply_reading_generation,
    input wire [    `SKD_DIFF_W-1:0]  reply_reading_value,
    input wire [`SKD_STEP_GEN_W-1:0]  reply_sof_generation,
    input wire [    `SKD_TIME_W-1:0]  window_start,
    input wire [    `SKD_TIME_W-1:0]  window_end,
    input wire [    `SKD_TIME_W-1:0]  window_far,
    input wire [               31:0]  window_end_key,

    // Time and bound
    input wire [    `SKD_TIME_W-1:0] tod_time,
    input wire [     `SKD_GEN_W-1:0] tod_generation,
    input wire                       tod_slewing,
    input wire                       epoch_tick,
    input wire [`SKD_STEP_GEN_W-1:0] step_generation,
    input wire [   `SKD_BOUND_W-1:0] delivery_bound,

    // Receive marks
    input wire                        s_mark_valid,
    input wire [    `SKD_TIME_W-1:0]  s_mark_time,
    input wire [`SKD_STEP_GEN_W-1:0]  s_mark_generation,

    // Decisions
    output wire                   m_decision_valid,
    output wire                   m_decision_exchange,
    output wire [ `SKD_TAG_W-1:0] m_decision_tag,
    output wire [`SKD_TIME_W-1:0] m_decision_t1,
    output wire [`SKD_TIME_W-1:0] m_decision_t2,
    output wire [`SKD_TIME_W-1:0] m_decision_t3,
    output wire [`SKD_TIME_W-1:0] m_decision_t4,
    output wire [ `SKD_GEN_W-1:0] m_decision_generation,
    output wire [ `SKD_GEN_W-1:0] m_decision_station_generation,
    output wire [`SKD_BYTE_W-1:0] m_decision_station_status,
    output wire [ `SKD_TAG_W-1:0] m_decision_reading_tag,
    output wire [`SKD_BYTE_W-1:0] m_decision_reading_flags,
    output wire [ `SKD_GEN_W-1:0] m_decision_reading_generation,
    output wire [`SKD_DIFF_W-1:0] m_decision_reading_value,

    // Counts of the checks of the previous cycle and of its decision
    output wire       event_rx_frame,
    output wire       event_rx_crc,
    output wire       event_rx_length,
    output wire       event_rx_type,
    output wire       event_rx_phy,
    output wire       event_queue_full,
    output wire       event_stale,
    output wire       event_duplicate,
    output wire       event_no_mark,
    output wire       event_multi_mark,
    output wire       event_stepped,
    output wire [2:0] event_mark_unpaired
);

  localparam ENTRIES = 16;
  localparam STATUS_STEPPED = 1;  // station status bit: its time moved between t2 and t3

  // OUTSTANDING TABLE
  reg [ENTRIES-1:0] entry_valid_reg;
  reg [ENTRIES-1:0] entry_answered_reg;
  reg [`SKD_TAG_W-1:4] entry_tag_reg[0:ENTRIES-1];  // the entry's index holds bits 3:0
  reg [`SKD_TIME_W-1:0] entry_t1_reg[0:ENTRIES-1];
  reg [`SKD_GEN_W-1:0] entry_gen_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] entry_slew_reg;

  // REPLY QUEUE: two slots, the head at head_reg
  reg [1:0] slot_valid_reg;
  reg head_reg;
  reg [1:0] head_age_reg;  // edges since the head changed, held at 2
  reg [`SKD_TAG_W-1:0] q_tag[0:1];
  reg [`SKD_STEP_GEN_W-1:0] q_sof_gen[0:1];
  reg [`SKD_TIME_W-1:0] q_start[0:1];
  reg [`SKD_TIME_W-1:0] q_end[0:1];
  reg [`SKD_TIME_W-1:0] q_far[0:1];
  reg [31:0] q_end_key[0:1];
  reg [`SKD_TIME_W-1:0] q_t1[0:1];
  reg [`SKD_GEN_W-1:0] q_gen[0:1];
  reg [1:0] q_slew;
  reg [`SKD_BYTE_W-1:0] q_status[0:1];
  reg [`SKD_TIME_W-1:0] q_t2[0:1];
  reg [`SKD_TIME_W-1:0] q_t3[0:1];
  reg [`SKD_GEN_W-1:0] q_sgen[0:1];
  reg [`SKD_TAG_W-1:0] q_rtag[0:1];
  reg [`SKD_BYTE_W-1:0] q_rflags[0:1];
  reg [`SKD_GEN_W-1:0] q_rgen[0:1];
  reg [`SKD_DIFF_W-1:0] q_gs[0:1];

  // CHECKS 1 TO 4, in the cycle after the last byte
  wire check = check_valid & enable;
  wire frame_ok = ~(fail_phy | fail_length | fail_type | fail_crc);
  wire queue_full = &slot_valid_reg;
  wire [3:0] index = reply_tag[3:0];
  wire stale = ~entry_valid_reg[index] | (entry_tag_reg[index] != reply_tag[`SKD_TAG_W-1:4]);
  wire duplicate = entry_answered_reg[index];
  wire admitted = check & frame_ok & ~queue_full;
  wire enqueue = admitted & ~stale & ~duplicate;
  wire junk = admitted & (stale | duplicate);  // decided at once
  wire answer = admitted & ~stale;

  // DELIVERY BOUND, read from registered inputs
  reg [`SKD_STEP_GEN_W-1:0] bound_gen_reg;
  reg [31:0] bound_key_reg;
  reg [`SKD_STEP_GEN_W-1:0] now_gen_reg;
  reg [`SKD_TIME_W-1:0] now_time_reg;
  reg [`SKD_TIME_W-1:0] last_time_reg;

  always @(posedge clk) begin
    bound_gen_reg <= delivery_bound[`SKD_BOUND_W-1:32];
    bound_key_reg <= delivery_bound[31:0];
    now_gen_reg   <= step_generation;
    now_time_reg  <= tod_time;
    if (step_generation != now_gen_reg) begin
      last_time_reg <= now_time_reg;
    end
  end

  wire [1:0] passed;
  wire [1:0] slot_change;
  wire any_waiting = |slot_valid_reg;
  wire decide = enable & any_waiting & (head_age_reg == 2'd2) & passed[head_reg] & ~junk;
  wire write_slot = slot_valid_reg[head_reg] ? ~head_reg : head_reg;
  wire head_change = decide | (enqueue & ~any_waiting);

  genvar s;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_slot
      assign slot_change[s] = ~enable | (enqueue & (write_slot == s)) | (decide & (head_reg == s));

      skd_twt_bound u_bound (
          .clk             (clk),
          .rst             (rst),
          .slot_valid      (slot_valid_reg[s]),
          .slot_change     (slot_change[s]),
          .slot_generation (q_sof_gen[s]),
          .slot_end        (q_end[s]),
          .slot_far        (q_far[s]),
          .slot_end_key    (q_end_key[s]),
          .bound_generation(bound_gen_reg),
          .bound_key       (bound_key_reg),
          .now_generation  (now_gen_reg),
          .now_time        (now_time_reg),
          .last_time       (last_time_reg),
          .passed          (passed[s])
      );
    end
  endgenerate

  // RECEIVE MARKS
  wire [2:0] window_count;
  wire [`SKD_TIME_W-1:0] window_time;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] window_marks;  // for the checker
  /* verilator lint_on UNUSEDSIGNAL */

  skd_twt_markq u_markq (
      .clk                (clk),
      .rst                (rst),
      .enable             (enable),
      .s_mark_valid       (s_mark_valid),
      .s_mark_time        (s_mark_time),
      .s_mark_generation  (s_mark_generation),
      .epoch_tick         (epoch_tick),
      .head_generation    (q_sof_gen[head_reg]),
      .head_start         (q_start[head_reg]),
      .head_end           (q_end[head_reg]),
      .decide             (decide),
      .window_count       (window_count),
      .window_time        (window_time),
      .window_marks       (window_marks),
      .event_mark_unpaired(event_mark_unpaired)
  );

  // TABLE AND QUEUE UPDATES
  // The checks see the table before this cycle's writes. A mark's write
  // wins over the answered mark and the skip of the same entry.
  integer e;

  always @(posedge clk) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (rst || !enable) begin
        entry_valid_reg[e] <= 1'b0;
      end else if (table_write && table_tag[3:0] == e[3:0]) begin
        entry_valid_reg[e]    <= 1'b1;
        entry_answered_reg[e] <= 1'b0;
      end else if (table_skip && table_skip_index == e[3:0]) begin
        entry_valid_reg[e] <= 1'b0;
      end else if (answer && index == e[3:0]) begin
        entry_answered_reg[e] <= 1'b1;
      end
    end
    if (table_write) begin
      entry_tag_reg[table_tag[3:0]]  <= table_tag[`SKD_TAG_W-1:4];
      entry_t1_reg[table_tag[3:0]]   <= table_t1;
      entry_gen_reg[table_tag[3:0]]  <= table_generation;
      entry_slew_reg[table_tag[3:0]] <= table_slewing;
    end
  end

  always @(posedge clk) begin
    if (rst || !enable) begin
      slot_valid_reg <= 2'b00;
      head_reg       <= 1'b0;
      head_age_reg   <= 2'd0;
    end else begin
      if (enqueue) begin
        slot_valid_reg[write_slot] <= 1'b1;
      end
      if (decide) begin
        slot_valid_reg[head_reg] <= 1'b0;
        head_reg <= ~head_reg;
      end
      if (head_change) begin
        head_age_reg <= 2'd0;
      end else if (head_age_reg != 2'd2) begin
        head_age_reg <= head_age_reg + 2'd1;
      end
    end
    if (enqueue) begin
      q_tag[write_slot]     <= reply_tag;
      q_sof_gen[write_slot] <= reply_sof_generation;
      q_start[write_slot]   <= window_start;
      q_end[write_slot]     <= window_end;
      q_far[write_slot]     <= window_far;
      q_end_key[write_slot] <= window_end_key;
      q_t1[write_slot]      <= entry_t1_reg[index];
      q_gen[write_slot]     <= entry_gen_reg[index];
      q_slew[write_slot]    <= entry_slew_reg[index];
      q_status[write_slot]  <= reply_status;
      q_t2[write_slot]      <= reply_t2;
      q_t3[write_slot]      <= reply_t3;
      q_sgen[write_slot]    <= reply_generation;
      q_rtag[write_slot]    <= reply_reading_tag;
      q_rflags[write_slot]  <= reply_reading_flags;
      q_rgen[write_slot]    <= reply_reading_generation;
      q_gs[write_slot]      <= reply_reading_value;
    end
  end

  // DECISION
  wire paired = window_count == 3'd1;
  wire stepped = (tod_generation != q_gen[head_reg]) | q_slew[head_reg] | tod_slewing |
      q_status[head_reg][STATUS_STEPPED];
  wire exchange = paired & ~stepped;

  reg dec_valid_reg;
  reg dec_exchange_reg;
  reg [`SKD_TAG_W-1:0] dec_tag_reg;
  reg [`SKD_TIME_W-1:0] dec_t1_reg;
  reg [`SKD_TIME_W-1:0] dec_t2_reg;
  reg [`SKD_TIME_W-1:0] dec_t3_reg;
  reg [`SKD_TIME_W-1:0] dec_t4_reg;
  reg [`SKD_GEN_W-1:0] dec_gen_reg;
  reg [`SKD_GEN_W-1:0] dec_sgen_reg;
  reg [`SKD_BYTE_W-1:0] dec_status_reg;
  reg [`SKD_TAG_W-1:0] dec_rtag_reg;
  reg [`SKD_BYTE_W-1:0] dec_rflags_reg;
  reg [`SKD_GEN_W-1:0] dec_rgen_reg;
  reg [`SKD_DIFF_W-1:0] dec_gs_reg;

  always @(posedge clk) begin
    if (rst) begin
      dec_valid_reg    <= 1'b0;
      dec_exchange_reg <= 1'b0;
    end else begin
      dec_valid_reg    <= junk | decide;
      dec_exchange_reg <= decide & exchange;
    end
    if (junk) begin
      dec_tag_reg    <= reply_tag;
      dec_t1_reg     <= {`SKD_TIME_W{1'b0}};
      dec_t2_reg     <= reply_t2;
      dec_t3_reg     <= reply_t3;
      dec_t4_reg     <= {`SKD_TIME_W{1'b0}};
      dec_gen_reg    <= {`SKD_GEN_W{1'b0}};
      dec_sgen_reg   <= reply_generation;
      dec_status_reg <= reply_status;
      dec_rtag_reg   <= reply_reading_tag;
      dec_rflags_reg <= reply_reading_flags;
      dec_rgen_reg   <= reply_reading_generation;
      dec_gs_reg     <= reply_reading_value;
    end else if (decide) begin
      dec_tag_reg    <= q_tag[head_reg];
      dec_t1_reg     <= exchange ? q_t1[head_reg] : {`SKD_TIME_W{1'b0}};
      dec_t2_reg     <= q_t2[head_reg];
      dec_t3_reg     <= q_t3[head_reg];
      dec_t4_reg     <= exchange ? window_time : {`SKD_TIME_W{1'b0}};
      dec_gen_reg    <= exchange ? q_gen[head_reg] : {`SKD_GEN_W{1'b0}};
      dec_sgen_reg   <= q_sgen[head_reg];
      dec_status_reg <= q_status[head_reg];
      dec_rtag_reg   <= q_rtag[head_reg];
      dec_rflags_reg <= q_rflags[head_reg];
      dec_rgen_reg   <= q_rgen[head_reg];
      dec_gs_reg     <= q_gs[head_reg];
    end
  end

  // EVENTS
  reg [10:0] event_reg;

  always @(posedge clk) begin
    if (rst) begin
      event_reg <= 11'd0;
    end else begin
      event_reg <= {
        check & frame_ok,  // 10 RX_FRAMES
        check & fail_crc,  // 9 RX_CRC
        check & fail_length,  // 8 RX_LENGTH
        check & fail_type,  // 7 RX_TYPE
        check & fail_phy,  // 6 RX_PHY
        check & frame_ok & queue_full,  // 5 QUEUE_FULL
        junk & stale,  // 4 STALE
        junk & ~stale,  // 3 DUPLICATE
        decide & (window_count == 3'd0),  // 2 NO_MARK
        decide & (window_count > 3'd1),  // 1 MULTI_MARK
        decide & paired & stepped  // 0 STEPPED
      };
    end
  end

  wire [10:0] events = event_reg & {11{~rst}};

  assign event_rx_frame = events[10];
  assign event_rx_crc = events[9];
  assign event_rx_length = events[8];
  assign event_rx_type = events[7];
  assign event_rx_phy = events[6];
  assign event_queue_full = events[5];
  assign event_stale = events[4];
  assign event_duplicate = events[3];
  assign event_no_mark = events[2];
  assign event_multi_mark = events[1];
  assign event_stepped = events[0];

  assign m_decision_valid = dec_valid_reg & ~rst;
  assign m_decision_exchange = dec_exchange_reg;
  assign m_decision_tag = dec_tag_reg;
  assign m_decision_t1 = dec_t1_reg;
  assign m_decision_t2 = dec_t2_reg;
  assign m_decision_t3 = dec_t3_reg;
  assign m_decision_t4 = dec_t4_reg;
  assign m_decision_generation = dec_gen_reg;
  assign m_decision_station_generation = dec_sgen_reg;
  assign m_decision_station_status = dec_status_reg;
  assign m_decision_reading_tag = dec_rtag_reg;
  assign m_decision_reading_flags = dec_rflags_reg;
  assign m_decision_reading_generation = dec_rgen_reg;
  assign m_decision_reading_value = dec_gs_reg;

endmodule
