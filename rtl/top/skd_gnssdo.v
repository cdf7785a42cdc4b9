// GNSS-disciplined dual-oscillator timing master.
`include "skd_defines.vh"

module skd_gnssdo #(
    parameter N_IN  = 16,
    parameter N_OUT = 8,
    parameter N_TAU = 17,
    parameter N_FIB = 4
) (
    input wire clk,
    input wire rst,

    // INTERPOLATORS AND FRONT ENDS
    input  wire [                N_IN+N_FIB+1:0] tdc_valid,
    input  wire [(N_IN+2+N_FIB)*`SKD_CODE_W-1:0] tdc_code,
    output wire [                N_IN+N_FIB+1:0] fe_cal_sel,

    // LOOPBACK INJECTION
    output wire                   lbk_pulse,
    output wire [`SKD_CODE_W-1:0] lbk_fine,
    output wire [ N_IN+N_FIB+1:0] lbk_sel,

    // PULSE OUTPUTS
    output wire [            N_OUT-1:0] pps_pulse,
    output wire [N_OUT*`SKD_CODE_W-1:0] pps_fine,

    // FIBER PORTS
    output wire [            N_FIB-1:0] fib_mark_pulse,
    output wire [N_FIB*`SKD_CODE_W-1:0] fib_mark_fine,
    output wire [            N_FIB-1:0] m_fib_tx_valid,
    input  wire [            N_FIB-1:0] m_fib_tx_ready,
    output wire [N_FIB*`SKD_BYTE_W-1:0] m_fib_tx_data,
    output wire [            N_FIB-1:0] m_fib_tx_last,
    input  wire [            N_FIB-1:0] s_fib_rx_valid,
    input  wire [N_FIB*`SKD_BYTE_W-1:0] s_fib_rx_data,
    input  wire [            N_FIB-1:0] s_fib_rx_first,
    input  wire [            N_FIB-1:0] s_fib_rx_last,
    input  wire [            N_FIB-1:0] s_fib_rx_error,

    // EFC DAC
    output wire dac_sclk,
    output wire dac_mosi,
    output wire dac_cs_n,

    // HOST REGISTERS
    input  wire [`SKD_AXI_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                2:0] s_axil_awprot,
    input  wire                       s_axil_awvalid,
    output wire                       s_axil_awready,
    input  wire [               31:0] s_axil_wdata,
    input  wire [                3:0] s_axil_wstrb,
    input  wire                       s_axil_wvalid,
    output wire                       s_axil_wready,
    output wire [                1:0] s_axil_bresp,
    output wire                       s_axil_bvalid,
    input  wire                       s_axil_bready,
    input  wire [`SKD_AXI_ADDR_W-1:0] s_axil_araddr,
    input  wire [                2:0] s_axil_arprot,
    input  wire                       s_axil_arvalid,
    output wire                       s_axil_arready,
    output wire [               31:0] s_axil_rdata,
    output wire [                1:0] s_axil_rresp,
    output wire                       s_axil_rvalid,
    input  wire                       s_axil_rready,

    // TIMESTAMP STREAM
    output wire [`SKD_REC_W-1:0] m_axis_tdata,
    output wire                  m_axis_tvalid,
    input  wire                  m_axis_tready,
    output wire                  m_axis_tlast,

    output wire irq
);

  localparam N_CH = N_IN + 2 + N_FIB;
  localparam N_WIN = `SKD_NUM_UNIT_WIN;

  // TIME BASE
  wire [        `SKD_COARSE_W-1:0] coarse_count;
  wire [          `SKD_TIME_W-1:0] tod_time;
  wire                             epoch_tick;
  wire [          `SKD_TIME_W-1:0] grid_time;
  wire [                      7:0] epoch_tag;
  wire [                     19:0] interval_us;
  wire [                     19:0] interval_next_us;
  wire                             interval_changed;
  wire                             tod_slewing;

  // TOD HISTORY READ
  wire                             hist_rd_en;
  wire [     `SKD_HIST_ADDR_W-1:0] hist_rd_addr;
  wire [          `SKD_TIME_W-1:0] hist_rd_data;

  // STAMPED RECORDS (tsc to dnl)
  wire                             stamp_valid;
  wire [            `SKD_CH_W-1:0] stamp_channel;
  wire [          `SKD_CODE_W-1:0] stamp_code;
  wire                             stamp_cal;
  wire [        `SKD_COARSE_W-1:0] stamp_coarse;
  wire [          `SKD_TIME_W-1:0] stamp_time;

  // FINE-TIMED RECORDS (dnl to lbk)
  wire                             fine_valid;
  wire [            `SKD_CH_W-1:0] fine_channel;
  wire [          `SKD_CODE_W-1:0] fine_code;
  wire                             fine_cal;
  wire [        `SKD_COARSE_W-1:0] fine_coarse;
  wire [          `SKD_TIME_W-1:0] fine_time;
  wire [          `SKD_FINE_W-1:0] fine_fine;
  wire                             fine_uncal;

  // CORRECTED RECORDS (lbk to tsc)
  wire                             corr_valid;
  wire [            `SKD_CH_W-1:0] corr_channel;
  wire [          `SKD_CODE_W-1:0] corr_code;
  wire                             corr_cal;
  wire [        `SKD_COARSE_W-1:0] corr_coarse;
  wire [          `SKD_TIME_W-1:0] corr_time;
  wire [          `SKD_FINE_W-1:0] corr_fine;
  wire [           `SKD_LAT_W-1:0] corr_latency;
  wire                             corr_uncal;
  wire                             corr_gate;
  wire                             corr_lat_range;

  // LOOPBACK GATE AND DECISION
  wire [           `SKD_LAT_W-1:0] lat_max;
  wire                             gate_active;
  wire [          `SKD_TIME_W-1:0] gate_end_time;
  wire                             decision_valid;
  wire [                      1:0] decision_kind;
  wire [            `SKD_CH_W-1:0] decision_channel;
  wire [        `SKD_COARSE_W-1:0] decision_coarse;
  wire [          `SKD_FINE_W-1:0] decision_fine;
  wire [          `SKD_TIME_W-1:0] decision_time;

  // ROUTED RECORDS
  wire                             hit_valid;
  wire [            `SKD_CH_W-1:0] hit_channel;
  wire [          `SKD_CODE_W-1:0] hit_code;
  wire                             bedge_valid;
  wire [        `SKD_COARSE_W-1:0] bedge_coarse;
  wire [          `SKD_FINE_W-1:0] bedge_fine;
  wire [           `SKD_LAT_W-1:0] bedge_latency;
  wire [          `SKD_TIME_W-1:0] bedge_time;
  wire                             gnss_valid;
  wire [        `SKD_COARSE_W-1:0] gnss_coarse;
  wire [          `SKD_FINE_W-1:0] gnss_fine;
  wire [           `SKD_LAT_W-1:0] gnss_latency;
  wire [          `SKD_TIME_W-1:0] gnss_time;
  wire                             rec_valid;
  wire [          `SKD_TIME_W-1:0] rec_time;
  wire [            `SKD_CH_W-1:0] rec_channel;
  wire [          `SKD_FLAG_W-1:0] rec_flags;

  // CALIBRATION STATE
  wire [                 N_CH-1:0] cal_active;

  // ACCEPTED REFERENCE PULSE (gref to pm)
  wire                             ref_valid;
  wire [        `SKD_COARSE_W-1:0] ref_coarse;
  wire [        `SKD_OFFSET_W-1:0] ref_offset;
  wire [          `SKD_TIME_W-1:0] ref_time;

  // LOOP ACTUATION (srv to tod)
  wire [          `SKD_RATE_W-1:0] loop_rate;
  wire                             loop_rate_enable;
  wire                             loop_step_valid;
  wire [          `SKD_TIME_W-1:0] loop_step_amount;
  wire                             loop_slew_valid;
  wire                             loop_slew_negative;
  wire [                     31:0] loop_slew_count;
  wire [          `SKD_SLEW_W-1:0] loop_slew_rem;

  // MICROPROGRAM
  wire                             program_start;
  wire                             ls_rd;
  wire                             ls_wr;
  wire [       `SKD_LS_ADDR_W-1:0] ls_addr;
  wire [       `SKD_LS_DATA_W-1:0] ls_wdata;
  wire [       `SKD_LS_DATA_W-1:0] ls_rdata_tod;
  wire [       `SKD_LS_DATA_W-1:0] ls_rdata_gref;
  wire [       `SKD_LS_DATA_W-1:0] ls_rdata_pm;
  wire [       `SKD_LS_DATA_W-1:0] ls_rdata_avar;
  wire [       `SKD_LS_DATA_W-1:0] ls_rdata_ens;
  wire [       `SKD_LS_DATA_W-1:0] ls_rdata_srv;
  wire [       `SKD_LS_DATA_W-1:0] ls_rdata;

  // HOST REGISTER WINDOWS (index = window number - 1)
  wire [                N_WIN-1:0] reg_req;
  wire                             reg_write;
  wire [      `SKD_REG_ADDR_W-1:0] reg_addr;
  wire [      `SKD_REG_DATA_W-1:0] reg_wdata;
  wire [                N_WIN-1:0] reg_ack;
  wire [N_WIN*`SKD_REG_DATA_W-1:0] reg_rdata;
  wire [                N_WIN-1:0] reg_err;

  // INTERRUPT EVENTS
  wire [           `SKD_IRQ_W-1:0] irq_events;

  // LINK MARKS (tod to twt)
  wire [                N_FIB-1:0] mark_valid;
  wire [     N_FIB*`SKD_TAG_W-1:0] mark_tag;
  wire [     N_FIB*`SKD_GEN_W-1:0] mark_generation;
  wire [                N_FIB-1:0] mark_slewing;
  wire [    N_FIB*`SKD_TIME_W-1:0] mark_time;
  wire [                N_FIB-1:0] link_enable;
  wire [   N_FIB*`SKD_PHASE_W-1:0] link_phase;
  wire [           `SKD_GEN_W-1:0] tod_generation;
  wire [           `SKD_TAG_W-1:0] tick_tag;

  // RECEIVE MARKS AND DELIVERY BOUND (tsc to twt)
  wire                             fib_valid;
  wire [           `SKD_FIB_W-1:0] fib_port;
  wire [          `SKD_TIME_W-1:0] fib_time;
  wire [      `SKD_STEP_GEN_W-1:0] fib_generation;
  wire [         `SKD_BOUND_W-1:0] delivery_bound;
  wire [      `SKD_STEP_GEN_W-1:0] step_generation;

  // GNSS READINGS (gref and pm to twt)
  wire [                      1:0] gnss_mode;
  wire                             reading_valid;
  wire [           `SKD_TAG_W-1:0] reading_tag;
  wire [          `SKD_DIFF_W-1:0] reading_value;
  wire [           `SKD_GEN_W-1:0] reading_generation;
  wire                             reading_usable;

  // B's epoch record is used by its coarse count and fine time only.
  wire                             unused_bedge_time = ^bedge_time;

  assign ls_rdata = ls_rdata_tod | ls_rdata_gref | ls_rdata_pm |
                    ls_rdata_avar | ls_rdata_ens | ls_rdata_srv;

  // TIME OF DAY
  skd_tod #(
      .N_OUT(N_OUT),
      .N_FIB(N_FIB)
  ) u_tod (
      .clk               (clk),
      .rst               (rst),
      .coarse_count      (coarse_count),
      .tod_time          (tod_time),
      .epoch_tick        (epoch_tick),
      .grid_time         (grid_time),
      .epoch_tag         (epoch_tag),
      .interval_us       (interval_us),
      .interval_next_us  (interval_next_us),
      .interval_changed  (interval_changed),
      .tod_slewing       (tod_slewing),
      .hist_rd_en        (hist_rd_en),
      .hist_rd_addr      (hist_rd_addr),
      .hist_rd_data      (hist_rd_data),
      .loop_rate         (loop_rate),
      .loop_rate_enable  (loop_rate_enable),
      .loop_step_valid   (loop_step_valid),
      .loop_step_amount  (loop_step_amount),
      .loop_slew_valid   (loop_slew_valid),
      .loop_slew_negative(loop_slew_negative),
      .loop_slew_count   (loop_slew_count),
      .loop_slew_rem     (loop_slew_rem),
      .pps_pulse         (pps_pulse),
      .pps_fine          (pps_fine),
      .fib_mark_pulse    (fib_mark_pulse),
      .fib_mark_fine     (fib_mark_fine),
      .link_enable       (link_enable),
      .link_phase        (link_phase),
      .mark_valid        (mark_valid),
      .mark_tag          (mark_tag),
      .mark_generation   (mark_generation),
      .mark_slewing      (mark_slewing),
      .mark_time         (mark_time),
      .tod_generation    (tod_generation),
      .tick_tag          (tick_tag),
      .step_done         (irq_events[`SKD_IRQ_STEP_DONE]),
      .step_refused      (irq_events[`SKD_IRQ_STEP_REFUSED]),
      .pulse_skipped     (irq_events[`SKD_IRQ_PULSE_SKIPPED]),
      .config_error      (irq_events[`SKD_IRQ_CONFIG_ERROR]),
      .s_reg_req         (reg_req[`SKD_WIN_TOD-1]),
      .s_reg_write       (reg_write),
      .s_reg_addr        (reg_addr),
      .s_reg_wdata       (reg_wdata),
      .s_reg_ack         (reg_ack[`SKD_WIN_TOD-1]),
      .s_reg_rdata       (reg_rdata[(`SKD_WIN_TOD-1)*`SKD_REG_DATA_W+:`SKD_REG_DATA_W]),
      .s_reg_err         (reg_err[`SKD_WIN_TOD-1]),
      .s_ls_rd           (ls_rd),
      .s_ls_wr           (ls_wr),
      .s_ls_addr         (ls_addr),
      .s_ls_wdata        (ls_wdata),
      .s_ls_rdata        (ls_rdata_tod)
  );

  assign irq_events[`SKD_IRQ_EPOCH] = epoch_tick;

  // CAPTURE, MERGE, STAMP, REORDER AND ROUTING
  skd_tsc #(
      .N_IN (N_IN),
      .N_FIB(N_FIB)
  ) u_tsc (
      .clk               (clk),
      .rst               (rst),
      .tdc_valid         (tdc_valid),
      .tdc_code          (tdc_code),
      .coarse_count      (coarse_count),
      .tod_time          (tod_time),
      .epoch_tick        (epoch_tick),
      .grid_time         (grid_time),
      .cal_active        (cal_active),
      .time_step         (irq_events[`SKD_IRQ_STEP_DONE]),
      .step_generation   (step_generation),
      .hist_rd_en        (hist_rd_en),
      .hist_rd_addr      (hist_rd_addr),
      .hist_rd_data      (hist_rd_data),
      .m_stamp_valid     (stamp_valid),
      .m_stamp_channel   (stamp_channel),
      .m_stamp_code      (stamp_code),
      .m_stamp_cal       (stamp_cal),
      .m_stamp_coarse    (stamp_coarse),
      .m_stamp_time      (stamp_time),
      .s_corr_valid      (corr_valid),
      .s_corr_channel    (corr_channel),
      .s_corr_code       (corr_code),
      .s_corr_cal        (corr_cal),
      .s_corr_coarse     (corr_coarse),
      .s_corr_time       (corr_time),
      .s_corr_fine       (corr_fine),
      .s_corr_latency    (corr_latency),
      .s_corr_uncal      (corr_uncal),
      .s_corr_gate       (corr_gate),
      .s_corr_lat_range  (corr_lat_range),
      .lat_max           (lat_max),
      .gate_active       (gate_active),
      .gate_end_time     (gate_end_time),
      .m_decision_valid  (decision_valid),
      .m_decision_kind   (decision_kind),
      .m_decision_channel(decision_channel),
      .m_decision_coarse (decision_coarse),
      .m_decision_fine   (decision_fine),
      .m_decision_time   (decision_time),
      .m_hit_valid       (hit_valid),
      .m_hit_channel     (hit_channel),
      .m_hit_code        (hit_code),
      .m_bedge_valid     (bedge_valid),
      .m_bedge_coarse    (bedge_coarse),
      .m_bedge_fine      (bedge_fine),
      .m_bedge_latency   (bedge_latency),
      .m_bedge_time      (bedge_time),
      .m_gnss_valid      (gnss_valid),
      .m_gnss_coarse     (gnss_coarse),
      .m_gnss_fine       (gnss_fine),
      .m_gnss_latency    (gnss_latency),
      .m_gnss_time       (gnss_time),
      .m_rec_valid       (rec_valid),
      .m_rec_time        (rec_time),
      .m_rec_channel     (rec_channel),
      .m_rec_flags       (rec_flags),
      .m_fib_valid       (fib_valid),
      .m_fib_port        (fib_port),
      .m_fib_time        (fib_time),
      .m_fib_generation  (fib_generation),
      .delivery_bound    (delivery_bound),
      .capture_drop      (irq_events[`SKD_IRQ_CAPTURE_DROP]),
      .s_reg_req         (reg_req[`SKD_WIN_TSC-1]),
      .s_reg_write       (reg_write),
      .s_reg_addr        (reg_addr),
      .s_reg_wdata       (reg_wdata),
      .s_reg_ack         (reg_ack[`SKD_WIN_TSC-1]),
      .s_reg_rdata       (reg_rdata[(`SKD_WIN_TSC-1)*`SKD_REG_DATA_W+:`SKD_REG_DATA_W]),
      .s_reg_err         (reg_err[`SKD_WIN_TSC-1])
  );

  // CODE-DENSITY CALIBRATION AND FINE TIME
  skd_dnl #(
      .N_IN (N_IN),
      .N_FIB(N_FIB)
  ) u_dnl (
      .clk            (clk),
      .rst            (rst),
      .s_stamp_valid  (stamp_valid),
      .s_stamp_channel(stamp_channel),
      .s_stamp_code   (stamp_code),
      .s_stamp_cal    (stamp_cal),
      .s_stamp_coarse (stamp_coarse),
      .s_stamp_time   (stamp_time),
      .m_fine_valid   (fine_valid),
      .m_fine_channel (fine_channel),
      .m_fine_code    (fine_code),
      .m_fine_cal     (fine_cal),
      .m_fine_coarse  (fine_coarse),
      .m_fine_time    (fine_time),
      .m_fine_fine    (fine_fine),
      .m_fine_uncal   (fine_uncal),
      .s_hit_valid    (hit_valid),
      .s_hit_channel  (hit_channel),
      .s_hit_code     (hit_code),
      .fe_cal_sel     (fe_cal_sel),
      .cal_active     (cal_active),
      .cal_done       (irq_events[`SKD_IRQ_CAL_DONE]),
      .cal_error      (irq_events[`SKD_IRQ_CAL_ERROR]),
      .s_reg_req      (reg_req[`SKD_WIN_DNL-1]),
      .s_reg_write    (reg_write),
      .s_reg_addr     (reg_addr),
      .s_reg_wdata    (reg_wdata),
      .s_reg_ack      (reg_ack[`SKD_WIN_DNL-1]),
      .s_reg_rdata    (reg_rdata[(`SKD_WIN_DNL-1)*`SKD_REG_DATA_W+:`SKD_REG_DATA_W]),
      .s_reg_err      (reg_err[`SKD_WIN_DNL-1])
  );

  // LOOPBACK CALIBRATION AND LATENCY CORRECTION
  skd_lbk #(
      .N_IN (N_IN),
      .N_FIB(N_FIB)
  ) u_lbk (
      .clk               (clk),
      .rst               (rst),
      .s_fine_valid      (fine_valid),
      .s_fine_channel    (fine_channel),
      .s_fine_code       (fine_code),
      .s_fine_cal        (fine_cal),
      .s_fine_coarse     (fine_coarse),
      .s_fine_time       (fine_time),
      .s_fine_fine       (fine_fine),
      .s_fine_uncal      (fine_uncal),
      .m_corr_valid      (corr_valid),
      .m_corr_channel    (corr_channel),
      .m_corr_code       (corr_code),
      .m_corr_cal        (corr_cal),
      .m_corr_coarse     (corr_coarse),
      .m_corr_time       (corr_time),
      .m_corr_fine       (corr_fine),
      .m_corr_latency    (corr_latency),
      .m_corr_uncal      (corr_uncal),
      .m_corr_gate       (corr_gate),
      .m_corr_lat_range  (corr_lat_range),
      .lat_max           (lat_max),
      .gate_active       (gate_active),
      .gate_end_time     (gate_end_time),
      .s_decision_valid  (decision_valid),
      .s_decision_kind   (decision_kind),
      .s_decision_channel(decision_channel),
      .s_decision_coarse (decision_coarse),
      .s_decision_fine   (decision_fine),
      .s_decision_time   (decision_time),
      .s_bedge_valid     (bedge_valid),
      .s_bedge_coarse    (bedge_coarse),
      .s_bedge_fine      (bedge_fine),
      .s_bedge_latency   (bedge_latency),
      .coarse_count      (coarse_count),
      .tod_time          (tod_time),
      .epoch_tick        (epoch_tick),
      .interval_us       (interval_us),
      .cal_active        (cal_active),
      .lbk_pulse         (lbk_pulse),
      .lbk_fine          (lbk_fine),
      .lbk_sel           (lbk_sel),
      .lbk_fault         (irq_events[`SKD_IRQ_LBK_FAULT]),
      .s_reg_req         (reg_req[`SKD_WIN_LBK-1]),
      .s_reg_write       (reg_write),
      .s_reg_addr        (reg_addr),
      .s_reg_wdata       (reg_wdata),
      .s_reg_ack         (reg_ack[`SKD_WIN_LBK-1]),
      .s_reg_rdata       (reg_rdata[(`SKD_WIN_LBK-1)*`SKD_REG_DATA_W+:`SKD_REG_DATA_W]),
      .s_reg_err         (reg_err[`SKD_WIN_LBK-1])
  );

  // GNSS REFERENCE
  skd_gref u_gref (
      .clk           (clk),
      .rst           (rst),
      .s_gnss_valid  (gnss_valid),
      .s_gnss_coarse (gnss_coarse),
      .s_gnss_fine   (gnss_fine),
      .s_gnss_latency(gnss_latency),
      .s_gnss_time   (gnss_time),
      .coarse_count  (coarse_count),
      .tod_time      (tod_time),
      .epoch_tick    (epoch_tick),
      .grid_time     (grid_time),
      .epoch_tag     (epoch_tag),
      .interval_us   (interval_us),
      .m_ref_valid   (ref_valid),
      .m_ref_coarse  (ref_coarse),
      .m_ref_offset  (ref_offset),
      .m_ref_time    (ref_time),
      .program_start (program_start),
      .gnss_mode     (gnss_mode),
      .lock_event    (irq_events[`SKD_IRQ_LOCK]),
      .holdover_event(irq_events[`SKD_IRQ_HOLDOVER]),
      .s_reg_req     (reg_req[`SKD_WIN_GREF-1]),
      .s_reg_write   (reg_write),
      .s_reg_addr    (reg_addr),
      .s_reg_wdata   (reg_wdata),
      .s_reg_ack     (reg_ack[`SKD_WIN_GREF-1]),
      .s_reg_rdata   (reg_rdata[(`SKD_WIN_GREF-1)*`SKD_REG_DATA_W+:`SKD_REG_DATA_W]),
      .s_reg_err     (reg_err[`SKD_WIN_GREF-1]),
      .s_ls_rd       (ls_rd),
      .s_ls_wr       (ls_wr),
      .s_ls_addr     (ls_addr),
      .s_ls_wdata    (ls_wdata),
      .s_ls_rdata    (ls_rdata_gref)
  );

  // PHASE MEASUREMENT
  skd_pm u_pm (
      .clk                 (clk),
      .rst                 (rst),
      .s_ref_valid         (ref_valid),
      .s_ref_coarse        (ref_coarse),
      .s_ref_offset        (ref_offset),
      .s_ref_time          (ref_time),
      .s_bedge_valid       (bedge_valid),
      .s_bedge_coarse      (bedge_coarse),
      .s_bedge_fine        (bedge_fine),
      .s_bedge_latency     (bedge_latency),
      .coarse_count        (coarse_count),
      .epoch_tick          (epoch_tick),
      .grid_time           (grid_time),
      .interval_us         (interval_us),
      .program_start       (program_start),
      .tick_tag            (tick_tag),
      .tod_generation      (tod_generation),
      .gnss_mode           (gnss_mode),
      .s_reg_req           (reg_req[`SKD_WIN_PM-1]),
      .s_reg_write         (reg_write),
      .s_reg_addr          (reg_addr),
      .s_reg_wdata         (reg_wdata),
      .s_reg_ack           (reg_ack[`SKD_WIN_PM-1]),
      .s_reg_rdata         (reg_rdata[(`SKD_WIN_PM-1)*`SKD_REG_DATA_W+:`SKD_REG_DATA_W]),
      .s_reg_err           (reg_err[`SKD_WIN_PM-1]),
      .s_ls_rd             (ls_rd),
      .s_ls_wr             (ls_wr),
      .s_ls_addr           (ls_addr),
      .s_ls_wdata          (ls_wdata),
      .s_ls_rdata          (ls_rdata_pm),
      .m_reading_valid     (reading_valid),
      .m_reading_tag       (reading_tag),
      .m_reading_value     (reading_value),
      .m_reading_generation(reading_generation),
      .m_reading_usable    (reading_usable)
  );

  // FIXED-POINT SEQUENCER
  skd_alu u_alu (
      .clk          (clk),
      .rst          (rst),
      .program_start(program_start),
      .m_ls_rd      (ls_rd),
      .m_ls_wr      (ls_wr),
      .m_ls_addr    (ls_addr),
      .m_ls_wdata   (ls_wdata),
      .m_ls_rdata   (ls_rdata),
      .saturation   (irq_events[`SKD_IRQ_SATURATION]),
      .overrun      (irq_events[`SKD_IRQ_OVERRUN]),
      .s_reg_req    (reg_req[`SKD_WIN_ALU-1]),
      .s_reg_write  (reg_write),
      .s_reg_addr   (reg_addr),
      .s_reg_wdata  (reg_wdata),
      .s_reg_ack    (reg_ack[`SKD_WIN_ALU-1]),
      .s_reg_rdata  (reg_rdata[(`SKD_WIN_ALU-1)*`SKD_REG_DATA_W+:`SKD_REG_DATA_W]),
      .s_reg_err    (reg_err[`SKD_WIN_ALU-1])
  );

  // ALLAN ESTIMATOR
  skd_avar #(
      .N_TAU(N_TAU)
  ) u_avar (
      .clk             (clk),
      .rst             (rst),
      .epoch_tick      (epoch_tick),
      .interval_changed(interval_changed),
      .interval_us     (interval_us),
      .s_reg_req       (reg_req[`SKD_WIN_AVAR-1]),
      .s_reg_write     (reg_write),
      .s_reg_addr      (reg_addr),
      .s_reg_wdata     (reg_wdata),
      .s_reg_ack       (reg_ack[`SKD_WIN_AVAR-1]),
      .s_reg_rdata     (reg_rdata[(`SKD_WIN_AVAR-1)*`SKD_REG_DATA_W+:`SKD_REG_DATA_W]),
      .s_reg_err       (reg_err[`SKD_WIN_AVAR-1]),
      .s_ls_rd         (ls_rd),
      .s_ls_wr         (ls_wr),
      .s_ls_addr       (ls_addr),
      .s_ls_wdata      (ls_wdata),
      .s_ls_rdata      (ls_rdata_avar)
  );

  // ENSEMBLE
  skd_ens u_ens (
      .clk        (clk),
      .rst        (rst),
      .epoch_tick (epoch_tick),
      .member_drop(irq_events[`SKD_IRQ_MEMBER_DROP]),
      .s_reg_req  (reg_req[`SKD_WIN_ENS-1]),
      .s_reg_write(reg_write),
      .s_reg_addr (reg_addr),
      .s_reg_wdata(reg_wdata),
      .s_reg_ack  (reg_ack[`SKD_WIN_ENS-1]),
      .s_reg_rdata(reg_rdata[(`SKD_WIN_ENS-1)*`SKD_REG_DATA_W+:`SKD_REG_DATA_W]),
      .s_reg_err  (reg_err[`SKD_WIN_ENS-1]),
      .s_ls_rd    (ls_rd),
      .s_ls_wr    (ls_wr),
      .s_ls_addr  (ls_addr),
      .s_ls_wdata (ls_wdata),
      .s_ls_rdata (ls_rdata_ens)
  );

  // SERVO AND DAC
  skd_srv u_srv (
      .clk               (clk),
      .rst               (rst),
      .epoch_tick        (epoch_tick),
      .interval_us       (interval_us),
      .interval_next_us  (interval_next_us),
      .tod_slewing       (tod_slewing),
      .loop_rate         (loop_rate),
      .loop_rate_enable  (loop_rate_enable),
      .loop_step_valid   (loop_step_valid),
      .loop_step_amount  (loop_step_amount),
      .loop_slew_valid   (loop_slew_valid),
      .loop_slew_negative(loop_slew_negative),
      .loop_slew_count   (loop_slew_count),
      .loop_slew_rem     (loop_slew_rem),
      .dac_sclk          (dac_sclk),
      .dac_mosi          (dac_mosi),
      .dac_cs_n          (dac_cs_n),
      .dac_limit         (irq_events[`SKD_IRQ_DAC_LIMIT]),
      .s_reg_req         (reg_req[`SKD_WIN_SRV-1]),
      .s_reg_write       (reg_write),
      .s_reg_addr        (reg_addr),
      .s_reg_wdata       (reg_wdata),
      .s_reg_ack         (reg_ack[`SKD_WIN_SRV-1]),
      .s_reg_rdata       (reg_rdata[(`SKD_WIN_SRV-1)*`SKD_REG_DATA_W+:`SKD_REG_DATA_W]),
      .s_reg_err         (reg_err[`SKD_WIN_SRV-1]),
      .s_ls_rd           (ls_rd),
      .s_ls_wr           (ls_wr),
      .s_ls_addr         (ls_addr),
      .s_ls_wdata        (ls_wdata),
      .s_ls_rdata        (ls_rdata_srv)
  );

  // FIBER TIME TRANSFER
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
      .s_fib_valid         (fib_valid),
      .s_fib_port          (fib_port),
      .s_fib_time          (fib_time),
      .s_fib_generation    (fib_generation),
      .delivery_bound      (delivery_bound),
      .step_generation     (step_generation),
      .s_reading_valid     (reading_valid),
      .s_reading_tag       (reading_tag),
      .s_reading_value     (reading_value),
      .s_reading_generation(reading_generation),
      .s_reading_usable    (reading_usable),
      .gnss_mode           (gnss_mode),
      .m_fib_tx_valid      (m_fib_tx_valid),
      .m_fib_tx_ready      (m_fib_tx_ready),
      .m_fib_tx_data       (m_fib_tx_data),
      .m_fib_tx_last       (m_fib_tx_last),
      .s_fib_rx_valid      (s_fib_rx_valid),
      .s_fib_rx_data       (s_fib_rx_data),
      .s_fib_rx_first      (s_fib_rx_first),
      .s_fib_rx_last       (s_fib_rx_last),
      .s_fib_rx_error      (s_fib_rx_error),
      .fiber_event         (irq_events[`SKD_IRQ_FIBER]),
      .s_reg_req           (reg_req[`SKD_WIN_TWT-1]),
      .s_reg_write         (reg_write),
      .s_reg_addr          (reg_addr),
      .s_reg_wdata         (reg_wdata),
      .s_reg_ack           (reg_ack[`SKD_WIN_TWT-1]),
      .s_reg_rdata         (reg_rdata[(`SKD_WIN_TWT-1)*`SKD_REG_DATA_W+:`SKD_REG_DATA_W]),
      .s_reg_err           (reg_err[`SKD_WIN_TWT-1])
  );

  // HOST INTERFACE AND STREAM
  skd_csr #(
      .N_IN (N_IN),
      .N_OUT(N_OUT),
      .N_TAU(N_TAU),
      .N_FIB(N_FIB)
  ) u_csr (
      .clk           (clk),
      .rst           (rst),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tlast  (m_axis_tlast),
      .s_rec_valid   (rec_valid),
      .s_rec_time    (rec_time),
      .s_rec_channel (rec_channel),
      .s_rec_flags   (rec_flags),
      .stream_loss   (irq_events[`SKD_IRQ_STREAM_LOSS]),
      .irq_events    (irq_events),
      .irq           (irq),
      .m_reg_req     (reg_req),
      .m_reg_write   (reg_write),
      .m_reg_addr    (reg_addr),
      .m_reg_wdata   (reg_wdata),
      .m_reg_ack     (reg_ack),
      .m_reg_rdata   (reg_rdata),
      .m_reg_err     (reg_err)
  );

endmodule
