// Bound checker for skd_fifo with a shadow scoreboard of accepted words.
module skd_fifo_checker #(
    parameter WIDTH = 8,
    parameter DEPTH = 16
) (
    input logic                     clk,
    input logic                     rst,
    input logic                     s_valid,
    input logic                     s_ready,
    input logic [        WIDTH-1:0] s_data,
    input logic                     m_valid,
    input logic                     m_ready,
    input logic [        WIDTH-1:0] m_data,
    input logic [  $clog2(DEPTH):0] level,
    input logic [$clog2(DEPTH)-1:0] wr_ptr,
    input logic [$clog2(DEPTH)-1:0] rd_ptr
);

    localparam ADDR_W = $clog2(DEPTH);
    localparam logic [ADDR_W-1:0] LAST = ADDR_W'(DEPTH - 1);

    logic              push;
    logic              pop;
    logic [ WIDTH-1:0] shadow[DEPTH];
    logic [ADDR_W-1:0] head;
    logic [ADDR_W-1:0] tail;
    logic [  ADDR_W:0] count;

    assign push = s_valid && s_ready;
    assign pop  = m_valid && m_ready;

    // SCOREBOARD
    always_ff @(posedge clk) begin
        if (rst) begin
            head  <= '0;
            tail  <= '0;
            count <= '0;
        end else begin
            if (push) begin
                shadow[tail] <= s_data;
                tail         <= (tail == LAST) ? '0 : tail + 1'b1;
            end
            if (pop) begin
                head <= (head == LAST) ? '0 : head + 1'b1;
            end
            count <= count + (ADDR_W + 1)'(push) - (ADDR_W + 1)'(pop);
        end
    end

    // RESET
    a_no_transfer_in_reset :
    assert property (@(posedge clk) rst |-> !s_ready && !m_valid);
    a_empty_after_reset :
    assert property (@(posedge clk) rst |=> level == 0);

    // POINTERS
    // A depth that is not a power of two leaves pointer values past the end
    // of the storage, where a read is undefined.
    a_pointers_in_range :
    assert property (@(posedge clk) disable iff (rst) wr_ptr < DEPTH && rd_ptr < DEPTH);
    a_pointers_follow_scoreboard :
    assert property (@(posedge clk) disable iff (rst) wr_ptr == tail && rd_ptr == head);

    // LEVEL
    a_level_bound :
    assert property (@(posedge clk) disable iff (rst) level <= DEPTH);
    a_level_tracks :
    assert property (@(posedge clk) disable iff (rst) level == count);

    // FULL AND EMPTY
    a_no_push_when_full :
    assert property (@(posedge clk) disable iff (rst) count == DEPTH |-> !s_ready);
    a_no_pop_when_empty :
    assert property (@(posedge clk) disable iff (rst) count == 0 |-> !m_valid);
    a_ready_when_room :
    assert property (@(posedge clk) disable iff (rst) count < DEPTH |-> s_ready);
    a_valid_when_held :
    assert property (@(posedge clk) disable iff (rst) count > 0 |-> m_valid);

    // DATA ORDER
    a_head_data :
    assert property (@(posedge clk) disable iff (rst) m_valid |-> m_data == shadow[head]);
    a_hold_while_stalled :
    assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
        m_data
    ));

endmodule
