// Timestamp stream FIFO with sequence numbers and loss marking.
`include "skd_defines.vh"

module skd_csr_stream #(
    parameter DEPTH     = 64,
    parameter ADDR_W    = 6,
    parameter OUT_DEPTH = 4
) (
    input wire clk,
    input wire rst,

    input wire                   s_rec_valid,
    input wire [`SKD_TIME_W-1:0] s_rec_time,
    input wire [  `SKD_CH_W-1:0] s_rec_channel,
    input wire [`SKD_FLAG_W-1:0] s_rec_flags,

    output wire [`SKD_REC_W-1:0] m_axis_tdata,
    output wire                  m_axis_tvalid,
    input  wire                  m_axis_tready,
    output wire                  m_axis_tlast,

    input  wire              stream_enable,
    input  wire              drop_clear,
    output wire              stream_loss,
    output wire [      31:0] drop_count,
    output wire [      15:0] next_seq,
    output wire [ADDR_W+1:0] level
);

  localparam SEQ_W = 16;
  localparam COUNT_W = ADDR_W + 1;
  localparam OUT_LEVEL_W = $clog2(OUT_DEPTH) + 1;

  // RECORD ASSEMBLY
  reg  [      SEQ_W-1:0] seq_reg;
  reg                    loss_pending_reg;
  reg  [     ADDR_W-1:0] wr_ptr_reg;
  reg  [     ADDR_W-1:0] rd_ptr_reg;
  reg  [    COUNT_W-1:0] ram_count_reg;
  reg                    read_pending_reg;

  wire                   ram_full = (ram_count_reg == DEPTH[COUNT_W-1:0]);
  wire                   offer = s_rec_valid & stream_enable;
  wire                   push = offer & ~ram_full;
  wire                   drop = offer & ram_full;

  wire [`SKD_FLAG_W-1:0] flags_out;
  wire [ `SKD_REC_W-1:0] record;

  assign flags_out = s_rec_flags | ({{(`SKD_FLAG_W-1){1'b0}}, loss_pending_reg} << `SKD_FLAG_LOSS);

  assign record[`SKD_REC_TIME] = s_rec_time;
  assign record[95:94] = 2'b00;
  assign record[`SKD_REC_CHANNEL] = s_rec_channel;
  assign record[103:101] = 3'b000;
  assign record[`SKD_REC_FLAGS] = flags_out;
  assign record[`SKD_REC_SEQ] = seq_reg;

  always @(posedge clk) begin
    if (rst) begin
      seq_reg          <= {SEQ_W{1'b0}};
      loss_pending_reg <= 1'b0;
    end else begin
      if (offer) begin
        seq_reg <= seq_reg + 1'b1;
      end

      if (drop) begin
        loss_pending_reg <= 1'b1;
      end else if (push) begin
        loss_pending_reg <= 1'b0;
      end
    end
  end

  // DROP COUNT
  skd_event_counter #(
      .WIDTH     (32),
      .CLEAR_RULE("CLEAR_WINS")
  ) u_drop_count (
      .clk  (clk),
      .rst  (rst),
      .clear(drop_clear),
      .step (drop),
      .count(drop_count)
  );

  // RECORD RAM
  wire                   out_s_ready;
  wire [OUT_LEVEL_W-1:0] out_level;
  wire                   read_issue;
  wire [ `SKD_REC_W-1:0] ram_rd_data;

  // Issue a read only while the output stage has room for it and for the read
  // already in flight, so the output FIFO never refuses a word.
  assign read_issue = (ram_count_reg != {COUNT_W{1'b0}}) &&
                      ({1'b0, out_level} + {{OUT_LEVEL_W{1'b0}}, read_pending_reg} < OUT_DEPTH[OUT_LEVEL_W:0]);

  skd_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (`SKD_REC_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg),
      .wr_data(record),
      .rd_en  (read_issue),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_rd_data)
  );

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg       <= {ADDR_W{1'b0}};
      rd_ptr_reg       <= {ADDR_W{1'b0}};
      ram_count_reg    <= {COUNT_W{1'b0}};
      read_pending_reg <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end

      if (read_issue) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end

      case ({
        push, read_issue
      })
        2'b10:   ram_count_reg <= ram_count_reg + 1'b1;
        2'b01:   ram_count_reg <= ram_count_reg - 1'b1;
        default: ram_count_reg <= ram_count_reg;
      endcase

      read_pending_reg <= read_issue;
    end
  end

  // OUTPUT STAGE
  skd_fifo #(
      .WIDTH(`SKD_REC_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk    (clk),
      .rst    (rst),
      .s_valid(read_pending_reg),
      .s_ready(out_s_ready),
      .s_data (ram_rd_data),
      .m_valid(m_axis_tvalid),
      .m_ready(m_axis_tready),
      .m_data (m_axis_tdata),
      .level  (out_level)
  );

  // The read is issued only with room in the output stage, so it never refuses.
  wire unused_out_ready = out_s_ready;

  // A record read from the RAM waits until the output stage takes it, so the
  // read in flight is counted as well.
  assign level = {1'b0, ram_count_reg} + {{(ADDR_W + 2 - OUT_LEVEL_W) {1'b0}}, out_level} +
                 {{(ADDR_W + 1) {1'b0}}, read_pending_reg};

  assign m_axis_tlast = 1'b1;
  assign stream_loss = drop;
  assign next_seq = seq_reg;

endmodule
