// Level scheduler, ring pointers and sample validity of the Allan estimator.
module skd_avar_sched #(
    parameter N_TAU   = 17,
    parameter LEVEL_W = 5
) (
    input wire clk,
    input wire rst,

    // EPOCH CONTROL
    input wire epoch_tick,
    input wire restart,     // with epoch_tick: restart every level

    // PROGRAM COMMANDS
    input wire               sample_valid,  // all three series valid this epoch
    input wire               commit,
    input wire [LEVEL_W-1:0] commit_level,

    // STATE
    output wire [   N_TAU-1:0] due,
    output wire [   N_TAU-1:0] committed,
    output wire [   N_TAU-1:0] pair_ok,
    output wire [ 4*N_TAU-1:0] pointers,
    output wire [16*N_TAU-1:0] slot_valid,
    output wire                restart_now,
    output wire [ LEVEL_W-1:0] rotate_level,
    output wire [ LEVEL_W-1:0] last_due,
    output reg                 restarted_reg,
    output reg                 missed_reg
);

  localparam SLOTS = 16;
  localparam EPOCH_W = (N_TAU > 5) ? N_TAU - 4 : 1;

  // lag m_k in samples, min(2^k, 8)
  function [3:0] lag_of;
    input integer level;
    begin
      if (level >= 3) begin
        lag_of = 4'd8;
      end else begin
        lag_of = 4'd1 << level;
      end
    end
  endfunction

  // level k >= 4 is due when the low k-3 bits of the epoch count are zero
  function [N_TAU-1:0] due_of;
    input [EPOCH_W-1:0] epoch;
    integer level;
    integer bit_index;
    reg zero;
    begin
      due_of = {N_TAU{1'b0}};
      for (level = 0; level < N_TAU; level = level + 1) begin
        zero = 1'b1;
        for (bit_index = 0; bit_index < EPOCH_W; bit_index = bit_index + 1) begin
          if (bit_index < level - 3 && epoch[bit_index]) begin
            zero = 1'b0;
          end
        end
        due_of[level] = zero;
      end
    end
  endfunction

  // EPOCH COUNT AND DUE MASK
  reg [EPOCH_W-1:0] epoch_reg;
  reg [EPOCH_W-1:0] epoch_next;
  reg [  N_TAU-1:0] due_reg;
  reg [  N_TAU-1:0] due_next;
  reg [  N_TAU-1:0] committed_reg;
  reg [  N_TAU-1:0] committed_next;
  reg [LEVEL_W-1:0] rotate_reg;
  reg [LEVEL_W-1:0] rotate_next;
  reg [LEVEL_W-1:0] last_due_reg;
  reg [LEVEL_W-1:0] last_due_next;
  reg               pending_reg;  // first tick after reset restarts
  assign restart_now = epoch_tick & (restart | pending_reg);

  wire    [N_TAU-1:0] skipped;

  integer             level_index;

  always @(*) begin
    epoch_next     = epoch_reg;
    due_next       = due_reg;
    committed_next = committed_reg;
    rotate_next    = rotate_reg;
    last_due_next  = last_due_reg;
    for (level_index = 0; level_index < N_TAU; level_index = level_index + 1) begin
      if (commit && {{(32 - LEVEL_W) {1'b0}}, commit_level} == level_index) begin
        committed_next[level_index] = due_reg[level_index] | committed_reg[level_index];
      end
    end
    if (epoch_tick) begin
      epoch_next     = restart_now ? {EPOCH_W{1'b0}} : epoch_reg + 1'b1;
      due_next       = due_of(epoch_next);
      committed_next = {N_TAU{1'b0}};
      rotate_next    = ({{(32 - LEVEL_W) {1'b0}}, rotate_reg} == N_TAU - 1) ? 1 : rotate_reg + 1'b1;
      last_due_next  = 0;
      for (level_index = 0; level_index < N_TAU; level_index = level_index + 1) begin
        if (due_next[level_index]) begin
          last_due_next = level_index[LEVEL_W-1:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      epoch_reg     <= {EPOCH_W{1'b0}};
      due_reg       <= {N_TAU{1'b0}};
      committed_reg <= {N_TAU{1'b0}};
      rotate_reg    <= 1;
      last_due_reg  <= 0;
      pending_reg   <= 1'b1;
      restarted_reg <= 1'b0;
      missed_reg    <= 1'b0;
    end else begin
      epoch_reg     <= epoch_next;
      due_reg       <= due_next;
      committed_reg <= committed_next;
      rotate_reg    <= rotate_next;
      last_due_reg  <= last_due_next;
      missed_reg    <= |skipped;
      if (epoch_tick) begin
        pending_reg   <= 1'b0;
        restarted_reg <= restart_now;
      end
    end
  end

  assign due          = due_reg;
  assign committed    = committed_reg;
  assign rotate_level = rotate_reg;
  assign last_due     = last_due_reg;

  // PER-LEVEL RING STATE
  // The pointer names the slot of the next sample, which still holds the
  // sample 16 back. A commit stores the validity of the new sample there and
  // moves on. A level still due at the tick is committed as invalid, so the
  // ring keeps its spacing when the program skips an epoch.
  genvar k;
  generate
    for (k = 0; k < N_TAU; k = k + 1) begin : g_level
      localparam [3:0] LAG1 = lag_of(k);
      localparam [3:0] LAG2 = LAG1 + LAG1;

      reg  [      3:0] pointer_reg;
      reg  [SLOTS-1:0] valid_reg;
      wire             hit = commit & (commit_level == k) & due_reg[k] & ~committed_reg[k];
      wire             skip = epoch_tick & due_reg[k] & ~committed_reg[k] & ~hit;
      wire [      3:0] slot1 = pointer_reg - LAG1;
      wire [      3:0] slot2 = pointer_reg - LAG2;

      always @(posedge clk) begin
        if (rst) begin
          pointer_reg <= 4'd0;
          valid_reg   <= {SLOTS{1'b0}};
        end else if (restart_now) begin
          pointer_reg <= 4'd0;
          valid_reg   <= {SLOTS{1'b0}};
        end else if (hit | skip) begin
          pointer_reg            <= pointer_reg + 1'b1;
          valid_reg[pointer_reg] <= hit & sample_valid;
        end
      end

      assign pair_ok[k] = due_reg[k] & ~committed_reg[k] & sample_valid &
          valid_reg[slot1] & valid_reg[slot2];
      assign pointers[4*k+:4] = pointer_reg;
      assign skipped[k] = skip;
      assign slot_valid[16*k+:16] = valid_reg;
    end
  endgenerate

endmodule
