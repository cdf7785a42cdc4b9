// Register file of the sequencer, two read and two write ports.
module skd_alu_regfile #(
    parameter REGS   = 64,
    parameter ADDR_W = 6,
    parameter DATA_W = 64
) (
    input  wire              clk,
    input  wire [ADDR_W-1:0] read_a_addr,
    output wire [DATA_W-1:0] read_a_data,
    input  wire [ADDR_W-1:0] read_b_addr,
    output wire [DATA_W-1:0] read_b_data,
    input  wire              write_a_en,
    input  wire [ADDR_W-1:0] write_a_addr,
    input  wire [DATA_W-1:0] write_a_data,
    input  wire              write_l_en,
    input  wire [ADDR_W-1:0] write_l_addr,
    input  wire [DATA_W-1:0] write_l_data
);

  // Register 0 is never written and reads zero. The other registers are
  // datapath state and are not reset.
  reg [DATA_W-1:0] regs_reg[0:REGS-1];

  genvar index;

  generate
    for (index = 1; index < REGS; index = index + 1) begin : g_register
      always @(posedge clk) begin
        if (write_a_en && (write_a_addr == index[ADDR_W-1:0])) begin
          regs_reg[index] <= write_a_data;
        end else if (write_l_en && (write_l_addr == index[ADDR_W-1:0])) begin
          regs_reg[index] <= write_l_data;
        end
      end
    end
  endgenerate

  assign read_a_data = (read_a_addr == 0) ? {DATA_W{1'b0}} : regs_reg[read_a_addr];
  assign read_b_data = (read_b_addr == 0) ? {DATA_W{1'b0}} : regs_reg[read_b_addr];

endmodule
