// Epoch results, the published set, counters and the host and load/store reads.
`include "skd_defines.vh"

module skd_pm_regs (
    input wire clk,
    input wire rst,
    input wire active,

    // EPOCH EVENTS
    input wire        epoch_tick,
    input wire        program_start,
    input wire [15:0] tick_tag,
    input wire [ 7:0] tod_generation,
    input wire [ 1:0] gnss_mode,

    // MEASUREMENTS
    input wire        ag_done,
    input wire [63:0] ag_value,
    input wire        ag_restart,
    input wire        ag_fault,
    input wire        et_done,
    input wire [63:0] et_value,
    input wire        et_far,
    input wire        ab_done,
    input wire        ab_first,
    input wire        ab_step,
    input wire [63:0] ab_value,
    input wire        b_old,

    // HOST REGISTERS
    input  wire                       s_reg_req,
    input  wire                       s_reg_write,
    input  wire [                9:2] s_reg_word,
    output reg                        s_reg_ack,
    output reg  [`SKD_REG_DATA_W-1:0] s_reg_rdata,
    output reg                        s_reg_err,

    // MICROPROGRAM LOAD/STORE
    input  wire                      s_ls_rd,
    input  wire [`SKD_LS_ADDR_W-1:0] s_ls_addr,
    output reg  [`SKD_LS_DATA_W-1:0] s_ls_rdata,

    // READING FOR THE FIBER UNIT
    output wire        m_reading_valid,
    output wire [15:0] m_reading_tag,
    output wire [63:0] m_reading_value,
    output wire [ 7:0] m_reading_generation,
    output wire        m_reading_usable
);

  localparam [1:0] MODE_TRACK = 2'd0;

  // HOST OFFSETS
  localparam [9:0] REG_STATUS = 10'h000;
  localparam [9:0] REG_COUNTER_BASE = 10'h004;  // 0x004 to 0x00C
  localparam [9:0] REG_X_AG_LOW = 10'h010;
  localparam [9:0] REG_X_AG_HIGH = 10'h014;
  localparam [9:0] REG_X_AB_LOW = 10'h018;
  localparam [9:0] REG_X_AB_HIGH = 10'h01C;
  localparam [9:0] REG_X_BG_LOW = 10'h020;
  localparam [9:0] REG_X_BG_HIGH = 10'h024;
  localparam [9:0] REG_E_T_LOW = 10'h028;
  localparam [9:0] REG_E_T_HIGH = 10'h02C;

  // LOAD/STORE WORDS
  localparam [11:0] LS_VALID = `SKD_LS_BASE_PM;
  localparam [11:0] LS_X_AG = LS_VALID + 12'h001;
  localparam [11:0] LS_X_AB = LS_VALID + 12'h002;
  localparam [11:0] LS_X_BG = LS_VALID + 12'h003;
  localparam [11:0] LS_E_T = LS_VALID + 12'h004;
  localparam [11:0] LS_COUNTER_BASE = LS_VALID + 12'h008;
  localparam [11:0] LS_SPAN = 12'h040;

  localparam NUM_COUNTERS = 3;

  // EPOCH RESULTS
  // Validity is cleared at every tick, so a result counts only in the epoch
  // of its input.
  wire        tick_take = active & epoch_tick;

  reg  [63:0] ag_reg;
  reg  [63:0] et_reg;
  reg         ag_valid_reg;
  reg         ag_restart_reg;
  reg         et_valid_reg;
  reg         ab_valid_reg;
  reg         ab_restart_reg;
  reg         ag_fault_reg;
  reg         ab_step_event_reg;
  reg         b_old_event_reg;

  always @(posedge clk) begin
    if (rst) begin
      ag_reg            <= 64'd0;
      et_reg            <= 64'd0;
      ag_valid_reg      <= 1'b0;
      ag_restart_reg    <= 1'b0;
      et_valid_reg      <= 1'b0;
      ab_valid_reg      <= 1'b0;
      ab_restart_reg    <= 1'b0;
      ag_fault_reg      <= 1'b0;
      ab_step_event_reg <= 1'b0;
      b_old_event_reg   <= 1'b0;
    end else begin
      ag_fault_reg      <= ag_done & ag_fault;
      ab_step_event_reg <= ab_done & ab_step;
      b_old_event_reg   <= b_old;
      if (tick_take) begin
        ag_valid_reg <= 1'b0;
        et_valid_reg <= 1'b0;
        ab_valid_reg <= 1'b0;
      end else begin
        if (ag_done) begin
          ag_reg         <= ag_value;
          ag_valid_reg   <= 1'b1;
          ag_restart_reg <= ag_restart;
        end
        if (et_done) begin
          et_reg       <= et_value;
          et_valid_reg <= ~et_far;
        end
        if (ab_done) begin
          ab_valid_reg   <= ~ab_step;
          ab_restart_reg <= ab_first;
        end
      end
    end
  end

  // B AGAINST GNSS
  wire [63:0] bg_value;

  skd_gref_add u_bg (
      .clk(clk),
      .a  (ag_reg),
      .b  (ab_value),
      .sub(1'b1),
      .sum(bg_value)
  );

  // PUBLISHED SET
  // The set of an epoch is frozen at the program start, so the program
  // reads one consistent set however long it runs.
  reg [63:0] pub_ag_reg;
  reg [63:0] pub_ab_reg;
  reg [63:0] pub_bg_reg;
  reg [63:0] pub_et_reg;
  reg [ 5:0] pub_flags_reg;
  reg [ 7:0] pub_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      pub_ag_reg    <= 64'd0;
      pub_ab_reg    <= 64'd0;
      pub_bg_reg    <= 64'd0;
      pub_et_reg    <= 64'd0;
      pub_flags_reg <= 6'd0;
      pub_count_reg <= 8'd0;
    end else if (active && program_start) begin
      pub_ag_reg <= ag_valid_reg ? ag_reg : 64'd0;
      pub_ab_reg <= ab_valid_reg ? ab_value : 64'd0;
      pub_bg_reg <= (ag_valid_reg && ab_valid_reg) ? bg_value : 64'd0;
      pub_et_reg <= et_valid_reg ? et_reg : 64'd0;
      pub_flags_reg <= {
        ab_valid_reg & ab_restart_reg,
        ag_valid_reg & ag_restart_reg,
        et_valid_reg,
        ag_valid_reg & ab_valid_reg,
        ab_valid_reg,
        ag_valid_reg
      };
      pub_count_reg <= pub_count_reg + 8'd1;
    end
  end

  // READING
  // The epoch's tag and generation are taken at its tick. The reading stays
  // usable while GNSS tracks and the generation holds, up to and including
  // the program start that hands it over.
  reg         reading_valid_reg;
  reg  [15:0] reading_tag_reg;
  reg  [63:0] reading_value_reg;
  reg  [ 7:0] reading_generation_reg;
  reg         reading_usable_reg;
  reg  [15:0] epoch_tag_reg;
  reg  [ 7:0] epoch_generation_reg;
  reg         epoch_usable_reg;

  wire        epoch_steady = (gnss_mode == MODE_TRACK) & (tod_generation == epoch_generation_reg);

  always @(posedge clk) begin
    if (rst) begin
      reading_valid_reg      <= 1'b0;
      reading_tag_reg        <= 16'd0;
      reading_value_reg      <= 64'd0;
      reading_generation_reg <= 8'd0;
      reading_usable_reg     <= 1'b0;
      epoch_tag_reg          <= 16'd0;
      epoch_generation_reg   <= 8'd0;
      epoch_usable_reg       <= 1'b0;
    end else begin
      if (tick_take) begin
        epoch_tag_reg        <= tick_tag;
        epoch_generation_reg <= tod_generation;
        epoch_usable_reg     <= (gnss_mode == MODE_TRACK);
      end else if (!epoch_steady) begin
        epoch_usable_reg <= 1'b0;
      end

      reading_valid_reg <= active & program_start & et_valid_reg;
      if (active && program_start) begin
        reading_tag_reg        <= epoch_tag_reg;
        reading_value_reg      <= et_reg;
        reading_generation_reg <= epoch_generation_reg;
        reading_usable_reg     <= epoch_usable_reg & epoch_steady;
      end
    end
  end

  assign m_reading_valid      = reading_valid_reg;
  assign m_reading_tag        = reading_tag_reg;
  assign m_reading_value      = reading_value_reg;
  assign m_reading_generation = reading_generation_reg;
  assign m_reading_usable     = reading_usable_reg;

  // COUNTERS
  // A clear and an event in the same cycle leave the counter at one.
  wire host_req = active & s_reg_req;
  wire host_write = host_req & s_reg_write;
  wire [9:0] host_addr = {s_reg_word, 2'b00};
  wire [NUM_COUNTERS-1:0] events = {b_old_event_reg, ag_fault_reg, ab_step_event_reg};
  wire [31:0] counter[0:NUM_COUNTERS-1];

  genvar c;
  generate
    for (c = 0; c < NUM_COUNTERS; c = c + 1) begin : g_counter
      localparam [9:0] COUNTER_ADDR = REG_COUNTER_BASE + 10'd4 * c;

      skd_event_counter #(
          .WIDTH     (32),
          .CLEAR_RULE("COUNT_AFTER_CLEAR")
      ) u_counter (
          .clk  (clk),
          .rst  (rst),
          .clear(host_write && host_addr == COUNTER_ADDR),
          .step (events[c]),
          .count(counter[c])
      );
    end
  endgenerate

  // HOST READ
  reg       read_pending_reg;
  reg [9:0] read_addr_reg;

  always @(posedge clk) begin
    if (rst) begin
      read_pending_reg <= 1'b0;
      read_addr_reg    <= 10'd0;
      s_reg_ack        <= 1'b0;
      s_reg_rdata      <= 32'd0;
      s_reg_err        <= 1'b0;
    end else begin
      read_pending_reg <= host_req;
      if (host_req) begin
        read_addr_reg <= host_addr;
      end
      s_reg_ack   <= read_pending_reg;
      s_reg_err   <= 1'b0;
      s_reg_rdata <= 32'd0;
      if (read_pending_reg) begin
        case (read_addr_reg)
          REG_STATUS:               s_reg_rdata <= {16'd0, pub_count_reg, 2'd0, pub_flags_reg};
          REG_COUNTER_BASE:         s_reg_rdata <= counter[0];
          REG_COUNTER_BASE + 10'd4: s_reg_rdata <= counter[1];
          REG_COUNTER_BASE + 10'd8: s_reg_rdata <= counter[2];
          REG_X_AG_LOW:             s_reg_rdata <= pub_ag_reg[31:0];
          REG_X_AG_HIGH:            s_reg_rdata <= pub_ag_reg[63:32];
          REG_X_AB_LOW:             s_reg_rdata <= pub_ab_reg[31:0];
          REG_X_AB_HIGH:            s_reg_rdata <= pub_ab_reg[63:32];
          REG_X_BG_LOW:             s_reg_rdata <= pub_bg_reg[31:0];
          REG_X_BG_HIGH:            s_reg_rdata <= pub_bg_reg[63:32];
          REG_E_T_LOW:              s_reg_rdata <= pub_et_reg[31:0];
          REG_E_T_HIGH:             s_reg_rdata <= pub_et_reg[63:32];
          default:                  s_reg_err <= 1'b1;
        endcase
      end
    end
  end

  // LOAD/STORE READ
  reg        ls_read_reg;
  reg [11:0] ls_addr_reg;

  always @(posedge clk) begin
    if (rst) begin
      ls_read_reg <= 1'b0;
      ls_addr_reg <= 12'd0;
      s_ls_rdata  <= 64'd0;
    end else begin
      ls_read_reg <= active & s_ls_rd & (s_ls_addr >= LS_VALID) & (s_ls_addr < LS_VALID + LS_SPAN);
      ls_addr_reg <= s_ls_addr;
      s_ls_rdata  <= 64'd0;
      if (ls_read_reg) begin
        case (ls_addr_reg)
          LS_VALID:                s_ls_rdata <= {48'd0, pub_count_reg, 2'd0, pub_flags_reg};
          LS_X_AG:                 s_ls_rdata <= pub_ag_reg;
          LS_X_AB:                 s_ls_rdata <= pub_ab_reg;
          LS_X_BG:                 s_ls_rdata <= pub_bg_reg;
          LS_E_T:                  s_ls_rdata <= pub_et_reg;
          LS_COUNTER_BASE:         s_ls_rdata <= {32'd0, counter[0]};
          LS_COUNTER_BASE + 12'd1: s_ls_rdata <= {32'd0, counter[1]};
          LS_COUNTER_BASE + 12'd2: s_ls_rdata <= {32'd0, counter[2]};
          default:                 s_ls_rdata <= 64'd0;
        endcase
      end
    end
  end

endmodule
