// Bound checker for skd_twt_cal_parts: the head register holds the queue entry at the read pointer.
module skd_twt_cal_parts_checker #(
    parameter int PART_W = 8
) (
    input logic              clk,
    input logic              rst,
    input logic [       3:0] level,
    input logic [PART_W-1:0] head,
    input logic [PART_W-1:0] entry
);

  a_head_is_entry :
  assert property (@(posedge clk) disable iff (rst) level != 0 |-> head == entry);

endmodule
