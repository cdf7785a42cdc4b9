// Formal harness of the reorder buffer: release order, nothing lost or doubled.
`ifdef PROGRESS
`define invariant(expression) assume (expression)
`else
`define invariant(expression) assert (expression)
`endif

module skd_tsc_reorder_formal (
    input logic       clk,
    input logic       s_valid,
    input logic [5:0] s_key,
    input logic       s_watch,
    input logic       s_gate,
    input logic [5:0] watermark,
    input logic       gate_active,
    input logic [5:0] gate_end_key
);

  localparam DEPTH = 4;
  localparam KEY_W = 6;
  localparam LEAD = 8;  // arrivals lie within this of the watermark
  localparam STEP = 2;  // largest watermark step per cycle
  localparam GATE = 4;  // a gated record lies this close to the gate end
  localparam RELEASE_BOUND = DEPTH + 1;
  localparam GEN_W = 2;
  localparam ORDER_W = GEN_W + KEY_W;
  localparam CELL_W = ORDER_W + 1 + 3;

  // Reset is taken in the first cycle only, and reset in traffic is left to
  // simulation. The arrival contract below applies to the record one cycle
  // after the inputs carried it.
  logic       first;
  logic       second;
  logic       rst;
  logic       arrive_valid;
  logic [5:0] arrive_key;
  logic       arrive_watch;
  logic       arrive_gate;
  logic [5:0] watermark_before;
  logic [5:0] gate_end_before;
  logic       gate_before;

  skd_tsc_reorder_env_formal #(
      .KEY_W(KEY_W)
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

  logic       m_valid;
  logic [7:0] m_key;
  logic       m_payload;
  logic       m_sample;
  logic       m_collide;
  logic       decision_valid;
  logic [1:0] decision_kind;
  logic [2:0] level;
  logic       overflow;
  logic       stray;

  skd_tsc_reorder #(
      .DEPTH    (DEPTH),
      .GEN_W    (GEN_W),
      .KEY_W    (KEY_W),
      .PAYLOAD_W(1)
  ) u_reorder (
      .clk           (clk),
      .rst           (rst),
      .s_valid       (s_valid),
      .s_key         ({2'b00, s_key}),
      .s_payload     (s_watch),
      .s_gate        (s_gate),
      .watermark     ({2'b00, watermark}),
      .gate_active   (gate_active),
      .gate_end_key  ({2'b00, gate_end_key}),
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

  // ENVIRONMENT
  logic [5:0] lead;
  logic [5:0] step;
  logic [5:0] gate_lead;
  assign gate_lead = gate_end_key - arrive_key;
  // Arrivals are placed against the watermark of the cycle before.
  assign lead = arrive_key - watermark_before;
  assign step = watermark - watermark_before;

  // WATCHED RECORD (the one arrival with the payload bit set)
  logic       watch_in;
  logic       watch_out;
  logic [5:0] watch_key;
  logic [3:0] watch_due;
  logic       watch_arrive;
  logic       watch_pop;
  logic [2:0] watch_cells;
  logic       last_seen;
  logic [5:0] last_key;
  logic [2:0] since_last;

  assign watch_arrive = !rst && arrive_valid && arrive_watch;
  assign watch_pop = !rst && u_reorder.pop && u_reorder.cells[ORDER_W];

  always_comb begin
    watch_cells = 3'd0;
    for (int i = 0; i < DEPTH; i++) begin
      if (u_reorder.valid_reg[i] && u_reorder.cells[i*CELL_W+ORDER_W]) begin
        watch_cells = watch_cells + 3'd1;
      end
    end
  end

  function automatic logic at_or_before(logic [5:0] a, logic [5:0] b);
    logic [5:0] difference;
    difference = b - a;
    return !difference[5];
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      watch_in   <= 1'b0;
      watch_out  <= 1'b0;
      watch_due  <= 4'd0;
      last_seen  <= 1'b0;
      since_last <= 3'd0;
    end else begin
      if (!m_valid && since_last != 3'd7) since_last <= since_last + 3'd1;
      if (watch_arrive) begin
        watch_in  <= 1'b1;
        watch_key <= arrive_key;
      end
      if (watch_pop) watch_out <= 1'b1;
      if (watch_in && !watch_out && at_or_before(watch_key, watermark) && watch_due != 4'hF)
        watch_due <= watch_due + 4'd1;
      if (m_valid) begin
        last_seen  <= 1'b1;
        last_key   <= m_key[KEY_W-1:0];
        since_last <= 3'd0;
      end
    end
  end

  // INDUCTION INVARIANTS
  // These make the properties below inductive at a small depth. The safety
  // task proves them, and the progress task assumes them.
  logic [DEPTH-1:0] cell_valid;
  logic [5:0] cell_key[DEPTH];
  logic [1:0] cell_gen[DEPTH];
  logic [DEPTH-1:0] cell_watch;
  logic [DEPTH-1:0] cell_gate;
  logic [2:0] held;
  logic [2:0] gated;
  logic [5:0] head_key;
  logic [1:0] watch_index;
  logic head_due;

  always_comb begin
    held  = 3'd0;
    gated = 3'd0;
    for (int i = 0; i < DEPTH; i++) begin
      cell_valid[i] = u_reorder.valid_reg[i];
      cell_key[i]   = u_reorder.cells[i*CELL_W+:KEY_W];
      cell_gen[i]   = u_reorder.cells[i*CELL_W+KEY_W+:GEN_W];
      cell_watch[i] = u_reorder.cells[i*CELL_W+ORDER_W];
      cell_gate[i]  = u_reorder.cells[i*CELL_W+ORDER_W+1];
      held          = held + 3'(cell_valid[i]);
      gated         = gated + 3'(cell_valid[i] && cell_gate[i]);
    end
    watch_index = 2'd0;
    for (int i = 0; i < DEPTH; i++) begin
      if (cell_valid[i] && cell_watch[i]) watch_index = 2'(i);
    end
  end
  assign head_key = cell_key[0];
  assign head_due = cell_valid[0] && at_or_before(head_key, watermark_before);

  // Every key held lies in [watermark - SPAN_BACK, watermark + LEAD), a
  // window of half the key range, in which the modular compare is exact.
  localparam SPAN_BACK = 12;

  function automatic logic in_window(logic [5:0] key, logic [5:0] mark);
    logic [5:0] offset;
    offset = key - mark + 6'(SPAN_BACK);
    return offset < 6'(SPAN_BACK + LEAD);
  endfunction

  always_comb begin
    if (!first) begin
      `invariant((u_reorder.valid_reg & (u_reorder.valid_reg + 1'b1)) == '0);
      `invariant(level == held);
      `invariant(u_reorder.tag_count_reg == gated);
      `invariant(watch_in || !watch_out);
      `invariant(u_reorder.head_due_reg == head_due);
      `invariant(u_reorder.in_valid_reg == arrive_valid);
      `invariant(u_reorder.in_key_reg == {2'b00, arrive_key});
      `invariant(u_reorder.in_payload_reg == arrive_watch);
      `invariant(u_reorder.in_gate_reg == arrive_gate);
      if (gated != 3'd0) `invariant(gate_before && !u_reorder.done_reg);
      if (gate_before && !u_reorder.done_reg && !second)
        `invariant(at_or_before(watermark_before, gate_end_before));
    end
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_cell
    always_comb begin
      // the thermometer formed a cycle ahead
      if (!first)
        `invariant(u_reorder.ahead_reg[i] == (cell_valid[i] && at_or_before(
                   cell_key[i], arrive_key)));
      if (!first && cell_valid[i]) begin
        `invariant(cell_gen[i] == 2'd0);
        `invariant(in_window(cell_key[i], watermark_before));
        if (i + 1 < DEPTH && cell_valid[i+1]) `invariant(at_or_before(cell_key[i], cell_key[i+1]));
        if (cell_gate[i]) `invariant(6'(gate_end_before - cell_key[i]) < GATE);
        if (cell_watch[i]) `invariant(watch_in && !watch_out && cell_key[i] == watch_key);
        if (m_valid) `invariant(at_or_before(m_key[KEY_W-1:0], cell_key[i]));
        if (last_seen && since_last != 3'd7 && at_or_before(cell_key[i], watermark_before))
          `invariant(at_or_before(last_key, cell_key[i]));
      end
    end
  end

  always_comb begin
    if (!first) begin
      // A released key lags the watermark by at most SPAN_BACK + STEP, and
      // the lag then grows by at most STEP a cycle.
      if (m_valid) `invariant(6'(watermark_before - m_key[KEY_W-1:0]) <= 6'(SPAN_BACK + STEP));
      if (last_seen && since_last != 3'd7)
        `invariant(
            6'(watermark_before - last_key) <= 6'(SPAN_BACK + 2 * STEP) + 6'(STEP) * since_last);
    end
  end

  always_comb begin
    if (!rst) begin
      if (arrive_valid) assume (lead < LEAD);
      // The gate stays open with its end held until its decision, and a
      // record tagged in it lies at or before its end.
      if (!first && gate_before && gate_active) assume (gate_end_key == gate_end_before);
      if (!first && gate_before && !u_reorder.done_reg) assume (gate_active);
      if (arrive_valid && arrive_gate) assume (gate_lead < GATE);
      if (!first) assume (step <= STEP);
      assume (!(arrive_valid && level == DEPTH));
      assume (!(watch_arrive && watch_in));
`ifdef PROGRESS
      assume (!gate_active);
`endif

      // Release order. Keys are compared modulo 2^6, so the check covers
      // releases less than 7 cycles apart, in which the watermark moves by
      // at most 14. A later release follows from the watermark alone.
      if (m_valid && last_seen && since_last != 3'd7) `invariant(at_or_before(last_key, m_key));
      `invariant(!overflow);
      // nothing lost, nothing doubled, key kept
      if (watch_in && !watch_out) `invariant(watch_cells == 3'd1);
      else `invariant(watch_cells == 3'd0);
      if (watch_pop) `invariant(watch_in && !watch_out);
      if (watch_pop) `invariant(u_reorder.cells[KEY_W-1:0] == watch_key);
`ifdef PROGRESS
      // released within a bound once the watermark has passed it
      assert (watch_due <= RELEASE_BOUND);

      // Once due, the watched record moves one cell down in every cycle.
      if (!first && !watch_in) assert (watch_due == 4'd0);
      if (!first && watch_in && !watch_out && watch_due != 4'd0) begin
        assert (at_or_before(watch_key, watermark_before));
        assert (watch_due + 4'(watch_index) <= 4'(DEPTH));
      end
`endif
    end
  end

endmodule
