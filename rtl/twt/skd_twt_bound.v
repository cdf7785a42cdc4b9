// Delivery-bound watch of one reply-queue slot.
`include "skd_defines.vh"

module skd_twt_bound (
    input wire clk,
    input wire rst,

    // SLOT
    input wire slot_valid,  // the slot holds a reply
    input wire slot_change,  // the slot is written, freed or cleared at this edge
    input wire [`SKD_STEP_GEN_W-1:0] slot_generation,  // step generation of T_sof
    input wire [`SKD_TIME_W-1:0] slot_end,  // T
    input wire [`SKD_TIME_W-1:0] slot_far,  // T + 2^31 fine units
    input wire [31:0] slot_end_key,  // key(T)

    // SHARED INPUTS
    input wire [`SKD_STEP_GEN_W-1:0] bound_generation,
    input wire [               31:0] bound_key,
    input wire [`SKD_STEP_GEN_W-1:0] now_generation,    // step generation of now_time
    input wire [    `SKD_TIME_W-1:0] now_time,
    input wire [    `SKD_TIME_W-1:0] last_time,         // last time of the previous generation

    output wire passed
);

  // REFERENCE TIME
  // D lies after T when R, the time of day of D's generation, lies after T
  // and either R - T >= 2^31 fine units or key(D) - key(T) is positive as a
  // signed 32-bit number. This is exact while 0 <= R - D < 2^31 fine units.
  wire [`SKD_TIME_W-1:0] reference_time = (now_generation == slot_generation) ? now_time : last_time;

  wire reference_before_end;
  wire reference_at_end;
  wire reference_before_far;
  /* verilator lint_off UNUSEDSIGNAL */
  wire reference_at_far;  // R >= T2 is read from "before" alone
  /* verilator lint_on UNUSEDSIGNAL */

  skd_twt_time_compare u_end (
      .clk   (clk),
      .time_a(reference_time),
      .time_b(slot_end),
      .earlier(reference_before_end),
      .equal  (reference_at_end)
  );

  skd_twt_time_compare u_far (
      .clk   (clk),
      .time_a(reference_time),
      .time_b(slot_far),
      .earlier(reference_before_far),
      .equal  (reference_at_far)
  );

  // STAGE 1
  reg stage_valid_reg;
  reg [`SKD_STEP_GEN_W-1:0] generation_ahead_reg;
  reg [16:0] key_low_reg;  // key(D) - key(T) in two halves, joined in stage 2
  reg [15:0] key_high_reg;

  always @(posedge clk) begin
    if (rst) begin
      stage_valid_reg <= 1'b0;
    end else begin
      stage_valid_reg <= slot_valid & ~slot_change;
    end
    generation_ahead_reg <= bound_generation - slot_generation;
    key_low_reg <= {1'b0, bound_key[15:0]} - {1'b0, slot_end_key[15:0]};
    key_high_reg <= bound_key[31:16] - slot_end_key[31:16];
  end

  // STAGE 2
  wire [15:0] key_high = key_high_reg - {15'd0, key_low_reg[16]};
  wire key_after = ~key_high[15] & ((key_high != 16'd0) | (key_low_reg[15:0] != 16'd0));
  wire reference_after = ~reference_before_end & ~reference_at_end;
  wire reference_far = ~reference_before_far;
  wire same_generation = generation_ahead_reg == 2'd0;
  wire generation_later = (generation_ahead_reg == 2'd1) | (generation_ahead_reg == 2'd2);
  wire now_passed = generation_later | (same_generation & reference_after & (reference_far | key_after));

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
