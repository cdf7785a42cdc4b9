// Allan estimator state: phase rings, sums of squares and published results.
`include "skd_defines.vh"

module skd_avar #(
    parameter N_TAU = 17
) (
    input wire clk,
    input wire rst,

    // EPOCH
    input wire        epoch_tick,
    input wire        interval_changed,
    input wire [19:0] interval_us,

    // HOST REGISTERS
    input  wire                       s_reg_req,
    input  wire                       s_reg_write,
    input  wire [`SKD_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`SKD_REG_DATA_W-1:0] s_reg_wdata,
    output wire                       s_reg_ack,
    output reg  [`SKD_REG_DATA_W-1:0] s_reg_rdata,
    output reg                        s_reg_err,

    // MICROPROGRAM LOAD/STORE
    input  wire                      s_ls_rd,
    input  wire                      s_ls_wr,
    input  wire [`SKD_LS_ADDR_W-1:0] s_ls_addr,
    input  wire [`SKD_LS_DATA_W-1:0] s_ls_wdata,
    output wire [`SKD_LS_DATA_W-1:0] s_ls_rdata
);

  localparam LEVEL_W = $clog2(N_TAU);
  localparam DATA_W = `SKD_LS_DATA_W;
  localparam REG_W = `SKD_REG_DATA_W;
  localparam SERIES = 3;
  localparam RESULT_WORDS = 4;
  localparam SAMPLE_DEPTH = N_TAU * SERIES * 16;
  localparam SAMPLE_ADDR_W = $clog2(SAMPLE_DEPTH);
  localparam RING_W = SAMPLE_ADDR_W - 4;
  localparam SUM_DEPTH = N_TAU * 8;
  localparam SUM_ADDR_W = LEVEL_W + 3;
  localparam RESULT_DEPTH = N_TAU * RESULT_WORDS;
  localparam RESULT_ADDR_W = LEVEL_W + 2;
  localparam [REG_W-1:0] FLOOR_RESET = 32'h0D80_0000;  // 2^-100

  // LOAD/STORE MAP (word addresses)
  localparam [11:0] LS_DUE = 12'h300;
  localparam [11:0] LS_STATE = 12'h301;
  localparam [11:0] LS_VALID = 12'h302;
  localparam [11:0] LS_FLOOR = 12'h303;
  localparam [11:0] LS_INTERVAL = 12'h304;
  localparam [11:0] LS_SCRATCH0 = 12'h305;
  localparam [11:0] LS_SCRATCH1 = 12'h306;
  localparam [11:0] LS_SCRATCH2 = 12'h307;
  localparam [11:0] LS_TAU0 = 12'h308;  // 0x308 to 0x30B
  localparam [1:0] LS_LEVEL_PAGE = 2'b01;  // 0x400 + 32 k

  // words of a level block
  localparam [4:0] W_PAIRS = 5'd6;
  localparam [4:0] W_COMMIT = 5'd7;
  localparam [4:0] W_LAG1 = 5'd8;  // 8 to 10
  localparam [4:0] W_LAG2 = 5'd11;  // 11 to 13
  localparam [4:0] W_NEW = 5'd16;  // 16 to 18
  localparam [4:0] W_RESULT = 5'd24;  // 24 to 27

  // read sources
  localparam [1:0] SRC_FLOP = 2'd0;
  localparam [1:0] SRC_SAMPLE = 2'd1;
  localparam [1:0] SRC_SUM = 2'd2;

  // RESET WINDOW
  // Nothing is accepted in reset or in the first cycle after it.
  reg live_reg;

  always @(posedge clk) begin
    live_reg <= ~rst;
  end

  wire                tick = epoch_tick & live_reg;

  // SCHEDULER
  wire [   N_TAU-1:0] due;
  wire [   N_TAU-1:0] committed;
  wire [   N_TAU-1:0] pair_ok;
  wire [ 4*N_TAU-1:0] pointers;
  wire [16*N_TAU-1:0] slot_valid;
  wire [ LEVEL_W-1:0] rotate_level;
  wire [ LEVEL_W-1:0] last_due;
  wire                restarted;
  wire                missed;
  wire                restart_now;

  reg                 restart_pending_reg;
  reg  [         2:0] valid_bits_reg;
  reg  [         2:0] valid_bits_next;
  wire                sample_valid = &valid_bits_reg;
  wire                commit;
  wire [ LEVEL_W-1:0] ls_level;

  skd_avar_sched #(
      .N_TAU  (N_TAU),
      .LEVEL_W(LEVEL_W)
  ) u_sched (
      .clk          (clk),
      .rst          (rst),
      .epoch_tick   (tick),
      .restart      (interval_changed | restart_pending_reg),
      .sample_valid (sample_valid),
      .commit       (commit),
      .commit_level (ls_level),
      .due          (due),
      .committed    (committed),
      .pair_ok      (pair_ok),
      .pointers     (pointers),
      .slot_valid   (slot_valid),
      .restart_now  (restart_now),
      .rotate_level (rotate_level),
      .last_due     (last_due),
      .restarted_reg(restarted),
      .missed_reg   (missed)
  );


  // LOAD/STORE DECODE
  wire       ls_rd = s_ls_rd & live_reg;
  wire       ls_wr = s_ls_wr & live_reg;
  wire [4:0] ls_word = s_ls_addr[4:0];
  wire [4:0] ls_level_field = s_ls_addr[9:5];
  assign ls_level = ls_level_field[LEVEL_W-1:0];
  wire ls_in_level = (s_ls_addr[11:10] == LS_LEVEL_PAGE) && ({27'd0, ls_level_field} < N_TAU);

  reg [N_TAU*8-1:0] sum_written_reg;

  // PER-LEVEL SELECTION
  // The level field can name a level past N_TAU, so every per-level flag is
  // picked by an explicit compare rather than by an index.
  reg level_open;
  reg level_pair_ok;
  reg [3:0] level_pointer;
  reg [15:0] level_slots;
  reg [7:0] level_sums_written;
  integer select_index;

  always @(*) begin
    level_open         = 1'b0;
    level_pair_ok      = 1'b0;
    level_pointer      = 4'd0;
    level_slots        = 16'd0;
    level_sums_written = 8'd0;
    for (select_index = 0; select_index < N_TAU; select_index = select_index + 1) begin
      if ({27'd0, ls_level_field} == select_index) begin
        level_open         = due[select_index] & ~committed[select_index];
        level_pair_ok      = pair_ok[select_index];
        level_pointer      = pointers[4*select_index+:4];
        level_slots        = slot_valid[16*select_index+:16];
        level_sums_written = sum_written_reg[8*select_index+:8];
      end
    end
  end

  wire ls_level_due = ls_in_level && level_open;
  wire ls_pair_ok = ls_in_level && level_pair_ok;

  wire ls_sum_word = ls_in_level && (ls_word <= W_PAIRS);
  wire ls_lag1_word = ls_in_level && (ls_word >= W_LAG1) && (ls_word < W_LAG1 + SERIES);
  wire ls_lag2_word = ls_in_level && (ls_word >= W_LAG2) && (ls_word < W_LAG2 + SERIES);
  wire ls_new_word = ls_in_level && (ls_word >= W_NEW) && (ls_word < W_NEW + SERIES);
  wire ls_result_word = ls_in_level && (ls_word >= W_RESULT) && (ls_word < W_RESULT + RESULT_WORDS);

  assign commit = ls_wr && ls_in_level && (ls_word == W_COMMIT);

  // ring slot of the access: the next slot, or m_k or 2 m_k before it
  wire [3:0] level_lag = (ls_level_field >= 5'd3) ? 4'd8 : (4'd1 << ls_level_field[1:0]);
  reg  [3:0] ls_slot;
  reg  [1:0] ls_series;

  always @(*) begin
    ls_slot   = level_pointer;
    ls_series = ls_word[1:0];
    if (ls_lag1_word) begin
      ls_slot   = level_pointer - level_lag;
      ls_series = ls_word[1:0];
    end else if (ls_lag2_word) begin
      ls_slot   = level_pointer - {level_lag[2:0], 1'b0};
      ls_series = ls_word[1:0] + 2'd1;  // words 11 to 13
    end
  end

  // 3 k + series, narrowed to the ring count of the build
  /* verilator lint_off UNUSEDSIGNAL */
  wire [6:0] ring_index = {1'b0, ls_level_field, 1'b0} + {2'b00, ls_level_field} + {5'd0, ls_series};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SAMPLE_ADDR_W-1:0] sample_addr = {ring_index[RING_W-1:0], ls_slot};
  wire slot_is_valid = level_slots[ls_slot];

  // SAMPLE RING
  wire sample_read = ls_rd && (ls_lag1_word || ls_lag2_word);
  wire sample_write = ls_wr && ls_new_word && ls_level_due;
  wire [DATA_W-1:0] sample_rdata;

  skd_ram_1rw #(
      .DEPTH (SAMPLE_DEPTH),
      .WIDTH (DATA_W),
      .ADDR_W(SAMPLE_ADDR_W)
  ) u_samples (
      .clk  (clk),
      .en   (sample_read | sample_write),
      .write(sample_write),
      .addr (sample_addr),
      .wdata(s_ls_wdata),
      .rdata(sample_rdata)
  );

  // SUMS OF SQUARES AND PAIR COUNTS
  // A word reads as zero until it has been written since the last restart,
  // and a write lands only while the level's current pair counts.
  wire sum_read = ls_rd && ls_sum_word;
  wire sum_write = ls_wr && ls_sum_word && ls_pair_ok;
  wire [SUM_ADDR_W-1:0] sum_addr = {ls_level, ls_word[2:0]};
  wire [DATA_W-1:0] sum_rdata;
  wire sum_is_written = level_sums_written[ls_word[2:0]];

  skd_ram_1rw #(
      .DEPTH (SUM_DEPTH),
      .WIDTH (DATA_W),
      .ADDR_W(SUM_ADDR_W)
  ) u_sums (
      .clk  (clk),
      .en   (sum_read | sum_write),
      .write(sum_write),
      .addr (sum_addr),
      .wdata(s_ls_wdata),
      .rdata(sum_rdata)
  );

  always @(posedge clk) begin
    if (rst || restart_now) begin
      sum_written_reg <= {N_TAU * 8{1'b0}};
    end else begin
      for (select_index = 0; select_index < N_TAU; select_index = select_index + 1) begin
        if (sum_write && {27'd0, ls_level_field} == select_index) begin
          sum_written_reg[8*select_index+:8] <= level_sums_written | (8'd1 << ls_word[2:0]);
        end
      end
    end
  end

  // RESULTS
  // The program writes the results, and the host reads them through the
  // second port. Level 0 is also kept in flops for the ensemble section.
  wire result_write = ls_wr && ls_result_word;
  wire [RESULT_ADDR_W-1:0] result_wr_addr = {ls_level, ls_word[1:0]};
  reg [N_TAU*RESULT_WORDS-1:0] result_written_reg;
  reg [DATA_W-1:0] tau0_reg[0:RESULT_WORDS-1];
  wire result_rd_en;
  wire [RESULT_ADDR_W-1:0] result_rd_addr;
  wire [DATA_W-1:0] result_rdata;

  skd_ram_1r1w #(
      .DEPTH (RESULT_DEPTH),
      .WIDTH (DATA_W),
      .ADDR_W(RESULT_ADDR_W)
  ) u_results (
      .clk    (clk),
      .wr_en  (result_write),
      .wr_addr(result_wr_addr),
      .wr_data(s_ls_wdata),
      .rd_en  (result_rd_en),
      .rd_addr(result_rd_addr),
      .rd_data(result_rdata)
  );

  integer word_index;

  always @(posedge clk) begin
    if (rst || restart_now) begin
      result_written_reg <= {N_TAU * RESULT_WORDS{1'b0}};
      for (word_index = 0; word_index < RESULT_WORDS; word_index = word_index + 1) begin
        tau0_reg[word_index] <= {DATA_W{1'b0}};
      end
    end else if (result_write) begin
      for (
          select_index = 0; select_index < RESULT_WORDS * N_TAU; select_index = select_index + 1
      ) begin
        if ({{(32 - RESULT_ADDR_W) {1'b0}}, result_wr_addr} == select_index) begin
          result_written_reg[select_index] <= 1'b1;
        end
      end
      if (ls_level_field == 5'd0) begin
        tau0_reg[ls_word[1:0]] <= s_ls_wdata;
      end
    end
  end

  // PROGRAM CONTROL WORDS
  reg [DATA_W-1:0] scratch_reg[0:2];
  reg [REG_W-1:0] floor_reg;
  reg [REG_W-1:0] floor_host_reg;

  always @(*) begin
    valid_bits_next = valid_bits_reg;
    if (ls_wr && s_ls_addr == LS_VALID) begin
      valid_bits_next = s_ls_wdata[2:0];
    end
    if (tick) begin
      valid_bits_next = 3'b000;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_bits_reg <= 3'b000;
      scratch_reg[0] <= {DATA_W{1'b0}};
      scratch_reg[1] <= {DATA_W{1'b0}};
      scratch_reg[2] <= {DATA_W{1'b0}};
    end else begin
      valid_bits_reg <= valid_bits_next;
      if (ls_wr && s_ls_addr == LS_SCRATCH0) begin
        scratch_reg[0] <= s_ls_wdata;
      end
      if (ls_wr && s_ls_addr == LS_SCRATCH1) begin
        scratch_reg[1] <= s_ls_wdata;
      end
      if (ls_wr && s_ls_addr == LS_SCRATCH2) begin
        scratch_reg[2] <= s_ls_wdata;
      end
    end
  end

  // READ PIPELINE
  // The request cycle selects a flop word or starts a RAM read, the next
  // cycle registers the word, and the cycle after drives it.
  reg [DATA_W-1:0] flop_word;

  always @(*) begin
    flop_word = {DATA_W{1'b0}};
    case (s_ls_addr)
      LS_DUE: flop_word[N_TAU-1:0] = due;
      LS_STATE:
      flop_word = {
        47'd0, restarted, {(8 - LEVEL_W) {1'b0}}, last_due, {(8 - LEVEL_W) {1'b0}}, rotate_level
      };
      LS_VALID: flop_word[2:0] = valid_bits_reg;
      LS_FLOOR: flop_word[REG_W-1:0] = floor_reg;
      LS_INTERVAL: flop_word[19:0] = interval_us;
      LS_SCRATCH0: flop_word = scratch_reg[0];
      LS_SCRATCH1: flop_word = scratch_reg[1];
      LS_SCRATCH2: flop_word = scratch_reg[2];
      LS_TAU0: flop_word = tau0_reg[0];
      LS_TAU0 + 1: flop_word = tau0_reg[1];
      LS_TAU0 + 2: flop_word = tau0_reg[2];
      LS_TAU0 + 3: flop_word = tau0_reg[3];
      default: begin
        if (ls_in_level && ls_word == W_COMMIT) begin
          flop_word[0] = ls_pair_ok;
        end
      end
    endcase
  end

  reg              read_reg;
  reg [       1:0] source_reg;
  reg              keep_reg;
  reg [DATA_W-1:0] flop_word_reg;
  reg [DATA_W-1:0] rdata_reg;

  always @(posedge clk) begin
    if (rst) begin
      read_reg      <= 1'b0;
      source_reg    <= SRC_FLOP;
      keep_reg      <= 1'b0;
      flop_word_reg <= {DATA_W{1'b0}};
      rdata_reg     <= {DATA_W{1'b0}};
    end else begin
      read_reg      <= ls_rd;
      source_reg    <= sample_read ? SRC_SAMPLE : sum_read ? SRC_SUM : SRC_FLOP;
      keep_reg      <= sample_read ? slot_is_valid : sum_is_written;
      flop_word_reg <= ls_rd ? flop_word : {DATA_W{1'b0}};
      if (!read_reg) begin
        rdata_reg <= {DATA_W{1'b0}};
      end else if (source_reg == SRC_FLOP) begin
        rdata_reg <= flop_word_reg;
      end else if (!keep_reg) begin
        rdata_reg <= {DATA_W{1'b0}};
      end else begin
        rdata_reg <= (source_reg == SRC_SAMPLE) ? sample_rdata : sum_rdata;
      end
    end
  end

  assign s_ls_rdata = rdata_reg;

  // HOST REGISTERS
  wire             reg_ack;
  wire             host_restart;
  wire             host_floor_write;
  wire             host_invalid_clear;
  wire             host_missed_clear;
  wire [REG_W-1:0] host_wdata;
  wire [REG_W-1:0] invalid_count;
  wire [REG_W-1:0] missed_count;

  // The acknowledge register starts from any value, so it is held low
  // while rst is high, its first cycle included.
  assign s_reg_ack = reg_ack & ~rst;

  skd_avar_host #(
      .N_TAU        (N_TAU),
      .LEVEL_W      (LEVEL_W),
      .RESULT_ADDR_W(RESULT_ADDR_W)
  ) u_host (
      .clk            (clk),
      .rst            (rst),
      .live           (live_reg),
      .s_reg_req      (s_reg_req),
      .s_reg_write    (s_reg_write),
      .s_reg_addr     (s_reg_addr),
      .s_reg_wdata    (s_reg_wdata),
      .s_reg_ack      (reg_ack),
      .s_reg_rdata    (s_reg_rdata),
      .s_reg_err      (s_reg_err),
      .restart_pending(restart_pending_reg),
      .restarted      (restarted),
      .rotate_level   (rotate_level),
      .last_due       (last_due),
      .due            (due),
      .floor_host     (floor_host_reg),
      .invalid_count  (invalid_count),
      .missed_count   (missed_count),
      .result_wr_en   (result_write),
      .result_wr_addr (result_wr_addr),
      .result_written (result_written_reg),
      .result_rd_en   (result_rd_en),
      .result_rd_addr (result_rd_addr),
      .result_rd_data (result_rdata),
      .restart_write  (host_restart),
      .floor_write    (host_floor_write),
      .invalid_clear  (host_invalid_clear),
      .missed_clear   (host_missed_clear),
      .wdata          (host_wdata)
  );

  // SHADOWED CONFIGURATION AND RESTART
  always @(posedge clk) begin
    if (rst) begin
      floor_host_reg      <= FLOOR_RESET;
      floor_reg           <= FLOOR_RESET;
      restart_pending_reg <= 1'b0;
    end else begin
      if (host_floor_write) begin
        floor_host_reg <= host_wdata;
      end
      if (tick) begin
        floor_reg <= floor_host_reg;
      end
      if (tick) begin
        restart_pending_reg <= host_restart;
      end else if (host_restart) begin
        restart_pending_reg <= 1'b1;
      end
    end
  end

  // COUNTERS
  skd_event_counter #(
      .WIDTH     (REG_W),
      .CLEAR_RULE("CLEAR_WINS")
  ) u_invalid_count (
      .clk  (clk),
      .rst  (rst),
      .clear(host_invalid_clear),
      .step (tick && !sample_valid),
      .count(invalid_count)
  );

  skd_event_counter #(
      .WIDTH     (REG_W),
      .CLEAR_RULE("CLEAR_WINS")
  ) u_missed_count (
      .clk  (clk),
      .rst  (rst),
      .clear(host_missed_clear),
      .step (missed),
      .count(missed_count)
  );

endmodule
