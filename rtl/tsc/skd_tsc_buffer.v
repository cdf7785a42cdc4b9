// Reorder buffer: sorted cells of keys and slot numbers, payloads in RAM.
module skd_tsc_buffer #(
    parameter DEPTH     = 112,
    parameter GEN_W     = 2,
    parameter KEY_W     = 32,
    parameter PAYLOAD_W = 8
) (
    input wire clk,
    input wire rst,

    // ARRIVING RECORDS, keys {generation, key}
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

    // STATUS
    output wire [$clog2(DEPTH+1)-1:0] level,
    output wire                       overflow,
    output wire                       stray,

    // DELIVERY BOUND, {generation, key}
    output wire [GEN_W+KEY_W-1:0] delivery_bound
);

  localparam ORDER_W = GEN_W + KEY_W;

  // Order of {generation, key}, as in the cells
  function at_or_before;
    input [ORDER_W-1:0] a;
    input [ORDER_W-1:0] b;
    reg [GEN_W-1:0] gen_ahead;
    reg [KEY_W-1:0] lead;
    begin
      gen_ahead = b[KEY_W+:GEN_W] - a[KEY_W+:GEN_W];
      lead      = b[KEY_W-1:0] - a[KEY_W-1:0];
      if (gen_ahead == {GEN_W{1'b0}}) begin
        at_or_before = ~lead[KEY_W-1];
      end else begin
        at_or_before = ~gen_ahead[GEN_W-1];
      end
    end
  endfunction

  // A slot is taken when its record arrives, a cycle before the insert. A
  // released slot is read in the cycle after its pop and can be written
  // again one cycle later, so the cells, the input stage and the read hold
  // DEPTH + 2 slots at most and one more is always free for an arrival.
  localparam SLOTS = DEPTH + 3;
  localparam SLOT_W = $clog2(SLOTS);

  // SLOTS
  wire [SLOT_W-1:0] alloc_slot;
  wire              release_valid;
  wire [SLOT_W-1:0] release_slot;
  wire              write = s_valid & ~rst;
  wire              read = release_valid & ~rst;

  skd_tsc_slots #(
      .SLOTS (SLOTS),
      .SLOT_W(SLOT_W)
  ) u_slots (
      .clk       (clk),
      .rst       (rst),
      .alloc     (write),
      .alloc_slot(alloc_slot),
      .free      (read),
      .free_slot (release_slot)
  );

  // WATERMARK AND GATE OF THE INSERT CYCLE
  // The cells insert a record a cycle after it arrives. The watermark and the
  // gate are delayed with it, so the buffer releases against the watermark
  // that the record was placed against. With the watermark of the arrival
  // cycle, a head due only against it could leave ahead of a late record
  // placed at the previous watermark.
  reg [ORDER_W-1:0] watermark_reg;
  reg               gate_active_reg;
  reg [ORDER_W-1:0] gate_end_key_reg;

  always @(posedge clk) begin
    if (rst) begin
      gate_active_reg <= 1'b0;
    end else begin
      gate_active_reg <= gate_active;
    end
  end

  always @(posedge clk) begin
    watermark_reg    <= watermark;
    gate_end_key_reg <= gate_end_key;
  end

  // SORTED CELLS
  wire               head_valid;
  wire [ORDER_W-1:0] head_key;
  wire [ORDER_W-1:0] release_key;
  wire               release_sample;
  wire               release_collide;
  wire               cell_decision_valid;
  wire [        1:0] cell_decision_kind;

  skd_tsc_reorder #(
      .DEPTH    (DEPTH),
      .GEN_W    (GEN_W),
      .KEY_W    (KEY_W),
      .PAYLOAD_W(SLOT_W)
  ) u_reorder (
      .clk           (clk),
      .rst           (rst),
      .s_valid       (s_valid),
      .s_key         (s_key),
      .s_payload     (alloc_slot),
      .s_gate        (s_gate),
      .watermark     (watermark_reg),
      .gate_active   (gate_active_reg),
      .gate_end_key  (gate_end_key_reg),
      .m_valid       (release_valid),
      .m_key         (release_key),
      .m_payload     (release_slot),
      .m_sample      (release_sample),
      .m_collide     (release_collide),
      .decision_valid(cell_decision_valid),
      .decision_kind (cell_decision_kind),
      .head_valid    (head_valid),
      .head_key      (head_key),
      .level         (level),
      .overflow      (overflow),
      .stray         (stray)
  );

  // PAYLOAD RAM
  skd_ram_1r1w #(
      .DEPTH (SLOTS),
      .WIDTH (PAYLOAD_W),
      .ADDR_W(SLOT_W)
  ) u_payload (
      .clk    (clk),
      .wr_en  (write),
      .wr_addr(alloc_slot),
      .wr_data(s_payload),
      .rd_en  (read),
      .rd_addr(release_slot),
      .rd_data(m_payload)
  );

  // READ STAGE
  // The key, flags and decisions wait one cycle for the payload read, so
  // releases and decisions keep their order.
  reg               out_valid_reg;
  reg [ORDER_W-1:0] out_key_reg;
  reg               out_sample_reg;
  reg               out_collide_reg;
  reg               decision_valid_reg;
  reg [        1:0] decision_kind_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg      <= 1'b0;
      decision_valid_reg <= 1'b0;
    end else begin
      out_valid_reg      <= release_valid;
      decision_valid_reg <= cell_decision_valid;
    end
  end

  always @(posedge clk) begin
    out_key_reg       <= release_key;
    out_sample_reg    <= release_sample;
    out_collide_reg   <= release_collide;
    decision_kind_reg <= cell_decision_kind;
  end

  // DELIVERY BOUND
  // A record still held in cycle t lies at or after the head of the cells,
  // and one not yet in them at or after the watermark it was compared with,
  // which is W(t-2) for the record entering the cells. The lower of the two
  // is delayed to the routing output, where every record popped before
  // cycle t has appeared by cycle t+3.
  localparam BOUND_DELAY = 2;

  reg [ORDER_W-1:0] mark_delay_reg;
  reg bound_head_valid_reg;
  reg [ORDER_W-1:0] bound_head_reg;
  reg [ORDER_W-1:0] bound_mark_reg;
  reg [ORDER_W-1:0] bound_low_reg;
  reg [ORDER_W-1:0] bound_delay_reg[0:BOUND_DELAY-1];
  wire head_first = bound_head_valid_reg & at_or_before(bound_head_reg, bound_mark_reg);
  integer stage;

  always @(posedge clk) begin
    if (rst) begin
      bound_head_valid_reg <= 1'b0;
      mark_delay_reg       <= {ORDER_W{1'b0}};
      bound_head_reg       <= {ORDER_W{1'b0}};
      bound_mark_reg       <= {ORDER_W{1'b0}};
      bound_low_reg        <= {ORDER_W{1'b0}};
      for (stage = 0; stage < BOUND_DELAY; stage = stage + 1) begin
        bound_delay_reg[stage] <= {ORDER_W{1'b0}};
      end
    end else begin
      mark_delay_reg       <= watermark_reg;
      bound_head_valid_reg <= head_valid;
      bound_head_reg       <= head_key;
      bound_mark_reg       <= mark_delay_reg;
      bound_low_reg        <= head_first ? bound_head_reg : bound_mark_reg;
      bound_delay_reg[0]   <= bound_low_reg;
      for (stage = 1; stage < BOUND_DELAY; stage = stage + 1) begin
        bound_delay_reg[stage] <= bound_delay_reg[stage-1];
      end
    end
  end

  assign delivery_bound = bound_delay_reg[BOUND_DELAY-1];

  assign m_valid        = out_valid_reg;
  assign m_key          = out_key_reg;
  assign m_sample       = out_sample_reg;
  assign m_collide      = out_collide_reg;
  assign decision_valid = decision_valid_reg;
  assign decision_kind  = decision_kind_reg;

endmodule
