// Formal harness of the reorder buffer with two step generations meeting.
module skd_tsc_reorder_generation_formal (
    input logic       clk,
    input logic       s_valid,
    input logic [7:0] s_key,
    input logic       s_watch,
    input logic       s_gate,
    input logic [7:0] watermark,
    input logic       gate_active,
    input logic [7:0] gate_end_key,
    input logic [5:0] base_choice
);

  localparam DEPTH = 4;
  localparam KEY_W = 6;
  localparam GEN_W = 2;
  localparam LEAD = 8;  // arrivals lie within this of the watermark or the base
  localparam STEP = 2;  // largest watermark step per cycle within a generation
  localparam GATE = 4;  // a gated record lies this close to the gate end
  localparam ORDER_W = GEN_W + KEY_W;
  localparam CELL_W = ORDER_W + 1 + 3;

  // Reset is taken in the first cycle only, and reset in traffic is left to
  // simulation. The arrival contract below applies to the record one cycle
  // after the inputs carried it.
  logic               first;
  logic               second;
  logic               rst;
  logic               arrive_valid;
  logic [ORDER_W-1:0] arrive_key;
  logic               arrive_watch;
  logic               arrive_gate;
  logic [ORDER_W-1:0] watermark_before;
  logic [ORDER_W-1:0] gate_end_before;
  logic               gate_before;

  skd_tsc_reorder_env_formal #(
      .KEY_W(ORDER_W)
  ) u_env (
      .clk             (clk),
      .rst_in          (1'b0),
      .s_valid         (s_valid),
      .s_key           (s_key),
      .s_payload       (s_watch),
      .s_gate          (s_gate),
      .watermark       (watermark),
      .gate_active     (gate_active),
      .gate_end_key    (gate_end_key),
      .first           (first),
      .second          (second),
      .rst             (rst),
      .arrive_valid    (arrive_valid),
      .arrive_key      (arrive_key),
      .arrive_payload  (arrive_watch),
      .arrive_gate     (arrive_gate),
      .watermark_before(watermark_before),
      .gate_end_before (gate_end_before),
      .gate_before     (gate_before)
  );

  logic               m_valid;
  logic [ORDER_W-1:0] m_key;
  logic               m_payload;
  logic               m_sample;
  logic               m_collide;
  logic               decision_valid;
  logic [        1:0] decision_kind;
  logic [        2:0] level;
  logic               overflow;
  logic               stray;

  skd_tsc_reorder #(
      .DEPTH    (DEPTH),
      .GEN_W    (GEN_W),
      .KEY_W    (KEY_W),
      .PAYLOAD_W(1)
  ) u_reorder (
      .clk           (clk),
      .rst           (rst),
      .s_valid       (s_valid),
      .s_key         (s_key),
      .s_payload     (s_watch),
      .s_gate        (s_gate),
      .watermark     (watermark),
      .gate_active   (gate_active),
      .gate_end_key  (gate_end_key),
      .m_valid       (m_valid),
      .m_key         (m_key),
      .m_payload     (m_payload),
      .m_sample      (m_sample),
      .m_collide     (m_collide),
      .decision_valid(decision_valid),
      .decision_kind (decision_kind),
      .level         (level),
      .overflow      (overflow),
      .stray         (stray)
  );

  // ORDER OF {GENERATION, KEY}
  function automatic logic [GEN_W-1:0] gen_of(logic [ORDER_W-1:0] value);
    return value[KEY_W+:GEN_W];
  endfunction

  function automatic logic [KEY_W-1:0] key_of(logic [ORDER_W-1:0] value);
    return value[KEY_W-1:0];
  endfunction

  function automatic logic key_at_or_before(logic [KEY_W-1:0] a, logic [KEY_W-1:0] b);
    logic [KEY_W-1:0] difference;
    difference = b - a;
    return !difference[KEY_W-1];
  endfunction

  // A generation one ahead comes after every key of the older one. Two
  // generations further apart never meet, and compare as neither.
  function automatic logic at_or_before(logic [ORDER_W-1:0] a, logic [ORDER_W-1:0] b);
    logic [GEN_W-1:0] ahead;
    ahead = gen_of(b) - gen_of(a);
    if (ahead == 2'd0) return key_at_or_before(key_of(a), key_of(b));
    return ahead == 2'd1;
  endfunction

  // ENVIRONMENT
  // Records of the next generation can arrive while the watermark is still
  // in the older one. They lie within LEAD of a base key, chosen freely for
  // each generation, and the watermark enters the new generation at or
  // before that base.
  logic [KEY_W-1:0] base;
  logic [KEY_W-1:0] old_mark;  // last watermark key of the older generation
  logic [GEN_W-1:0] mark_gen;
  logic [GEN_W-1:0] arrival_gen;
  logic [GEN_W-1:0] watermark_gen_step;
  logic             generation_changes;

  assign mark_gen = gen_of(watermark_before);
  assign arrival_gen = gen_of(arrive_key) - mark_gen;
  assign watermark_gen_step = gen_of(watermark) - mark_gen;
  assign generation_changes = !first && watermark_gen_step == 2'd1;

  always_ff @(posedge clk) begin
    if (first || generation_changes) begin
      base     <= base_choice;
      old_mark <= key_of(watermark_before);
    end
  end

  // CELLS
  logic [ORDER_W-1:0] cell_order                                                       [DEPTH];

  logic [  DEPTH-1:0] cell_valid;
  logic [  DEPTH-1:0] cell_watch;
  logic [  DEPTH-1:0] cell_gate;
  logic [        2:0] held;
  logic [        2:0] gated;
  logic [        2:0] watch_cells;
  logic               older_held;  // a record of the generation before the watermark's
  logic               newer_held;  // a record of the generation after the watermark's
  logic [ORDER_W-1:0] head;
  logic               head_due;

  always_comb begin
    held        = 3'd0;
    gated       = 3'd0;
    watch_cells = 3'd0;
    older_held  = 1'b0;
    newer_held  = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      cell_valid[i] = u_reorder.valid_reg[i];
      cell_order[i] = u_reorder.cells[i*CELL_W+:ORDER_W];
      cell_watch[i] = u_reorder.cells[i*CELL_W+ORDER_W];
      cell_gate[i]  = u_reorder.cells[i*CELL_W+ORDER_W+1];
      held          = held + 3'(cell_valid[i]);
      gated         = gated + 3'(cell_valid[i] && cell_gate[i]);
      watch_cells   = watch_cells + 3'(cell_valid[i] && cell_watch[i]);
      older_held    = older_held || (cell_valid[i] && gen_of(cell_order[i]) == mark_gen - 2'd1);
      newer_held    = newer_held || (cell_valid[i] && gen_of(cell_order[i]) == mark_gen + 2'd1);
    end
  end
  assign head = cell_order[0];
  assign head_due = cell_valid[0] && at_or_before(head, watermark_before);

  // WATCHED RECORD (the one arrival with the payload bit set)
  logic               watch_in;
  logic               watch_out;
  logic [ORDER_W-1:0] watch_key;
  logic               watch_arrive;
  logic               watch_pop;
  logic               other_pop;

  assign watch_arrive = !rst && arrive_valid && arrive_watch;
  assign watch_pop = !rst && u_reorder.pop && u_reorder.cells[ORDER_W];
  assign other_pop = !rst && u_reorder.pop && !u_reorder.cells[ORDER_W];

  always_ff @(posedge clk) begin
    if (rst) begin
      watch_in  <= 1'b0;
      watch_out <= 1'b0;
    end else begin
      if (watch_arrive) begin
        watch_in  <= 1'b1;
        watch_key <= arrive_key;
      end
      if (watch_pop) watch_out <= 1'b1;
    end
  end

  // INDUCTION INVARIANTS
  // Keys of the watermark's generation lie in [watermark - SPAN_BACK,
  // watermark + 2 LEAD), keys of the older generation in the same window
  // around its last watermark, and keys of the next one within LEAD of its
  // base.
  localparam SPAN_BACK = 12;

  function automatic logic in_window(logic [KEY_W-1:0] key, logic [KEY_W-1:0] mark);
    return 6'(key - mark + 6'(SPAN_BACK)) < 6'(SPAN_BACK + 2 * LEAD);
  endfunction

  always_comb begin
    if (!first) begin
      assert ((u_reorder.valid_reg & (u_reorder.valid_reg + 1'b1)) == '0);
      assert (level == held);
      assert (u_reorder.tag_count_reg == gated);
      assert (watch_in || !watch_out);
      assert (u_reorder.head_due_reg == head_due);
      assert (u_reorder.in_valid_reg == arrive_valid);
      assert (u_reorder.in_key_reg == arrive_key);
      assert (u_reorder.in_payload_reg == arrive_watch);
      assert (u_reorder.in_gate_reg == arrive_gate);
      assert (!(older_held && newer_held));
      if (gated != 3'd0) assert (gate_before && !u_reorder.done_reg);
      if (gate_before && !u_reorder.done_reg && !second)
        assert (at_or_before(watermark_before, gate_end_before));
    end
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_cell
    logic [GEN_W-1:0] cell_gen_step;
    assign cell_gen_step = gen_of(cell_order[i]) - mark_gen;

    always_comb begin
      // the thermometer formed a cycle ahead
      if (!first)
        assert (u_reorder.ahead_reg[i] == (cell_valid[i] && at_or_before(
            cell_order[i], arrive_key
        )));
      if (!first && cell_valid[i]) begin
        assert (cell_gen_step != 2'd2);
        if (cell_gen_step == 2'd0)
          assert (in_window(key_of(cell_order[i]), key_of(watermark_before)));
        if (cell_gen_step == 2'd1) assert (6'(key_of(cell_order[i]) - base) < LEAD);
        if (cell_gen_step == 2'd3) assert (in_window(key_of(cell_order[i]), old_mark));
        if (i + 1 < DEPTH && cell_valid[i+1]) assert (at_or_before(cell_order[i], cell_order[i+1]));
        if (cell_gate[i]) begin
          assert (gen_of(cell_order[i]) == gen_of(gate_end_before));
          assert (6'(key_of(gate_end_before) - key_of(cell_order[i])) < GATE);
        end
        if (cell_watch[i]) assert (watch_in && !watch_out && cell_order[i] == watch_key);
      end
    end
  end

  always_comb begin
    if (!rst) begin
      // Arrivals are placed against the watermark of the cycle before, in
      // its generation or the next one.
      if (arrive_valid) begin
        assume (arrival_gen == 2'd0 || arrival_gen == 2'd1);
        if (arrival_gen == 2'd0) assume (6'(key_of(arrive_key) - key_of(watermark_before)) < LEAD);
        if (arrival_gen == 2'd1) assume (6'(key_of(arrive_key) - base) < LEAD);
      end

      // The watermark moves forward by at most STEP in its generation, or
      // enters the next one at or before its base.
      if (!first) begin
        assume (watermark_gen_step == 2'd0 || watermark_gen_step == 2'd1);
        if (watermark_gen_step == 2'd0)
          assume (6'(key_of(watermark) - key_of(watermark_before)) <= STEP);
        if (watermark_gen_step == 2'd1) assume (6'(base - key_of(watermark)) < LEAD);
      end

      // At most two generations meet: neither the watermark nor an arrival
      // moves a generation ahead while a record two generations behind
      // would remain.
      if (older_held) assume (!generation_changes);
      if (older_held && arrive_valid) assume (arrival_gen == 2'd0);

      // The gate end takes the generation in force when the gate opens, and
      // it holds, and the gate stays open, until the decision. A record
      // tagged in it lies in its generation at most GATE before its end.
      if (!first && gate_active && (!gate_before || second)) begin
        assume (gen_of(gate_end_key) == mark_gen || gen_of(gate_end_key) == mark_gen + 2'd1);
      end
      if (!first && gate_before && gate_active) assume (gate_end_key == gate_end_before);
      if (!first && gate_before && !u_reorder.done_reg) assume (gate_active);
      if (arrive_valid && arrive_gate) begin
        assume (gen_of(arrive_key) == gen_of(gate_end_key));
        assume (6'(key_of(gate_end_key) - key_of(arrive_key)) < GATE);
      end

      assume (!(arrive_valid && level == DEPTH));
      assume (!(watch_arrive && watch_in));

      // While the watched record is held, every record that leaves is at or
      // before it, so a newer generation never leaves ahead of an older one.
      if (other_pop && watch_in && !watch_out) assert (at_or_before(head, watch_key));
      assert (!overflow);
      // nothing lost, nothing doubled, generation and key kept
      if (watch_in && !watch_out)
        assert (watch_cells == 3'd1);
        else assert (watch_cells == 3'd0);
      if (watch_pop) assert (watch_in && !watch_out);
      if (watch_pop) assert (head == watch_key);

`ifdef COVER
      // two generations held, the watched record of the older one leaving
      // ahead of a record of the newer one, and a gate in the newer one
      cover (older_held || newer_held);
      cover (watch_pop && gen_of(cell_order[1]) == gen_of(watch_key) + 2'd1 && cell_valid[1]);
      cover (gated != 3'd0 && gen_of(gate_end_before) == mark_gen + 2'd1);
`endif
    end
  end

endmodule
