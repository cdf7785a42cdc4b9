// Systolic insertion buffer sorted on the key, with watermark release.
module skd_tsc_reorder #(
    parameter DEPTH     = 112,
    parameter GEN_W     = 2,
    parameter KEY_W     = 32,
    parameter PAYLOAD_W = 8
) (
    input wire clk,
    input wire rst,

    // ARRIVING RECORDS, keys {generation, key}, a cycle ahead of the insert
    input wire                   s_valid,
    input wire [GEN_W+KEY_W-1:0] s_key,
    input wire [  PAYLOAD_W-1:0] s_payload,
    input wire                   s_gate,

    input wire [GEN_W+KEY_W-1:0] watermark,

    // LOOPBACK GATE
    input wire                   gate_active,
    input wire [GEN_W+KEY_W-1:0] gate_end_key,

    // RELEASED RECORDS
    output wire                   m_valid,
    output wire [GEN_W+KEY_W-1:0] m_key,
    output wire [  PAYLOAD_W-1:0] m_payload,
    output wire                   m_sample,
    output wire                   m_collide,

    // COLLIDE AND MISSING DECISIONS (a SAMPLE leaves with its record)
    output wire       decision_valid,
    output wire [1:0] decision_kind,

    // HEAD CELL, for the delivery bound
    output wire                   head_valid,
    output wire [GEN_W+KEY_W-1:0] head_key,

    // STATUS
    output wire [$clog2(DEPTH+1)-1:0] level,
    output wire                       overflow,
    output wire                       stray
);

  localparam LEVEL_W = $clog2(DEPTH + 1);
  localparam ORDER_W = GEN_W + KEY_W;
  localparam KIND_SAMPLE = 2'd0;
  localparam KIND_COLLIDE = 2'd1;
  localparam KIND_MISSING = 2'd2;

  // CELL WORD FIELDS
  localparam KEY_LSB = 0;
  localparam PAYLOAD_LSB = ORDER_W;
  localparam GATE_BIT = ORDER_W + PAYLOAD_W;
  localparam SAMPLE_BIT = GATE_BIT + 1;
  localparam COLLIDE_BIT = GATE_BIT + 2;
  localparam CELL_W = GATE_BIT + 3;

  reg  [       DEPTH-1:0] valid_reg;
  wire [DEPTH*CELL_W-1:0] cells;  // every cell, cell 0 at the bottom
  reg  [     LEVEL_W-1:0] level_reg;
  reg  [     LEVEL_W-1:0] tag_count_reg;
  reg                     done_reg;

  // Order of {generation, key}: a newer generation (one step ahead modulo
  // 2^GEN_W) comes after every key of the older one. Within a generation a
  // is at or before b while b - a lies in [0, 2^(KEY_W-1)).
  // The sign of b - a is built from two half-width compares instead of a
  // subtraction, because synthesis maps the subtraction to a ripple chain
  // that misses the clock ahead of the cell shift.
  localparam LOW_W = KEY_W / 2;
  localparam HIGH_W = KEY_W - 1 - LOW_W;

  function at_or_before;
    input [ORDER_W-1:0] a;
    input [ORDER_W-1:0] b;
    reg [GEN_W-1:0] gen_ahead;
    reg             low_borrow;
    reg             high_borrow;
    reg             high_equal;
    reg             sign;
    begin
      gen_ahead   = b[KEY_W+:GEN_W] - a[KEY_W+:GEN_W];
      low_borrow  = b[LOW_W-1:0] < a[LOW_W-1:0];
      high_borrow = b[LOW_W+:HIGH_W] < a[LOW_W+:HIGH_W];
      high_equal  = b[LOW_W+:HIGH_W] == a[LOW_W+:HIGH_W];
      sign        = a[KEY_W-1] ^ b[KEY_W-1] ^ (high_borrow | (high_equal & low_borrow));
      if (gen_ahead == {GEN_W{1'b0}}) begin
        at_or_before = ~sign;
      end else begin
        at_or_before = ~gen_ahead[GEN_W-1];
      end
    end
  endfunction

  // INPUT STAGE
  // A record waits here for one cycle while its key is compared with the
  // cells, so the insert starts from a registered thermometer. The watermark
  // and the gate inputs belong to the insert cycle.
  reg                 in_valid_reg;
  reg [  ORDER_W-1:0] in_key_reg;
  reg [PAYLOAD_W-1:0] in_payload_reg;
  reg                 in_gate_reg;

  always @(posedge clk) begin
    if (rst) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    in_key_reg     <= s_key;
    in_payload_reg <= s_payload;
    in_gate_reg    <= s_gate;
  end

  // INCOMING RECORD
  wire tag_in = in_valid_reg & in_gate_reg & gate_active & ~done_reg;
  wire [CELL_W-1:0] incoming = {2'b00, tag_in, in_payload_reg, in_key_reg};

  // RELEASE
  // The pop is decided a cycle ahead against the watermark of that cycle,
  // because a compare feeding the shift of every cell misses the clock. The
  // watermark never moves back, so a head due then is still due now.
  reg head_due_reg;
  wire [CELL_W-1:0] head = cells[0+:CELL_W];
  wire head_gate = head[GATE_BIT];
  wire full = (level_reg == DEPTH[LEVEL_W-1:0]);
  wire natural_pop = valid_reg[0] & head_due_reg & ~head_gate;
  wire forced_pop = full & in_valid_reg & ~natural_pop;
  wire pop = natural_pop | forced_pop;

  // DECISION
  // The gate is closed once the watermark lies strictly past its end, because
  // a later record can still carry a key equal to the watermark.
  wire decide = gate_active & ~done_reg & ~at_or_before(watermark, gate_end_key);
  wire [LEVEL_W-1:0] tag_count = tag_count_reg + {{(LEVEL_W - 1) {1'b0}}, tag_in} - {{(LEVEL_W - 1) {1'b0}}, pop & head_gate};
  wire one_tagged = (tag_count == 1);
  wire many_tagged = (tag_count > 1);

  // INSERT POSITION
  // Cells are sorted, so "at or before the incoming key" is a thermometer
  // code and each cell only looks at its neighbours. The thermometer of the
  // record in the input stage is registered: in the cycle before, its key is
  // compared with every cell and with the record then inserted, and each
  // compare follows its source through the selects of that cycle's update.
  reg [DEPTH-1:0] ahead_reg;
  wire [DEPTH-1:0] ahead_next;
  wire [DEPTH:0] ahead = {1'b0, ahead_reg};
  wire [DEPTH:0] look;
  wire look_incoming = at_or_before(in_key_reg, s_key);
  assign look[DEPTH] = 1'b0;

  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_compare
      assign look[i] = valid_reg[i] & at_or_before(cells[i*CELL_W+KEY_LSB+:ORDER_W], s_key);
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      ahead_reg <= {DEPTH{1'b0}};
    end else begin
      ahead_reg <= ahead_next;
    end
  end

  // DECISION FLAGS
  // The decision is applied to every cell and to the incoming record ahead of
  // the insert muxes, which keeps it off the path from the key compare.
  function [CELL_W-1:0] decided;
    input [CELL_W-1:0] word;
    input take;
    input one;
    input many;
    begin
      decided = word;
      if (take && word[GATE_BIT]) begin
        decided[GATE_BIT]    = 1'b0;
        decided[SAMPLE_BIT]  = one;
        decided[COLLIDE_BIT] = many;
      end
    end
  endfunction

  wire [DEPTH*CELL_W-1:0] settled;
  wire [      CELL_W-1:0] incoming_settled = decided(incoming, decide, one_tagged, many_tagged);

  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_settle
      assign settled[i*CELL_W+:CELL_W] = decided(
          cells[i*CELL_W+:CELL_W], decide, one_tagged, many_tagged
      );
    end
  endgenerate

  // CELL UPDATE
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_cell
      wire prev_ahead = (i == 0) ? 1'b1 : ahead[(i==0)?0 : i-1];
      wire [CELL_W-1:0] prev_cell = (i == 0) ? incoming_settled : settled[((i==0)?0 : i-1)*CELL_W+:CELL_W];
      wire prev_valid = (i == 0) ? 1'b1 : valid_reg[(i==0)?0 : i-1];
      wire [CELL_W-1:0] next_cell = (i == DEPTH - 1) ? incoming_settled : settled[((i==DEPTH-1)?i : i+1)*CELL_W+:CELL_W];
      wire next_valid = (i == DEPTH - 1) ? 1'b0 : valid_reg[(i==DEPTH-1)?i : i+1];
      wire first = (i == 0);
      reg [CELL_W-1:0] cell_reg;

      // One select per source, each a single gate from the compares, because
      // every select drives the whole cell word.
      wire take_next = pop & (~in_valid_reg | ahead[i+1]);
      wire take_incoming = in_valid_reg & (pop ? ~ahead[i+1] & (ahead[i] | first) : ~ahead[i] & prev_ahead);
      wire take_prev = ~pop & in_valid_reg & ~ahead[i] & ~prev_ahead;
      wire take_own = pop ? in_valid_reg & ~ahead[i+1] & ~ahead[i] & ~first : ~in_valid_reg | ahead[i];

      // the next record's compare, taken from the same source as the cell
      wire look_prev = (i == 0) ? look_incoming : look[(i==0)?0 : i-1];

      wire [CELL_W-1:0] cell_next = ({CELL_W{take_next}} & next_cell)
          | ({CELL_W{take_incoming}} & incoming_settled)
          | ({CELL_W{take_prev}} & prev_cell)
          | ({CELL_W{take_own}} & settled[i*CELL_W+:CELL_W]);
      wire valid_next = (take_next & next_valid) | take_incoming | (take_prev & prev_valid)
          | (take_own & valid_reg[i]);

      assign cells[i*CELL_W+:CELL_W] = cell_reg;
      assign ahead_next[i] = (take_next & look[i+1]) | (take_incoming & look_incoming)
          | (take_prev & look_prev) | (take_own & look[i]);

      always @(posedge clk) begin
        if (rst) begin
          valid_reg[i] <= 1'b0;
        end else begin
          valid_reg[i] <= valid_next;
        end
      end

      always @(posedge clk) begin
        cell_reg <= cell_next;
      end
    end
  endgenerate

  // NEXT HEAD DUE
  // The next head is cell 1 after a pop, the arriving record when it sorts
  // to the front, or the head itself.
  wire due_head = at_or_before(cells[KEY_LSB+:ORDER_W], watermark);
  wire due_second = at_or_before(cells[CELL_W+KEY_LSB+:ORDER_W], watermark);
  wire due_incoming = at_or_before(in_key_reg, watermark);
  wire incoming_first = in_valid_reg & (pop ? ~ahead[1] : ~ahead[0]);
  reg  head_due_next;

  always @(*) begin
    if (incoming_first) begin
      head_due_next = due_incoming;
    end else if (pop) begin
      head_due_next = due_second & valid_reg[1];
    end else begin
      head_due_next = due_head & valid_reg[0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      head_due_reg <= 1'b0;
    end else begin
      head_due_reg <= head_due_next;
    end
  end

  // COUNTS AND DECISION STATE
  always @(posedge clk) begin
    if (rst) begin
      level_reg     <= {LEVEL_W{1'b0}};
      tag_count_reg <= {LEVEL_W{1'b0}};
      done_reg      <= 1'b0;
    end else begin
      level_reg     <= level_reg + in_valid_reg - pop;
      tag_count_reg <= decide ? {LEVEL_W{1'b0}} : tag_count;
      if (decide) begin
        done_reg <= 1'b1;
      end else if (!gate_active) begin
        done_reg <= 1'b0;
      end
    end
  end

  // OUTPUT STAGE
  reg              out_valid_reg;
  reg [CELL_W-1:0] out_cell_reg;
  reg              decision_valid_reg;
  reg [       1:0] decision_kind_reg;
  reg              overflow_reg;
  reg              stray_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg      <= 1'b0;
      decision_valid_reg <= 1'b0;
      decision_kind_reg  <= KIND_MISSING;
      overflow_reg       <= 1'b0;
      stray_reg          <= 1'b0;
    end else begin
      out_valid_reg      <= pop;
      decision_valid_reg <= decide & ~one_tagged;
      decision_kind_reg  <= many_tagged ? KIND_COLLIDE : (one_tagged ? KIND_SAMPLE : KIND_MISSING);
      overflow_reg       <= forced_pop;
      stray_reg          <= in_valid_reg & in_gate_reg & ~tag_in;
    end
  end

  always @(posedge clk) begin
    out_cell_reg <= head;
  end

  assign m_valid        = out_valid_reg;
  assign m_key          = out_cell_reg[KEY_LSB+:ORDER_W];
  assign m_payload      = out_cell_reg[PAYLOAD_LSB+:PAYLOAD_W];
  assign m_sample       = out_cell_reg[SAMPLE_BIT];
  assign m_collide      = out_cell_reg[COLLIDE_BIT];
  assign decision_valid = decision_valid_reg;
  assign decision_kind  = decision_kind_reg;
  assign head_valid     = valid_reg[0];
  assign head_key       = head[KEY_LSB+:ORDER_W];
  assign level          = level_reg;
  assign overflow       = overflow_reg;
  assign stray          = stray_reg;

endmodule
