// Saturating event counter with a host clear.
module skd_event_counter #(
    parameter            WIDTH      = 32,
    parameter            STEP_W     = 1,
    // What a clear does to an event in the same cycle:
    // "CLEAR_WINS" loses the event, "EVENT_WINS" counts it and loses the
    // clear, "COUNT_AFTER_CLEAR" clears and then counts it. The width holds
    // the longest name.
    parameter [17*8-1:0] CLEAR_RULE = "CLEAR_WINS"
) (
    input  wire              clk,
    input  wire              rst,
    input  wire              clear,
    input  wire [STEP_W-1:0] step,
    output wire [ WIDTH-1:0] count
);

  localparam EVENT_WINS = (CLEAR_RULE == "EVENT_WINS");
  localparam COUNT_AFTER_CLEAR = (CLEAR_RULE == "COUNT_AFTER_CLEAR");

  localparam BLOCK_W = 8;
  localparam LOW_WANTED = (STEP_W > BLOCK_W) ? STEP_W : BLOCK_W;
  localparam LOW_W = (WIDTH > LOW_WANTED) ? LOW_WANTED : WIDTH;
  localparam HIGH_W = WIDTH - LOW_W;
  localparam BLOCKS = (HIGH_W > 0) ? (HIGH_W + BLOCK_W - 1) / BLOCK_W : 1;
  localparam [BLOCK_W-1:0] BLOCK_ONE = 1;

  reg  [WIDTH-1:0] count_reg;
  reg  [WIDTH-1:0] count_next;
  wire [  LOW_W:0] addend;
  wire [  LOW_W:0] low_sum;
  wire [WIDTH-1:0] sum;
  wire             low_carry;
  wire             overflow;
  wire             event_seen;

  // LOW BLOCK
  // A one-bit step adds a constant one, so the event only selects the sum
  // and stays off the carry chain, where a late event would miss timing.
  assign addend = (STEP_W == 1) ? {{LOW_W{1'b0}}, 1'b1} : {{(LOW_W + 1 - STEP_W) {1'b0}}, step};
  assign low_sum = {1'b0, count_reg[LOW_W-1:0]} + addend;
  assign low_carry = low_sum[LOW_W];
  assign event_seen = (step != {STEP_W{1'b0}});

  // HIGH BLOCKS
  // Every block is incremented and tested for all ones beside the low add,
  // so the low carry only selects. The top block is padded with ones, so
  // that its test covers its own bits alone.
  generate
    if (HIGH_W > 0) begin : g_high
      reg     [BLOCKS*BLOCK_W-1:0] high_padded;
      reg     [BLOCKS*BLOCK_W-1:0] high_sum;
      reg     [       BLOCK_W-1:0] high_block;
      reg                          ones_below;
      integer                      block;

      always @(*) begin
        high_padded = {(BLOCKS * BLOCK_W) {1'b1}};
        high_padded[HIGH_W-1:0] = count_reg[WIDTH-1:LOW_W];
        ones_below = 1'b1;
        for (block = 0; block < BLOCKS; block = block + 1) begin
          high_block = high_padded[block*BLOCK_W+:BLOCK_W];
          high_sum[block*BLOCK_W+:BLOCK_W] = (low_carry & ones_below) ? high_block + BLOCK_ONE :
              high_block;
          ones_below = ones_below & (&high_block);
        end
      end

      assign overflow = low_carry & ones_below;
      assign sum = {high_sum[HIGH_W-1:0], low_sum[LOW_W-1:0]};
    end else begin : g_low_only
      assign overflow = low_carry;
      assign sum = low_sum[LOW_W-1:0];
    end
  endgenerate

  // The clear selects its value beside the adder, never through it.
  always @(*) begin
    if (clear && COUNT_AFTER_CLEAR) begin
      count_next = {{(WIDTH - STEP_W) {1'b0}}, step};
    end else if (clear && !(EVENT_WINS && event_seen)) begin
      count_next = {WIDTH{1'b0}};
    end else if (!event_seen) begin
      count_next = count_reg;
    end else if (overflow) begin
      count_next = {WIDTH{1'b1}};
    end else begin
      count_next = sum;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {WIDTH{1'b0}};
    end else begin
      count_reg <= count_next;
    end
  end

  assign count = count_reg;

endmodule
