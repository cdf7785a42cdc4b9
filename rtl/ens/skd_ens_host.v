// Host register window of the ensemble.
`include "skd_defines.vh"

module skd_ens_host #(
    parameter N_MEMBERS = 2,
    parameter WEIGHT_W  = 31,
    parameter DROP_W    = 16,
    parameter FLAG_W    = 4
) (
    input wire clk,
    input wire rst,
    input wire live,
    input wire epoch_tick,

    // HOST REGISTERS
    input  wire                       s_reg_req,
    input  wire                       s_reg_write,
    input  wire [`SKD_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`SKD_REG_DATA_W-1:0] s_reg_wdata,
    output reg                        s_reg_ack,
    output reg  [`SKD_REG_DATA_W-1:0] s_reg_rdata,
    output reg                        s_reg_err,

    // STATE
    input wire [          `SKD_LS_DATA_W-1:0] phase,
    input wire [                         7:0] status,
    input wire [      N_MEMBERS*WEIGHT_W-1:0] weights,
    input wire [N_MEMBERS*`SKD_LS_DATA_W-1:0] frequencies,
    input wire [N_MEMBERS*`SKD_LS_DATA_W-1:0] variances,
    input wire [        N_MEMBERS*DROP_W-1:0] drops,
    input wire [        N_MEMBERS*FLAG_W-1:0] flags,
    input wire [               N_MEMBERS-1:0] new_drop,
    input wire                                check_done,
    input wire                                check_error,
    input wire [                        31:0] check_sum,

    // CONFIGURATION IN FORCE
    output reg  [          `SKD_REG_DATA_W-1:0] cap,
    output reg  [          `SKD_REG_DATA_W-1:0] ksigma2,
    output reg  [          `SKD_REG_DATA_W-1:0] gains,
    output reg  [          `SKD_REG_DATA_W-1:0] drop_epochs,
    output reg  [          `SKD_REG_DATA_W-1:0] min_pairs,
    output wire [N_MEMBERS*`SKD_REG_DATA_W-1:0] default_avar
);

  localparam REG_W = `SKD_REG_DATA_W;
  localparam DATA_W = `SKD_LS_DATA_W;
  localparam ADDR_W = `SKD_REG_ADDR_W;

  localparam [ADDR_W-1:0] R_CAP = 10'h000;
  localparam [ADDR_W-1:0] R_KSIGMA2 = 10'h004;
  localparam [ADDR_W-1:0] R_GAINS = 10'h008;
  localparam [ADDR_W-1:0] R_DROP_EPOCHS = 10'h00C;
  localparam [ADDR_W-1:0] R_MIN_PAIRS = 10'h010;
  localparam [ADDR_W-1:0] R_STATUS = 10'h018;
  localparam [ADDR_W-1:0] R_WEIGHT_ERRORS = 10'h01C;
  localparam [ADDR_W-1:0] R_CHECK_SUM = 10'h020;
  localparam [ADDR_W-1:0] R_PHASE_LO = 10'h024;
  localparam [ADDR_W-1:0] R_PHASE_HI = 10'h028;
  localparam [ADDR_W-1:0] R_DEFAULT = 10'h040;  // 4 bytes a member
  localparam [ADDR_W-1:0] R_DROPS = 10'h060;  // 4 bytes a member
  localparam [ADDR_W-1:0] R_MEMBER = 10'h100;  // 32 bytes a member

  // reset values
  localparam [REG_W-1:0] CAP_RESET = 32'h4000_0000;
  localparam [REG_W-1:0] KSIGMA2_RESET = 32'd6400;  // k = 5 in 2^-8 units squared
  localparam [REG_W-1:0] GAINS_RESET = 32'h0000_0206;  // KR = 2, KF = 6
  localparam [REG_W-1:0] DROP_EPOCHS_RESET = 32'd64;
  localparam [REG_W-1:0] MIN_PAIRS_RESET = 32'd32;
  localparam [REG_W-1:0] DEFAULT_RESET = 32'h2B8C_BCCC;  // 1e-12

  // REQUEST
  reg              pending_reg;
  reg [ADDR_W-1:0] addr_reg;
  reg              write_reg;
  reg [ REG_W-1:0] wdata_reg;

  always @(posedge clk) begin
    if (rst) begin
      pending_reg <= 1'b0;
      addr_reg    <= {ADDR_W{1'b0}};
      write_reg   <= 1'b0;
      wdata_reg   <= {REG_W{1'b0}};
    end else begin
      pending_reg <= live && s_reg_req;
      if (live && s_reg_req) begin
        addr_reg  <= s_reg_addr;
        write_reg <= s_reg_write;
        wdata_reg <= s_reg_wdata;
      end
    end
  end

  wire host_write = pending_reg && write_reg && (addr_reg[1:0] == 2'b00);

  // MEMBER DECODE
  wire [4:0] member_field = addr_reg[9:5] - 5'd8;
  wire in_member = (addr_reg >= R_MEMBER) && ({27'd0, member_field} < N_MEMBERS);
  wire [4:0] table_field = {2'b00, addr_reg[4:2]};
  wire in_default = (addr_reg[9:5] == R_DEFAULT[9:5]) && ({27'd0, table_field} < N_MEMBERS);
  wire in_drops = (addr_reg[9:5] == R_DROPS[9:5]) && ({27'd0, table_field} < N_MEMBERS);

  // SHADOWED CONFIGURATION
  reg [REG_W-1:0] cap_host_reg;
  reg [REG_W-1:0] ksigma2_host_reg;
  reg [REG_W-1:0] gains_host_reg;
  reg [REG_W-1:0] drop_epochs_host_reg;
  reg [REG_W-1:0] min_pairs_host_reg;
  localparam [REG_W-1:0] GAINS_MASK = 32'h0000_1F1F;

  always @(posedge clk) begin
    if (rst) begin
      cap_host_reg         <= CAP_RESET;
      ksigma2_host_reg     <= KSIGMA2_RESET;
      gains_host_reg       <= GAINS_RESET;
      drop_epochs_host_reg <= DROP_EPOCHS_RESET;
      min_pairs_host_reg   <= MIN_PAIRS_RESET;
      cap                  <= CAP_RESET;
      ksigma2              <= KSIGMA2_RESET;
      gains                <= GAINS_RESET;
      drop_epochs          <= DROP_EPOCHS_RESET;
      min_pairs            <= MIN_PAIRS_RESET;
    end else begin
      if (host_write) begin
        case (addr_reg)
          R_CAP:         cap_host_reg <= wdata_reg;
          R_KSIGMA2:     ksigma2_host_reg <= wdata_reg;
          R_GAINS:       gains_host_reg <= wdata_reg & GAINS_MASK;
          R_DROP_EPOCHS: drop_epochs_host_reg <= {16'd0, wdata_reg[15:0]};
          R_MIN_PAIRS:   min_pairs_host_reg <= wdata_reg;
          default:       ;
        endcase
      end
      if (epoch_tick) begin
        cap         <= cap_host_reg;
        ksigma2     <= ksigma2_host_reg;
        gains       <= gains_host_reg;
        drop_epochs <= drop_epochs_host_reg;
        min_pairs   <= min_pairs_host_reg;
      end
    end
  end

  // PER-MEMBER REGISTERS
  wire [N_MEMBERS*REG_W-1:0] default_host;
  wire [N_MEMBERS*REG_W-1:0] drop_counts;
  wire [N_MEMBERS*REG_W-1:0] member_regs;
  wire [      N_MEMBERS-1:0] dropped;
  wire [      N_MEMBERS-1:0] unavailable;

  genvar j;
  generate
    for (j = 0; j < N_MEMBERS; j = j + 1) begin : g_member
      reg  [ REG_W-1:0] default_host_reg;
      reg  [ REG_W-1:0] default_reg;
      wire [ REG_W-1:0] drop_count;
      reg  [ REG_W-1:0] member_word;
      wire [DATA_W-1:0] frequency = frequencies[DATA_W*j+:DATA_W];
      wire [DATA_W-1:0] variance = variances[DATA_W*j+:DATA_W];

      always @(posedge clk) begin
        if (rst) begin
          default_host_reg <= DEFAULT_RESET;
          default_reg      <= DEFAULT_RESET;
        end else begin
          if (host_write && in_default && table_field == j) begin
            default_host_reg <= wdata_reg;
          end
          if (epoch_tick) begin
            default_reg <= default_host_reg;
          end
        end
      end

      skd_event_counter #(
          .WIDTH     (REG_W),
          .CLEAR_RULE("CLEAR_WINS")
      ) u_drop_count (
          .clk  (clk),
          .rst  (rst),
          .clear(host_write && in_drops && table_field == j),
          .step (new_drop[j]),
          .count(drop_count)
      );

      always @(*) begin
        member_word = {REG_W{1'b0}};
        case (addr_reg[4:2])
          3'd0: member_word[WEIGHT_W-1:0] = weights[WEIGHT_W*j+:WEIGHT_W];
          3'd1: member_word = frequency[31:0];
          3'd2: member_word = frequency[63:32];
          3'd3: member_word[DROP_W-1:0] = drops[DROP_W*j+:DROP_W];
          3'd4: member_word = variance[31:0];
          3'd5: member_word = variance[63:32];
          3'd6: member_word[FLAG_W-1:0] = flags[FLAG_W*j+:FLAG_W];
          default: ;
        endcase
      end

      assign default_host[REG_W*j+:REG_W] = default_host_reg;
      assign default_avar[REG_W*j+:REG_W] = default_reg;
      assign drop_counts[REG_W*j+:REG_W]  = drop_count;
      assign member_regs[REG_W*j+:REG_W]  = member_word;
      assign dropped[j]                   = |drops[DROP_W*j+:DROP_W];
      assign unavailable[j]               = flags[FLAG_W*j+2];
    end
  endgenerate

  // WEIGHT ERRORS
  wire [REG_W-1:0] weight_errors;
  reg              weight_error_reg;
  wire             weight_errors_clear = host_write && addr_reg == R_WEIGHT_ERRORS;

  always @(posedge clk) begin
    if (rst) begin
      weight_error_reg <= 1'b0;
    end else begin
      if (weight_errors_clear) begin
        weight_error_reg <= 1'b0;
      end else if (check_done && check_error) begin
        weight_error_reg <= 1'b1;
      end
    end
  end

  skd_event_counter #(
      .WIDTH     (REG_W),
      .CLEAR_RULE("CLEAR_WINS")
  ) u_weight_errors (
      .clk  (clk),
      .rst  (rst),
      .clear(weight_errors_clear),
      .step (check_done && check_error),
      .count(weight_errors)
  );

  // READ MUX
  // Member fields are picked by compare, because the offset can name a
  // member past N_MEMBERS.
  reg [REG_W-1:0] table_default;
  reg [REG_W-1:0] table_drops;
  reg [REG_W-1:0] member_word_selected;
  integer member_index;

  always @(*) begin
    table_default        = {REG_W{1'b0}};
    table_drops          = {REG_W{1'b0}};
    member_word_selected = {REG_W{1'b0}};
    for (member_index = 0; member_index < N_MEMBERS; member_index = member_index + 1) begin
      if ({27'd0, table_field} == member_index) begin
        table_default = default_host[REG_W*member_index+:REG_W];
        table_drops   = drop_counts[REG_W*member_index+:REG_W];
      end
      if ({27'd0, member_field} == member_index) begin
        member_word_selected = member_regs[REG_W*member_index+:REG_W];
      end
    end
  end

  reg  [REG_W-1:0] read_word;
  reg              known;
  reg              writable;
  wire [      7:0] dropped_byte = {{(8 - N_MEMBERS) {1'b0}}, dropped};
  wire [      7:0] unavailable_byte = {{(8 - N_MEMBERS) {1'b0}}, unavailable};

  always @(*) begin
    read_word = {REG_W{1'b0}};
    known     = 1'b1;
    writable  = 1'b0;
    case (addr_reg)
      R_CAP: begin
        read_word = cap_host_reg;
        writable  = 1'b1;
      end
      R_KSIGMA2: begin
        read_word = ksigma2_host_reg;
        writable  = 1'b1;
      end
      R_GAINS: begin
        read_word = gains_host_reg;
        writable  = 1'b1;
      end
      R_DROP_EPOCHS: begin
        read_word = drop_epochs_host_reg;
        writable  = 1'b1;
      end
      R_MIN_PAIRS: begin
        read_word = min_pairs_host_reg;
        writable  = 1'b1;
      end
      R_STATUS: read_word = {status[7:0], 7'd0, weight_error_reg, unavailable_byte, dropped_byte};
      R_WEIGHT_ERRORS: begin
        read_word = weight_errors;
        writable  = 1'b1;
      end
      R_CHECK_SUM: read_word = check_sum;
      R_PHASE_LO: read_word = phase[31:0];
      R_PHASE_HI: read_word = phase[63:32];
      default: begin
        if (in_default) begin
          read_word = table_default;
          writable  = 1'b1;
        end else if (in_drops) begin
          read_word = table_drops;
          writable  = 1'b1;
        end else if (in_member && addr_reg[4:2] != 3'd7) begin
          read_word = member_word_selected;
        end else begin
          known = 1'b0;
        end
      end
    endcase
    if (addr_reg[1:0] != 2'b00) begin
      known = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s_reg_ack   <= 1'b0;
      s_reg_rdata <= {REG_W{1'b0}};
      s_reg_err   <= 1'b0;
    end else begin
      s_reg_ack   <= pending_reg;
      s_reg_err   <= pending_reg && (!known || (write_reg && !writable));
      s_reg_rdata <= (pending_reg && known && !write_reg) ? read_word : {REG_W{1'b0}};
    end
  end

endmodule
