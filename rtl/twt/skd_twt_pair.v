// Reply checks and pairing of one fiber port.
`include "skd_defines.vh"

module skd_twt_pair (
    input wire clk,
    input wire rst,
    input wire enable,

    // OUTSTANDING TABLE WRITES
    input wire                   table_write,
    input wire [ `SKD_TAG_W-1:0] table_tag,
    input wire [`SKD_TIME_W-1:0] table_t1,
    input wire [ `SKD_GEN_W-1:0] table_generation,
    input wire                   table_slewing,
    input wire                   table_skip,
    input wire [            3:0] table_skip_index,

    // CHECKED REPLY
    input wire                       check_valid,
    input wire                       fail_phy,
    input wire                       fail_length,
    input wire                       fail_type,
    input wire                       fail_crc,
    input wire [    `SKD_BYTE_W-1:0] reply_status,
    input wire [     `SKD_TAG_W-1:0] reply_tag,
    input wire [    `SKD_TIME_W-1:0] reply_t2,
    input wire [    `SKD_TIME_W-1:0] reply_t3,
    input wire [     `SKD_GEN_W-1:0] reply_generation,
    input wire [     `SKD_TAG_W-1:0] reply_reading_tag,
    input wire [    `SKD_BYTE_W-1:0] reply_reading_flags,
    input wire [     `SKD_GEN_W-1:0] reply_reading_generation,
    input wire [    `SKD_DIFF_W-1:0] reply_reading_value,
    input wire [`SKD_STEP_GEN_W-1:0] reply_sof_generation,
    input wire [    `SKD_TIME_W-1:0] window_start,
    input wire [    `SKD_TIME_W-1:0] window_end,
    input wire [    `SKD_TIME_W-1:0] window_far,
    input wire [               31:0] window_end_key,

    // TIME AND BOUND
    input wire [    `SKD_TIME_W-1:0] tod_time,
    input wire [     `SKD_GEN_W-1:0] tod_generation,
    input wire                       tod_slewing,
    input wire                       epoch_tick,
    input wire [`SKD_STEP_GEN_W-1:0] step_generation,
    input wire [   `SKD_BOUND_W-1:0] delivery_bound,

    // RECEIVE MARKS
    input wire                       s_mark_valid,
    input wire [    `SKD_TIME_W-1:0] s_mark_time,
    input wire [`SKD_STEP_GEN_W-1:0] s_mark_generation,

    // DECISIONS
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

    // COUNTED EVENTS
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
  reg [`SKD_GEN_W-1:0] entry_generation_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] entry_slewing_reg;

  // REPLY QUEUE
  reg [1:0] slot_valid_reg;
  reg head_reg;
  reg [1:0] head_age_reg;  // edges since the head changed, held at 2
  reg [`SKD_TAG_W-1:0] queue_tag[0:1];
  reg [`SKD_STEP_GEN_W-1:0] queue_sof_generation[0:1];
  reg [`SKD_TIME_W-1:0] queue_start[0:1];
  reg [`SKD_TIME_W-1:0] queue_end[0:1];
  reg [`SKD_TIME_W-1:0] queue_far[0:1];
  reg [31:0] queue_end_key[0:1];
  reg [`SKD_TIME_W-1:0] queue_t1[0:1];
  reg [`SKD_GEN_W-1:0] queue_generation[0:1];
  reg [1:0] queue_slewing;
  reg [`SKD_BYTE_W-1:0] queue_status[0:1];
  reg [`SKD_TIME_W-1:0] queue_t2[0:1];
  reg [`SKD_TIME_W-1:0] queue_t3[0:1];
  reg [`SKD_GEN_W-1:0] queue_station_generation[0:1];
  reg [`SKD_TAG_W-1:0] queue_reading_tag[0:1];
  reg [`SKD_BYTE_W-1:0] queue_reading_flags[0:1];
  reg [`SKD_GEN_W-1:0] queue_reading_generation[0:1];
  reg [`SKD_DIFF_W-1:0] queue_reading_value[0:1];

  // CHECKS 1 TO 4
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

  // DELIVERY BOUND
  reg [`SKD_STEP_GEN_W-1:0] bound_generation_reg;
  reg [31:0] bound_key_reg;
  reg [`SKD_STEP_GEN_W-1:0] now_generation_reg;
  reg [`SKD_TIME_W-1:0] now_time_reg;
  reg [`SKD_TIME_W-1:0] last_time_reg;

  always @(posedge clk) begin
    bound_generation_reg <= delivery_bound[`SKD_BOUND_W-1:32];
    bound_key_reg <= delivery_bound[31:0];
    now_generation_reg <= step_generation;
    now_time_reg <= tod_time;
    if (step_generation != now_generation_reg) begin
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
          .slot_generation (queue_sof_generation[s]),
          .slot_end        (queue_end[s]),
          .slot_far        (queue_far[s]),
          .slot_end_key    (queue_end_key[s]),
          .bound_generation(bound_generation_reg),
          .bound_key       (bound_key_reg),
          .now_generation  (now_generation_reg),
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

  skd_twt_mark_queue u_mark_queue (
      .clk                (clk),
      .rst                (rst),
      .enable             (enable),
      .s_mark_valid       (s_mark_valid),
      .s_mark_time        (s_mark_time),
      .s_mark_generation  (s_mark_generation),
      .epoch_tick         (epoch_tick),
      .head_generation    (queue_sof_generation[head_reg]),
      .head_start         (queue_start[head_reg]),
      .head_end           (queue_end[head_reg]),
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
      entry_tag_reg[table_tag[3:0]] <= table_tag[`SKD_TAG_W-1:4];
      entry_t1_reg[table_tag[3:0]] <= table_t1;
      entry_generation_reg[table_tag[3:0]] <= table_generation;
      entry_slewing_reg[table_tag[3:0]] <= table_slewing;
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
      queue_tag[write_slot]                <= reply_tag;
      queue_sof_generation[write_slot]     <= reply_sof_generation;
      queue_start[write_slot]              <= window_start;
      queue_end[write_slot]                <= window_end;
      queue_far[write_slot]                <= window_far;
      queue_end_key[write_slot]            <= window_end_key;
      queue_t1[write_slot]                 <= entry_t1_reg[index];
      queue_generation[write_slot]         <= entry_generation_reg[index];
      queue_slewing[write_slot]            <= entry_slewing_reg[index];
      queue_status[write_slot]             <= reply_status;
      queue_t2[write_slot]                 <= reply_t2;
      queue_t3[write_slot]                 <= reply_t3;
      queue_station_generation[write_slot] <= reply_generation;
      queue_reading_tag[write_slot]        <= reply_reading_tag;
      queue_reading_flags[write_slot]      <= reply_reading_flags;
      queue_reading_generation[write_slot] <= reply_reading_generation;
      queue_reading_value[write_slot]      <= reply_reading_value;
    end
  end

  // DECISION
  wire paired = window_count == 3'd1;
  wire stepped = (tod_generation != queue_generation[head_reg]) | queue_slewing[head_reg] | tod_slewing |
      queue_status[head_reg][STATUS_STEPPED];
  wire exchange = paired & ~stepped;

  reg decision_valid_reg;
  reg decision_exchange_reg;
  reg [`SKD_TAG_W-1:0] decision_tag_reg;
  reg [`SKD_TIME_W-1:0] decision_t1_reg;
  reg [`SKD_TIME_W-1:0] decision_t2_reg;
  reg [`SKD_TIME_W-1:0] decision_t3_reg;
  reg [`SKD_TIME_W-1:0] decision_t4_reg;
  reg [`SKD_GEN_W-1:0] decision_generation_reg;
  reg [`SKD_GEN_W-1:0] decision_station_generation_reg;
  reg [`SKD_BYTE_W-1:0] decision_status_reg;
  reg [`SKD_TAG_W-1:0] decision_reading_tag_reg;
  reg [`SKD_BYTE_W-1:0] decision_reading_flags_reg;
  reg [`SKD_GEN_W-1:0] decision_reading_generation_reg;
  reg [`SKD_DIFF_W-1:0] decision_reading_value_reg;

  always @(posedge clk) begin
    if (rst) begin
      decision_valid_reg    <= 1'b0;
      decision_exchange_reg <= 1'b0;
    end else begin
      decision_valid_reg    <= junk | decide;
      decision_exchange_reg <= decide & exchange;
    end
    if (junk) begin
      decision_tag_reg                <= reply_tag;
      decision_t1_reg                 <= {`SKD_TIME_W{1'b0}};
      decision_t2_reg                 <= reply_t2;
      decision_t3_reg                 <= reply_t3;
      decision_t4_reg                 <= {`SKD_TIME_W{1'b0}};
      decision_generation_reg         <= {`SKD_GEN_W{1'b0}};
      decision_station_generation_reg <= reply_generation;
      decision_status_reg             <= reply_status;
      decision_reading_tag_reg        <= reply_reading_tag;
      decision_reading_flags_reg      <= reply_reading_flags;
      decision_reading_generation_reg <= reply_reading_generation;
      decision_reading_value_reg      <= reply_reading_value;
    end else if (decide) begin
      decision_tag_reg                <= queue_tag[head_reg];
      decision_t1_reg                 <= exchange ? queue_t1[head_reg] : {`SKD_TIME_W{1'b0}};
      decision_t2_reg                 <= queue_t2[head_reg];
      decision_t3_reg                 <= queue_t3[head_reg];
      decision_t4_reg                 <= exchange ? window_time : {`SKD_TIME_W{1'b0}};
      decision_generation_reg         <= exchange ? queue_generation[head_reg] : {`SKD_GEN_W{1'b0}};
      decision_station_generation_reg <= queue_station_generation[head_reg];
      decision_status_reg             <= queue_status[head_reg];
      decision_reading_tag_reg        <= queue_reading_tag[head_reg];
      decision_reading_flags_reg      <= queue_reading_flags[head_reg];
      decision_reading_generation_reg <= queue_reading_generation[head_reg];
      decision_reading_value_reg      <= queue_reading_value[head_reg];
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

  assign m_decision_valid = decision_valid_reg & ~rst;
  assign m_decision_exchange = decision_exchange_reg;
  assign m_decision_tag = decision_tag_reg;
  assign m_decision_t1 = decision_t1_reg;
  assign m_decision_t2 = decision_t2_reg;
  assign m_decision_t3 = decision_t3_reg;
  assign m_decision_t4 = decision_t4_reg;
  assign m_decision_generation = decision_generation_reg;
  assign m_decision_station_generation = decision_station_generation_reg;
  assign m_decision_station_status = decision_status_reg;
  assign m_decision_reading_tag = decision_reading_tag_reg;
  assign m_decision_reading_flags = decision_reading_flags_reg;
  assign m_decision_reading_generation = decision_reading_generation_reg;
  assign m_decision_reading_value = decision_reading_value_reg;

endmodule
