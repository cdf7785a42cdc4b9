// Host register window of the Allan estimator.
`include "skd_defines.vh"

module skd_avar_host #(
    parameter N_TAU         = 17,
    parameter LEVEL_W       = 5,
    parameter RESULT_ADDR_W = 7
) (
    input wire clk,
    input wire rst,
    input wire live,

    // HOST REGISTERS
    input  wire                       s_reg_req,
    input  wire                       s_reg_write,
    input  wire [`SKD_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`SKD_REG_DATA_W-1:0] s_reg_wdata,
    output reg                        s_reg_ack,
    output reg  [`SKD_REG_DATA_W-1:0] s_reg_rdata,
    output reg                        s_reg_err,

    // STATUS
    input wire                       restart_pending,
    input wire                       restarted,
    input wire [        LEVEL_W-1:0] rotate_level,
    input wire [        LEVEL_W-1:0] last_due,
    input wire [          N_TAU-1:0] due,
    input wire [`SKD_REG_DATA_W-1:0] floor_host,
    input wire [`SKD_REG_DATA_W-1:0] invalid_count,
    input wire [`SKD_REG_DATA_W-1:0] missed_count,

    // RESULT RAM
    input  wire                      result_wr_en,
    input  wire [ RESULT_ADDR_W-1:0] result_wr_addr,
    input  wire [       4*N_TAU-1:0] result_written,
    output wire                      result_rd_en,
    output wire [ RESULT_ADDR_W-1:0] result_rd_addr,
    input  wire [`SKD_LS_DATA_W-1:0] result_rd_data,

    // WRITE STROBES
    output wire                       restart_write,
    output wire                       floor_write,
    output wire                       invalid_clear,
    output wire                       missed_clear,
    output wire [`SKD_REG_DATA_W-1:0] wdata
);

  localparam REG_W = `SKD_REG_DATA_W;
  localparam ADDR_W = `SKD_REG_ADDR_W;

  localparam [ADDR_W-1:0] R_CONTROL = 10'h000;
  localparam [ADDR_W-1:0] R_STATUS = 10'h004;
  localparam [ADDR_W-1:0] R_FLOOR = 10'h008;
  localparam [ADDR_W-1:0] R_BUILD = 10'h00C;
  localparam [ADDR_W-1:0] R_INVALID = 10'h010;
  localparam [ADDR_W-1:0] R_MISSED = 10'h014;
  localparam [ADDR_W-1:0] R_DUE = 10'h018;
  localparam [ADDR_W-1:0] R_RESULTS = 10'h100;  // 32 bytes a level

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_DECODE = 2'd1;
  localparam [1:0] ST_RESULT = 2'd2;

  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg [ADDR_W-1:0] addr_reg;
  reg write_reg;
  reg [REG_W-1:0] wdata_reg;
  reg half_reg;
  reg written_reg;

  // DECODE
  wire [4:0] result_field = addr_reg[9:5] - 5'd8;
  wire [LEVEL_W-1:0] result_level = result_field[LEVEL_W-1:0];
  wire in_results = (addr_reg >= R_RESULTS) && ({27'd0, result_field} < N_TAU) && (addr_reg[1:0] == 2'b00);
  wire [RESULT_ADDR_W-1:0] rd_addr = {result_level, addr_reg[4:3]};
  wire collide = result_wr_en && (result_wr_addr == rd_addr);
  wire decode = (state_reg == ST_DECODE);
  wire read_result = decode && in_results && !write_reg && !collide;

  // written flag of the word, picked by compare because rd_addr can pass
  // the last level
  reg rd_written;
  integer word_index;

  always @(*) begin
    rd_written = 1'b0;
    for (word_index = 0; word_index < 4 * N_TAU; word_index = word_index + 1) begin
      rd_written = rd_written |
          (result_written[word_index] && ({{(32 - RESULT_ADDR_W) {1'b0}}, rd_addr} == word_index));
    end
  end

  assign result_rd_en   = read_result;
  assign result_rd_addr = rd_addr;

  reg [REG_W-1:0] reg_word;
  reg             reg_known;
  reg             reg_writable;

  always @(*) begin
    reg_word     = {REG_W{1'b0}};
    reg_known    = 1'b1;
    reg_writable = 1'b0;
    case (addr_reg)
      R_CONTROL: begin
        reg_word[0]  = restart_pending;
        reg_writable = 1'b1;
      end
      R_STATUS:
      reg_word = {
        14'd0,
        restarted,
        restart_pending,
        {(8 - LEVEL_W) {1'b0}},
        last_due,
        {(8 - LEVEL_W) {1'b0}},
        rotate_level
      };
      R_FLOOR: begin
        reg_word     = floor_host;
        reg_writable = 1'b1;
      end
      R_BUILD: reg_word = N_TAU;
      R_INVALID: begin
        reg_word     = invalid_count;
        reg_writable = 1'b1;
      end
      R_MISSED: begin
        reg_word     = missed_count;
        reg_writable = 1'b1;
      end
      R_DUE: reg_word[N_TAU-1:0] = due;
      default: reg_known = 1'b0;
    endcase
  end

  wire register_access = decode && !in_results;
  wire register_write = register_access && write_reg && reg_known && reg_writable;

  assign restart_write = register_write && (addr_reg == R_CONTROL) && wdata_reg[0];
  assign floor_write   = register_write && (addr_reg == R_FLOOR);
  assign invalid_clear = register_write && (addr_reg == R_INVALID);
  assign missed_clear  = register_write && (addr_reg == R_MISSED);
  assign wdata         = wdata_reg;

  // REQUEST STATE
  // A result read waits while the program writes the same result word,
  // because the RAM gives no defined data for that collision.
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: state_next = (live && s_reg_req) ? ST_DECODE : ST_IDLE;
      ST_DECODE:
      state_next = read_result ? ST_RESULT : (in_results && !write_reg && collide) ? ST_DECODE : ST_IDLE;
      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg   <= ST_IDLE;
      addr_reg    <= {ADDR_W{1'b0}};
      write_reg   <= 1'b0;
      wdata_reg   <= {REG_W{1'b0}};
      half_reg    <= 1'b0;
      written_reg <= 1'b0;
      s_reg_ack   <= 1'b0;
      s_reg_rdata <= {REG_W{1'b0}};
      s_reg_err   <= 1'b0;
    end else begin
      state_reg   <= state_next;
      s_reg_ack   <= 1'b0;
      s_reg_rdata <= {REG_W{1'b0}};
      s_reg_err   <= 1'b0;
      if (state_reg == ST_IDLE && live && s_reg_req) begin
        addr_reg  <= s_reg_addr;
        write_reg <= s_reg_write;
        wdata_reg <= s_reg_wdata;
      end
      if (read_result) begin
        half_reg    <= addr_reg[2];
        written_reg <= rd_written;
      end
      if (decode && in_results && write_reg) begin
        s_reg_ack <= 1'b1;
        s_reg_err <= 1'b1;
      end else if (register_access) begin
        s_reg_ack   <= 1'b1;
        s_reg_err   <= !reg_known || (write_reg && !reg_writable);
        s_reg_rdata <= (reg_known && !write_reg) ? reg_word : {REG_W{1'b0}};
      end else if (state_reg == ST_RESULT) begin
        s_reg_ack <= 1'b1;
        if (written_reg) begin
          s_reg_rdata <= half_reg ? result_rd_data[63:32] : result_rd_data[31:0];
        end
      end
    end
  end

endmodule
