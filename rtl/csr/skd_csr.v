// Host interface: AXI4-Lite registers, interrupts and the timestamp stream.
`include "skd_defines.vh"

module skd_csr #(
    parameter N_IN  = 16,
    parameter N_OUT = 8,
    parameter N_TAU = 17,
    parameter N_FIB = 4
) (
    input wire clk,
    input wire rst,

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

    output wire [`SKD_REC_W-1:0] m_axis_tdata,
    output wire                  m_axis_tvalid,
    input  wire                  m_axis_tready,
    output wire                  m_axis_tlast,

    input wire                   s_rec_valid,
    input wire [`SKD_TIME_W-1:0] s_rec_time,
    input wire [  `SKD_CH_W-1:0] s_rec_channel,
    input wire [`SKD_FLAG_W-1:0] s_rec_flags,

    output wire                  stream_loss,
    input  wire [`SKD_IRQ_W-1:0] irq_events,
    output wire                  irq,

    output wire [                `SKD_NUM_UNIT_WIN-1:0] m_reg_req,
    output wire                                         m_reg_write,
    output wire [                  `SKD_REG_ADDR_W-1:0] m_reg_addr,
    output wire [                  `SKD_REG_DATA_W-1:0] m_reg_wdata,
    input  wire [                `SKD_NUM_UNIT_WIN-1:0] m_reg_ack,
    input  wire [`SKD_NUM_UNIT_WIN*`SKD_REG_DATA_W-1:0] m_reg_rdata,
    input  wire [                `SKD_NUM_UNIT_WIN-1:0] m_reg_err
);

  localparam [31:0] BLOCK_ID = 32'h534B_4430;  // "SKD0"
  localparam [15:0] VERSION_MAJOR = 16'd1;
  localparam [15:0] VERSION_MINOR = 16'd1;
  localparam [31:0] BLOCK_VERSION = {VERSION_MAJOR, VERSION_MINOR};
  localparam STREAM_DEPTH = 64;
  localparam STREAM_ADDR_W = 6;

  // LOCAL REGISTER OFFSETS
  localparam [9:0] REG_ID = 10'h000;
  localparam [9:0] REG_VERSION = 10'h004;
  localparam [9:0] REG_BUILD = 10'h008;
  localparam [9:0] REG_SCRATCH = 10'h00C;
  localparam [9:0] REG_IRQ_STATUS = 10'h010;
  localparam [9:0] REG_IRQ_ENABLE = 10'h014;
  localparam [9:0] REG_IRQ_PENDING = 10'h018;
  localparam [9:0] REG_STREAM_CTRL = 10'h020;
  localparam [9:0] REG_STREAM_LEVEL = 10'h024;
  localparam [9:0] REG_STREAM_DROPS = 10'h028;
  localparam [9:0] REG_STREAM_SEQ = 10'h02C;

  wire                       local_write;
  wire                       local_read;
  wire [`SKD_REG_ADDR_W-1:0] local_addr;
  wire [               31:0] local_wdata;
  reg  [               31:0] local_rdata_reg;
  reg                        local_err_reg;

  skd_csr_axil #(
      .N_WIN(`SKD_NUM_UNIT_WIN)
  ) u_axil (
      .clk           (clk),
      .rst           (rst),
      .s_axil_awaddr (s_axil_awaddr),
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
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .local_write   (local_write),
      .local_read    (local_read),
      .local_addr    (local_addr),
      .local_wdata   (local_wdata),
      .local_rdata   (local_rdata_reg),
      .local_err     (local_err_reg),
      .m_reg_req     (m_reg_req),
      .m_reg_write   (m_reg_write),
      .m_reg_addr    (m_reg_addr),
      .m_reg_wdata   (m_reg_wdata),
      .m_reg_ack     (m_reg_ack),
      .m_reg_rdata   (m_reg_rdata),
      .m_reg_err     (m_reg_err)
  );

  // Protection attributes carry no meaning for these registers.
  wire [              5:0] unused_prot = {s_axil_awprot, s_axil_arprot};

  // STREAM
  reg                      stream_enable_reg;
  wire                     drop_clear = local_write & (local_addr == REG_STREAM_DROPS);
  wire [             31:0] drop_count;
  wire [             15:0] next_seq;
  wire [STREAM_ADDR_W+1:0] stream_level;

  skd_csr_stream #(
      .DEPTH (STREAM_DEPTH),
      .ADDR_W(STREAM_ADDR_W)
  ) u_stream (
      .clk          (clk),
      .rst          (rst),
      .s_rec_valid  (s_rec_valid),
      .s_rec_time   (s_rec_time),
      .s_rec_channel(s_rec_channel),
      .s_rec_flags  (s_rec_flags),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .stream_enable(stream_enable_reg),
      .drop_clear   (drop_clear),
      .stream_loss  (stream_loss),
      .drop_count   (drop_count),
      .next_seq     (next_seq),
      .level        (stream_level)
  );

  // INTERRUPTS
  reg [`SKD_IRQ_W-1:0] irq_status_reg;
  reg [`SKD_IRQ_W-1:0] irq_enable_reg;
  reg irq_reg;
  reg [31:0] scratch_reg;

  wire [`SKD_IRQ_W-1:0]        irq_clear = (local_write && (local_addr == REG_IRQ_STATUS)) ?
                                           local_wdata[`SKD_IRQ_W-1:0] : {`SKD_IRQ_W{1'b0}};

  // An event in the cycle of a clear keeps its bit set.
  always @(posedge clk) begin
    if (rst) begin
      irq_status_reg    <= {`SKD_IRQ_W{1'b0}};
      irq_enable_reg    <= {`SKD_IRQ_W{1'b0}};
      irq_reg           <= 1'b0;
      scratch_reg       <= 32'd0;
      stream_enable_reg <= 1'b1;
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_events;
      irq_reg        <= |(irq_status_reg & irq_enable_reg);

      if (local_write) begin
        case (local_addr)
          REG_SCRATCH:     scratch_reg <= local_wdata;
          REG_IRQ_ENABLE:  irq_enable_reg <= local_wdata[`SKD_IRQ_W-1:0];
          REG_STREAM_CTRL: stream_enable_reg <= local_wdata[0];
          default:         scratch_reg <= scratch_reg;
        endcase
      end
    end
  end

  assign irq = irq_reg & ~rst;

  // LOCAL READ MUX
  wire [31:0] build_word = {4'd0, N_FIB[3:0], N_TAU[7:0], N_OUT[7:0], N_IN[7:0]};

  always @(posedge clk) begin
    if (rst) begin
      local_rdata_reg <= 32'd0;
      local_err_reg   <= 1'b0;
    end else if (local_read || local_write) begin
      local_err_reg <= 1'b0;
      case (local_addr)
        REG_ID: local_rdata_reg <= BLOCK_ID;
        REG_VERSION: local_rdata_reg <= BLOCK_VERSION;
        REG_BUILD: local_rdata_reg <= build_word;
        REG_SCRATCH: local_rdata_reg <= scratch_reg;
        REG_IRQ_STATUS: local_rdata_reg <= {{(32 - `SKD_IRQ_W) {1'b0}}, irq_status_reg};
        REG_IRQ_ENABLE: local_rdata_reg <= {{(32 - `SKD_IRQ_W) {1'b0}}, irq_enable_reg};
        REG_IRQ_PENDING:
        local_rdata_reg <= {{(32 - `SKD_IRQ_W) {1'b0}}, irq_status_reg & irq_enable_reg};
        REG_STREAM_CTRL: local_rdata_reg <= {31'd0, stream_enable_reg};
        REG_STREAM_LEVEL: local_rdata_reg <= {{(32 - STREAM_ADDR_W - 2) {1'b0}}, stream_level};
        REG_STREAM_DROPS: local_rdata_reg <= drop_count;
        REG_STREAM_SEQ: local_rdata_reg <= {16'd0, next_seq};
        default: begin
          local_rdata_reg <= 32'd0;
          local_err_reg   <= 1'b1;
        end
      endcase
    end
  end

endmodule
