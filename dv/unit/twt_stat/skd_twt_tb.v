// Fiber unit testbench top: skd_twt with an ideal time of day, epoch ticks and delivery bound.
`include "skd_defines.vh"

module skd_twt_tb #(
    parameter N_FIB        = 4,
    parameter EPOCH_CYCLES = 480,
    parameter BOUND_LAG    = 24,
    parameter N_READ       = 48
) (
    input  wire                           clk,
    input  wire                           rst,
    // link marks, driven by the test
    input  wire [              N_FIB-1:0] mark_valid,
    input  wire [ `SKD_TAG_W*N_FIB-1:0]   mark_tag,
    input  wire [ `SKD_GEN_W*N_FIB-1:0]   mark_generation,
    input  wire [              N_FIB-1:0] mark_slewing,
    input  wire [`SKD_TIME_W*N_FIB-1:0]   mark_time,
    output wire [              N_FIB-1:0] link_enable,
    output wire [`SKD_PHASE_W*N_FIB-1:0]  link_phase,
    // time of day
    input  wire [     `SKD_GEN_W-1:0]     tod_generation,
    input  wire                           tod_slewing,
    output wire [    `SKD_TIME_W-1:0]     tod_time,
    output wire                           epoch_tick,
    // receive marks
    input  wire                           s_fib_valid,
    input  wire [     `SKD_FIB_W-1:0]     s_fib_port,
    input  wire [    `SKD_TIME_W-1:0]     s_fib_time,
    input  wire [`SKD_STEP_GEN_W-1:0]     s_fib_generation,
    // our GNSS reading
    input  wire                           s_reading_valid,
    input  wire [     `SKD_TAG_W-1:0]     s_reading_tag,
    input  wire [    `SKD_DIFF_W-1:0]     s_reading_value,
    input  wire [     `SKD_GEN_W-1:0]     s_reading_generation,
    input  wire                           s_reading_usable,
    input  wire [                1:0]     gnss_mode,
    output wire                           fiber_event,
    // byte streams
    output wire [              N_FIB-1:0] m_fib_tx_valid,
    input  wire [              N_FIB-1:0] m_fib_tx_ready,
    output wire [  `SKD_BYTE_W*N_FIB-1:0] m_fib_tx_data,
    output wire [              N_FIB-1:0] m_fib_tx_last,
    input  wire [              N_FIB-1:0] s_fib_rx_valid,
    input  wire [  `SKD_BYTE_W*N_FIB-1:0] s_fib_rx_data,
    input  wire [              N_FIB-1:0] s_fib_rx_first,
    input  wire [              N_FIB-1:0] s_fib_rx_last,
    input  wire [              N_FIB-1:0] s_fib_rx_error,
    // host registers
    input  wire                           s_reg_req,
    input  wire                           s_reg_write,
    input  wire [                9:0]     s_reg_addr,
    input  wire [               31:0]     s_reg_wdata,
    output wire                           s_reg_ack,
    output wire [               31:0]     s_reg_rdata,
    output wire                           s_reg_err,
    // testbench helpers: frame buffers and a register read sequencer
    input  wire                           tb_fast,
    input  wire [              N_FIB-1:0] tb_rx_load,
    input  wire [8*`SKD_TWT_REPLY_LEN-1:0] tb_rx_frame,
    output reg  [              N_FIB-1:0] tb_tx_done,
    output wire [8*`SKD_TWT_MASTER_LEN*N_FIB-1:0] tb_tx_frame,
    output wire [            6*N_FIB-1:0] tb_tx_length,
    input  wire                           tb_read_start,
    input  wire [          10*N_READ-1:0] tb_read_addr,
    input  wire [                    5:0] tb_read_count,
    output reg                            tb_read_done,
    output reg  [          32*N_READ-1:0] tb_read_data,
    output reg  [             N_READ-1:0] tb_read_err
);



  localparam [63:0] FINE_PER_CYCLE = 64'd136533;
  localparam [63:0] NS_PER_SEC = 64'd1000000000;

  // TIME OF DAY
  // T(n) = floor(n 409600 / 3) fine units, exact for an ideal clock.
  reg [63:0] cycle_reg;
  reg [63:0] fine_reg;
  reg [ 1:0] third_reg;
  reg [31:0] epoch_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      cycle_reg       <= 64'd0;
      fine_reg        <= 64'd0;
      third_reg       <= 2'd0;
      epoch_count_reg <= 32'd0;
    end else begin
      cycle_reg <= cycle_reg + 64'd1;
      if (third_reg == 2'd2) begin
        third_reg <= 2'd0;
        fine_reg  <= fine_reg + FINE_PER_CYCLE + 64'd1;
      end else begin
        third_reg <= third_reg + 2'd1;
        fine_reg  <= fine_reg + FINE_PER_CYCLE;
      end
      if (epoch_count_reg == EPOCH_CYCLES - 1) epoch_count_reg <= 32'd0;
      else epoch_count_reg <= epoch_count_reg + 32'd1;
    end
  end

  function [`SKD_TIME_W-1:0] time_word;
    input [63:0] fine;
    reg [63:0] total_ns;
    reg [63:0] sec;
    reg [63:0] ns;
    begin
      total_ns  = fine >> 16;
      sec       = total_ns / NS_PER_SEC;
      ns        = total_ns % NS_PER_SEC;
      time_word = {sec[`SKD_SEC_W-1:0], ns[`SKD_NS_W-1:0], fine[`SKD_FRAC_W-1:0]};
    end
  endfunction

  function [31:0] sort_key;
    input [63:0] fine;
    reg [63:0] total_ns;
    reg [63:0] sec;
    reg [63:0] key_ns;
    begin
      total_ns = fine >> 16;
      sec      = total_ns / NS_PER_SEC;
      key_ns   = total_ns % NS_PER_SEC + 64'd512 * ((sec * 64'd101) % 64'd128);
      sort_key = {key_ns[15:0], fine[15:0]};
    end
  endfunction

  // Bound T(n - BOUND_LAG), never below zero. BOUND_LAG is a multiple of
  // three, so the thirds of a cycle drop out exactly.
  wire [63:0] bound_fine = (cycle_reg < BOUND_LAG) ? 64'd0
                         : fine_reg - BOUND_LAG * FINE_PER_CYCLE - BOUND_LAG / 3;

  assign tod_time   = time_word(fine_reg);
  assign epoch_tick = (epoch_count_reg == 32'd0) && (cycle_reg != 64'd0);

  wire [`SKD_BOUND_W-1:0] delivery_bound = {2'd0, sort_key(bound_fine)};

  // REPLY BUFFERS
  // A loaded frame goes out one byte per cycle from the next cycle on.
  localparam REPLY_LEN = `SKD_TWT_REPLY_LEN;
  localparam MASTER_LEN = `SKD_TWT_MASTER_LEN;

  reg  [8*REPLY_LEN-1:0] rx_frame_reg [0:N_FIB-1];
  reg  [            5:0] rx_index_reg [0:N_FIB-1];
  reg  [      N_FIB-1:0] rx_active_reg;
  wire [      N_FIB-1:0] buffer_valid;
  wire [    8*N_FIB-1:0] buffer_data;
  wire [      N_FIB-1:0] buffer_first;
  wire [      N_FIB-1:0] buffer_last;

  // MASTER FRAME CAPTURE
  reg  [8*MASTER_LEN-1:0] tx_shift_reg [0:N_FIB-1];
  reg  [8*MASTER_LEN-1:0] tx_frame_reg [0:N_FIB-1];
  reg  [             5:0] tx_count_reg [0:N_FIB-1];
  reg  [             5:0] tx_length_reg[0:N_FIB-1];
  wire [       N_FIB-1:0] tx_ready = tb_fast ? {N_FIB{1'b1}} : m_fib_tx_ready;

  genvar port;
  generate
    for (port = 0; port < N_FIB; port = port + 1) begin : g_port
      assign buffer_valid[port]         = rx_active_reg[port];
      assign buffer_data[8*port+:8]     = rx_frame_reg[port][8*rx_index_reg[port]+:8];
      assign buffer_first[port]         = rx_active_reg[port] && rx_index_reg[port] == 6'd0;
      assign buffer_last[port]          = rx_active_reg[port] && rx_index_reg[port] == REPLY_LEN - 1;
      assign tb_tx_frame[8*MASTER_LEN*port+:8*MASTER_LEN] = tx_frame_reg[port];
      assign tb_tx_length[6*port+:6]    = tx_length_reg[port];

      always @(posedge clk) begin
        if (rst) begin
          rx_active_reg[port] <= 1'b0;
          rx_index_reg[port]  <= 6'd0;
          tx_count_reg[port]  <= 6'd0;
          tx_length_reg[port] <= 6'd0;
          tb_tx_done[port]    <= 1'b0;
        end else begin
          if (tb_rx_load[port]) begin
            rx_frame_reg[port]  <= tb_rx_frame;
            rx_index_reg[port]  <= 6'd0;
            rx_active_reg[port] <= 1'b1;
          end else if (rx_active_reg[port]) begin
            rx_index_reg[port]  <= rx_index_reg[port] + 6'd1;
            rx_active_reg[port] <= rx_index_reg[port] != REPLY_LEN - 1;
          end
          if (m_fib_tx_valid[port] && tx_ready[port]) begin
            tx_shift_reg[port] <= {m_fib_tx_data[8*port+:8], tx_shift_reg[port][8*MASTER_LEN-1:8]};
            if (m_fib_tx_last[port]) begin
              tx_frame_reg[port]  <= {m_fib_tx_data[8*port+:8], tx_shift_reg[port][8*MASTER_LEN-1:8]};
              tx_length_reg[port] <= tx_count_reg[port] + 6'd1;
              tx_count_reg[port]  <= 6'd0;
              tb_tx_done[port]    <= ~tb_tx_done[port];
            end else begin
              tx_count_reg[port] <= tx_count_reg[port] + 6'd1;
            end
          end
        end
      end
    end
  endgenerate

  wire [      N_FIB-1:0] rx_valid = tb_fast ? buffer_valid : s_fib_rx_valid;
  wire [    8*N_FIB-1:0] rx_data  = tb_fast ? buffer_data  : s_fib_rx_data;
  wire [      N_FIB-1:0] rx_first = tb_fast ? buffer_first : s_fib_rx_first;
  wire [      N_FIB-1:0] rx_last  = tb_fast ? buffer_last  : s_fib_rx_last;
  wire [      N_FIB-1:0] rx_error = tb_fast ? {N_FIB{1'b0}} : s_fib_rx_error;

  // REGISTER READ SEQUENCER
  // Reads tb_read_count addresses, one request at a time, and toggles
  // tb_read_done when the last has been acknowledged.
  localparam SEQ_IDLE = 2'd0;
  localparam SEQ_REQ  = 2'd1;
  localparam SEQ_WAIT = 2'd2;

  reg [1:0] seq_state_reg;
  reg [5:0] seq_index_reg;

  wire        seq_req   = seq_state_reg == SEQ_REQ;
  wire        reg_req   = s_reg_req | seq_req;
  wire        reg_write = seq_req ? 1'b0 : s_reg_write;
  wire [ 9:0] reg_addr  = seq_req ? tb_read_addr[10*seq_index_reg+:10] : s_reg_addr;

  always @(posedge clk) begin
    if (rst) begin
      seq_state_reg <= SEQ_IDLE;
      seq_index_reg <= 6'd0;
      tb_read_done  <= 1'b0;
    end else begin
      case (seq_state_reg)
        SEQ_IDLE: begin
          if (tb_read_start) begin
            seq_index_reg <= 6'd0;
            seq_state_reg <= SEQ_REQ;
          end
        end
        SEQ_REQ: seq_state_reg <= SEQ_WAIT;
        default: begin
          if (s_reg_ack) begin
            tb_read_data[32*seq_index_reg+:32] <= s_reg_rdata;
            tb_read_err[seq_index_reg]         <= s_reg_err;
            if (seq_index_reg + 6'd1 == tb_read_count) begin
              seq_state_reg <= SEQ_IDLE;
              tb_read_done  <= ~tb_read_done;
            end else begin
              seq_index_reg <= seq_index_reg + 6'd1;
              seq_state_reg <= SEQ_REQ;
            end
          end
        end
      endcase
    end
  end

  // UNIT
  skd_twt #(
      .N_FIB(N_FIB)
  ) u_twt (
      .clk                 (clk),
      .rst                 (rst),
      .mark_valid          (mark_valid),
      .mark_tag            (mark_tag),
      .mark_generation     (mark_generation),
      .mark_slewing        (mark_slewing),
      .mark_time           (mark_time),
      .link_enable         (link_enable),
      .link_phase          (link_phase),
      .tod_time            (tod_time),
      .tod_generation      (tod_generation),
      .tod_slewing         (tod_slewing),
      .epoch_tick          (epoch_tick),
      .s_fib_valid         (s_fib_valid),
      .s_fib_port          (s_fib_port),
      .s_fib_time          (s_fib_time),
      .s_fib_generation    (s_fib_generation),
      .delivery_bound      (delivery_bound),
      .step_generation     (2'd0),
      .s_reading_valid     (s_reading_valid),
      .s_reading_tag       (s_reading_tag),
      .s_reading_value     (s_reading_value),
      .s_reading_generation(s_reading_generation),
      .s_reading_usable    (s_reading_usable),
      .gnss_mode           (gnss_mode),
      .fiber_event         (fiber_event),
      .m_fib_tx_valid      (m_fib_tx_valid),
      .m_fib_tx_ready      (tx_ready),
      .m_fib_tx_data       (m_fib_tx_data),
      .m_fib_tx_last       (m_fib_tx_last),
      .s_fib_rx_valid      (rx_valid),
      .s_fib_rx_data       (rx_data),
      .s_fib_rx_first      (rx_first),
      .s_fib_rx_last       (rx_last),
      .s_fib_rx_error      (rx_error),
      .s_reg_req           (reg_req),
      .s_reg_write         (reg_write),
      .s_reg_addr          (reg_addr),
      .s_reg_wdata         (s_reg_wdata),
      .s_reg_ack           (s_reg_ack),
      .s_reg_rdata         (s_reg_rdata),
      .s_reg_err           (s_reg_err)
  );

endmodule
