// Carry-select add of two 32-bit words, with its carry out.
// Included in a module body. The add is built of 8-bit blocks, each added
// without and with a carry in, because synthesis otherwise builds a 32-bit
// ripple carry that misses the cycle. The carry in rides on a bit below
// each block, so that synthesis keeps every block a two-input add of its
// own.

localparam SELECT_W = 32;
localparam SELECT_BLOCK_W = 8;

/* verilator lint_off UNUSEDSIGNAL */
function [SELECT_BLOCK_W:0] select_block_add;
  input [SELECT_BLOCK_W-1:0] first;
  input [SELECT_BLOCK_W-1:0] second;
  input carry_in;
  reg [SELECT_BLOCK_W+1:0] total;
  begin
    total            = {1'b0, first, carry_in} + {1'b0, second, carry_in};
    select_block_add = total[SELECT_BLOCK_W+1:1];
  end
endfunction
/* verilator lint_on UNUSEDSIGNAL */

function [SELECT_W:0] select_add;
  input [SELECT_W-1:0] first;
  input [SELECT_W-1:0] second;
  input carry_in;
  reg carry;
  reg [SELECT_BLOCK_W:0] plain;
  reg [SELECT_BLOCK_W:0] carried;
  integer block;
  begin
    carry = carry_in;
    for (block = 0; block < SELECT_W / SELECT_BLOCK_W; block = block + 1) begin
      plain = select_block_add(first[block*SELECT_BLOCK_W+:SELECT_BLOCK_W],
                               second[block*SELECT_BLOCK_W+:SELECT_BLOCK_W], 1'b0);
      carried = select_block_add(first[block*SELECT_BLOCK_W+:SELECT_BLOCK_W],
                                 second[block*SELECT_BLOCK_W+:SELECT_BLOCK_W], 1'b1);
      select_add[block*SELECT_BLOCK_W+:SELECT_BLOCK_W] =
          carry ? carried[SELECT_BLOCK_W-1:0] : plain[SELECT_BLOCK_W-1:0];
      carry = carry ? carried[SELECT_BLOCK_W] : plain[SELECT_BLOCK_W];
    end
    select_add[SELECT_W] = carry;
  end
endfunction
