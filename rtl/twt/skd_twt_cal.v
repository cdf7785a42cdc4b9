// Asymmetry calibration of one fiber port: sum phase, gated updates and restarts.
`include "skd_defines.vh"

module skd_twt_cal (
    input wire clk,
    input wire rst,
    input wire enable,
    input wire cal_enable,

    // SETTINGS
    input wire [ 4:0] k_setting,
    input wire [31:0] cal_gate,
    input wire [31:0] gnss_bias,
    input wire        a0_load,
    input wire [63:0] a0_load_value,

    // EXCHANGE PART
    input wire                   s_exchange_valid,
    input wire [ `SKD_TAG_W-1:0] s_exchange_tag,
    input wire [`SKD_DIFF_W-1:0] s_exchange_x,
    input wire [ `SKD_GEN_W-1:0] s_exchange_generation,
    input wire [ `SKD_GEN_W-1:0] s_exchange_station_generation,

    // STATION READING
    input wire                   s_station_valid,
    input wire [ `SKD_TAG_W-1:0] s_station_tag,
    input wire [`SKD_DIFF_W-1:0] s_station_value,
    input wire [ `SKD_GEN_W-1:0] s_station_generation,
    input wire                   s_station_usable,

    // OUR READING
    input wire                   s_reading_valid,
    input wire [ `SKD_TAG_W-1:0] s_reading_tag,
    input wire [`SKD_DIFF_W-1:0] s_reading_value,
    input wire [ `SKD_GEN_W-1:0] s_reading_generation,
    input wire                   s_reading_usable,

    // SAMPLES TO AND FROM THE ENGINE
    output wire                   m_sample_valid,
    input  wire                   m_sample_ready,
    output wire [`SKD_DIFF_W-1:0] m_sample_exchange,
    output wire [`SKD_DIFF_W-1:0] m_sample_station,
    output wire [`SKD_DIFF_W-1:0] m_sample_ours,
    output wire [           31:0] m_sample_bias,
    input  wire                   s_sample_valid,
    input  wire [`SKD_DIFF_W-1:0] s_sample_value,
    input  wire                   s_sample_out_of_range,

    // STATE
    output reg  [`SKD_DIFF_W-1:0] a0,
    output reg                    calibrated,
    output wire                   sum_phase,
    output wire [            7:0] sum_count,     // low bits
    output wire                   part_overflow,

    // EVENTS
    output wire sample_event,
    output reg  reject_event,
    output reg  done_event,
    output reg  restart_event
);

  localparam [1:0] PHASE_OFF = 2'd0;
  localparam [1:0] PHASE_SUM = 2'd1;
  localparam [1:0] PHASE_UPDATE = 2'd2;

  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_ENGINE = 4'd1;
  localparam [3:0] STATE_SUM_LOW = 4'd2;
  localparam [3:0] STATE_SUM_HIGH = 4'd3;
  localparam [3:0] STATE_LOAD = 4'd4;
  localparam [3:0] STATE_DIFF_LOW = 4'd5;
  localparam [3:0] STATE_DIFF_HIGH = 4'd6;
  localparam [3:0] STATE_GATE = 4'd7;
  localparam [3:0] STATE_STEP = 4'd8;
  localparam [3:0] STATE_ADD_LOW = 4'd9;
  localparam [3:0] STATE_ADD_HIGH = 4'd10;

  localparam [4:0] K_MAX = 5'd16;
  localparam [3:0] RESTART_RUN = 4'd15;  // the sixteenth rejection in a row restarts

  wire sampling = enable & cal_enable;

  // PARTS AND SLOTS
  wire request_valid;

  skd_twt_cal_parts u_parts (
      .clk                          (clk),
      .rst                          (rst),
      .enable                       (enable),
      .sampling                     (sampling),
      .gnss_bias                    (gnss_bias),
      .s_exchange_valid             (s_exchange_valid),
      .s_exchange_tag               (s_exchange_tag),
      .s_exchange_x                 (s_exchange_x),
      .s_exchange_generation        (s_exchange_generation),
      .s_exchange_station_generation(s_exchange_station_generation),
      .s_station_valid              (s_station_valid),
      .s_station_tag                (s_station_tag),
      .s_station_value              (s_station_value),
      .s_station_generation         (s_station_generation),
      .s_station_usable             (s_station_usable),
      .s_reading_valid              (s_reading_valid),
      .s_reading_tag                (s_reading_tag),
      .s_reading_value              (s_reading_value),
      .s_reading_generation         (s_reading_generation),
      .s_reading_usable             (s_reading_usable),
      .m_sample_valid               (request_valid),
      .m_sample_ready               (m_sample_ready),
      .m_sample_exchange            (m_sample_exchange),
      .m_sample_station             (m_sample_station),
      .m_sample_ours                (m_sample_ours),
      .m_sample_bias                (m_sample_bias),
      .sample_event                 (sample_event),
      .part_overflow                (part_overflow)
  );

  // One sample at a time is in the engine or in its update.
  reg [3:0] state_reg;
  reg       low_step_reg;  // the low step of the adder, decoded ahead

  assign m_sample_valid = request_valid & (state_reg == STATE_IDLE);

  // PHASE
  reg  [ 1:0] phase_reg;
  reg         sampling_reg;
  reg  [ 4:0] k_reg;
  reg  [ 3:0] reject_run_reg;

  reg  [16:0] sum_count_reg;

  wire        start = sampling & ~sampling_reg;

  assign sum_count = sum_count_reg[7:0];
  wire restart;

  assign sum_phase = (phase_reg == PHASE_SUM);

  // SUM AND DIFFERENCE
  reg [63:0] sum_reg;
  reg signed [33:0] diff_high_reg;
  reg [31:0] diff_low_reg;
  reg host_pending_reg;

  wire [65:0] diff_exact = {diff_high_reg, diff_low_reg};
  wire diff_negative = diff_high_reg[33];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [32:0] negative_margin = {1'b0, diff_low_reg} + {1'b0, cal_gate};  // only its carry
  /* verilator lint_on UNUSEDSIGNAL */
  wire gate_out = diff_negative ? !((diff_high_reg == -34'sd1) && negative_margin[32]) :
      ((diff_high_reg != 34'sd0) || (diff_low_reg > cal_gate));
  wire [16:0] count_next = sum_count_reg + 17'd1;
  wire [16:0] count_full = 17'd1 << k_reg;

  assign restart = (state_reg == STATE_GATE) && (phase_reg == PHASE_UPDATE) && gate_out &&
      (reject_run_reg == RESTART_RUN);

  wire update_busy = (state_reg >= STATE_DIFF_LOW);
  wire host_apply = (a0_load | host_pending_reg) & ~update_busy & (state_reg != STATE_LOAD);

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= STATE_IDLE;
      phase_reg <= PHASE_OFF;
      sampling_reg <= 1'b0;
      k_reg <= 5'd0;
      reject_run_reg <= 4'd0;
      sum_count_reg <= 17'd0;
      calibrated <= 1'b0;
      host_pending_reg <= 1'b0;
      reject_event <= 1'b0;
      done_event <= 1'b0;
      restart_event <= 1'b0;
      low_step_reg <= 1'b0;
    end else begin
      sampling_reg <= sampling;
      reject_event <= 1'b0;
      done_event <= 1'b0;
      restart_event <= 1'b0;
      low_step_reg <= 1'b0;

      // phase
      if (!sampling) begin
        phase_reg <= PHASE_OFF;
      end else if (start || restart) begin
        phase_reg <= PHASE_SUM;
        k_reg <= (k_setting > K_MAX) ? K_MAX : k_setting;
        sum_count_reg <= 17'd0;
        reject_run_reg <= 4'd0;
      end

      // host load of A0
      if (host_apply || (state_reg == STATE_LOAD && phase_reg == PHASE_SUM)) begin
        host_pending_reg <= 1'b0;
      end else if (a0_load) begin
        host_pending_reg <= 1'b1;
      end

      case (state_reg)
        STATE_IDLE: begin
          if (m_sample_valid && m_sample_ready) begin
            state_reg <= STATE_ENGINE;
          end
        end
        STATE_ENGINE: begin
          if (s_sample_valid) begin
            if (s_sample_out_of_range) begin
              reject_event <= (phase_reg != PHASE_OFF);
              state_reg <= STATE_IDLE;
            end else if (phase_reg == PHASE_SUM) begin
              state_reg <= STATE_SUM_LOW;
              low_step_reg <= 1'b1;
            end else if (phase_reg == PHASE_UPDATE) begin
              state_reg <= STATE_DIFF_LOW;
              low_step_reg <= 1'b1;
            end else begin
              state_reg <= STATE_IDLE;
            end
          end
        end
        STATE_SUM_LOW: begin
          state_reg <= STATE_SUM_HIGH;
        end
        STATE_SUM_HIGH: begin
          if (phase_reg == PHASE_SUM && !start) begin
            sum_count_reg <= count_next;
          end
          state_reg <= (count_next == count_full) ? STATE_LOAD : STATE_IDLE;
        end
        STATE_LOAD: begin
          if (phase_reg == PHASE_SUM && sampling && !start) begin
            calibrated <= 1'b1;
            done_event <= 1'b1;
            phase_reg <= PHASE_UPDATE;
            reject_run_reg <= 4'd0;
          end
          state_reg <= STATE_IDLE;
        end
        STATE_DIFF_LOW: begin
          state_reg <= STATE_DIFF_HIGH;
        end
        STATE_DIFF_HIGH: begin
          state_reg <= STATE_GATE;
        end
        STATE_GATE: begin
          if (phase_reg != PHASE_UPDATE || !sampling) begin
            state_reg <= STATE_IDLE;
          end else if (gate_out) begin
            reject_event  <= 1'b1;
            restart_event <= restart;
            if (!restart) begin
              reject_run_reg <= reject_run_reg + 4'd1;
            end
            state_reg <= STATE_IDLE;
          end else begin
            reject_run_reg <= 4'd0;
            state_reg <= STATE_STEP;
          end
        end
        STATE_STEP: begin
          state_reg <= STATE_ADD_LOW;
          low_step_reg <= 1'b1;
        end
        STATE_ADD_LOW: begin
          state_reg <= STATE_ADD_HIGH;
        end
        default: begin
          state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  // DATAPATH
  // The sum, the difference to A0 and the update share one adder of 11-bit
  // parts. The low step adds the parts apart, and the high step joins their
  // carries, so that no carry chain is longer than 12 bits.
  wire [63:0] load_value = $signed(sum_reg) >>> k_reg;

  // OPERANDS
  // The operands are taken into registers in the cycle before the low step,
  // so that no select stands in front of the parts. The difference takes A0
  // as the host load of that cycle leaves it.
  reg  [63:0] operand_a_reg;
  reg  [63:0] operand_b_reg;
  reg         carry_in_reg;
  wire [63:0] a0_after_engine = host_apply ? a0_load_value : a0;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [65:0] step = $signed(diff_exact) >>> k_reg;  // its top bits only repeat the sign
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (state_reg == STATE_ENGINE) begin
      if (phase_reg == PHASE_UPDATE) begin
        operand_a_reg <= s_sample_value;
        operand_b_reg <= ~a0_after_engine;
        carry_in_reg  <= 1'b1;
      end else begin
        operand_a_reg <= sum_reg;
        operand_b_reg <= s_sample_value;
        carry_in_reg  <= 1'b0;
      end
    end else if (state_reg == STATE_STEP) begin
      operand_a_reg <= a0;
      operand_b_reg <= step[63:0];
      carry_in_reg  <= 1'b0;
    end
  end

  // PARTS
  localparam PART_W = 11;
  localparam PARTS = 6;

  wire [PARTS*PART_W-1:0] wide_a = {{2{operand_a_reg[63]}}, operand_a_reg};
  wire [PARTS*PART_W-1:0] wide_b = {{2{operand_b_reg[63]}}, operand_b_reg};

  reg [PART_W:0] part_reg[0:PARTS-1];

  integer i;
  always @(posedge clk) begin
    if (low_step_reg) begin
      for (i = 0; i < PARTS; i = i + 1) begin
        part_reg[i] <= {1'b0, wide_a[i*PART_W+:PART_W]} + {1'b0, wide_b[i*PART_W+:PART_W]} +
            {{PART_W{1'b0}}, (i == 0) ? carry_in_reg : 1'b0};
      end
    end
  end

  reg [       PARTS-1:0] carry;
  reg [PARTS*PART_W-1:0] joined;

  always @(*) begin
    carry[0] = 1'b0;
    for (i = 1; i < PARTS; i = i + 1) begin
      carry[i] = part_reg[i-1][PART_W] | ((&part_reg[i-1][PART_W-1:0]) & carry[i-1]);
    end
    for (i = 0; i < PARTS; i = i + 1) begin
      joined[i*PART_W+:PART_W] = part_reg[i][PART_W-1:0] + {{(PART_W - 1) {1'b0}}, carry[i]};
    end
  end

  always @(posedge clk) begin
    if (state_reg == STATE_DIFF_HIGH) begin
      diff_high_reg <= joined[65:32];
      diff_low_reg  <= joined[31:0];
    end
  end

  always @(posedge clk) begin
    if (rst || start || restart) begin
      sum_reg <= 64'd0;
    end else if (state_reg == STATE_SUM_HIGH && phase_reg == PHASE_SUM) begin
      sum_reg <= joined[63:0];
    end
  end

  // A0
  // The update result lies between A0 and the sample, so 64 bits hold it.
  always @(posedge clk) begin
    if (rst) begin
      a0 <= 64'd0;
    end else if (state_reg == STATE_LOAD && phase_reg == PHASE_SUM && sampling && !start) begin
      a0 <= load_value;
    end else if (host_apply) begin
      a0 <= a0_load_value;
    end else if (state_reg == STATE_ADD_HIGH && phase_reg == PHASE_UPDATE && sampling) begin
      a0 <= joined[63:0];
    end
  end

endmodule
