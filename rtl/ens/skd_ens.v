// AT1 ensemble state, configuration and weight-sum check.
`include "skd_defines.vh"

module skd_ens #(
    parameter N_MEMBERS = 2
) (
    input wire clk,
    input wire rst,

    // EPOCH AND EVENTS
    input  wire epoch_tick,
    output reg  member_drop,

    // HOST REGISTERS
    input  wire                       s_reg_req,
    input  wire                       s_reg_write,
    input  wire [`SKD_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`SKD_REG_DATA_W-1:0] s_reg_wdata,
    output wire                       s_reg_ack,
    output wire [`SKD_REG_DATA_W-1:0] s_reg_rdata,
    output wire                       s_reg_err,

    // MICROPROGRAM LOAD/STORE
    input  wire                      s_ls_rd,
    input  wire                      s_ls_wr,
    input  wire [`SKD_LS_ADDR_W-1:0] s_ls_addr,
    input  wire [`SKD_LS_DATA_W-1:0] s_ls_wdata,
    output wire [`SKD_LS_DATA_W-1:0] s_ls_rdata
);

  localparam DATA_W = `SKD_LS_DATA_W;
  localparam REG_W = `SKD_REG_DATA_W;
  localparam MEMBER_W = (N_MEMBERS > 1) ? $clog2(N_MEMBERS) : 1;
  localparam WEIGHT_W = 31;
  localparam DROP_W = 16;
  localparam FLAG_W = 4;
  localparam [WEIGHT_W-1:0] WEIGHT_ONE = 31'h4000_0000;

  // LOAD/STORE MAP (word addresses)
  localparam [11:0] LS_PHASE = 12'h200;
  localparam [11:0] LS_DAC_LAST = 12'h201;
  localparam [11:0] LS_GAINS = 12'h202;
  localparam [11:0] LS_CAP = 12'h203;
  localparam [11:0] LS_KSIGMA2 = 12'h204;
  localparam [11:0] LS_DROP_EPOCHS = 12'h205;
  localparam [11:0] LS_MIN_PAIRS = 12'h206;
  localparam [11:0] LS_CHECK = 12'h208;
  localparam [11:0] LS_STATUS = 12'h209;
  localparam [11:0] LS_SCRATCH0 = 12'h20A;
  localparam [11:0] LS_SCRATCH1 = 12'h20B;
  localparam [7:0] LS_MEMBER_PAGE = 8'h21;  // 0x210 + 16 j

  // words of a member block
  localparam [3:0] W_WEIGHT = 4'd0;
  localparam [3:0] W_FREQ = 4'd1;
  localparam [3:0] W_FREQ_GNSS = 4'd2;
  localparam [3:0] W_REF_LAST = 4'd3;
  localparam [3:0] W_GNSS_LAST = 4'd4;
  localparam [3:0] W_VARIANCE = 4'd5;
  localparam [3:0] W_DROP = 4'd6;
  localparam [3:0] W_FLAGS = 4'd7;
  localparam [3:0] W_DEFAULT = 4'd8;
  localparam [3:0] W_DROP_EVENT = 4'd9;  // write only, counts one drop

  // member flag bits
  localparam F_UNAVAILABLE = 2;

  // RESET WINDOW
  reg live_reg;

  always @(posedge clk) begin
    live_reg <= ~rst;
  end

  wire tick = epoch_tick & live_reg;
  wire ls_rd = s_ls_rd & live_reg;
  wire ls_wr = s_ls_wr & live_reg;

  // CONFIGURATION
  wire [REG_W-1:0] cap;
  wire [REG_W-1:0] ksigma2;
  wire [REG_W-1:0] gains;
  wire [REG_W-1:0] drop_epochs;
  wire [REG_W-1:0] min_pairs;
  wire [N_MEMBERS*REG_W-1:0] default_avar;

  // MEMBER DECODE
  wire [3:0] ls_word = s_ls_addr[3:0];
  wire [3:0] ls_member_field = s_ls_addr[7:4] - 4'd1;
  wire [MEMBER_W-1:0] ls_member = ls_member_field[MEMBER_W-1:0];
  wire ls_in_member = (s_ls_addr[11:4] >= LS_MEMBER_PAGE) &&
      (s_ls_addr[11:8] == 4'h2) && ({28'd0, ls_member_field} < N_MEMBERS);

  // GLOBAL STATE
  reg [DATA_W-1:0] phase_reg;
  reg [DATA_W-1:0] dac_last_reg;
  reg [DATA_W-1:0] status_reg;
  reg [DATA_W-1:0] scratch0_reg;
  reg [DATA_W-1:0] scratch1_reg;

  always @(posedge clk) begin
    if (rst) begin
      phase_reg    <= {DATA_W{1'b0}};
      dac_last_reg <= {DATA_W{1'b0}};
      status_reg   <= {DATA_W{1'b0}};
      scratch0_reg <= {DATA_W{1'b0}};
      scratch1_reg <= {DATA_W{1'b0}};
    end else if (ls_wr) begin
      case (s_ls_addr)
        LS_PHASE:    phase_reg <= s_ls_wdata;
        LS_DAC_LAST: dac_last_reg <= s_ls_wdata;
        LS_STATUS:   status_reg <= s_ls_wdata;
        LS_SCRATCH0: scratch0_reg <= s_ls_wdata;
        LS_SCRATCH1: scratch1_reg <= s_ls_wdata;
        default:     ;
      endcase
    end
  end

  // MEMBER STATE
  wire [N_MEMBERS*WEIGHT_W-1:0] weights;
  wire [  N_MEMBERS*DATA_W-1:0] frequencies;
  wire [  N_MEMBERS*DATA_W-1:0] variances;
  wire [  N_MEMBERS*DROP_W-1:0] drops;
  wire [  N_MEMBERS*FLAG_W-1:0] flags;
  wire [         N_MEMBERS-1:0] dropped;
  wire [         N_MEMBERS-1:0] unavailable;
  wire [         N_MEMBERS-1:0] new_drop;
  wire [  N_MEMBERS*DATA_W-1:0] member_words;

  genvar j;
  generate
    for (j = 0; j < N_MEMBERS; j = j + 1) begin : g_member
      reg  [WEIGHT_W-1:0] weight_reg;
      reg  [  DATA_W-1:0] frequency_reg;
      reg  [  DATA_W-1:0] frequency_gnss_reg;
      reg  [  DATA_W-1:0] ref_last_reg;
      reg  [  DATA_W-1:0] gnss_last_reg;
      reg  [  DATA_W-1:0] variance_reg;
      reg  [  DROP_W-1:0] drop_reg;
      reg  [  FLAG_W-1:0] flags_reg;
      wire                write = ls_wr && ls_in_member && (ls_member == j);
      reg  [  DATA_W-1:0] word;

      always @(posedge clk) begin
        if (rst) begin
          weight_reg         <= (j == 0) ? WEIGHT_ONE : {WEIGHT_W{1'b0}};
          frequency_reg      <= {DATA_W{1'b0}};
          frequency_gnss_reg <= {DATA_W{1'b0}};
          ref_last_reg       <= {DATA_W{1'b0}};
          gnss_last_reg      <= {DATA_W{1'b0}};
          variance_reg       <= {DATA_W{1'b0}};
          drop_reg           <= {DROP_W{1'b0}};
          flags_reg          <= {FLAG_W{1'b0}};
        end else if (write) begin
          case (ls_word)
            W_WEIGHT:    weight_reg <= s_ls_wdata[WEIGHT_W-1:0];
            W_FREQ:      frequency_reg <= s_ls_wdata;
            W_FREQ_GNSS: frequency_gnss_reg <= s_ls_wdata;
            W_REF_LAST:  ref_last_reg <= s_ls_wdata;
            W_GNSS_LAST: gnss_last_reg <= s_ls_wdata;
            W_VARIANCE:  variance_reg <= s_ls_wdata;
            W_DROP:      drop_reg <= s_ls_wdata[DROP_W-1:0];
            W_FLAGS:     flags_reg <= s_ls_wdata[FLAG_W-1:0];
            default:     ;
          endcase
        end
      end

      always @(*) begin
        word = {DATA_W{1'b0}};
        case (ls_word)
          W_WEIGHT:    word[WEIGHT_W-1:0] = weight_reg;
          W_FREQ:      word = frequency_reg;
          W_FREQ_GNSS: word = frequency_gnss_reg;
          W_REF_LAST:  word = ref_last_reg;
          W_GNSS_LAST: word = gnss_last_reg;
          W_VARIANCE:  word = variance_reg;
          W_DROP:      word[DROP_W-1:0] = drop_reg;
          W_FLAGS:     word[FLAG_W-1:0] = flags_reg;
          W_DEFAULT:   word[REG_W-1:0] = default_avar[REG_W*j+:REG_W];
          default:     ;
        endcase
      end

      assign weights[WEIGHT_W*j+:WEIGHT_W] = weight_reg;
      assign frequencies[DATA_W*j+:DATA_W] = frequency_reg;
      assign variances[DATA_W*j+:DATA_W] = variance_reg;
      assign drops[DROP_W*j+:DROP_W] = drop_reg;
      assign flags[FLAG_W*j+:FLAG_W] = flags_reg;
      assign dropped[j] = |drop_reg;
      assign unavailable[j] = flags_reg[F_UNAVAILABLE];
      assign new_drop[j] = write && (ls_word == W_DROP_EVENT);
      assign member_words[DATA_W*j+:DATA_W] = word;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      member_drop <= 1'b0;
    end else begin
      member_drop <= |new_drop;
    end
  end

  // WEIGHT-SUM CHECK
  wire        check_start = ls_wr && (s_ls_addr == LS_CHECK);
  wire        check_done;
  wire        check_error;
  wire [31:0] check_sum;

  skd_ens_check #(
      .N_MEMBERS(N_MEMBERS),
      .WEIGHT_W (WEIGHT_W)
  ) u_check (
      .clk     (clk),
      .rst     (rst),
      .start   (check_start),
      .weights (weights),
      .inactive(dropped | unavailable),
      .done    (check_done),
      .error   (check_error),
      .sum     (check_sum)
  );

  // member word picked by compare, because the field can pass N_MEMBERS
  reg     [DATA_W-1:0] member_selected;
  integer              member_index;

  always @(*) begin
    member_selected = {DATA_W{1'b0}};
    for (member_index = 0; member_index < N_MEMBERS; member_index = member_index + 1) begin
      if ({28'd0, ls_member_field} == member_index) begin
        member_selected = member_words[DATA_W*member_index+:DATA_W];
      end
    end
  end

  // READ PIPELINE
  // Every word is a flop, so the word is registered in the cycle after the
  // request and driven in the cycle after that.
  reg [DATA_W-1:0] ls_word_value;

  always @(*) begin
    ls_word_value = {DATA_W{1'b0}};
    case (s_ls_addr)
      LS_PHASE:       ls_word_value = phase_reg;
      LS_DAC_LAST:    ls_word_value = dac_last_reg;
      LS_GAINS:       ls_word_value[REG_W-1:0] = gains;
      LS_CAP:         ls_word_value[REG_W-1:0] = cap;
      LS_KSIGMA2:     ls_word_value[REG_W-1:0] = ksigma2;
      LS_DROP_EPOCHS: ls_word_value[REG_W-1:0] = drop_epochs;
      LS_MIN_PAIRS:   ls_word_value[REG_W-1:0] = min_pairs;
      LS_CHECK:       ls_word_value[31:0] = check_sum;
      LS_STATUS:      ls_word_value = status_reg;
      LS_SCRATCH0:    ls_word_value = scratch0_reg;
      LS_SCRATCH1:    ls_word_value = scratch1_reg;
      default: begin
        if (ls_in_member) begin
          ls_word_value = member_selected;
        end
      end
    endcase
  end

  reg              read_reg;
  reg [DATA_W-1:0] read_word_reg;
  reg [DATA_W-1:0] rdata_reg;

  always @(posedge clk) begin
    if (rst) begin
      read_reg      <= 1'b0;
      read_word_reg <= {DATA_W{1'b0}};
      rdata_reg     <= {DATA_W{1'b0}};
    end else begin
      read_reg      <= ls_rd;
      read_word_reg <= ls_rd ? ls_word_value : {DATA_W{1'b0}};
      rdata_reg     <= read_reg ? read_word_reg : {DATA_W{1'b0}};
    end
  end

  assign s_ls_rdata = rdata_reg;

  // HOST REGISTERS
  // The acknowledge register starts from any value, so it is held low
  // while rst is high, its first cycle included.
  wire reg_ack;

  assign s_reg_ack = reg_ack & ~rst;

  skd_ens_host #(
      .N_MEMBERS(N_MEMBERS),
      .WEIGHT_W (WEIGHT_W),
      .DROP_W   (DROP_W),
      .FLAG_W   (FLAG_W)
  ) u_host (
      .clk         (clk),
      .rst         (rst),
      .live        (live_reg),
      .epoch_tick  (tick),
      .s_reg_req   (s_reg_req),
      .s_reg_write (s_reg_write),
      .s_reg_addr  (s_reg_addr),
      .s_reg_wdata (s_reg_wdata),
      .s_reg_ack   (reg_ack),
      .s_reg_rdata (s_reg_rdata),
      .s_reg_err   (s_reg_err),
      .phase       (phase_reg),
      .status      (status_reg[7:0]),
      .weights     (weights),
      .frequencies (frequencies),
      .variances   (variances),
      .drops       (drops),
      .flags       (flags),
      .new_drop    (new_drop),
      .check_done  (check_done),
      .check_error (check_error),
      .check_sum   (check_sum),
      .cap         (cap),
      .ksigma2     (ksigma2),
      .gains       (gains),
      .drop_epochs (drop_epochs),
      .min_pairs   (min_pairs),
      .default_avar(default_avar)
  );

endmodule
