// Host registers of the fiber ports: settings, shadows, counters, results and interrupts.
`include "skd_defines.vh"

module skd_twt_regs #(
    parameter N_FIB = 4
) (
    input wire clk,
    input wire rst,
    input wire epoch_tick,

    // HOST REGISTERS
    input  wire                       s_reg_req,
    input  wire                       s_reg_write,
    input  wire [`SKD_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`SKD_REG_DATA_W-1:0] s_reg_wdata,
    output reg                        s_reg_ack,
    output reg  [`SKD_REG_DATA_W-1:0] s_reg_rdata,
    output reg                        s_reg_err,

    // SETTINGS
    output wire [             N_FIB-1:0] enable,
    output wire [             N_FIB-1:0] cal_enable,
    output wire [           5*N_FIB-1:0] k_setting,
    output wire [`SKD_PHASE_W*N_FIB-1:0] phase_written,
    output wire [          32*N_FIB-1:0] tx_delay,
    output wire [          32*N_FIB-1:0] ratio,
    output wire [          32*N_FIB-1:0] gnss_bias,
    output wire [             N_FIB-1:0] a0_load,
    output wire [          64*N_FIB-1:0] a0_load_value,
    output wire [          16*N_FIB-1:0] win_before,
    output wire [          16*N_FIB-1:0] win_after,
    output wire [          32*N_FIB-1:0] rtt_gate,
    output wire [          32*N_FIB-1:0] cal_gate,
    output wire [           8*N_FIB-1:0] link_timeout,

    // STATE
    input wire [   N_FIB-1:0] link_up,
    input wire [   N_FIB-1:0] calibrated,
    input wire [   N_FIB-1:0] sum_phase,
    input wire [ 8*N_FIB-1:0] sum_count,        // low bits
    input wire [16*N_FIB-1:0] last_mark_tag,
    input wire [64*N_FIB-1:0] a0,
    input wire [16*N_FIB-1:0] result_tag,
    input wire [ 3*N_FIB-1:0] result_flags,
    input wire [64*N_FIB-1:0] result_theta,
    input wire [64*N_FIB-1:0] result_d_ms,
    input wire [64*N_FIB-1:0] result_rtt,
    input wire [64*N_FIB-1:0] result_asymmetry,

    // EVENTS
    input  wire [18*N_FIB-1:0] count_events,   // counters 0x080 to 0x0C8 less MARK_UNPAIR
    input  wire [ 3*N_FIB-1:0] mark_unpaired,
    input  wire [ 4*N_FIB-1:0] irq_events,     // bits of IRQ_STATUS
    output reg                 fiber_event
);

  // OFFSETS
  localparam [7:0] REG_CONTROL = 8'h00;
  localparam [7:0] REG_STATUS = 8'h04;
  localparam [7:0] REG_IRQ_STATUS = 8'h08;
  localparam [7:0] REG_IRQ_ENABLE = 8'h0C;
  localparam [7:0] REG_PHASE = 8'h10;
  localparam [7:0] REG_TX_DELAY = 8'h14;
  localparam [7:0] REG_R = 8'h18;
  localparam [7:0] REG_GNSS_BIAS = 8'h1C;
  localparam [7:0] REG_A0_LO = 8'h20;
  localparam [7:0] REG_A0_HI = 8'h24;
  localparam [7:0] REG_WIN_BEFORE = 8'h28;
  localparam [7:0] REG_WIN_AFTER = 8'h2C;
  localparam [7:0] REG_RTT_GATE = 8'h30;
  localparam [7:0] REG_CAL_GATE = 8'h34;
  localparam [7:0] REG_LINK_TIMEOUT = 8'h38;
  localparam [7:0] REG_RESULT_TAG = 8'h40;
  localparam [7:0] REG_THETA_LO = 8'h44;
  localparam [7:0] REG_THETA_HI = 8'h48;
  localparam [7:0] REG_D_MS_LO = 8'h4C;
  localparam [7:0] REG_D_MS_HI = 8'h50;
  localparam [7:0] REG_RTT_LO = 8'h54;
  localparam [7:0] REG_RTT_HI = 8'h58;
  localparam [7:0] REG_A_LO = 8'h5C;
  localparam [7:0] REG_A_HI = 8'h60;
  localparam [7:0] REG_COUNTER_FIRST = 8'h80;
  localparam [7:0] REG_COUNTER_LAST = 8'hC8;
  localparam [4:0] MARK_UNPAIR_INDEX = 5'd13;
  localparam NUM_COUNTERS = 19;
  localparam COUNTER_SLOTS = 32;  // the 5-bit counter index of a read

  // RESET VALUES
  localparam [15:0] RESET_WIN_BEFORE = 16'd2000;
  localparam [15:0] RESET_WIN_AFTER = 16'd500;
  localparam [31:0] RESET_RTT_GATE = 32'd65536;  // 1 ns
  localparam [31:0] RESET_CAL_GATE = 32'd6553600;  // 100 ns
  localparam [7:0] RESET_LINK_TIMEOUT = 8'd4;
  localparam [4:0] K_MAX = 5'd16;

  // REQUEST
  wire [1:0] req_port = s_reg_addr[9:8];
  wire [7:0] req_offset = {s_reg_addr[7:2], 2'b00};
  wire       unused_byte_bits = ^s_reg_addr[1:0];  // whole words only
  wire       req_port_present = ({30'd0, req_port} < N_FIB);
  wire       host_write = s_reg_req & s_reg_write & req_port_present;

  // PORTS
  // The read words are padded to four ports, which the address can name.
  localparam MAX_PORTS = 4;

  wire [31:0] port_word[0:MAX_PORTS-1];
  wire [MAX_PORTS-1:0] port_known;
  wire [N_FIB-1:0] port_irq;

  genvar p;
  generate
    for (p = N_FIB; p < MAX_PORTS; p = p + 1) begin : g_absent
      assign port_word[p]  = 32'd0;
      assign port_known[p] = 1'b0;
    end

    for (p = 0; p < N_FIB; p = p + 1) begin : g_port
      localparam [1:0] PORT = p;

      wire        selected = host_write && (req_port == PORT);
      wire [ 3:0] irq_now = irq_events[4*p+:4];

      reg         enable_reg;
      reg         cal_reg;
      reg  [ 4:0] k_reg;
      reg  [ 3:0] irq_status_reg;
      reg  [ 3:0] irq_enable_reg;
      reg  [29:0] phase_held_reg;
      reg  [29:0] phase_reg;
      reg  [31:0] tx_delay_held_reg;
      reg  [31:0] tx_delay_reg;
      reg  [31:0] ratio_held_reg;
      reg  [31:0] ratio_reg;
      reg  [31:0] bias_held_reg;
      reg  [31:0] bias_reg;
      reg  [31:0] a0_low_held_reg;
      reg  [63:0] a0_held_reg;
      reg         a0_pending_reg;
      reg  [15:0] win_before_reg;
      reg  [15:0] win_after_reg;
      reg  [31:0] rtt_gate_reg;
      reg  [31:0] cal_gate_reg;
      reg  [ 7:0] link_timeout_reg;

      // SETTINGS
      always @(posedge clk) begin
        if (rst) begin
          enable_reg <= 1'b0;
          cal_reg <= 1'b0;
          k_reg <= 5'd0;
          irq_enable_reg <= 4'd0;
          phase_held_reg <= 30'd0;
          tx_delay_held_reg <= 32'd0;
          ratio_held_reg <= 32'd0;
          bias_held_reg <= 32'd0;
          a0_low_held_reg <= 32'd0;
          a0_held_reg <= 64'd0;
          a0_pending_reg <= 1'b0;
          win_before_reg <= RESET_WIN_BEFORE;
          win_after_reg <= RESET_WIN_AFTER;
          rtt_gate_reg <= RESET_RTT_GATE;
          cal_gate_reg <= RESET_CAL_GATE;
          link_timeout_reg <= RESET_LINK_TIMEOUT;
        end else begin
          if (epoch_tick) begin
            a0_pending_reg <= 1'b0;
          end
          if (selected) begin
            case (req_offset)
              REG_CONTROL: begin
                enable_reg <= s_reg_wdata[0];
                cal_reg <= s_reg_wdata[1];
                k_reg <= (s_reg_wdata[12:8] > K_MAX) ? K_MAX : s_reg_wdata[12:8];
              end
              REG_IRQ_ENABLE: irq_enable_reg <= s_reg_wdata[3:0];
              REG_PHASE: phase_held_reg <= s_reg_wdata[29:0];
              REG_TX_DELAY: tx_delay_held_reg <= s_reg_wdata;
              REG_R: ratio_held_reg <= s_reg_wdata;
              REG_GNSS_BIAS: bias_held_reg <= s_reg_wdata;
              REG_A0_LO: a0_low_held_reg <= s_reg_wdata;
              REG_A0_HI: begin
                a0_held_reg <= {s_reg_wdata, a0_low_held_reg};
                a0_pending_reg <= 1'b1;
              end
              REG_WIN_BEFORE: win_before_reg <= s_reg_wdata[15:0];
              REG_WIN_AFTER: win_after_reg <= s_reg_wdata[15:0];
              REG_RTT_GATE: rtt_gate_reg <= s_reg_wdata;
              REG_CAL_GATE: cal_gate_reg <= s_reg_wdata;
              REG_LINK_TIMEOUT:
              link_timeout_reg <= (s_reg_wdata[7:0] == 8'd0) ? 8'd1 : s_reg_wdata[7:0];
              default: ;
            endcase
          end
        end
      end

      // VALUES IN FORCE
      always @(posedge clk) begin
        if (rst) begin
          phase_reg <= 30'd0;
          tx_delay_reg <= 32'd0;
          ratio_reg <= 32'd0;
          bias_reg <= 32'd0;
        end else if (epoch_tick) begin
          phase_reg <= phase_held_reg;
          tx_delay_reg <= tx_delay_held_reg;
          ratio_reg <= ratio_held_reg;
          bias_reg <= bias_held_reg;
        end
      end

      // INTERRUPTS
      wire [3:0] irq_clear = (selected && req_offset == REG_IRQ_STATUS) ? s_reg_wdata[3:0] : 4'd0;

      always @(posedge clk) begin
        if (rst) begin
          irq_status_reg <= 4'd0;
        end else begin
          irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_now;
        end
      end

      assign port_irq[p] = |(irq_now & irq_enable_reg);

      // COUNTERS
      /* verilator lint_off UNUSEDSIGNAL */
      wire [NUM_COUNTERS-1:0] events = {  // MARK_UNPAIR takes its step apart
        count_events[18*p+13+:5], 1'b0, count_events[18*p+:13]
      };
      /* verilator lint_on UNUSEDSIGNAL */
      // Every counter index reads a word, zero past the last counter
      wire [31:0] counter[0:COUNTER_SLOTS-1];

      genvar c;
      for (c = 0; c < NUM_COUNTERS; c = c + 1) begin : g_counter
        localparam [7:0] COUNTER_ADDR = REG_COUNTER_FIRST + 8'd4 * c;

        wire clear = selected && req_offset == COUNTER_ADDR;

        if (c == MARK_UNPAIR_INDEX) begin : g_unpaired
          skd_twt_unpaired_counter #(
              .WIDTH (32),
              .STEP_W(3)
          ) u_counter (
              .clk  (clk),
              .rst  (rst),
              .clear(clear),
              .step (mark_unpaired[3*p+:3]),
              .count(counter[c])
          );
        end else begin : g_single
          skd_event_counter #(
              .WIDTH     (32),
              .STEP_W    (1),
              .CLEAR_RULE("COUNT_AFTER_CLEAR")
          ) u_counter (
              .clk  (clk),
              .rst  (rst),
              .clear(clear),
              .step (events[c]),
              .count(counter[c])
          );
        end
      end

      for (c = NUM_COUNTERS; c < COUNTER_SLOTS; c = c + 1) begin : g_counter_absent
        assign counter[c] = 32'd0;
      end

      // RESULT READ COPY
      reg [15:0] copy_tag_reg;
      reg [2:0] copy_flags_reg;
      reg [63:0] copy_theta_reg;
      reg [63:0] copy_d_ms_reg;
      reg [63:0] copy_rtt_reg;
      reg [63:0] copy_asymmetry_reg;

      wire copy_now = s_reg_req && !s_reg_write && req_port_present && (req_port == PORT) &&
          (req_offset == REG_RESULT_TAG);

      always @(posedge clk) begin
        if (rst) begin
          copy_tag_reg <= 16'd0;
          copy_flags_reg <= 3'd0;
          copy_theta_reg <= 64'd0;
          copy_d_ms_reg <= 64'd0;
          copy_rtt_reg <= 64'd0;
          copy_asymmetry_reg <= 64'd0;
        end else if (copy_now) begin
          copy_tag_reg <= result_tag[16*p+:16];
          copy_flags_reg <= result_flags[3*p+:3];
          copy_theta_reg <= result_theta[64*p+:64];
          copy_d_ms_reg <= result_d_ms[64*p+:64];
          copy_rtt_reg <= result_rtt[64*p+:64];
          copy_asymmetry_reg <= result_asymmetry[64*p+:64];
        end
      end

      // READ WORD
      reg [31:0] word;
      reg known;
      reg [7:0] read_offset_reg;
      wire [63:0] a0_now = a0[64*p+:64];
      wire counter_offset = (read_offset_reg >= REG_COUNTER_FIRST) && (read_offset_reg <= REG_COUNTER_LAST);
      wire [4:0] counter_index = read_offset_reg[6:2];

      always @(posedge clk) begin
        if (s_reg_req) begin
          read_offset_reg <= req_offset;
        end
      end

      always @(*) begin
        known = 1'b1;
        word  = 32'd0;
        if (counter_offset) begin
          word = counter[counter_index];
        end else begin
          case (read_offset_reg)
            REG_CONTROL: word = {19'd0, k_reg, 6'd0, cal_reg, enable_reg};
            REG_STATUS:
            word = {
              last_mark_tag[16*p+:16],
              sum_count[8*p+:8],
              5'd0,
              sum_phase[p],
              calibrated[p],
              link_up[p]
            };
            REG_IRQ_STATUS: word = {28'd0, irq_status_reg};
            REG_IRQ_ENABLE: word = {28'd0, irq_enable_reg};
            REG_PHASE: word = {2'd0, phase_reg};
            REG_TX_DELAY: word = tx_delay_reg;
            REG_R: word = ratio_reg;
            REG_GNSS_BIAS: word = bias_reg;
            REG_A0_LO: word = a0_now[31:0];
            REG_A0_HI: word = a0_now[63:32];
            REG_WIN_BEFORE: word = {16'd0, win_before_reg};
            REG_WIN_AFTER: word = {16'd0, win_after_reg};
            REG_RTT_GATE: word = rtt_gate_reg;
            REG_CAL_GATE: word = cal_gate_reg;
            REG_LINK_TIMEOUT: word = {24'd0, link_timeout_reg};
            REG_RESULT_TAG: word = {13'd0, copy_flags_reg, copy_tag_reg};
            REG_THETA_LO: word = copy_theta_reg[31:0];
            REG_THETA_HI: word = copy_theta_reg[63:32];
            REG_D_MS_LO: word = copy_d_ms_reg[31:0];
            REG_D_MS_HI: word = copy_d_ms_reg[63:32];
            REG_RTT_LO: word = copy_rtt_reg[31:0];
            REG_RTT_HI: word = copy_rtt_reg[63:32];
            REG_A_LO: word = copy_asymmetry_reg[31:0];
            REG_A_HI: word = copy_asymmetry_reg[63:32];
            default: known = 1'b0;
          endcase
        end
      end

      assign port_word[p] = word;
      assign port_known[p] = known;

      // OUTPUTS
      assign enable[p] = enable_reg;
      assign cal_enable[p] = cal_reg;
      assign k_setting[5*p+:5] = k_reg;
      assign phase_written[`SKD_PHASE_W*p+:`SKD_PHASE_W] = phase_held_reg;
      assign tx_delay[32*p+:32] = tx_delay_reg;
      assign ratio[32*p+:32] = ratio_reg;
      assign gnss_bias[32*p+:32] = bias_reg;
      assign a0_load[p] = epoch_tick & a0_pending_reg;
      assign a0_load_value[64*p+:64] = a0_held_reg;
      assign win_before[16*p+:16] = win_before_reg;
      assign win_after[16*p+:16] = win_after_reg;
      assign rtt_gate[32*p+:32] = rtt_gate_reg;
      assign cal_gate[32*p+:32] = cal_gate_reg;
      assign link_timeout[8*p+:8] = link_timeout_reg;
    end
  endgenerate

  // READ
  reg       pending_reg;
  reg       pending_present_reg;
  reg [1:0] pending_port_reg;

  always @(posedge clk) begin
    if (rst) begin
      pending_reg <= 1'b0;
      pending_present_reg <= 1'b0;
      pending_port_reg <= 2'd0;
      s_reg_ack <= 1'b0;
      s_reg_rdata <= 32'd0;
      s_reg_err <= 1'b0;
      fiber_event <= 1'b0;
    end else begin
      pending_reg <= s_reg_req;
      pending_present_reg <= req_port_present;
      pending_port_reg <= req_port;
      s_reg_ack <= pending_reg;
      s_reg_rdata <= 32'd0;
      s_reg_err <= 1'b0;
      if (pending_reg) begin
        if (pending_present_reg && port_known[pending_port_reg]) begin
          s_reg_rdata <= port_word[pending_port_reg];
        end else begin
          s_reg_err <= 1'b1;
        end
      end
      fiber_event <= |port_irq;
    end
  end

endmodule
