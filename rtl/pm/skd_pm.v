// Phase measurement of A, B and the output time against GNSS.
`include "skd_defines.vh"

module skd_pm (
    input wire clk,
    input wire rst,

    // ACCEPTED REFERENCE PULSE
    input wire                     s_ref_valid,
    input wire [`SKD_COARSE_W-1:0] s_ref_coarse,
    input wire [`SKD_OFFSET_W-1:0] s_ref_offset,
    input wire [  `SKD_TIME_W-1:0] s_ref_time,

    // EPOCH EDGE OF OSCILLATOR B
    input wire                     s_bedge_valid,
    input wire [`SKD_COARSE_W-1:0] s_bedge_coarse,
    input wire [  `SKD_FINE_W-1:0] s_bedge_fine,
    input wire [   `SKD_LAT_W-1:0] s_bedge_latency,

    // TIME BASE
    input wire [`SKD_COARSE_W-1:0] coarse_count,
    input wire                     epoch_tick,
    input wire [  `SKD_TIME_W-1:0] grid_time,
    input wire [             19:0] interval_us,
    input wire                     program_start,
    input wire [             15:0] tick_tag,
    input wire [              7:0] tod_generation,
    input wire [              1:0] gnss_mode,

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
    output wire [`SKD_LS_DATA_W-1:0] s_ls_rdata,

    // READING FOR THE FIBER UNIT
    output wire        m_reading_valid,
    output wire [15:0] m_reading_tag,
    output wire [63:0] m_reading_value,
    output wire [ 7:0] m_reading_generation,
    output wire        m_reading_usable
);

  // RESET QUALIFIER
  // Inputs are ignored in reset and in the first cycle after it. The
  // qualifier is a register only, so the reset input reaches no adder.
  reg active_reg;

  always @(posedge clk) begin
    active_reg <= ~rst;
  end

  wire active = active_reg;

  // The acknowledge register starts from any value, so it is held low at
  // the port while rst is high, its first cycle included.
  wire reg_ack;

  assign s_reg_ack = reg_ack & ~rst;

  // The unit has no writable register or load/store word, and it decodes
  // whole 32-bit words.
  wire        unused_inputs = ^{s_reg_addr[1:0], s_reg_wdata, s_ls_wr, s_ls_wdata};

  // A AGAINST GNSS AND THE OUTPUT TIME ERROR
  wire        ag_done;
  wire [63:0] ag_value;
  wire        ag_restart;
  wire        ag_fault;
  wire        et_done;
  wire [63:0] et_value;
  wire        et_far;

  skd_pm_ref u_ref (
      .clk         (clk),
      .rst         (rst),
      .active      (active),
      .s_ref_valid (s_ref_valid),
      .s_ref_coarse(s_ref_coarse),
      .s_ref_offset(s_ref_offset),
      .s_ref_time  (s_ref_time),
      .epoch_tick  (epoch_tick),
      .grid_time   (grid_time),
      .interval_us (interval_us),
      .ag_done     (ag_done),
      .ag_value    (ag_value),
      .ag_restart  (ag_restart),
      .ag_fault    (ag_fault),
      .et_done     (et_done),
      .et_value    (et_value),
      .et_far      (et_far)
  );

  // A AGAINST B
  wire        ab_done;
  wire        ab_first;
  wire        ab_step;
  wire [63:0] ab_value;
  wire        b_old;

  skd_pm_bedge u_bedge (
      .clk            (clk),
      .rst            (rst),
      .active         (active),
      .s_bedge_valid  (s_bedge_valid),
      .s_bedge_coarse (s_bedge_coarse),
      .s_bedge_fine   (s_bedge_fine),
      .s_bedge_latency(s_bedge_latency),
      .coarse_count   (coarse_count),
      .epoch_tick     (epoch_tick),
      .ab_done        (ab_done),
      .ab_first       (ab_first),
      .ab_step        (ab_step),
      .ab_value       (ab_value),
      .b_old          (b_old)
  );

  // RESULTS AND REGISTERS
  skd_pm_regs u_regs (
      .clk                 (clk),
      .rst                 (rst),
      .active              (active),
      .epoch_tick          (epoch_tick),
      .program_start       (program_start),
      .tick_tag            (tick_tag),
      .tod_generation      (tod_generation),
      .gnss_mode           (gnss_mode),
      .ag_done             (ag_done),
      .ag_value            (ag_value),
      .ag_restart          (ag_restart),
      .ag_fault            (ag_fault),
      .et_done             (et_done),
      .et_value            (et_value),
      .et_far              (et_far),
      .ab_done             (ab_done),
      .ab_first            (ab_first),
      .ab_step             (ab_step),
      .ab_value            (ab_value),
      .b_old               (b_old),
      .s_reg_req           (s_reg_req),
      .s_reg_write         (s_reg_write),
      .s_reg_word          (s_reg_addr[9:2]),
      .s_reg_ack           (reg_ack),
      .s_reg_rdata         (s_reg_rdata),
      .s_reg_err           (s_reg_err),
      .s_ls_rd             (s_ls_rd),
      .s_ls_addr           (s_ls_addr),
      .s_ls_rdata          (s_ls_rdata),
      .m_reading_valid     (m_reading_valid),
      .m_reading_tag       (m_reading_tag),
      .m_reading_value     (m_reading_value),
      .m_reading_generation(m_reading_generation),
      .m_reading_usable    (m_reading_usable)
  );

endmodule
