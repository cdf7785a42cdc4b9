// Link state of one fiber port: acceptance, outliers, timeout and the last result.
`include "skd_defines.vh"

module skd_twt_link (
    input wire clk,
    input wire rst,
    input wire enable,
    input wire epoch_tick,

    // SETTINGS
    input wire [31:0] rtt_gate,
    input wire [ 7:0] link_timeout,

    // RTT CHECK, THREE CYCLES AHEAD OF THE RESULT
    input wire [`SKD_DIFF_W-1:0] s_check_rtt,

    // ENGINE RESULT
    input wire                   s_result_valid,
    input wire [ `SKD_TAG_W-1:0] s_result_tag,
    input wire [ `SKD_GEN_W-1:0] s_result_generation,
    input wire [ `SKD_GEN_W-1:0] s_result_station_generation,
    input wire [`SKD_DIFF_W-1:0] s_result_theta,
    input wire [`SKD_DIFF_W-1:0] s_result_d_ms,
    input wire [`SKD_DIFF_W-1:0] s_result_rtt,
    input wire [`SKD_DIFF_W-1:0] s_result_asymmetry,
    input wire [`SKD_DIFF_W-1:0] s_result_x,
    input wire                   s_result_saturated,
    input wire                   s_result_calibrated,

    // LAST RESULT
    output reg                   link_up,
    output reg [ `SKD_TAG_W-1:0] result_tag,
    output reg [            2:0] result_flags,
    output reg [`SKD_DIFF_W-1:0] result_theta,
    output reg [`SKD_DIFF_W-1:0] result_d_ms,
    output reg [`SKD_DIFF_W-1:0] result_rtt,
    output reg [`SKD_DIFF_W-1:0] result_asymmetry,

    // EXCHANGE PART OF A CALIBRATION SAMPLE
    output reg                   m_part_valid,
    output reg [ `SKD_TAG_W-1:0] m_part_tag,
    output reg [`SKD_DIFF_W-1:0] m_part_x,
    output reg [ `SKD_GEN_W-1:0] m_part_generation,
    output reg [ `SKD_GEN_W-1:0] m_part_station_generation,

    // EVENTS
    output reg accepted_event,
    output reg outlier_event,
    output reg up_event,
    output reg down_event
);

  localparam FLAG_VALID = 0;
  localparam FLAG_SATURATED = 1;
  localparam FLAG_CALIBRATED = 2;

  // RTT DIFFERENCE TO THE LAST ACCEPTED EXCHANGE
  reg [`SKD_DIFF_W-1:0] last_rtt_reg;
  wire [65:0] rtt_diff;
  wire signed [33:0] rtt_diff_high = $signed(rtt_diff[65:32]);
  wire [31:0] rtt_diff_low = rtt_diff[31:0];
  reg within_reg;

  skd_twt_part_add #(
      .WIDTH(66)
  ) u_rtt_diff (
      .clk     (clk),
      .a       ({{2{s_check_rtt[63]}}, s_check_rtt}),
      .b       (~{{2{last_rtt_reg[63]}}, last_rtt_reg}),
      .carry_in(1'b1),
      .sum     (rtt_diff)
  );

  wire rtt_diff_negative = rtt_diff_high[33];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [32:0] negative_margin = {1'b0, rtt_diff_low} + {1'b0, rtt_gate};  // only its carry
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rtt_diff_negative) begin
      within_reg <= (rtt_diff_high == -34'sd1) && negative_margin[32];
    end else begin
      within_reg <= (rtt_diff_high == 34'sd0) && (rtt_diff_low <= rtt_gate);
    end
  end

  // DECISION
  reg [`SKD_TAG_W-1:0] next_tag_reg;
  reg last_known_reg;
  reg [7:0] idle_ticks_reg;

  wire result = s_result_valid & enable;
  wire accept = result & (~link_up | within_reg);
  wire comes_up = ~link_up & last_known_reg & (s_result_tag == next_tag_reg) & within_reg;
  wire valid_flag = link_up | comes_up;
  wire [7:0] idle_next = (idle_ticks_reg == 8'hFF) ? idle_ticks_reg : idle_ticks_reg + 8'd1;
  wire idle_expired = ~accept & epoch_tick & (idle_next >= link_timeout);
  wire timeout = link_up & idle_expired;

  always @(posedge clk) begin
    if (rst) begin
      link_up <= 1'b0;
      last_known_reg <= 1'b0;
      idle_ticks_reg <= 8'd0;
      accepted_event <= 1'b0;
      outlier_event <= 1'b0;
      up_event <= 1'b0;
      down_event <= 1'b0;
      m_part_valid <= 1'b0;
    end else begin
      accepted_event <= accept;
      outlier_event <= result & link_up & ~within_reg;
      up_event <= accept & comes_up;
      down_event <= (link_up & ~enable) | timeout;
      m_part_valid <= accept & valid_flag & ~s_result_saturated;
      // An exchange older than the timeout is not the one before the next,
      // also while the link is down, because tags wrap and jump with steps.
      if (!enable || idle_expired) begin
        link_up <= 1'b0;
        last_known_reg <= 1'b0;
      end else if (accept) begin
        link_up <= valid_flag;
        last_known_reg <= 1'b1;
      end
      if (!enable || accept) begin
        idle_ticks_reg <= 8'd0;
      end else if (epoch_tick) begin
        idle_ticks_reg <= idle_next;
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      last_rtt_reg <= s_result_rtt;
      next_tag_reg <= s_result_tag + 16'd1;
    end
    m_part_tag <= s_result_tag;
    m_part_x <= s_result_x;
    m_part_generation <= s_result_generation;
    m_part_station_generation <= s_result_station_generation;
  end

  // LAST RESULT
  // The whole set is written in one cycle and kept through a disable.
  always @(posedge clk) begin
    if (rst) begin
      result_tag <= {`SKD_TAG_W{1'b0}};
      result_flags <= 3'd0;
      result_theta <= {`SKD_DIFF_W{1'b0}};
      result_d_ms <= {`SKD_DIFF_W{1'b0}};
      result_rtt <= {`SKD_DIFF_W{1'b0}};
      result_asymmetry <= {`SKD_DIFF_W{1'b0}};
    end else if (accept) begin
      result_tag <= s_result_tag;
      result_flags[FLAG_VALID] <= valid_flag;
      result_flags[FLAG_SATURATED] <= s_result_saturated;
      result_flags[FLAG_CALIBRATED] <= s_result_calibrated;
      result_theta <= s_result_theta;
      result_d_ms <= s_result_d_ms;
      result_rtt <= s_result_rtt;
      result_asymmetry <= s_result_asymmetry;
    end
  end

endmodule
