// Bound checker for skd_event_counter.
module skd_event_counter_checker #(
    parameter WIDTH      = 32,
    parameter STEP_W     = 1,
    parameter CLEAR_RULE = "CLEAR_WINS"
) (
    input logic              clk,
    input logic              rst,
    input logic              clear,
    input logic [STEP_W-1:0] step,
    input logic [ WIDTH-1:0] count
);

    localparam logic [WIDTH-1:0] COUNT_MAX = '1;

    logic             event_seen;
    logic [WIDTH-1:0] step_wide;
    logic [  WIDTH:0] counted;
    logic [WIDTH-1:0] counted_saturated;

    assign event_seen        = step != '0;
    assign step_wide         = WIDTH'(step);
    assign counted           = {1'b0, count} + {1'b0, step_wide};
    assign counted_saturated = counted[WIDTH] ? COUNT_MAX : counted[WIDTH-1:0];

    // RESET
    a_zero_after_reset :
    assert property (@(posedge clk) rst |=> count == '0);

    // COUNTING
    a_counts_without_clear :
    assert property (@(posedge clk) disable iff (rst)
        !clear |=> count == $past(counted_saturated));
    a_never_wraps :
    assert property (@(posedge clk) disable iff (rst)
        count == COUNT_MAX && !clear |=> count == COUNT_MAX);

    // CLEAR AGAINST AN EVENT
    if (CLEAR_RULE == "EVENT_WINS") begin : g_event_wins
        a_clear_alone :
        assert property (@(posedge clk) disable iff (rst)
            clear && !event_seen |=> count == '0);
        a_event_wins :
        assert property (@(posedge clk) disable iff (rst)
            clear && event_seen |=> count == $past(counted_saturated));
    end else if (CLEAR_RULE == "COUNT_AFTER_CLEAR") begin : g_count_after_clear
        a_count_after_clear :
        assert property (@(posedge clk) disable iff (rst)
            clear |=> count == $past(step_wide));
    end else begin : g_clear_wins
        a_clear_wins :
        assert property (@(posedge clk) disable iff (rst)
            clear |=> count == '0);
    end

endmodule
