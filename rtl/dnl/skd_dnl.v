// Code-density calibration, calibration tables and fine time.
`include "skd_defines.vh"

module skd_dnl #(
    parameter N_IN  = 16,
    parameter N_FIB = 4
) (
    input wire clk,
    input wire rst,

    // STAMPED RECORDS
    input wire                     s_stamp_valid,
    input wire [    `SKD_CH_W-1:0] s_stamp_channel,
    input wire [  `SKD_CODE_W-1:0] s_stamp_code,
    input wire                     s_stamp_cal,
    input wire [`SKD_COARSE_W-1:0] s_stamp_coarse,
    input wire [  `SKD_TIME_W-1:0] s_stamp_time,

    // FINE-TIMED RECORDS
    output wire                     m_fine_valid,
    output wire [    `SKD_CH_W-1:0] m_fine_channel,
    output wire [  `SKD_CODE_W-1:0] m_fine_code,
    output wire                     m_fine_cal,
    output wire [`SKD_COARSE_W-1:0] m_fine_coarse,
    output wire [  `SKD_TIME_W-1:0] m_fine_time,
    output wire [  `SKD_FINE_W-1:0] m_fine_fine,
    output wire                     m_fine_uncal,

    // CALIBRATION HITS
    input wire                   s_hit_valid,
    input wire [  `SKD_CH_W-1:0] s_hit_channel,
    input wire [`SKD_CODE_W-1:0] s_hit_code,

    // FRONT ENDS AND EVENTS
    output wire [N_IN+N_FIB+1:0] fe_cal_sel,
    output wire [N_IN+N_FIB+1:0] cal_active,
    output wire                  cal_done,
    output wire                  cal_error,

    // HOST REGISTERS
    input  wire                       s_reg_req,
    input  wire                       s_reg_write,
    input  wire [`SKD_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`SKD_REG_DATA_W-1:0] s_reg_wdata,
    output wire                       s_reg_ack,
    output wire [`SKD_REG_DATA_W-1:0] s_reg_rdata,
    output wire                       s_reg_err
);

  localparam N_CH = N_IN + 2 + N_FIB;
  localparam CODE_W = `SKD_CODE_W;
  localparam CH_W = `SKD_CH_W;
  localparam CH_ADDR_W = $clog2(N_CH);
  localparam TABLE_ADDR_W = CH_ADDR_W + CODE_W;
  localparam FINE_W = `SKD_FINE_W;
  localparam BIN_W = 21;
  localparam COUNT_W = 21;
  localparam ADDR_W = `SKD_REG_ADDR_W;
  localparam DATA_W = `SKD_REG_DATA_W;
  localparam LINEAR_W = CODE_W + FINE_W;
  localparam [LINEAR_W-1:0] PERIOD_FINE = {{CODE_W{1'b0}}, `SKD_PERIOD_FINE};
  localparam [ADDR_W-3:0] COUNT_ENTRIES = N_CH[ADDR_W-3:0];
  localparam [CH_W-1:0] CHANNELS = N_CH[CH_W-1:0];
  localparam TRIES = 12;
  localparam TRY_W = 4;

  // REGISTER MAP
  localparam [ADDR_W-1:0] A_CAL_CONFIG = 10'h000;
  localparam [ADDR_W-1:0] A_CAL_START = 10'h004;
  localparam [ADDR_W-1:0] A_CAL_ABORT = 10'h008;
  localparam [ADDR_W-1:0] A_ERROR = 10'h00C;
  localparam [ADDR_W-1:0] A_CALIBRATING = 10'h010;
  localparam [ADDR_W-1:0] A_BUILDING = 10'h014;
  localparam [ADDR_W-1:0] A_CALIBRATED = 10'h018;
  localparam [ADDR_W-1:0] A_UNCAL = 10'h01C;
  localparam [ADDR_W-1:0] A_BANK = 10'h020;
  localparam [ADDR_W-1:0] A_TABLE_CHANNEL = 10'h024;
  localparam [ADDR_W-1:0] A_TABLE_CODE = 10'h028;
  localparam [ADDR_W-1:0] A_TABLE_DATA = 10'h02C;
  localparam [ADDR_W-1:0] A_TABLE_SWAP = 10'h030;
  localparam [ADDR_W-1:0] A_HIT_COUNT = 10'h040;
  localparam [ADDR_W-1:0] A_DROP_COUNT = 10'h0C0;
  localparam [ADDR_W-1:0] A_DONE_COUNT = 10'h0C4;
  localparam [ADDR_W-1:0] A_FAIL_COUNT = 10'h0C8;

  // ERROR BITS
  localparam E_HIT_DROP = 0;
  localparam E_CHECK = 1;
  localparam E_START = 2;
  localparam E_LOAD = 3;
  localparam E_SWAP = 4;
  localparam E_CONFIG = 5;
  localparam E_BUSY = 6;
  localparam ERROR_W = 7;

  // HOST ACCESS STATES
  localparam [1:0] H_IDLE = 2'd0;
  localparam [1:0] H_DECODE = 2'd1;
  localparam [1:0] H_TABLE = 2'd2;
  localparam [1:0] H_READ = 2'd3;

  // RESET RELEASE
  // Inputs are ignored in reset and in the first cycle after it.
  reg run_reg;

  always @(posedge clk) begin
    if (rst) begin
      run_reg <= 1'b0;
    end else begin
      run_reg <= 1'b1;
    end
  end

  wire                    run = run_reg & ~rst;

  // CHANNEL STATE WIRES
  wire [        N_CH-1:0] bank;
  wire [        N_CH-1:0] uncal;
  wire [        N_CH-1:0] calibrating;
  wire [        N_CH-1:0] building;
  wire [        N_CH-1:0] calibrated;
  wire [        N_CH-1:0] busy;
  wire [        N_CH-1:0] clear_ready;
  wire [        N_CH-1:0] build_ready;
  wire [      3*N_CH-1:0] k_index;
  wire [N_CH*COUNT_W-1:0] hit_count;
  wire                    hit_drop;

  // HOST COMMAND WIRES
  wire                    start_valid;
  wire [        N_CH-1:0] start_mask;
  wire                    abort_valid;
  wire                    swap_valid;
  reg  [             2:0] k_index_reg;
  reg  [             7:0] m_minus_1_reg;
  reg  [   CH_ADDR_W-1:0] table_channel_reg;

  // FINE TIME
  wire                    lookup_valid;
  wire                    lookup_bank;
  wire [TABLE_ADDR_W-1:0] lookup_addr;
  wire [      FINE_W-1:0] table_rdata0;
  wire [      FINE_W-1:0] table_rdata1;

  skd_dnl_fine #(
      .N_CH        (N_CH),
      .CODE_W      (CODE_W),
      .TABLE_ADDR_W(TABLE_ADDR_W)
  ) u_fine (
      .clk            (clk),
      .rst            (rst),
      .run            (run),
      .s_stamp_valid  (s_stamp_valid),
      .s_stamp_channel(s_stamp_channel),
      .s_stamp_code   (s_stamp_code),
      .s_stamp_cal    (s_stamp_cal),
      .s_stamp_coarse (s_stamp_coarse),
      .s_stamp_time   (s_stamp_time),
      .bank           (bank),
      .uncal          (uncal),
      .lookup_valid   (lookup_valid),
      .lookup_bank    (lookup_bank),
      .lookup_addr    (lookup_addr),
      .lookup_rdata0  (table_rdata0),
      .lookup_rdata1  (table_rdata1),
      .m_fine_valid   (m_fine_valid),
      .m_fine_channel (m_fine_channel),
      .m_fine_code    (m_fine_code),
      .m_fine_cal     (m_fine_cal),
      .m_fine_coarse  (m_fine_coarse),
      .m_fine_time    (m_fine_time),
      .m_fine_fine    (m_fine_fine),
      .m_fine_uncal   (m_fine_uncal)
  );

  // TABLES
  reg                     host_valid_reg;
  reg                     host_bank_reg;
  reg                     host_write_reg;
  reg  [TABLE_ADDR_W-1:0] host_addr_reg;
  reg  [      FINE_W-1:0] host_wdata_reg;
  wire                    host_grant;
  wire                    build_table_valid;
  wire                    build_table_bank;
  wire [TABLE_ADDR_W-1:0] build_table_addr;
  wire [      FINE_W-1:0] build_table_wdata;
  wire                    build_table_grant;

  skd_dnl_table #(
      .N_CH        (N_CH),
      .CODE_W      (CODE_W),
      .TABLE_ADDR_W(TABLE_ADDR_W)
  ) u_table (
      .clk         (clk),
      .rst         (rst),
      .lookup_valid(lookup_valid),
      .lookup_bank (lookup_bank),
      .lookup_addr (lookup_addr),
      .rdata0      (table_rdata0),
      .rdata1      (table_rdata1),
      .host_valid  (host_valid_reg),
      .host_bank   (host_bank_reg),
      .host_write  (host_write_reg),
      .host_addr   (host_addr_reg),
      .host_wdata  (host_wdata_reg),
      .host_grant  (host_grant),
      .build_valid (build_table_valid),
      .build_bank  (build_table_bank),
      .build_addr  (build_table_addr),
      .build_wdata (build_table_wdata),
      .build_grant (build_table_grant)
  );

  // HISTOGRAM
  wire                 push_valid;
  wire                 push_ready;
  wire [CH_ADDR_W-1:0] push_channel;
  wire [   CODE_W-1:0] push_code;
  wire                 hit_done;
  wire [CH_ADDR_W-1:0] hit_done_channel;
  wire                 hist_valid;
  wire [   CODE_W-1:0] hist_code;
  wire                 hist_issue;
  wire                 hist_pending;
  wire                 bin_valid;
  wire [    BIN_W-1:0] bin_count;
  wire                 sweep_start;
  wire                 sweep_end;
  wire                 sweep_build;
  wire [CH_ADDR_W-1:0] sweep_channel;
  wire                 sweep_bank;
  wire                 sweep_ok;

  skd_dnl_hist #(
      .N_CH       (N_CH),
      .CODE_W     (CODE_W),
      .BIN_W      (BIN_W),
      .QUEUE_DEPTH(16),
      .CH_ADDR_W  (CH_ADDR_W)
  ) u_hist (
      .clk             (clk),
      .rst             (rst),
      .s_hit_valid     (push_valid),
      .s_hit_ready     (push_ready),
      .s_hit_channel   (push_channel),
      .s_hit_code      (push_code),
      .sweep_valid     (hist_valid),
      .sweep_build     (sweep_build),
      .sweep_channel   (sweep_channel),
      .sweep_code      (hist_code),
      .sweep_issue     (hist_issue),
      .sweep_pending   (hist_pending),
      .hit_done        (hit_done),
      .hit_done_channel(hit_done_channel),
      .bin_valid       (bin_valid),
      .bin_count       (bin_count)
  );

  // BUILDER
  skd_dnl_build #(
      .N_CH        (N_CH),
      .CODE_W      (CODE_W),
      .BIN_W       (BIN_W),
      .CH_ADDR_W   (CH_ADDR_W),
      .TABLE_ADDR_W(TABLE_ADDR_W)
  ) u_build (
      .clk          (clk),
      .rst          (rst),
      .clear_ready  (clear_ready),
      .build_ready  (build_ready),
      .k_index      (k_index),
      .bank         (bank),
      .sweep_start  (sweep_start),
      .sweep_end    (sweep_end),
      .sweep_build  (sweep_build),
      .sweep_channel(sweep_channel),
      .sweep_bank   (sweep_bank),
      .sweep_ok     (sweep_ok),
      .hist_valid   (hist_valid),
      .hist_code    (hist_code),
      .hist_issue   (hist_issue),
      .hist_pending (hist_pending),
      .bin_valid    (bin_valid),
      .bin_count    (bin_count),
      .table_valid  (build_table_valid),
      .table_bank   (build_table_bank),
      .table_addr   (build_table_addr),
      .table_wdata  (build_table_wdata),
      .table_grant  (build_table_grant)
  );

  // CHANNEL CONTROL
  skd_dnl_ctrl #(
      .N_CH     (N_CH),
      .CODE_W   (CODE_W),
      .COUNT_W  (COUNT_W),
      .CH_ADDR_W(CH_ADDR_W)
  ) u_ctrl (
      .clk             (clk),
      .rst             (rst),
      .run             (run),
      .s_hit_valid     (s_hit_valid),
      .s_hit_channel   (s_hit_channel),
      .s_hit_code      (s_hit_code),
      .push_valid      (push_valid),
      .push_ready      (push_ready),
      .push_channel    (push_channel),
      .push_code       (push_code),
      .hit_done        (hit_done),
      .hit_done_channel(hit_done_channel),
      .start_valid     (start_valid),
      .start_mask      (start_mask),
      .start_k_index   (k_index_reg),
      .start_m_minus_1 (m_minus_1_reg),
      .abort_valid     (abort_valid),
      .abort_mask      (start_mask),
      .swap_valid      (swap_valid),
      .swap_channel    (table_channel_reg),
      .sweep_start     (sweep_start),
      .sweep_end       (sweep_end),
      .sweep_build     (sweep_build),
      .sweep_channel   (sweep_channel),
      .sweep_bank      (sweep_bank),
      .sweep_ok        (sweep_ok),
      .clear_ready     (clear_ready),
      .build_ready     (build_ready),
      .k_index         (k_index),
      .bank            (bank),
      .uncal           (uncal),
      .calibrating     (calibrating),
      .building        (building),
      .calibrated      (calibrated),
      .busy            (busy),
      .hit_count       (hit_count),
      .fe_cal_sel      (fe_cal_sel),
      .cal_active      (cal_active),
      .hit_drop        (hit_drop),
      .cal_done        (cal_done),
      .cal_error       (cal_error)
  );

  // HOST COUNTERS
  wire [ DATA_W-1:0] drop_count;
  wire [ DATA_W-1:0] done_count;
  wire [ DATA_W-1:0] fail_count;

  // HOST REQUEST
  reg  [        1:0] host_state_reg;
  reg  [        1:0] host_state_next;
  reg                req_early_reg;
  reg                req_write_reg;
  reg  [ ADDR_W-1:0] req_addr_reg;
  reg  [ DATA_W-1:0] req_wdata_reg;
  reg  [  TRY_W-1:0] tries_reg;
  reg  [ CODE_W-1:0] table_code_reg;
  reg  [ERROR_W-1:0] error_reg;
  reg                ack_reg;
  reg                ack_next;
  reg  [ DATA_W-1:0] rdata_reg;
  reg  [ DATA_W-1:0] rdata_next;
  reg                err_reg;
  reg                err_next;


  always @(posedge clk) begin
    if (s_reg_req & (host_state_reg == H_IDLE)) begin
      req_early_reg <= ~run;
      req_write_reg <= s_reg_write;
      req_addr_reg  <= s_reg_addr;
      req_wdata_reg <= s_reg_wdata;
    end
  end

  // DECODE
  wire decode = (host_state_reg == H_DECODE);
  wire write = decode & req_write_reg & ~req_early_reg;
  wire read = decode & ~req_write_reg & ~req_early_reg;
  wire at_config = (req_addr_reg == A_CAL_CONFIG);
  wire at_start = (req_addr_reg == A_CAL_START);
  wire at_abort = (req_addr_reg == A_CAL_ABORT);
  wire at_error = (req_addr_reg == A_ERROR);
  wire at_channel = (req_addr_reg == A_TABLE_CHANNEL);
  wire at_code = (req_addr_reg == A_TABLE_CODE);
  wire at_data = (req_addr_reg == A_TABLE_DATA);
  wire at_swap = (req_addr_reg == A_TABLE_SWAP);
  wire at_drop = (req_addr_reg == A_DROP_COUNT);
  wire at_done = (req_addr_reg == A_DONE_COUNT);
  wire at_fail = (req_addr_reg == A_FAIL_COUNT);

  wire [ADDR_W-1:0] count_offset = req_addr_reg - A_HIT_COUNT;
  // Channel selects compare the index with every channel, so an index past
  // the last channel reads zero instead of a bit beyond the vector.
  function channel_bit;
    input [N_CH-1:0] vector;
    input [CH_ADDR_W-1:0] index;
    integer channel;
    begin
      channel_bit = 1'b0;
      for (channel = 0; channel < N_CH; channel = channel + 1) begin
        if ({{(32 - CH_ADDR_W) {1'b0}}, index} == channel) channel_bit = vector[channel];
      end
    end
  endfunction

  function [COUNT_W-1:0] channel_count;
    input [N_CH*COUNT_W-1:0] vector;
    input [CH_ADDR_W-1:0] index;
    integer channel;
    begin
      channel_count = {COUNT_W{1'b0}};
      for (channel = 0; channel < N_CH; channel = channel + 1) begin
        if ({{(32 - CH_ADDR_W) {1'b0}}, index} == channel)
          channel_count = vector[COUNT_W*channel+:COUNT_W];
      end
    end
  endfunction

  wire [ADDR_W-3:0] count_index = count_offset[ADDR_W-1:2];
  wire at_count = (count_offset[1:0] == 2'b00) & (count_index < COUNT_ENTRIES) &
      (req_addr_reg >= A_HIT_COUNT);
  wire [COUNT_W-1:0] count_value = channel_count(hit_count, count_index[CH_ADDR_W-1:0]);

  // CONFIGURATION
  wire [4:0] config_k = req_wdata_reg[4:0];
  wire [8:0] config_m = req_wdata_reg[24:16];
  wire config_ok = (config_k >= 5'd16) & (config_k <= 5'd20) & (config_m != 9'd0) &
      (config_m <= 9'd256);
  wire [7:0] config_m_minus_1 = config_m[7:0] - 1'b1;
  wire [4:0] read_k = 5'd16 + {2'b00, k_index_reg};
  wire [8:0] read_m = {1'b0, m_minus_1_reg} + 1'b1;

  // COMMANDS
  assign start_mask = req_wdata_reg[N_CH-1:0];
  wire start_refused = |(start_mask & busy);
  wire channel_busy = channel_bit(busy, table_channel_reg);
  wire channel_uncal = channel_bit(uncal, table_channel_reg);
  wire channel_ok = (req_wdata_reg[CH_W-1:0] < CHANNELS) & (req_wdata_reg[DATA_W-1:CH_W] == 0);

  assign start_valid = write & at_start & ~start_refused;
  assign abort_valid = write & at_abort;
  assign swap_valid  = write & at_swap & ~channel_busy;

  wire load_refused = write & at_data & channel_busy;
  wire table_begin = decode & ~req_early_reg & at_data & ~(req_write_reg & channel_busy) &
      ~(~req_write_reg & channel_uncal);
  wire [LINEAR_W-1:0] linear_product = table_code_reg * PERIOD_FINE;
  wire [FINE_W-1:0] linear_value = linear_product[LINEAR_W-1:CODE_W];
  wire [CODE_W-1:0] unused_linear_bits = linear_product[CODE_W-1:0];
  wire [FINE_W-1:0] host_rdata = host_bank_reg ? table_rdata1 : table_rdata0;
  wire table_timeout = (host_state_reg == H_TABLE) & ~host_grant & (tries_reg == TRIES - 1);
  wire table_done = ((host_state_reg == H_TABLE) & host_grant & host_write_reg) |
      (host_state_reg == H_READ) | (read & at_data & channel_uncal);

  always @(*) begin
    host_state_next = host_state_reg;
    case (host_state_reg)
      H_IDLE: begin
        if (s_reg_req) begin
          host_state_next = H_DECODE;
        end
      end
      H_DECODE: begin
        host_state_next = table_begin ? H_TABLE : H_IDLE;
      end
      H_TABLE: begin
        if (host_grant) begin
          host_state_next = host_write_reg ? H_IDLE : H_READ;
        end else if (table_timeout) begin
          host_state_next = H_IDLE;
        end
      end
      default: begin
        host_state_next = H_IDLE;
      end
    endcase
  end

  // READ DATA AND ACKNOWLEDGE
  always @(*) begin
    ack_next   = 1'b0;
    rdata_next = {DATA_W{1'b0}};
    err_next   = 1'b0;
    if (decode) begin
      ack_next = ~table_begin;
      if (req_early_reg) begin
        err_next = 1'b1;
      end else if (at_config) begin
        rdata_next[4:0]   = read_k;
        rdata_next[24:16] = read_m;
      end else if (at_error) begin
        rdata_next[ERROR_W-1:0] = error_reg;
      end else if (at_start | at_abort | at_swap) begin
        err_next = 1'b0;
      end else if (~req_write_reg & (req_addr_reg == A_CALIBRATING)) begin
        rdata_next[N_CH-1:0] = calibrating;
      end else if (~req_write_reg & (req_addr_reg == A_BUILDING)) begin
        rdata_next[N_CH-1:0] = building;
      end else if (~req_write_reg & (req_addr_reg == A_CALIBRATED)) begin
        rdata_next[N_CH-1:0] = calibrated;
      end else if (~req_write_reg & (req_addr_reg == A_UNCAL)) begin
        rdata_next[N_CH-1:0] = uncal;
      end else if (~req_write_reg & (req_addr_reg == A_BANK)) begin
        rdata_next[N_CH-1:0] = bank;
      end else if (at_channel) begin
        rdata_next[CH_ADDR_W-1:0] = table_channel_reg;
        err_next = req_write_reg & ~channel_ok;
      end else if (at_code) begin
        rdata_next[CODE_W-1:0] = table_code_reg;
      end else if (at_data) begin
        rdata_next[DATA_W-1]   = ~req_write_reg;
        rdata_next[FINE_W-1:0] = req_write_reg ? {FINE_W{1'b0}} : linear_value;
      end else if (~req_write_reg & at_count) begin
        rdata_next[COUNT_W-1:0] = count_value;
      end else if (at_drop) begin
        rdata_next = drop_count;
      end else if (at_done) begin
        rdata_next = done_count;
      end else if (at_fail) begin
        rdata_next = fail_count;
      end else begin
        err_next = 1'b1;
      end
    end else if (host_state_reg == H_READ) begin
      ack_next               = 1'b1;
      rdata_next[DATA_W-1]   = 1'b1;
      rdata_next[FINE_W-1:0] = host_rdata;
    end else if ((host_state_reg == H_TABLE) & (host_grant ? host_write_reg : table_timeout)) begin
      ack_next = 1'b1;
    end
  end

  // ERROR EVENTS
  wire [ERROR_W-1:0] error_clear = {ERROR_W{write & at_error}} & req_wdata_reg[ERROR_W-1:0];
  reg  [ERROR_W-1:0] error_set;

  always @(*) begin
    error_set             = {ERROR_W{1'b0}};
    error_set[E_HIT_DROP] = hit_drop;
    error_set[E_CHECK]    = cal_error;
    error_set[E_START]    = write & at_start & start_refused;
    error_set[E_LOAD]     = load_refused;
    error_set[E_SWAP]     = write & at_swap & channel_busy;
    error_set[E_CONFIG]   = write & at_config & ~config_ok;
    error_set[E_BUSY]     = table_timeout;
  end

  // COUNTERS
  skd_event_counter #(
      .WIDTH     (DATA_W),
      .CLEAR_RULE("COUNT_AFTER_CLEAR")
  ) u_drop_count (
      .clk  (clk),
      .rst  (rst),
      .clear(write & at_drop),
      .step (hit_drop),
      .count(drop_count)
  );

  skd_event_counter #(
      .WIDTH     (DATA_W),
      .CLEAR_RULE("COUNT_AFTER_CLEAR")
  ) u_done_count (
      .clk  (clk),
      .rst  (rst),
      .clear(write & at_done),
      .step (cal_done),
      .count(done_count)
  );

  skd_event_counter #(
      .WIDTH     (DATA_W),
      .CLEAR_RULE("COUNT_AFTER_CLEAR")
  ) u_fail_count (
      .clk  (clk),
      .rst  (rst),
      .clear(write & at_fail),
      .step (cal_error),
      .count(fail_count)
  );

  // HOST REGISTERS
  always @(posedge clk) begin
    if (rst) begin
      host_state_reg    <= H_IDLE;
      host_valid_reg    <= 1'b0;
      tries_reg         <= {TRY_W{1'b0}};
      k_index_reg       <= 3'd0;
      m_minus_1_reg     <= 8'd0;
      table_channel_reg <= {CH_ADDR_W{1'b0}};
      table_code_reg    <= {CODE_W{1'b0}};
      error_reg         <= {ERROR_W{1'b0}};
      ack_reg           <= 1'b0;
      rdata_reg         <= {DATA_W{1'b0}};
      err_reg           <= 1'b0;
    end else begin
      host_state_reg <= host_state_next;
      ack_reg        <= ack_next;
      rdata_reg      <= rdata_next;
      err_reg        <= err_next;

      // Table access
      if (table_begin) begin
        host_valid_reg <= 1'b1;
        tries_reg      <= {TRY_W{1'b0}};
      end else if (host_grant | table_timeout) begin
        host_valid_reg <= 1'b0;
      end else if (host_state_reg == H_TABLE) begin
        tries_reg <= tries_reg + 1'b1;
      end

      // Configuration and table address
      if (write & at_config & config_ok) begin
        k_index_reg   <= config_k[2:0];
        m_minus_1_reg <= config_m_minus_1;
      end
      if (write & at_channel & channel_ok) begin
        table_channel_reg <= req_wdata_reg[CH_ADDR_W-1:0];
      end
      if (write & at_code) begin
        table_code_reg <= req_wdata_reg[CODE_W-1:0];
      end else if (table_done) begin
        table_code_reg <= table_code_reg + 1'b1;
      end

      // Error status
      error_reg <= (error_reg & ~error_clear) | error_set;
    end
    if (table_begin) begin
      host_bank_reg  <= req_write_reg ^ channel_bit(bank, table_channel_reg);
      host_write_reg <= req_write_reg;
      host_addr_reg  <= {table_channel_reg, table_code_reg};
      host_wdata_reg <= req_wdata_reg[FINE_W-1:0];
    end
  end

  assign s_reg_ack   = ack_reg & ~rst;
  assign s_reg_rdata = rdata_reg;
  assign s_reg_err   = err_reg;

endmodule
