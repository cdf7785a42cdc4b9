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

  reg  [WIDTH-1:0] count_reg;
  reg  [WIDTH-1:0] count_next;
  wire [  WIDTH:0] addend;
  wire [  WIDTH:0] sum;
  wire             event_seen;

  // A one-bit step adds a constant one, so the event only selects the sum
  // and stays off the carry chain, where a late event would miss timing.
  assign addend = (STEP_W == 1) ? {{WIDTH{1'b0}}, 1'b1} : {{(WIDTH + 1 - STEP_W) {1'b0}}, step};
  assign sum = {1'b0, count_reg} + addend;
  assign event_seen = (step != {STEP_W{1'b0}});

  // The clear selects its value beside the adder, never through it.
  always @(*) begin
    if (clear && COUNT_AFTER_CLEAR) begin
      count_next = {{(WIDTH - STEP_W) {1'b0}}, step};
    end else if (clear && !(EVENT_WINS && event_seen)) begin
      count_next = {WIDTH{1'b0}};
    end else if (!event_seen) begin
      count_next = count_reg;
    end else if (sum[WIDTH]) begin
      count_next = {WIDTH{1'b1}};
    end else begin
      count_next = sum[WIDTH-1:0];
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
