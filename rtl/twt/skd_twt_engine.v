// Shared fixed-point engine of the fiber ports: exchange results and calibration samples.
`include "skd_defines.vh"

module skd_twt_engine #(
    parameter N_FIB = 4
) (
    input wire clk,
    input wire rst,

    // DECIDED EXCHANGES
    input  wire [            N_FIB-1:0] s_exchange_valid,
    input  wire [ `SKD_TAG_W*N_FIB-1:0] s_exchange_tag,
    input  wire [`SKD_TIME_W*N_FIB-1:0] s_exchange_t1,
    input  wire [`SKD_TIME_W*N_FIB-1:0] s_exchange_t2,
    input  wire [`SKD_TIME_W*N_FIB-1:0] s_exchange_t3,
    input  wire [`SKD_TIME_W*N_FIB-1:0] s_exchange_t4,
    input  wire [ `SKD_GEN_W*N_FIB-1:0] s_exchange_generation,
    input  wire [ `SKD_GEN_W*N_FIB-1:0] s_exchange_station_generation,
    input  wire [         32*N_FIB-1:0] s_exchange_ratio,
    input  wire [`SKD_DIFF_W*N_FIB-1:0] s_exchange_a0,
    input  wire [            N_FIB-1:0] s_exchange_calibrated,
    output wire [            N_FIB-1:0] s_exchange_ready,

    // CALIBRATION SAMPLES
    input  wire [            N_FIB-1:0] s_sample_valid,
    output wire [            N_FIB-1:0] s_sample_ready,
    input  wire [`SKD_DIFF_W*N_FIB-1:0] s_sample_exchange,
    input  wire [`SKD_DIFF_W*N_FIB-1:0] s_sample_station,
    input  wire [`SKD_DIFF_W*N_FIB-1:0] s_sample_ours,
    input  wire [         32*N_FIB-1:0] s_sample_bias,

    // RTT OF THE EXCHANGE THREE CYCLES AHEAD OF ITS RESULT
    output wire [`SKD_DIFF_W-1:0] m_check_rtt,

    // EXCHANGE RESULTS
    output wire                   m_exchange_valid,
    output wire [ `SKD_FIB_W-1:0] m_exchange_port,
    output wire [ `SKD_TAG_W-1:0] m_exchange_tag,
    output wire [ `SKD_GEN_W-1:0] m_exchange_generation,
    output wire [ `SKD_GEN_W-1:0] m_exchange_station_generation,
    output wire [`SKD_DIFF_W-1:0] m_exchange_theta,
    output wire [`SKD_DIFF_W-1:0] m_exchange_d_ms,
    output wire [`SKD_DIFF_W-1:0] m_exchange_rtt,
    output wire [`SKD_DIFF_W-1:0] m_exchange_asymmetry,
    output wire [`SKD_DIFF_W-1:0] m_exchange_x,
    output wire                   m_exchange_saturated,
    output wire                   m_exchange_calibrated,

    // SAMPLE RESULTS
    output wire                   m_sample_valid,
    output wire [ `SKD_FIB_W-1:0] m_sample_port,
    output wire [`SKD_DIFF_W-1:0] m_sample_value,
    output wire                   m_sample_out_of_range
);

  localparam TIME_W = `SKD_TIME_W;
  localparam TAG_W = `SKD_TAG_W;
  localparam GEN_W = `SKD_GEN_W;
  localparam DIFF_W = `SKD_DIFF_W;
  localparam FIB_W = `SKD_FIB_W;
  localparam JOB_W = TAG_W + 4 * TIME_W + 2 * GEN_W + 32 + DIFF_W + 1;
  localparam QUEUE_DEPTH = 2;
  localparam [1:0] PORT_GAP = 2'd3;  // cycles between two exchanges of one port
  localparam [31:0] LAST_INDEX = N_FIB - 1;
  localparam [FIB_W-1:0] LAST_PORT = LAST_INDEX[FIB_W-1:0];
  localparam EXCHANGE_STAGES = 19;
  localparam SAMPLE_STAGES = 5;

  // EXCHANGE QUEUES
  wire [N_FIB-1:0] queue_valid;
  wire [JOB_W-1:0] queue_data  [0:N_FIB-1];
  reg  [N_FIB-1:0] queue_pop;

  genvar p;
  generate
    for (p = 0; p < N_FIB; p = p + 1) begin : g_queue
      wire [JOB_W-1:0] job = {
        s_exchange_tag[p*TAG_W+:TAG_W],
        s_exchange_t1[p*TIME_W+:TIME_W],
        s_exchange_t2[p*TIME_W+:TIME_W],
        s_exchange_t3[p*TIME_W+:TIME_W],
        s_exchange_t4[p*TIME_W+:TIME_W],
        s_exchange_generation[p*GEN_W+:GEN_W],
        s_exchange_station_generation[p*GEN_W+:GEN_W],
        s_exchange_ratio[p*32+:32],
        s_exchange_a0[p*DIFF_W+:DIFF_W],
        s_exchange_calibrated[p]
      };

      /* verilator lint_off PINCONNECTEMPTY */
      skd_fifo #(
          .WIDTH(JOB_W),
          .DEPTH(QUEUE_DEPTH)
      ) u_queue (
          .clk    (clk),
          .rst    (rst),
          .s_valid(s_exchange_valid[p]),
          .s_ready(s_exchange_ready[p]),
          .s_data (job),
          .m_valid(queue_valid[p]),
          .m_ready(queue_pop[p]),
          .m_data (queue_data[p]),
          .level  ()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // ARBITER
  // Exchanges go first, the ports in turn from the one after the port served
  // last. A port waits PORT_GAP cycles after its exchange, so that its link
  // decision has finished before the next one arrives.
  reg [FIB_W-1:0] last_exchange_reg;
  reg [FIB_W-1:0] last_sample_reg;
  reg [      1:0] gap_reg           [0:N_FIB-1];
  reg [N_FIB-1:0] exchange_open;
  reg             pick_exchange;
  reg             pick_sample;
  reg [FIB_W-1:0] pick_port;
  reg [N_FIB-1:0] sample_take;

  // The lowest requesting port above the last one wins, else the lowest.
  function [FIB_W:0] next_port;
    input [N_FIB-1:0] request;
    input [FIB_W-1:0] last;
    integer index;
    begin
      next_port = {(FIB_W + 1) {1'b0}};
      for (index = N_FIB - 1; index >= 0; index = index - 1) begin
        if (request[index] && index[FIB_W-1:0] <= last) begin
          next_port = {1'b1, index[FIB_W-1:0]};
        end
      end
      for (index = N_FIB - 1; index >= 0; index = index - 1) begin
        if (request[index] && index[FIB_W-1:0] > last) begin
          next_port = {1'b1, index[FIB_W-1:0]};
        end
      end
    end
  endfunction

  reg [FIB_W:0] exchange_choice;
  reg [FIB_W:0] sample_choice;

  integer k;
  always @(*) begin
    for (k = 0; k < N_FIB; k = k + 1) begin
      exchange_open[k] = queue_valid[k] && (gap_reg[k] == 2'd0);
    end
    exchange_choice = next_port(exchange_open, last_exchange_reg);
    sample_choice = next_port(s_sample_valid, last_sample_reg);
    pick_exchange = exchange_choice[FIB_W];
    pick_sample = ~exchange_choice[FIB_W] & sample_choice[FIB_W];
    pick_port = pick_exchange ? exchange_choice[FIB_W-1:0] : sample_choice[FIB_W-1:0];
    for (k = 0; k < N_FIB; k = k + 1) begin
      queue_pop[k]   = pick_exchange && (pick_port == k[FIB_W-1:0]);
      sample_take[k] = pick_sample && (pick_port == k[FIB_W-1:0]);
    end
  end

  assign s_sample_ready = sample_take;

  always @(posedge clk) begin
    if (rst) begin
      last_exchange_reg <= LAST_PORT;
      last_sample_reg   <= LAST_PORT;
      for (k = 0; k < N_FIB; k = k + 1) begin
        gap_reg[k] <= 2'd0;
      end
    end else begin
      if (pick_exchange) begin
        last_exchange_reg <= pick_port;
      end
      if (pick_sample) begin
        last_sample_reg <= pick_port;
      end
      for (k = 0; k < N_FIB; k = k + 1) begin
        if (pick_exchange && pick_port == k[FIB_W-1:0]) begin
          gap_reg[k] <= PORT_GAP;
        end else if (gap_reg[k] != 2'd0) begin
          gap_reg[k] <= gap_reg[k] - 2'd1;
        end
      end
    end
  end

  // ISSUE REGISTER
  localparam INDEX_W = (N_FIB > 1) ? $clog2(N_FIB) : 1;

  wire [INDEX_W-1:0] pick_index = pick_port[INDEX_W-1:0];

  // Sample inputs of every port number, so that no pick reads past N_FIB
  localparam PORTS = 1 << FIB_W;

  wire [DIFF_W-1:0] port_sample_exchange[0:PORTS-1];
  wire [DIFF_W-1:0] port_sample_station [0:PORTS-1];
  wire [DIFF_W-1:0] port_sample_ours    [0:PORTS-1];
  wire [      31:0] port_sample_bias    [0:PORTS-1];

  genvar port;
  for (port = 0; port < PORTS; port = port + 1) begin : g_sample_port
    if (port < N_FIB) begin : g_used
      assign port_sample_exchange[port] = s_sample_exchange[port*DIFF_W+:DIFF_W];
      assign port_sample_station[port]  = s_sample_station[port*DIFF_W+:DIFF_W];
      assign port_sample_ours[port]     = s_sample_ours[port*DIFF_W+:DIFF_W];
      assign port_sample_bias[port]     = s_sample_bias[port*32+:32];
    end else begin : g_absent
      assign port_sample_exchange[port] = {DIFF_W{1'b0}};
      assign port_sample_station[port]  = {DIFF_W{1'b0}};
      assign port_sample_ours[port]     = {DIFF_W{1'b0}};
      assign port_sample_bias[port]     = 32'd0;
    end
  end

  reg              exchange_issue_reg;
  reg              sample_issue_reg;
  reg [ FIB_W-1:0] issue_port_reg;
  reg [ JOB_W-1:0] job_reg;
  reg [DIFF_W-1:0] sample_exchange_reg;
  reg [DIFF_W-1:0] sample_station_reg;
  reg [DIFF_W-1:0] sample_ours_reg;
  reg [      31:0] sample_bias_reg;

  always @(posedge clk) begin
    if (rst) begin
      exchange_issue_reg <= 1'b0;
      sample_issue_reg   <= 1'b0;
    end else begin
      exchange_issue_reg <= pick_exchange;
      sample_issue_reg   <= pick_sample;
    end
    issue_port_reg <= pick_port;
    job_reg <= queue_data[pick_index];
    sample_exchange_reg <= port_sample_exchange[pick_port];
    sample_station_reg <= port_sample_station[pick_port];
    sample_ours_reg <= port_sample_ours[pick_port];
    sample_bias_reg <= port_sample_bias[pick_port];
  end

  wire [ TAG_W-1:0] job_tag;
  wire [TIME_W-1:0] job_t1;
  wire [TIME_W-1:0] job_t2;
  wire [TIME_W-1:0] job_t3;
  wire [TIME_W-1:0] job_t4;
  wire [ GEN_W-1:0] job_generation;
  wire [ GEN_W-1:0] job_station_generation;
  wire [      31:0] job_ratio;
  wire [DIFF_W-1:0] job_a0;
  wire              job_calibrated;

  assign {job_tag, job_t1, job_t2, job_t3, job_t4, job_generation, job_station_generation, job_ratio,
          job_a0, job_calibrated} = job_reg;

  // VALID STAGES
  reg [EXCHANGE_STAGES:1] exchange_stage_reg;
  reg [  SAMPLE_STAGES:1] sample_stage_reg;

  always @(posedge clk) begin
    if (rst) begin
      exchange_stage_reg <= {EXCHANGE_STAGES{1'b0}};
      sample_stage_reg   <= {SAMPLE_STAGES{1'b0}};
    end else begin
      exchange_stage_reg <= {exchange_stage_reg[EXCHANGE_STAGES-1:1], exchange_issue_reg};
      sample_stage_reg   <= {sample_stage_reg[SAMPLE_STAGES-1:1], sample_issue_reg};
    end
  end

  // FORWARD AND REVERSE (stage 6)
  wire [DIFF_W-1:0] forward;
  wire [DIFF_W-1:0] reverse;
  wire              forward_saturated;
  wire              reverse_saturated;

  skd_twt_engine_diff u_forward (
      .clk      (clk),
      .time_a   (job_t2),
      .time_b   (job_t1),
      .diff     (forward),
      .saturated(forward_saturated)
  );

  skd_twt_engine_diff u_reverse (
      .clk      (clk),
      .time_a   (job_t4),
      .time_b   (job_t3),
      .diff     (reverse),
      .saturated(reverse_saturated)
  );

  // RTT AND DIFF (stage 9)
  wire [DIFF_W-1:0] rtt;
  wire [DIFF_W-1:0] difference;
  wire              rtt_saturated;
  wire              difference_saturated;
  wire              pair_saturated;

  /* verilator lint_off PINCONNECTEMPTY */
  skd_twt_engine_add #(
      .SUBTRACT(0)
  ) u_rtt (
      .clk      (clk),
      .a        (forward),
      .b        (reverse),
      .exact    (),
      .sum      (rtt),
      .saturated(rtt_saturated)
  );

  skd_twt_engine_add #(
      .SUBTRACT(1)
  ) u_difference (
      .clk      (clk),
      .a        (forward),
      .b        (reverse),
      .exact    (),
      .sum      (difference),
      .saturated(difference_saturated)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  skd_twt_engine_delay #(
      .WIDTH(1),
      .DEPTH(3)
  ) u_pair_saturated (
      .clk(clk),
      .in (forward_saturated | reverse_saturated),
      .out(pair_saturated)
  );

  wire              saturated_9 = pair_saturated | rtt_saturated | difference_saturated;

  // PROD (stage 14)
  wire [      31:0] ratio_9;
  wire [DIFF_W-1:0] product;
  wire              product_formed;

  skd_twt_engine_delay #(
      .WIDTH(32),
      .DEPTH(9)
  ) u_ratio (
      .clk(clk),
      .in (job_ratio),
      .out(ratio_9)
  );

  skd_twt_engine_mul u_product (
      .clk    (clk),
      .ratio  (ratio_9),
      .rtt    (rtt),
      .product(product),
      .formed (product_formed)
  );

  wire [DIFF_W-1:0] a0_14;
  wire [DIFF_W-1:0] difference_14;
  wire [DIFF_W-1:0] rtt_14;
  wire              saturated_14_in;

  skd_twt_engine_delay #(
      .WIDTH(DIFF_W),
      .DEPTH(14)
  ) u_a0 (
      .clk(clk),
      .in (job_a0),
      .out(a0_14)
  );

  skd_twt_engine_delay #(
      .WIDTH(2 * DIFF_W + 1),
      .DEPTH(5)
  ) u_hold_14 (
      .clk(clk),
      .in ({difference, rtt, saturated_9}),
      .out({difference_14, rtt_14, saturated_14_in})
  );

  wire saturated_14 = saturated_14_in | ~product_formed;

  skd_twt_engine_delay #(
      .WIDTH(DIFF_W),
      .DEPTH(2)
  ) u_check_rtt (
      .clk(clk),
      .in (rtt_14),
      .out(m_check_rtt)
  );

  // A AND X (stage 17 and 16)
  wire [DIFF_W-1:0] asymmetry;
  wire              asymmetry_saturated;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  DIFF_W:0] x_exact;  // X needs no 65th bit
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off PINCONNECTEMPTY */
  skd_twt_engine_add #(
      .SUBTRACT(0)
  ) u_asymmetry (
      .clk      (clk),
      .a        (a0_14),
      .b        (product),
      .exact    (),
      .sum      (asymmetry),
      .saturated(asymmetry_saturated)
  );

  skd_twt_engine_add #(
      .SUBTRACT(1)
  ) u_x (
      .clk      (clk),
      .a        (difference_14),
      .b        (product),
      .exact    (x_exact),
      .sum      (),
      .saturated()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [DIFF_W-1:0] difference_17;
  wire [DIFF_W-1:0] rtt_17;
  wire              saturated_17_in;

  skd_twt_engine_delay #(
      .WIDTH(2 * DIFF_W + 1),
      .DEPTH(3)
  ) u_hold_17 (
      .clk(clk),
      .in ({difference_14, rtt_14, saturated_14}),
      .out({difference_17, rtt_17, saturated_17_in})
  );

  wire saturated_17 = saturated_17_in | asymmetry_saturated;

  // THETA AND D_MS (stage 19)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DIFF_W:0] theta_exact;  // the halves drop bit 0
  wire [DIFF_W:0] d_ms_exact;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off PINCONNECTEMPTY */
  skd_twt_engine_add #(
      .SUBTRACT(1)
  ) u_theta (
      .clk      (clk),
      .a        (difference_17),
      .b        (asymmetry),
      .exact    (theta_exact),
      .sum      (),
      .saturated()
  );

  skd_twt_engine_add #(
      .SUBTRACT(0)
  ) u_d_ms (
      .clk      (clk),
      .a        (rtt_17),
      .b        (asymmetry),
      .exact    (d_ms_exact),
      .sum      (),
      .saturated()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // RESULT (stage 19)
  wire [DIFF_W-1:0] x_19;
  wire [DIFF_W-1:0] asymmetry_19;
  wire [DIFF_W-1:0] rtt_19;
  wire              saturated_19;

  skd_twt_engine_delay #(
      .WIDTH(DIFF_W),
      .DEPTH(3)
  ) u_x_19 (
      .clk(clk),
      .in (x_exact[DIFF_W-1:0]),
      .out(x_19)
  );

  skd_twt_engine_delay #(
      .WIDTH(2 * DIFF_W + 1),
      .DEPTH(2)
  ) u_hold_19 (
      .clk(clk),
      .in ({asymmetry, rtt_17, saturated_17}),
      .out({asymmetry_19, rtt_19, saturated_19})
  );

  skd_twt_engine_delay #(
      .WIDTH(FIB_W + TAG_W + 2 * GEN_W + 1),
      .DEPTH(EXCHANGE_STAGES)
  ) u_exchange_id (
      .clk(clk),
      .in({issue_port_reg, job_tag, job_generation, job_station_generation, job_calibrated}),
      .out({
        m_exchange_port,
        m_exchange_tag,
        m_exchange_generation,
        m_exchange_station_generation,
        m_exchange_calibrated
      })
  );

  assign m_exchange_valid = exchange_stage_reg[EXCHANGE_STAGES];
  assign m_exchange_theta = theta_exact[DIFF_W:1];
  assign m_exchange_d_ms = d_ms_exact[DIFF_W:1];
  assign m_exchange_rtt = rtt_19;
  assign m_exchange_asymmetry = asymmetry_19;
  assign m_exchange_x = x_19;
  assign m_exchange_saturated = saturated_19;

  // SAMPLES (stage 5)
  skd_twt_engine_sample u_sample (
      .clk         (clk),
      .exchange    (sample_exchange_reg),
      .station     (sample_station_reg),
      .ours        (sample_ours_reg),
      .bias        (sample_bias_reg),
      .sample      (m_sample_value),
      .out_of_range(m_sample_out_of_range)
  );

  skd_twt_engine_delay #(
      .WIDTH(FIB_W),
      .DEPTH(SAMPLE_STAGES)
  ) u_sample_port (
      .clk(clk),
      .in (issue_port_reg),
      .out(m_sample_port)
  );

  assign m_sample_valid = sample_stage_reg[SAMPLE_STAGES];

endmodule
