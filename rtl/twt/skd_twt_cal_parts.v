// Calibration parts of one fiber port: arrival queue and the 16 slots by tag.
`include "skd_defines.vh"

module skd_twt_cal_parts (
    input wire        clk,
    input wire        rst,
    input wire        enable,
    input wire        sampling,  // ENABLE and CAL
    input wire [31:0] gnss_bias,

    // EXCHANGE PART
    input wire                   s_exchange_valid,
    input wire [ `SKD_TAG_W-1:0] s_exchange_tag,
    input wire [`SKD_DIFF_W-1:0] s_exchange_x,
    input wire [ `SKD_GEN_W-1:0] s_exchange_generation,
    input wire [ `SKD_GEN_W-1:0] s_exchange_station_generation,

    // STATION READING
    input wire                   s_station_valid,
    input wire [ `SKD_TAG_W-1:0] s_station_tag,
    input wire [`SKD_DIFF_W-1:0] s_station_value,
    input wire [ `SKD_GEN_W-1:0] s_station_generation,
    input wire                   s_station_usable,

    // OUR READING
    input wire                   s_reading_valid,
    input wire [ `SKD_TAG_W-1:0] s_reading_tag,
    input wire [`SKD_DIFF_W-1:0] s_reading_value,
    input wire [ `SKD_GEN_W-1:0] s_reading_generation,
    input wire                   s_reading_usable,

    // FORMED SAMPLES
    output wire                   m_sample_valid,
    input  wire                   m_sample_ready,
    output wire [`SKD_DIFF_W-1:0] m_sample_exchange,
    output wire [`SKD_DIFF_W-1:0] m_sample_station,
    output wire [`SKD_DIFF_W-1:0] m_sample_ours,
    output wire [           31:0] m_sample_bias,
    output reg                    sample_event,
    output wire                   part_overflow
);

  localparam TAG_W = `SKD_TAG_W;
  localparam GEN_W = `SKD_GEN_W;
  localparam DIFF_W = `SKD_DIFF_W;
  localparam [1:0] KIND_EXCHANGE = 2'd0;
  localparam [1:0] KIND_STATION = 2'd1;
  localparam [1:0] KIND_READING = 2'd2;
  localparam PART_W = 2 + TAG_W + DIFF_W + 2 * GEN_W + 1;
  localparam QUEUE_DEPTH = 8;
  localparam QUEUE_ADDR_W = 3;
  localparam SLOTS = 16;
  localparam REQUEST_W = 3 * DIFF_W + 32;
  localparam REQUEST_DEPTH = 4;
  localparam REQUEST_ADDR_W = 2;

  // ARRIVAL QUEUE
  // Up to three parts arrive in one cycle and enter in the order exchange,
  // station reading, our reading.
  wire [PART_W-1:0] arrival[0:2];
  wire [2:0] arriving = {s_reading_valid, s_station_valid, s_exchange_valid} & {3{enable}};

  assign arrival[0] = {
    KIND_EXCHANGE,
    s_exchange_tag,
    s_exchange_x,
    s_exchange_generation,
    s_exchange_station_generation,
    1'b1
  };
  assign arrival[1] = {
    KIND_STATION,
    s_station_tag,
    s_station_value,
    s_station_generation,
    {GEN_W{1'b0}},
    s_station_usable
  };
  assign arrival[2] = {
    KIND_READING,
    s_reading_tag,
    s_reading_value,
    s_reading_generation,
    {GEN_W{1'b0}},
    s_reading_usable
  };

  reg [PART_W-1:0] queue_reg[0:QUEUE_DEPTH-1];
  reg [QUEUE_ADDR_W-1:0] write_ptr_reg;
  reg [QUEUE_ADDR_W-1:0] read_ptr_reg;
  reg [QUEUE_ADDR_W:0] level_reg;

  reg [REQUEST_ADDR_W:0] request_level_reg;
  wire request_room;
  wire queue_pop = (level_reg != 0) & request_room;
  wire [1:0] arrive_count = {1'b0, arriving[0]} + {1'b0, arriving[1]} + {1'b0, arriving[2]};
  wire [QUEUE_ADDR_W+1:0] level_sum = {1'b0, level_reg} + {3'd0, arrive_count};

  assign part_overflow = (level_sum > QUEUE_DEPTH);

  wire [QUEUE_ADDR_W-1:0] place_0 = write_ptr_reg;
  wire [QUEUE_ADDR_W-1:0] place_1 = write_ptr_reg + {{(QUEUE_ADDR_W - 1) {1'b0}}, arriving[0]};
  wire [QUEUE_ADDR_W-1:0] place_2 = place_1 + {{(QUEUE_ADDR_W - 1) {1'b0}}, arriving[1]};

  always @(posedge clk) begin
    if (arriving[0]) begin
      queue_reg[place_0] <= arrival[0];
    end
    if (arriving[1]) begin
      queue_reg[place_1] <= arrival[1];
    end
    if (arriving[2]) begin
      queue_reg[place_2] <= arrival[2];
    end
  end

  // The next pointer leaves out the reset, which also empties the queue, so
  // that rst does not reach the head register below.
  wire head_advance = (level_reg != 0) & (request_level_reg != REQUEST_DEPTH);
  wire [QUEUE_ADDR_W-1:0] read_ptr_next =
      read_ptr_reg + {{(QUEUE_ADDR_W - 1) {1'b0}}, head_advance};

  always @(posedge clk) begin
    if (rst || !enable) begin
      write_ptr_reg <= {QUEUE_ADDR_W{1'b0}};
      read_ptr_reg <= {QUEUE_ADDR_W{1'b0}};
      level_reg <= {(QUEUE_ADDR_W + 1) {1'b0}};
    end else begin
      write_ptr_reg <= write_ptr_reg + {1'b0, arrive_count};
      read_ptr_reg <= read_ptr_next;
      level_reg <= level_sum[QUEUE_ADDR_W:0] - {{QUEUE_ADDR_W{1'b0}}, queue_pop};
    end
  end

  // HEAD PART
  // The head register holds the entry at the read pointer whenever the queue
  // is not empty, so the slot lookup below starts from a flop rather than
  // from the queue's read mux. It takes an arrival to that entry in the same
  // cycle, with the last of the three winning as in the queue. After a reset
  // or a disable the queue is empty for a cycle, which puts it right again.
  reg [PART_W-1:0] head_reg;
  reg [PART_W-1:0] head_next;

  always @(*) begin
    head_next = queue_reg[read_ptr_next];
    if (arriving[0] && place_0 == read_ptr_next) begin
      head_next = arrival[0];
    end
    if (arriving[1] && place_1 == read_ptr_next) begin
      head_next = arrival[1];
    end
    if (arriving[2] && place_2 == read_ptr_next) begin
      head_next = arrival[2];
    end
  end

  always @(posedge clk) begin
    head_reg <= head_next;
  end

  wire [1:0] head_kind;
  wire [TAG_W-1:0] head_tag;
  wire [DIFF_W-1:0] head_value;
  wire [GEN_W-1:0] head_generation;
  wire [GEN_W-1:0] head_station_generation;
  wire head_usable;

  assign {head_kind, head_tag, head_value, head_generation, head_station_generation, head_usable} =
      head_reg;

  // SLOTS
  reg [TAG_W-1:4] slot_tag_reg[0:SLOTS-1];  // the slot's index holds bits 3:0
  reg [SLOTS-1:0] closed_reg;
  reg [SLOTS-1:0] exchange_valid_reg;
  reg [SLOTS-1:0] station_valid_reg;
  reg [SLOTS-1:0] reading_valid_reg;
  reg [SLOTS-1:0] station_usable_reg;
  reg [SLOTS-1:0] reading_usable_reg;
  reg [DIFF_W-1:0] exchange_x_reg[0:SLOTS-1];
  reg [GEN_W-1:0] exchange_generation_reg[0:SLOTS-1];
  reg [GEN_W-1:0] exchange_station_generation_reg[0:SLOTS-1];
  reg [DIFF_W-1:0] station_value_reg[0:SLOTS-1];
  reg [GEN_W-1:0] station_generation_reg[0:SLOTS-1];
  reg [DIFF_W-1:0] reading_value_reg[0:SLOTS-1];
  reg [GEN_W-1:0] reading_generation_reg[0:SLOTS-1];

  wire [3:0] slot = head_tag[3:0];
  wire same_tag = (slot_tag_reg[slot] == head_tag[TAG_W-1:4]);
  wire ignore = same_tag & closed_reg[slot];
  wire is_exchange = (head_kind == KIND_EXCHANGE);
  wire is_station = (head_kind == KIND_STATION);
  wire is_reading = (head_kind == KIND_READING);

  // The slot as it stands after the head part.
  wire exchange_after = is_exchange | (same_tag & exchange_valid_reg[slot]);
  wire station_after = is_station | (same_tag & station_valid_reg[slot]);
  wire reading_after = is_reading | (same_tag & reading_valid_reg[slot]);
  wire [DIFF_W-1:0] x_after = is_exchange ? head_value : exchange_x_reg[slot];
  wire [GEN_W-1:0] x_generation_after = is_exchange ? head_generation : exchange_generation_reg[slot];
  wire [GEN_W-1:0] x_station_generation_after =
      is_exchange ? head_station_generation : exchange_station_generation_reg[slot];
  wire [DIFF_W-1:0] station_value_after = is_station ? head_value : station_value_reg[slot];
  wire [GEN_W-1:0] station_generation_after = is_station ? head_generation : station_generation_reg[slot];
  wire station_usable_after = is_station ? head_usable : station_usable_reg[slot];
  wire [DIFF_W-1:0] reading_value_after = is_reading ? head_value : reading_value_reg[slot];
  wire [GEN_W-1:0] reading_generation_after = is_reading ? head_generation : reading_generation_reg[slot];
  wire reading_usable_after = is_reading ? head_usable : reading_usable_reg[slot];

  wire complete = queue_pop & ~ignore & exchange_after & station_after & reading_after;
  wire form = complete & sampling & station_usable_after & reading_usable_after &
      (reading_generation_after == x_generation_after) &
      (station_generation_after == x_station_generation_after);

  always @(posedge clk) begin
    if (rst || !enable) begin
      closed_reg <= {SLOTS{1'b0}};
      exchange_valid_reg <= {SLOTS{1'b0}};
      station_valid_reg <= {SLOTS{1'b0}};
      reading_valid_reg <= {SLOTS{1'b0}};
    end else if (queue_pop && !ignore) begin
      closed_reg[slot] <= complete;
      exchange_valid_reg[slot] <= exchange_after;
      station_valid_reg[slot] <= station_after;
      reading_valid_reg[slot] <= reading_after;
    end
  end

  always @(posedge clk) begin
    if (queue_pop && !ignore) begin
      slot_tag_reg[slot] <= head_tag[TAG_W-1:4];
      if (is_exchange) begin
        exchange_x_reg[slot] <= head_value;
        exchange_generation_reg[slot] <= head_generation;
        exchange_station_generation_reg[slot] <= head_station_generation;
      end
      if (is_station) begin
        station_value_reg[slot] <= head_value;
        station_generation_reg[slot] <= head_generation;
        station_usable_reg[slot] <= head_usable;
      end
      if (is_reading) begin
        reading_value_reg[slot] <= head_value;
        reading_generation_reg[slot] <= head_generation;
        reading_usable_reg[slot] <= head_usable;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      sample_event <= 1'b0;
    end else begin
      sample_event <= form;
    end
  end

  // FORMED SAMPLES
  // A part is taken only when a formed sample would find room. The queue is
  // emptied by a disable, so it is kept here rather than in the shared FIFO,
  // whose reset would then come from a register.
  reg [REQUEST_W-1:0] request_reg[0:REQUEST_DEPTH-1];
  reg [REQUEST_ADDR_W-1:0] request_write_reg;
  reg [REQUEST_ADDR_W-1:0] request_read_reg;

  wire request_pop = m_sample_valid & m_sample_ready;

  assign request_room = (request_level_reg != REQUEST_DEPTH) & ~rst;
  assign m_sample_valid = (request_level_reg != 0) & ~rst;
  assign {m_sample_exchange, m_sample_station, m_sample_ours, m_sample_bias} = request_reg[request_read_reg];

  always @(posedge clk) begin
    if (form) begin
      request_reg[request_write_reg] <= {
        x_after, station_value_after, reading_value_after, gnss_bias
      };
    end
  end

  always @(posedge clk) begin
    if (rst || !enable) begin
      request_write_reg <= {REQUEST_ADDR_W{1'b0}};
      request_read_reg  <= {REQUEST_ADDR_W{1'b0}};
      request_level_reg <= {(REQUEST_ADDR_W + 1) {1'b0}};
    end else begin
      if (form) begin
        request_write_reg <= request_write_reg + 1'b1;
      end
      if (request_pop) begin
        request_read_reg <= request_read_reg + 1'b1;
      end
      request_level_reg <= request_level_reg + {{REQUEST_ADDR_W{1'b0}}, form} -
          {{REQUEST_ADDR_W{1'b0}}, request_pop};
    end
  end

endmodule
