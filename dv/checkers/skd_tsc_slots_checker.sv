// Bound checker for the payload slots of skd_tsc_buffer: each slot owned once.
module skd_tsc_slots_checker #(
    parameter SLOTS   = 8,
    parameter SLOT_W  = 3,
    parameter LEVEL_W = 3
) (
    input logic               clk,
    input logic               rst,
    input logic               alloc,
    input logic [ SLOT_W-1:0] alloc_slot,
    input logic               free,
    input logic [ SLOT_W-1:0] free_slot,
    input logic               fresh_left,
    input logic               list_valid,
    input logic               list_ready,
    input logic [LEVEL_W-1:0] level,
    input logic               staged,
    input logic               release_valid
);

  // OWNED SLOTS
  // A slot is owned from the cycle after it is handed out to the cycle after
  // it is freed. Reset frees every slot.
  logic [SLOTS-1:0] owned;
  always_ff @(posedge clk) begin
    if (rst) begin
      owned <= '0;
    end else begin
      if (free && free_slot < SLOTS) owned[free_slot] <= 1'b0;
      if (alloc && alloc_slot < SLOTS) owned[alloc_slot] <= 1'b1;
    end
  end

  a_alloc_in_range :
  assert property (@(posedge clk) disable iff (rst) alloc |-> alloc_slot < SLOTS);
  a_alloc_available :
  assert property (@(posedge clk) disable iff (rst) alloc |-> fresh_left || list_valid);
  a_alloc_not_owned :
  assert property (@(posedge clk) disable iff (rst) alloc |-> !owned[alloc_slot]);
  a_free_owned :
  assert property (@(posedge clk) disable iff (rst) free |-> free_slot < SLOTS && owned[free_slot]);
  a_list_never_full :
  assert property (@(posedge clk) disable iff (rst) free |-> list_ready);
  // The RAM must never see a read and a write of one slot on one edge.
  a_no_read_write_same_slot :
  assert property (@(posedge clk) disable iff (rst) alloc && free |-> alloc_slot != free_slot);
  // Every slot held by a cell, the input stage or the read stage is owned,
  // and no other.
  a_owned_count :
  assert property (@(posedge clk) disable iff (rst) $countones(
      owned
  ) == int'(level) + int'(staged) + int'(release_valid));

endmodule
