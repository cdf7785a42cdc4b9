// Receive-mark queue of one fiber port.
`include "skd_defines.vh"

module skd_twt_mark_queue (
    input wire clk,
    input wire rst,
    input wire enable,

    input wire                       s_mark_valid,
    input wire [    `SKD_TIME_W-1:0] s_mark_time,
    input wire [`SKD_STEP_GEN_W-1:0] s_mark_generation,
    input wire                       epoch_tick,

    // HEAD WINDOW
    input wire [`SKD_STEP_GEN_W-1:0] head_generation,
    input wire [    `SKD_TIME_W-1:0] head_start,
    input wire [    `SKD_TIME_W-1:0] head_end,

    // DECISION
    // A decision uses the marks that were in the queue two cycles before and
    // still are, classified against the head of then.
    input  wire                   decide,
    output wire [            2:0] window_count,  // marks in the window
    output wire [`SKD_TIME_W-1:0] window_time,   // the mark's time when there is one
    output wire [            3:0] window_marks,  // which slots are in the window

    output wire [2:0] event_mark_unpaired
);

  localparam N = 4;

  reg [N-1:0] valid_reg;
  reg [N-1:0] old_reg;  // waiting at the last tick
  reg [`SKD_TIME_W-1:0] time_reg[0:N-1];
  reg [`SKD_STEP_GEN_W-1:0] generation_reg[0:N-1];
  reg [1:0] age_reg[0:N-1];  // edges since the slot was written, held at 2

  // CLASSIFICATION
  // Stage 1 compares each mark with the window limits, stage 2 joins the
  // generations. The result seen in cycle x describes the slot and the head
  // of cycle x - 2.
  wire [N-1:0] before_start;
  wire [N-1:0] end_before;
  reg [N-1:0] before_window_reg;
  reg [N-1:0] in_window_reg;
  reg [`SKD_STEP_GEN_W-1:0] generation_ahead_reg[0:N-1];

  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_slot
      /* verilator lint_off UNUSEDSIGNAL */
      wire at_start;  // a mark at the window start lies in it
      wire at_end;  // and so does a mark at the window end
      /* verilator lint_on UNUSEDSIGNAL */

      skd_twt_time_compare u_start (
          .clk   (clk),
          .time_a(time_reg[i]),
          .time_b(head_start),
          .earlier(before_start[i]),
          .equal  (at_start)
      );

      skd_twt_time_compare u_end (
          .clk   (clk),
          .time_a(head_end),
          .time_b(time_reg[i]),
          .earlier(end_before[i]),
          .equal  (at_end)
      );

      always @(posedge clk) begin
        generation_ahead_reg[i] <= generation_reg[i] - head_generation;
        // One or two generations ahead lies after the window, one behind
        // before its start.
        before_window_reg[i] <= (generation_ahead_reg[i] == 2'd3) |
            ((generation_ahead_reg[i] == 2'd0) & before_start[i]);
        in_window_reg[i] <= (generation_ahead_reg[i] == 2'd0) & ~before_start[i] & ~end_before[i];
      end
    end
  endgenerate

  // DECISION
  reg [N-1:0] considered;
  integer k;

  always @(*) begin
    for (k = 0; k < N; k = k + 1) begin
      considered[k] = valid_reg[k] & (age_reg[k] == 2'd2);
    end
  end

  wire [N-1:0] in_window = considered & in_window_reg;
  wire [N-1:0] before_window = considered & before_window_reg;
  wire [2:0] in_count = {2'b00, in_window[0]} + {2'b00, in_window[1]} +
      {2'b00, in_window[2]} + {2'b00, in_window[3]};
  wire [2:0] before_count = {2'b00, before_window[0]} + {2'b00, before_window[1]} +
      {2'b00, before_window[2]} + {2'b00, before_window[3]};

  assign window_count = in_count;
  assign window_marks = in_window;
  assign window_time = ({`SKD_TIME_W{in_window[0]}} & time_reg[0]) |
      ({`SKD_TIME_W{in_window[1]}} & time_reg[1]) |
      ({`SKD_TIME_W{in_window[2]}} & time_reg[2]) |
      ({`SKD_TIME_W{in_window[3]}} & time_reg[3]);

  // A decision removes the marks before and in its window. It counts those
  // before, and those in it when there are several.
  wire [N-1:0] removed = decide ? (in_window | before_window) : {N{1'b0}};

  // TICK
  // The tick acts after the decision and drops the marks that waited at the
  // last tick.
  wire [N-1:0] kept = valid_reg & ~removed;
  wire [N-1:0] dropped = epoch_tick ? (kept & old_reg) : {N{1'b0}};

  // ARRIVAL
  // A mark enters the lowest free slot unless all four are held.
  wire arrive = s_mark_valid & enable;
  wire full = &valid_reg;
  wire [N-1:0] free = ~valid_reg;
  wire [N-1:0] write_slot = (arrive & ~full) ? (free & ~(free - 4'd1)) : {N{1'b0}};

  integer j;

  always @(posedge clk) begin
    for (j = 0; j < N; j = j + 1) begin
      if (rst || !enable) begin
        valid_reg[j] <= 1'b0;
        old_reg[j]   <= 1'b0;
      end else if (write_slot[j]) begin
        valid_reg[j] <= 1'b1;
        old_reg[j]   <= 1'b0;
      end else begin
        valid_reg[j] <= kept[j] & ~dropped[j];
        if (epoch_tick) begin
          old_reg[j] <= 1'b1;
        end
      end
      if (write_slot[j]) begin
        time_reg[j] <= s_mark_time;
        generation_reg[j] <= s_mark_generation;
        age_reg[j] <= 2'd0;
      end else if (age_reg[j] != 2'd2) begin
        age_reg[j] <= age_reg[j] + 2'd1;
      end
    end
  end

  // UNPAIRED COUNT
  // The count is formed both with and without a decision, and the decision,
  // which comes late from the reply checks, only selects one of the two.
  wire [N-1:0] dropped_on_decide = epoch_tick ? (valid_reg & ~(in_window | before_window) & old_reg) :
      {N{1'b0}};
  wire [N-1:0] dropped_alone = epoch_tick ? (valid_reg & old_reg) : {N{1'b0}};
  wire [2:0] dropped_on_decide_count = {2'b00, dropped_on_decide[0]} +
      {2'b00, dropped_on_decide[1]} + {2'b00, dropped_on_decide[2]} + {2'b00, dropped_on_decide[3]};
  wire [2:0] dropped_alone_count = {2'b00, dropped_alone[0]} + {2'b00, dropped_alone[1]} +
      {2'b00, dropped_alone[2]} + {2'b00, dropped_alone[3]};
  wire [2:0] full_count = {2'b00, arrive & full};
  wire [2:0] unpaired_on_decide = before_count + ((in_count > 3'd1) ? in_count : 3'd0) +
      dropped_on_decide_count + full_count;
  wire [2:0] unpaired_alone = dropped_alone_count + full_count;

  reg [2:0] unpaired_reg;

  always @(posedge clk) begin
    if (rst || !enable) begin
      unpaired_reg <= 3'd0;
    end else begin
      unpaired_reg <= decide ? unpaired_on_decide : unpaired_alone;
    end
  end

  assign event_mark_unpaired = unpaired_reg & {3{~rst}};

endmodule
