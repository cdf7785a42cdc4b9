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
  wire [WIDTH-1:0] base;
  wire [  WIDTH:0] sum;
  wire             clear_taken;

  // A clear under COUNT_AFTER_CLEAR restarts the sum from zero.
  assign base = (clear && COUNT_AFTER_CLEAR) ? {WIDTH{1'b0}} : count_reg;
  assign sum = {1'b0, base} + {{(WIDTH + 1 - STEP_W) {1'b0}}, step};
  assign clear_taken = clear && !COUNT_AFTER_CLEAR && !(EVENT_WINS && (step != {STEP_W{1'b0}}));

  always @(*) begin
    if (clear_taken) begin
      count_next = {WIDTH{1'b0}};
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
