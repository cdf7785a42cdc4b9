// Formal harness of the reorder buffer's payload slots: each slot held once.
module skd_tsc_slots_formal (
    input logic       clk,
    input logic       rst_in,
    input logic       s_valid,
    input logic [3:0] s_key,
    input logic       s_payload,
    input logic       s_gate,
    input logic [3:0] watermark,
    input logic       gate_active,
    input logic [3:0] gate_end_key
);

  localparam DEPTH = 4;
  localparam GEN_W = 1;
  localparam KEY_W = 4;
  localparam ORDER_W = GEN_W + KEY_W;
  localparam SLOTS = DEPTH + 3;
  localparam SLOT_W = 3;
  localparam LIST_DEPTH = SLOTS;
  localparam SLOT_VALUES = 1 << SLOT_W;
  localparam CELL_W = ORDER_W + SLOT_W + 3;

  // Reset in the first cycle and at any later one.
  logic first = 1'b1;
  logic rst;
  always_ff @(posedge clk) first <= 1'b0;
  assign rst = first || rst_in;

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

  skd_tsc_buffer #(
      .DEPTH    (DEPTH),
      .GEN_W    (GEN_W),
      .KEY_W    (KEY_W),
      .PAYLOAD_W(1)
  ) u_buffer (
      .clk           (clk),
      .rst           (rst),
      .s_valid       (s_valid),
      .s_key         ({1'b0, s_key}),
      .s_payload     (s_payload),
      .s_gate        (s_gate),
      .watermark     ({1'b0, watermark}),
      .gate_active   (gate_active),
      .gate_end_key  ({1'b0, gate_end_key}),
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

  // STATE OF THE SLOTS
  logic [ DEPTH-1:0] valid;
  logic [  SLOT_W:0] fresh;
  logic              staged;
  logic [SLOT_W-1:0] staged_slot;
  logic              out_valid;
  logic [SLOT_W-1:0] out_slot;
  logic [  SLOT_W:0] list_level;
  logic [SLOT_W-1:0] list_read;
  assign valid = u_buffer.u_reorder.valid_reg;
  assign fresh = {1'b0, u_buffer.u_slots.fresh_reg};
  assign staged = u_buffer.u_reorder.in_valid_reg;
  assign staged_slot = u_buffer.u_reorder.in_payload_reg;
  assign out_valid = u_buffer.u_reorder.out_valid_reg;
  assign out_slot = u_buffer.u_reorder.out_cell_reg[ORDER_W+:SLOT_W];
  assign list_level = u_buffer.u_slots.u_list.level_reg;
  assign list_read = u_buffer.u_slots.u_list.rd_ptr_reg;

  function automatic logic [SLOT_W-1:0] cell_slot(int i);
    return u_buffer.u_reorder.cells[i*CELL_W+ORDER_W+:SLOT_W];
  endfunction

  function automatic logic [ORDER_W-1:0] cell_key(int i);
    return u_buffer.u_reorder.cells[i*CELL_W+:ORDER_W];
  endfunction

  // The list's pointers wrap at LIST_DEPTH.
  function automatic int list_index(int offset);
    int index = int'(list_read) + offset;
    return (index >= LIST_DEPTH) ? index - LIST_DEPTH : index;
  endfunction

  // Holders of each slot: not yet handed out since reset, a valid cell, the
  // input stage, the read stage, or an entry of the list.
  logic [3:0] holders    [SLOT_VALUES];
  logic       stray_slot;
  always_comb begin
    stray_slot = 1'b0;
    for (int s = 0; s < SLOT_VALUES; s++) begin
      holders[s] = (s >= fresh) && (s < SLOTS) ? 4'd1 : 4'd0;
    end
    for (int i = 0; i < DEPTH; i++) begin
      if (valid[i]) holders[cell_slot(i)] = holders[cell_slot(i)] + 4'd1;
    end
    if (staged) holders[staged_slot] = holders[staged_slot] + 4'd1;
    if (out_valid) holders[out_slot] = holders[out_slot] + 4'd1;
    for (int j = 0; j < LIST_DEPTH; j++) begin
      if (j < list_level) begin
        holders[u_buffer.u_slots.u_list.storage[list_index(j)]] =
            holders[u_buffer.u_slots.u_list.storage[list_index(j)]] + 4'd1;
      end
    end
    for (int s = SLOTS; s < SLOT_VALUES; s++) begin
      if (holders[s] != 4'd0) stray_slot = 1'b1;
    end
  end

  // Keys are kept in one generation and below 2^(KEY_W-1), where the
  // modular compare of the cells is a total order and the cells stay sorted.
  always_comb begin
    assume (!s_key[KEY_W-1]);
  end

  always_comb begin
    if (!rst) begin
      // helpers: the shape of the cells
      assert ((valid & (valid + 1'b1)) == '0);
      assert (u_buffer.u_reorder.level_reg == $countones(valid));
      for (int i = 0; i + 1 < DEPTH; i++) begin
        if (valid[i+1]) assert (cell_key(i) <= cell_key(i + 1));
      end
      for (int i = 0; i < DEPTH; i++) begin
        if (valid[i]) assert (cell_key(i) < (1 << (KEY_W - 1)));
        assert (u_buffer.u_reorder.ahead_reg[i] == (valid[i] && cell_key(
            i
        ) <= u_buffer.u_reorder.in_key_reg));
      end
      assert (u_buffer.u_reorder.in_key_reg < (1 << (KEY_W - 1)));
      assert (fresh <= SLOTS);

      // helpers: the list's pointers agree with its level
      assert (list_read < LIST_DEPTH);
      assert (list_index(int'(list_level)) == int'(u_buffer.u_slots.u_list.wr_ptr_reg));
      assert (list_level <= LIST_DEPTH);
      assert (u_buffer.u_slots.u_list.full_reg == (list_level == LIST_DEPTH));
      assert (u_buffer.u_slots.u_list.empty_reg == (list_level == 0));

      // every slot held exactly once
      for (int s = 0; s < SLOTS; s++) begin
        assert (holders[s] == 4'd1);
      end
      assert (!stray_slot);

      // the list is never empty when a slot is needed, never full, and a
      // slot is never written in the cycle it is read
      if (u_buffer.write) assert (u_buffer.u_slots.fresh_left || u_buffer.u_slots.list_valid);
      if (u_buffer.read) assert (u_buffer.u_slots.list_ready);
      if (u_buffer.write && u_buffer.read) assert (u_buffer.alloc_slot != u_buffer.release_slot);
    end
  end

endmodule
