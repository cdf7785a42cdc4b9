// Statistics-engine testbench top: sequencer, servo and a stand-in for the measurement units.
`include "skd_defines.vh"

module skd_stat_tb #(
    parameter N_TAU = 11
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       program_start,
    input  wire                       epoch_tick,
    input  wire                       interval_changed,
    input  wire [               19:0] interval_us,
    input  wire                       tod_slewing,
    // measurement words, written by the test
    input  wire                       tb_write,
    input  wire [ `SKD_LS_ADDR_W-1:0] tb_addr,
    input  wire [ `SKD_LS_DATA_W-1:0] tb_data,
    // host registers, window 0 is skd_alu and window 1 is skd_srv
    input  wire [                3:0] reg_req,
    input  wire                       reg_write,
    input  wire [`SKD_REG_ADDR_W-1:0] reg_addr,
    input  wire [`SKD_REG_DATA_W-1:0] reg_wdata,
    output wire [                3:0] reg_ack,
    output wire [`SKD_REG_DATA_W-1:0] reg_rdata,
    output wire [                3:0] reg_err,
    // servo outputs
    output wire [    `SKD_RATE_W-1:0] loop_rate,
    output wire                       loop_rate_enable,
    output wire                       loop_step_valid,
    output wire [    `SKD_TIME_W-1:0] loop_step_amount,
    output wire                       loop_slew_valid,
    output wire                       loop_slew_negative,
    output wire [               31:0] loop_slew_count,
    output wire [    `SKD_SLEW_W-1:0] loop_slew_rem,
    output wire                       dac_sclk,
    output wire                       dac_mosi,
    output wire                       dac_cs_n,
    output wire                       dac_limit,
    output wire                       saturation,
    output wire                       overrun,
    output wire                       member_drop,
    output wire                       ls_rd,
    output wire                       ls_wr,
    output wire [ `SKD_LS_ADDR_W-1:0] ls_addr
);

  localparam DATA_W = `SKD_LS_DATA_W;
  localparam REG_W = `SKD_REG_DATA_W;
  localparam STAND_IN_WORDS = 128;
  localparam [`SKD_LS_ADDR_W-1:0] STAND_IN_BASE = `SKD_LS_BASE_GREF;
  localparam [`SKD_LS_ADDR_W-1:0] NEXT_INTERVAL_WORD = 12'hFFF;

  wire [DATA_W-1:0] ls_wdata;
  wire [DATA_W-1:0] ls_rdata;
  wire [DATA_W-1:0] ls_rdata_srv;
  wire [DATA_W-1:0] ls_rdata_avar;
  wire [DATA_W-1:0] ls_rdata_ens;
  wire [DATA_W-1:0] ls_rdata_stand_in;
  wire [ REG_W-1:0] rdata_alu;
  wire [ REG_W-1:0] rdata_srv;
  wire [ REG_W-1:0] rdata_avar;
  wire [ REG_W-1:0] rdata_ens;

  assign ls_rdata  = ls_rdata_srv | ls_rdata_avar | ls_rdata_ens | ls_rdata_stand_in;
  assign reg_rdata = rdata_alu | rdata_srv | rdata_avar | rdata_ens;

  // NEXT INTERVAL STAND-IN
  // The epoch grid announces a change of the interval one tick ahead. A test
  // stands in for it by writing word 0xFFF before the announcing tick, and
  // zero there leaves the servo on the interval in force.
  wire next_interval_write = tb_write && (tb_addr == NEXT_INTERVAL_WORD);
  reg [19:0] next_interval_reg;

  always @(posedge clk) begin
    if (rst) begin
      next_interval_reg <= 20'd0;
    end else if (next_interval_write) begin
      next_interval_reg <= tb_data[19:0];
    end
  end

  wire [19:0] interval_next_us = (next_interval_reg != 20'd0) ? next_interval_reg : interval_us;

  skd_alu u_alu (
      .clk          (clk),
      .rst          (rst),
      .program_start(program_start),
      .m_ls_rd      (ls_rd),
      .m_ls_wr      (ls_wr),
      .m_ls_addr    (ls_addr),
      .m_ls_wdata   (ls_wdata),
      .m_ls_rdata   (ls_rdata),
      .saturation   (saturation),
      .overrun      (overrun),
      .s_reg_req    (reg_req[0]),
      .s_reg_write  (reg_write),
      .s_reg_addr   (reg_addr),
      .s_reg_wdata  (reg_wdata),
      .s_reg_ack    (reg_ack[0]),
      .s_reg_rdata  (rdata_alu),
      .s_reg_err    (reg_err[0])
  );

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
      .dac_limit         (dac_limit),
      .s_reg_req         (reg_req[1]),
      .s_reg_write       (reg_write),
      .s_reg_addr        (reg_addr),
      .s_reg_wdata       (reg_wdata),
      .s_reg_ack         (reg_ack[1]),
      .s_reg_rdata       (rdata_srv),
      .s_reg_err         (reg_err[1]),
      .s_ls_rd           (ls_rd),
      .s_ls_wr           (ls_wr),
      .s_ls_addr         (ls_addr),
      .s_ls_wdata        (ls_wdata),
      .s_ls_rdata        (ls_rdata_srv)
  );

`ifdef SKD_STAT_ENSEMBLE
  skd_avar #(
      .N_TAU(N_TAU)
  ) u_avar (
      .clk             (clk),
      .rst             (rst),
      .epoch_tick      (epoch_tick),
      .interval_changed(interval_changed),
      .interval_us     (interval_us),
      .s_reg_req       (reg_req[2]),
      .s_reg_write     (reg_write),
      .s_reg_addr      (reg_addr),
      .s_reg_wdata     (reg_wdata),
      .s_reg_ack       (reg_ack[2]),
      .s_reg_rdata     (rdata_avar),
      .s_reg_err       (reg_err[2]),
      .s_ls_rd         (ls_rd),
      .s_ls_wr         (ls_wr),
      .s_ls_addr       (ls_addr),
      .s_ls_wdata      (ls_wdata),
      .s_ls_rdata      (ls_rdata_avar)
  );

  skd_ens u_ens (
      .clk        (clk),
      .rst        (rst),
      .epoch_tick (epoch_tick),
      .member_drop(member_drop),
      .s_reg_req  (reg_req[3]),
      .s_reg_write(reg_write),
      .s_reg_addr (reg_addr),
      .s_reg_wdata(reg_wdata),
      .s_reg_ack  (reg_ack[3]),
      .s_reg_rdata(rdata_ens),
      .s_reg_err  (reg_err[3]),
      .s_ls_rd    (ls_rd),
      .s_ls_wr    (ls_wr),
      .s_ls_addr  (ls_addr),
      .s_ls_wdata (ls_wdata),
      .s_ls_rdata (ls_rdata_ens)
  );
`else
  assign ls_rdata_avar = {DATA_W{1'b0}};
  assign ls_rdata_ens = {DATA_W{1'b0}};
  assign rdata_avar = {REG_W{1'b0}};
  assign rdata_ens = {REG_W{1'b0}};
  assign reg_ack[3:2] = 2'b00;
  assign reg_err[3:2] = 2'b00;
  assign member_drop = 1'b0;
`endif

  // MEASUREMENT STAND-IN
  // Words 0x040 to 0x0BF of the gref and pm windows, written by the test and
  // by the program's stores, read with the two-cycle latency of a unit.
  reg [DATA_W-1:0] words_reg[0:STAND_IN_WORDS-1];
  wire ls_hit = (ls_addr >= STAND_IN_BASE) && (ls_addr < STAND_IN_BASE + STAND_IN_WORDS);
  wire [6:0] ls_index = ls_addr[6:0] - STAND_IN_BASE[6:0];
  reg read_reg;
  reg [6:0] read_index_reg;
  reg [DATA_W-1:0] rdata_reg;

  always @(posedge clk) begin
    if (tb_write && !next_interval_write) begin
      words_reg[tb_addr[6:0]-STAND_IN_BASE[6:0]] <= tb_data;
    end else if (ls_wr && ls_hit) begin
      words_reg[ls_index] <= ls_wdata;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      read_reg  <= 1'b0;
      rdata_reg <= {DATA_W{1'b0}};
    end else begin
      read_reg  <= ls_rd && ls_hit;
      rdata_reg <= read_reg ? words_reg[read_index_reg] : {DATA_W{1'b0}};
    end
    read_index_reg <= ls_index;
  end

  assign ls_rdata_stand_in = rdata_reg;

endmodule
