// Register file of the sequencer, two read and two registered write ports.
module skd_alu_regfile #(
    parameter REGS   = 64,
    parameter ADDR_W = 6,
    parameter DATA_W = 64
) (
    input  wire              clk,
    input  wire              rst,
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

  // WRITE-BACK REGISTERS
  // Each write is held for one cycle before it reaches the array, so the
  // result selects of the execute stages do not drive all 63 registers. A
  // read in that cycle takes the held word, which keeps the latencies.
  reg              hold_a_en_reg;
  reg [ADDR_W-1:0] hold_a_addr_reg;
  reg [DATA_W-1:0] hold_a_data_reg;
  reg              hold_l_en_reg;
  reg [ADDR_W-1:0] hold_l_addr_reg;
  reg [DATA_W-1:0] hold_l_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      hold_a_en_reg <= 1'b0;
      hold_l_en_reg <= 1'b0;
    end else begin
      hold_a_en_reg <= write_a_en && (write_a_addr != {ADDR_W{1'b0}});
      hold_l_en_reg <= write_l_en && (write_l_addr != {ADDR_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    hold_a_addr_reg <= write_a_addr;
    hold_a_data_reg <= write_a_data;
    hold_l_addr_reg <= write_l_addr;
    hold_l_data_reg <= write_l_data;
  end

  // ARRAY
  // Register 0 has no storage and reads zero. The others are datapath state
  // and are not reset.
  reg [DATA_W-1:0] regs_reg[1:REGS-1];

  genvar index;

  generate
    for (index = 1; index < REGS; index = index + 1) begin : g_register
      always @(posedge clk) begin
        if (hold_a_en_reg && (hold_a_addr_reg == index[ADDR_W-1:0])) begin
          regs_reg[index] <= hold_a_data_reg;
        end else if (hold_l_en_reg && (hold_l_addr_reg == index[ADDR_W-1:0])) begin
          regs_reg[index] <= hold_l_data_reg;
        end
      end
    end
  endgenerate

  // READS
  reg     [DATA_W-1:0] stored_a;
  reg     [DATA_W-1:0] stored_b;
  integer              select;

  always @(*) begin
    stored_a = {DATA_W{1'b0}};
    stored_b = {DATA_W{1'b0}};
    for (select = 1; select < REGS; select = select + 1) begin
      stored_a = stored_a | (regs_reg[select] & {DATA_W{read_a_addr == select[ADDR_W-1:0]}});
      stored_b = stored_b | (regs_reg[select] & {DATA_W{read_b_addr == select[ADDR_W-1:0]}});
    end
  end

  // The execute port wins, as in the array, when both held writes name the
  // register read.
  assign read_a_data = (hold_a_en_reg && (hold_a_addr_reg == read_a_addr)) ? hold_a_data_reg :
      (hold_l_en_reg && (hold_l_addr_reg == read_a_addr)) ? hold_l_data_reg : stored_a;
  assign read_b_data = (hold_a_en_reg && (hold_a_addr_reg == read_b_addr)) ? hold_a_data_reg :
      (hold_l_en_reg && (hold_l_addr_reg == read_b_addr)) ? hold_l_data_reg : stored_b;

endmodule
