// Delivery-bound watch of one reply-queue slot: a flag that sets once the
// delivery bound D has passed the slot's window end T and stays set until
// the slot changes. D is read from registered inputs, so the D of cycle c
// sets the flag seen in cycle c + 3.
//
// D lies after T when R, the time of day of D's generation, lies after T and
// either R - T >= 2^31 fine units or key(D) - key(T) is positive as a signed
// 32-bit number. This is exact while 0 <= R - D < 2^31 fine units.
`include "skd_defines.vh"

module skd_twt_bound (
    input wire clk,
    input wire rst,

    input wire slot_valid,   // the slot holds a reply
    input wire slot_change,  // the slot is written, freed or cleared at this edge
    input wire [`SKD_STEP_GEN_W-1:0] slot_generation,  // step generation of T_sof
    input wire [    `SKD_TIME_W-1:0] slot_end,         // T
    input wire [    `SKD_TIME_W-1:0] slot_far,         // T + 2^31 fine units
    input wire [               31:0] slot_end_key,     // key(T)

    // Registered inputs, shared by the slots
    input wire [`SKD_STEP_GEN_W-1:0] bound_generation,
    input wire [               31:0] bound_key,
    input wire [`SKD_STEP_GEN_W-1:0] now_generation,  // step generation of now_time
    input wire [    `SKD_TIME_W-1:0] now_time,
    input wire [    `SKD_TIME_W-1:0] last_time,       // last time of the previous generation

    output wire passed
);

  wire [`SKD_TIME_W-1:0] ref_time = (now_generation == slot_generation) ? now_time : last_time;

  wire ref_before_end;
  wire ref_at_end;
  wire ref_before_far;
  /* verilator lint_off UNUSEDSIGNAL */
  wire ref_at_far;  // R >= T2 is read from "before" alone
  /* verilator lint_on UNUSEDSIGNAL */

  skd_twt_tcmp u_end (
      .clk   (clk),
      .time_a(ref_time),
      .time_b(slot_end),
      .earlier(ref_before_end),
      .equal  (ref_at_end)
  );

  skd_twt_tcmp u_far (
      .clk   (clk),
      .time_a(ref_time),
      .time_b(slot_far),
      .earlier(ref_before_far),
      .equal  (ref_at_far)
  );

  // STAGE 1
  reg stage_valid_reg;
  reg [`SKD_STEP_GEN_W-1:0] gen_ahead_reg;
  reg [16:0] key_low_reg;  // key(D) - key(T) in two halves, joined in stage 2
  reg [15:0] key_high_reg;

  always @(posedge clk) begin
    if (rst) begin
      stage_valid_reg <= 1'b0;
    end else begin
      stage_valid_reg <= slot_valid & ~slot_change;
    end
    gen_ahead_reg <= bound_generation - slot_generation;
    key_low_reg   <= {1'b0, bound_key[15:0]} - {1'b0, slot_end_key[15:0]};
    key_high_reg  <= bound_key[31:16] - slot_end_key[31:16];
  end

  // STAGE 2
  wire [15:0] key_high = key_high_reg - {15'd0, key_low_reg[16]};
  wire key_after = ~key_high[15] & ((key_high != 16'd0) | (key_low_reg[15:0] != 16'd0));
  wire ref_after = ~ref_before_end & ~ref_at_end;
  wire ref_far = ~ref_before_far;
  wire same_gen = gen_ahead_reg == 2'd0;
  wire gen_later = (gen_ahead_reg == 2'd1) | (gen_ahead_reg == 2'd2);
  wire now_passed = gen_later | (same_gen & ref_after & (ref_far | key_after));

  reg passed_reg;

  always @(posedge clk) begin
    if (rst || slot_change) begin
      passed_reg <= 1'b0;
    end else if (stage_valid_reg && now_passed) begin
      passed_reg <= 1'b1;
    end
  end

  assign passed = passed_reg;

endmodule
