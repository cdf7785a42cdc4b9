// Free-slot list of the reorder buffer's payload RAM.
module skd_tsc_slots #(
    parameter SLOTS  = 114,
    parameter SLOT_W = 7
) (
    input wire clk,
    input wire rst,

    // SLOT TAKEN BY AN ARRIVAL
    input  wire              alloc,
    output wire [SLOT_W-1:0] alloc_slot,

    // SLOT GIVEN BACK ON RELEASE
    input wire              free,
    input wire [SLOT_W-1:0] free_slot
);

  localparam FRESH_W = $clog2(SLOTS + 1);
  localparam LIST_DEPTH = SLOTS;
  localparam [FRESH_W-1:0] ALL_FRESH_USED = SLOTS[FRESH_W-1:0];

  // SLOT WIDTH CHECK
  generate
    if (SLOTS < 2 || SLOT_W != $clog2(SLOTS)) begin : g_slot_check
      skd_tsc_slots_slot_w_must_be_clog2_of_slots u_slot_check ();
    end
  endgenerate

  // FRESH SLOTS
  // Slots are handed out in order from reset until each has been used once.
  // Only slots freed since then go through the list, so reset empties the
  // list and the counter together and no slot can be listed twice.
  reg  [FRESH_W-1:0] fresh_reg;
  wire               fresh_left = (fresh_reg != ALL_FRESH_USED);

  always @(posedge clk) begin
    if (rst) begin
      fresh_reg <= {FRESH_W{1'b0}};
    end else if (alloc && fresh_left) begin
      fresh_reg <= fresh_reg + 1'b1;
    end
  end

  // FREED SLOTS
  // The list has room for every slot, so it never refuses one (asserted by
  // the bound checker).
  /* verilator lint_off UNUSEDSIGNAL */
  wire              list_ready;  // read by the bound checker
  wire              list_valid;  // read by the bound checker
  wire [  SLOT_W:0] list_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOT_W-1:0] list_head;

  skd_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(LIST_DEPTH)
  ) u_list (
      .clk    (clk),
      .rst    (rst),
      .s_valid(free),
      .s_ready(list_ready),
      .s_data (free_slot),
      .m_valid(list_valid),
      .m_ready(alloc & ~fresh_left),
      .m_data (list_head),
      .level  (list_level)
  );

  assign alloc_slot = fresh_left ? fresh_reg[SLOT_W-1:0] : list_head;

endmodule
