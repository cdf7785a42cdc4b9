// Bound checker for skd_tsc_reorder: sorted cells, order and no loss.
module skd_tsc_reorder_checker #(
    parameter DEPTH = 8,
    parameter GEN_W = 2,
    parameter KEY_W = 32,
    parameter CELL_W = 40,
    parameter LEVEL_W = 4,
    parameter GATE_BIT = 39
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    s_valid,
    input logic [ GEN_W+KEY_W-1:0] s_key,
    input logic [ GEN_W+KEY_W-1:0] watermark,
    input logic [       DEPTH-1:0] valid_reg,
    input logic [DEPTH*CELL_W-1:0] cells,
    input logic [     LEVEL_W-1:0] level_reg,
    input logic [     LEVEL_W-1:0] tag_count_reg,
    input logic                    pop,
    input logic                    forced_pop,
    input logic                    head_gate,
    input logic                    decide,
    input logic                    done_reg,
    input logic                    gate_active,
    input logic                    m_valid,
    input logic [ GEN_W+KEY_W-1:0] m_key,
    input logic                    m_sample,
    input logic                    head_due_reg,
    input logic [       DEPTH-1:0] ahead_reg
);

  localparam ORDER_W = GEN_W + KEY_W;

  // The keys held lie within a quarter of the key range of the watermark,
  // so the modular compare is exact.
  localparam logic [KEY_W-1:0] SPAN = 1 << (KEY_W - 2);

  // A generation one step ahead modulo 2^GEN_W comes after every key of the
  // older one.
  function automatic logic at_or_before(logic [ORDER_W-1:0] a, logic [ORDER_W-1:0] b);
    logic [KEY_W-1:0] difference;
    logic [GEN_W-1:0] gen_ahead;
    difference = b[KEY_W-1:0] - a[KEY_W-1:0];
    gen_ahead  = b[KEY_W+:GEN_W] - a[KEY_W+:GEN_W];
    return gen_ahead == '0 ? !difference[KEY_W-1] : !gen_ahead[GEN_W-1];
  endfunction

  logic [DEPTH-1:0] sorted_pair;
  int               gated;
  always_comb begin
    gated = 0;
    for (int i = 0; i < DEPTH; i++) begin
      if (valid_reg[i] && cells[i*CELL_W+GATE_BIT]) gated++;
      if (i + 1 < DEPTH) begin
        sorted_pair[i] = !valid_reg[i+1] ||
            at_or_before(cells[i*CELL_W+:ORDER_W], cells[(i+1)*CELL_W+:ORDER_W]);
      end else begin
        sorted_pair[i] = 1'b1;
      end
    end
  end

  // Count and key sum of the records held: a record lost or doubled inside
  // the buffer changes one of them.
  int                 held;
  logic [ORDER_W-1:0] key_sum;
  logic [ORDER_W-1:0] cell_sum;
  always_ff @(posedge clk) begin
    if (rst) begin
      held    <= 0;
      key_sum <= '0;
    end else begin
      held    <= held + int'(s_valid) - int'(pop);
      key_sum <= key_sum + (s_valid ? s_key : '0) - (pop ? cells[ORDER_W-1:0] : '0);
    end
  end
  always_comb begin
    cell_sum = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (valid_reg[i]) cell_sum = cell_sum + cells[i*CELL_W+:ORDER_W];
    end
  end

  // Two releases compare only while the watermark has moved less than the
  // span between them. It moves by at most one period of time of day a
  // cycle within a generation, so releases more than RECENT_CYCLES apart
  // (about 8.5 us) are not compared.
  localparam int RECENT_CYCLES = 4096;
  logic [ORDER_W-1:0] last_key;
  logic               last_seen;
  logic               last_forced;
  int                 since_last;
  always_ff @(posedge clk) begin
    if (rst) begin
      last_seen   <= 1'b0;
      last_forced <= 1'b0;
      since_last  <= 0;
    end else begin
      last_forced <= forced_pop;
      if (m_valid) begin
        last_key   <= m_key;
        last_seen  <= 1'b1;
        since_last <= 0;
      end else if (since_last < RECENT_CYCLES) begin
        since_last <= since_last + 1;
      end
    end
  end

  // Arrivals are placed against the watermark of the cycle before.
  logic [ORDER_W-1:0] watermark_before;
  logic               watermark_known;
  logic [  KEY_W-1:0] arrival_lead;
  always_ff @(posedge clk) begin
    watermark_before <= watermark;
    watermark_known  <= !rst;
  end
  assign arrival_lead = s_key[KEY_W-1:0] - watermark_before[KEY_W-1:0];

  // BUFFER SHAPE
  a_cells_sorted :
  assert property (@(posedge clk) disable iff (rst) &sorted_pair);
  a_cells_contiguous :
  assert property (@(posedge clk) disable iff (rst) (valid_reg & (valid_reg + 1'b1)) == '0);
  a_level_counts_cells :
  assert property (@(posedge clk) disable iff (rst) level_reg == $countones(valid_reg));
  a_nothing_lost :
  assert property (@(posedge clk) disable iff (rst) held == $countones(valid_reg));
  a_keys_kept :
  assert property (@(posedge clk) disable iff (rst) key_sum == cell_sum);
  a_tag_count :
  assert property (@(posedge clk) disable iff (rst) tag_count_reg == gated);

  // INSERT POSITION
  // The thermometer formed a cycle ahead equals a compare of the record now
  // inserted with the cells as they are now.
  logic [DEPTH-1:0] ahead_fresh;
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      ahead_fresh[i] = valid_reg[i] && at_or_before(cells[i*CELL_W+:ORDER_W], s_key);
    end
  end
  a_ahead_matches_compare :
  assert property (@(posedge clk) disable iff (rst) ahead_reg == ahead_fresh);

  // GENERATIONS
  // The head leaves ahead of every held record, and no held record is two
  // generations past the watermark.
  logic [DEPTH-1:0] head_first;
  logic [DEPTH-1:0] generation_near;
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      head_first[i] = !valid_reg[i] || at_or_before(cells[ORDER_W-1:0], cells[i*CELL_W+:ORDER_W]);
      generation_near[i] = !valid_reg[i] ||
          GEN_W'(cells[i*CELL_W+KEY_W+:GEN_W] - watermark_before[KEY_W+:GEN_W]) != GEN_W'(2);
    end
  end
  a_head_leaves_first :
  assert property (@(posedge clk) disable iff (rst) pop && !forced_pop |-> &head_first);

  // NEVER OVERFLOWS, NEVER LATE
  // A testbench that breaks the arrival contract on purpose (late records,
  // a full buffer) defines SKD_TSC_CONTRACT_ERRORS and checks the unit's own
  // status bits instead of these assertions.
`ifndef SKD_TSC_CONTRACT_ERRORS
  a_arrival_within_span :
  assert property (
      @(posedge clk) disable iff (rst)
      s_valid && watermark_known && s_key[KEY_W+:GEN_W] == watermark_before[KEY_W+:GEN_W]
      |-> arrival_lead < SPAN);
  a_two_generations :
  assert property (@(posedge clk) disable iff (rst) watermark_known |-> &generation_near);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) !forced_pop);
  a_release_order :
  assert property (
      @(posedge clk) disable iff (rst)
      m_valid && last_seen && !last_forced && since_last < RECENT_CYCLES |-> at_or_before(
      last_key, m_key
  ));
`endif

  // RELEASE
  a_arrival_at_or_after_watermark :
  assert property (@(posedge clk) disable iff (rst) s_valid && watermark_known |-> at_or_before(
      watermark_before, s_key
  ));
  a_release_due :
  assert property (@(posedge clk) disable iff (rst) pop && !forced_pop |-> at_or_before(
      cells[ORDER_W-1:0], watermark
  ));
  // The head's due flag is its compare with the previous watermark.
  a_head_due_tracks :
  assert property (
      @(posedge clk) disable iff (rst)
      watermark_known |->
      head_due_reg == (valid_reg[0] && at_or_before(
      cells[ORDER_W-1:0], watermark_before
  )));
  a_due_head_leaves :
  assert property (
      @(posedge clk) disable iff (rst) valid_reg[0] && head_due_reg && !head_gate |-> pop);
  a_gated_head_waits :
  assert property (@(posedge clk) disable iff (rst) pop && head_gate |-> forced_pop);
  a_one_decision_per_gate :
  assert property (@(posedge clk) disable iff (rst) decide |-> !done_reg && gate_active);
  a_sample_after_decision :
  assert property (@(posedge clk) disable iff (rst) m_valid && m_sample |-> $past(done_reg, 1));

endmodule
