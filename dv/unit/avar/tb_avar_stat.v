// Statistics testbench: sequencer, Allan estimator and ensemble with stand-in words.
`include "skd_defines.vh"

module tb_avar_stat #(
    parameter N_TAU = 17
) (
    input wire clk,
    input wire rst,

    input wire        epoch_tick,
    input wire        interval_changed,
    input wire [19:0] interval_us,
    input wire        program_start,

    // STAND-IN WORDS
    input wire [63:0] pm_valid,
    input wire [63:0] pm_x_ag,
    input wire [63:0] pm_x_bg,
    input wire [63:0] pm_x_ab,
    input wire [63:0] srv_gain,
    input wire [63:0] srv_dac_base,
    input wire [63:0] srv_dac_prev,

    // HOST WINDOWS (one request at a time, avar 0, ens 1)
    input  wire [ 1:0] s_reg_req,
    input  wire        s_reg_write,
    input  wire [ 9:0] s_reg_addr,
    input  wire [31:0] s_reg_wdata,
    output wire [ 1:0] s_reg_ack,
    output wire [63:0] s_reg_rdata,
    output wire [ 1:0] s_reg_err,

    output wire member_drop,
    output wire saturation,
    output wire overrun
);

  wire        ls_rd;
  wire        ls_wr;
  wire [11:0] ls_addr;
  wire [63:0] ls_wdata;
  wire [63:0] ls_rdata_avar;
  wire [63:0] ls_rdata_ens;
  reg  [63:0] stand_in_word;
  reg  [63:0] stand_in_reg;
  reg  [63:0] stand_in_out_reg;
  reg         stand_in_read_reg;

  // STAND-IN LOAD/STORE TARGET
  always @(*) begin
    case (ls_addr)
      12'h080: stand_in_word = pm_valid;
      12'h081: stand_in_word = pm_x_ag;
      12'h082: stand_in_word = pm_x_bg;
      12'h083: stand_in_word = pm_x_ab;
      12'h101: stand_in_word = srv_gain;
      12'h104: stand_in_word = srv_dac_base;
      12'h141: stand_in_word = srv_dac_prev;
      default: stand_in_word = 64'd0;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      stand_in_read_reg <= 1'b0;
      stand_in_reg      <= 64'd0;
      stand_in_out_reg  <= 64'd0;
    end else begin
      stand_in_read_reg <= ls_rd;
      stand_in_reg      <= ls_rd ? stand_in_word : 64'd0;
      stand_in_out_reg  <= stand_in_read_reg ? stand_in_reg : 64'd0;
    end
  end

  skd_alu u_alu (
      .clk          (clk),
      .rst          (rst),
      .program_start(program_start),
      .m_ls_rd      (ls_rd),
      .m_ls_wr      (ls_wr),
      .m_ls_addr    (ls_addr),
      .m_ls_wdata   (ls_wdata),
      .m_ls_rdata   (ls_rdata_avar | ls_rdata_ens | stand_in_out_reg),
      .saturation   (saturation),
      .overrun      (overrun),
      .s_reg_req    (1'b0),
      .s_reg_write  (1'b0),
      .s_reg_addr   (10'd0),
      .s_reg_wdata  (32'd0),
      .s_reg_ack    (),
      .s_reg_rdata  (),
      .s_reg_err    ()
  );

  skd_avar #(
      .N_TAU(N_TAU)
  ) u_avar (
      .clk             (clk),
      .rst             (rst),
      .epoch_tick      (epoch_tick),
      .interval_changed(interval_changed),
      .interval_us     (interval_us),
      .s_reg_req       (s_reg_req[0]),
      .s_reg_write     (s_reg_write),
      .s_reg_addr      (s_reg_addr),
      .s_reg_wdata     (s_reg_wdata),
      .s_reg_ack       (s_reg_ack[0]),
      .s_reg_rdata     (s_reg_rdata[31:0]),
      .s_reg_err       (s_reg_err[0]),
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
      .s_reg_req  (s_reg_req[1]),
      .s_reg_write(s_reg_write),
      .s_reg_addr (s_reg_addr),
      .s_reg_wdata(s_reg_wdata),
      .s_reg_ack  (s_reg_ack[1]),
      .s_reg_rdata(s_reg_rdata[63:32]),
      .s_reg_err  (s_reg_err[1]),
      .s_ls_rd    (ls_rd),
      .s_ls_wr    (ls_wr),
      .s_ls_addr  (ls_addr),
      .s_ls_wdata (ls_wdata),
      .s_ls_rdata (ls_rdata_ens)
  );

endmodule
