// Sawtooth correction FIFO with stale-tag pruning and per-epoch matching.
module skd_gref_corr (
    input wire clk,
    input wire rst,

    // HOST WRITES
    input  wire        push_valid,
    input  wire [31:0] push_data,
    output wire        full_drop,
    output wire [ 4:0] level,

    // EPOCH TIMING
    input wire deadline,

    // MATCH REQUEST AND RESULT
    input  wire        match_req,
    input  wire [ 7:0] match_tag,
    output wire        match_done,
    output wire        match_found,
    output wire [23:0] match_value,

    // CLOSED EPOCHS
    input  wire       close_set,
    input  wire [7:0] close_tag,
    output wire       stale_drop
);

  localparam DEPTH = 16;
  localparam LEVEL_W = 5;
  localparam WAIT_W = 5;
  localparam [WAIT_W-1:0] PRUNE_CYCLES = 5'd18;  // one head per cycle, 16 entries plus margin

  // STORAGE
  wire               fifo_in_ready;
  wire               fifo_out_valid;
  wire               fifo_pop;
  wire [       31:0] fifo_out_data;
  wire [LEVEL_W-1:0] fifo_level;

  skd_fifo #(
      .WIDTH(32),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push_valid),
      .s_ready(fifo_in_ready),
      .s_data (push_data),
      .m_valid(fifo_out_valid),
      .m_ready(fifo_pop),
      .m_data (fifo_out_data),
      .level  (fifo_level)
  );

  wire       push = push_valid & fifo_in_ready;
  wire [7:0] head_tag = fifo_out_data[31:24];

  assign full_drop = push_valid & ~fifo_in_ready;
  assign level     = fifo_level;

  // PRUNING
  reg prune_valid_reg;
  reg [7:0] prune_tag_reg;
  wire [7:0] prune_distance = head_tag - prune_tag_reg;
  wire       head_stale = prune_valid_reg & fifo_out_valid & ((prune_distance == 8'd0) | prune_distance[7]);

  // MATCHING
  reg matching_reg;
  reg [WAIT_W-1:0] wait_reg;
  reg [7:0] want_tag_reg;
  reg [LEVEL_W-1:0] on_time_reg;  // entries written by the deadline and still held
  reg done_reg;
  reg found_reg;
  reg [23:0] value_reg;

  wire match_now = matching_reg & (wait_reg == {WAIT_W{1'b0}});
  wire match_hit = match_now & fifo_out_valid & (head_tag == want_tag_reg) & (on_time_reg != {LEVEL_W{1'b0}});
  wire prune_pop = head_stale & ~match_now;

  assign fifo_pop   = match_hit | prune_pop;
  assign stale_drop = prune_pop;

  always @(posedge clk) begin
    if (rst) begin
      prune_valid_reg <= 1'b0;
      prune_tag_reg   <= 8'd0;
      matching_reg    <= 1'b0;
      wait_reg        <= {WAIT_W{1'b0}};
      want_tag_reg    <= 8'd0;
      done_reg        <= 1'b0;
      found_reg       <= 1'b0;
      value_reg       <= 24'd0;
    end else begin
      done_reg <= match_now;
      if (match_now) begin
        found_reg <= match_hit;
        value_reg <= match_hit ? fifo_out_data[23:0] : 24'd0;
      end

      if (match_req) begin
        prune_valid_reg <= 1'b1;
        prune_tag_reg   <= match_tag - 8'd1;
        matching_reg    <= 1'b1;
        wait_reg        <= PRUNE_CYCLES;
        want_tag_reg    <= match_tag;
      end else if (match_now) begin
        matching_reg <= 1'b0;
      end else if (matching_reg) begin
        wait_reg <= wait_reg - 1'b1;
      end

      if (close_set) begin
        prune_valid_reg <= 1'b1;
        prune_tag_reg   <= close_tag;
      end
    end
  end

  // ON-TIME COUNT
  wire [LEVEL_W-1:0] level_next = fifo_level + {{(LEVEL_W - 1) {1'b0}}, push} - {{(LEVEL_W - 1) {1'b0}}, fifo_pop};

  always @(posedge clk) begin
    if (rst) begin
      on_time_reg <= {LEVEL_W{1'b0}};
    end else if (deadline) begin
      on_time_reg <= level_next;
    end else if (fifo_pop && on_time_reg != {LEVEL_W{1'b0}}) begin
      on_time_reg <= on_time_reg - 1'b1;
    end
  end

  assign match_done  = done_reg;
  assign match_found = found_reg;
  assign match_value = value_reg;

endmodule
