// Master frames and outstanding-table writes of one fiber port.
`include "skd_defines.vh"

module skd_twt_tx (
    input wire clk,
    input wire rst,
    input wire enable,

    // LINK MARKS
    input wire                   mark_valid,
    input wire [ `SKD_TAG_W-1:0] mark_tag,
    input wire [ `SKD_GEN_W-1:0] mark_generation,
    input wire                   mark_slewing,
    input wire [`SKD_TIME_W-1:0] mark_time,
    input wire [           31:0] tx_delay,
    input wire [`SKD_BYTE_W-1:0] status,
    input wire [ `SKD_TAG_W-1:0] result_tag,
    input wire [`SKD_BYTE_W-1:0] result_flags,
    input wire [`SKD_DIFF_W-1:0] result_theta,
    input wire [`SKD_DIFF_W-1:0] result_d_ms,

    // TRANSMIT BYTE STREAM
    output wire                   m_tx_valid,
    input  wire                   m_tx_ready,
    output wire [`SKD_BYTE_W-1:0] m_tx_data,
    output wire                   m_tx_last,

    // OUTSTANDING TABLE
    output wire                   table_write,
    output wire [ `SKD_TAG_W-1:0] table_tag,
    output wire [`SKD_TIME_W-1:0] table_t1,
    output wire [ `SKD_GEN_W-1:0] table_generation,
    output wire                   table_slewing,
    output wire                   table_skip,
    output wire [            3:0] table_skip_index,

    output wire                  event_tx_frame,
    output wire                  event_tx_skip,
    output wire [`SKD_TAG_W-1:0] last_mark_tag
);

  localparam [7:0] LAST_BYTE = `SKD_TWT_MASTER_LEN - 1;
  localparam [7:0] CRC_BYTE = `SKD_TWT_MASTER_LEN - 4;
  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;

  // MARKS
  wire take = mark_valid & enable;

  // t1 = M + TX_DELAY, on the sum's output three cycles after the mark. M
  // and TX_DELAY are registered first, so that the adder starts from flops.
  reg [`SKD_TIME_W-1:0] mark_time_reg;
  reg [31:0] tx_delay_reg;
  wire [`SKD_TIME_W-1:0] t1_sum;

  always @(posedge clk) begin
    mark_time_reg <= mark_time;
    tx_delay_reg  <= tx_delay;
  end

  skd_twt_time_add #(
      .OFFSET_W(32)
  ) u_t1 (
      .clk    (clk),
      .time_in(mark_time_reg),
      .offset (tx_delay_reg),
      .sum    (t1_sum)
  );

  // MARK FIELDS
  // The mark's fields follow the sum. A disable clears the live bits, so the
  // entry of a mark taken just before it is not written. The frame bits carry
  // t1 to the frame slot, which a frame already offered still needs.
  reg [2:0] live_reg;
  reg [2:0] frame_reg;
  reg [2:0] slot_reg;
  reg [2:0] skip_reg;
  reg [`SKD_TAG_W-1:0] tag_reg[0:2];
  reg [3:0] skip_index_reg[0:2];
  reg [`SKD_GEN_W-1:0] generation_reg[0:2];
  reg [2:0] slewing_reg;

  // FRAME SLOTS
  // The frame being sent and the one waiting behind it have a slot each.
  reg [`SKD_BYTE_W-1:0] slot_status[0:1];
  reg [`SKD_TAG_W-1:0] slot_tag[0:1];
  reg [`SKD_TIME_W-1:0] slot_t1[0:1];
  reg [`SKD_GEN_W-1:0] slot_generation[0:1];
  reg [`SKD_TAG_W-1:0] slot_reading_tag[0:1];
  reg [`SKD_BYTE_W-1:0] slot_reading_flags[0:1];
  reg [`SKD_DIFF_W-1:0] slot_theta[0:1];
  reg [`SKD_DIFF_W-1:0] slot_d_ms[0:1];

  reg current_reg;  // slot of the frame being sent
  reg active_reg;  // a frame has been offered and its last byte not sent
  reg pending_reg;  // a frame waits in the other slot
  reg open_reg;  // the latest mark's frame has not sent its last byte
  reg [`SKD_TAG_W-1:0] last_tag_reg;

  // OUTPUT REGISTER
  reg valid_reg;
  reg [`SKD_BYTE_W-1:0] data_reg;
  reg last_reg;
  reg [5:0] index_reg;  // byte of the frame in the output register
  reg [31:0] crc_reg;  // CRC register over the bytes loaded so far

  wire transfer = valid_reg & m_tx_ready;
  wire finish = transfer & last_reg;

  // A frame finishing in the cycle of a mark counts as sent. With a frame
  // waiting, the latest exchange is the waiting one, which has not started.
  wire skip = take & open_reg & ~(finish & ~pending_reg);
  wire start_new = take & (~active_reg | finish);
  wire to_pending = take & active_reg & ~finish;
  wire start_pending = finish & pending_reg & enable & ~take;
  wire start = start_new | start_pending;

  // NEXT BYTE OF THE CURRENT FRAME
  wire [5:0] next_index = index_reg + 6'd1;
  reg [`SKD_BYTE_W-1:0] next_byte;

  always @(*) begin
    case (next_index)
      6'd1: next_byte = slot_status[current_reg];
      6'd2: next_byte = slot_tag[current_reg][15:8];
      6'd3: next_byte = slot_tag[current_reg][7:0];
      6'd4: next_byte = slot_t1[current_reg][93:86];
      6'd5: next_byte = slot_t1[current_reg][85:78];
      6'd6: next_byte = slot_t1[current_reg][77:70];
      6'd7: next_byte = slot_t1[current_reg][69:62];
      6'd8: next_byte = slot_t1[current_reg][61:54];
      6'd9: next_byte = slot_t1[current_reg][53:46];
      6'd10: next_byte = {2'b00, slot_t1[current_reg][45:40]};
      6'd11: next_byte = slot_t1[current_reg][39:32];
      6'd12: next_byte = slot_t1[current_reg][31:24];
      6'd13: next_byte = slot_t1[current_reg][23:16];
      6'd14: next_byte = slot_t1[current_reg][15:8];
      6'd15: next_byte = slot_t1[current_reg][7:0];
      6'd16: next_byte = slot_generation[current_reg];
      6'd17: next_byte = slot_reading_tag[current_reg][15:8];
      6'd18: next_byte = slot_reading_tag[current_reg][7:0];
      6'd19: next_byte = slot_reading_flags[current_reg];
      6'd20: next_byte = slot_theta[current_reg][63:56];
      6'd21: next_byte = slot_theta[current_reg][55:48];
      6'd22: next_byte = slot_theta[current_reg][47:40];
      6'd23: next_byte = slot_theta[current_reg][39:32];
      6'd24: next_byte = slot_theta[current_reg][31:24];
      6'd25: next_byte = slot_theta[current_reg][23:16];
      6'd26: next_byte = slot_theta[current_reg][15:8];
      6'd27: next_byte = slot_theta[current_reg][7:0];
      6'd28: next_byte = slot_d_ms[current_reg][63:56];
      6'd29: next_byte = slot_d_ms[current_reg][55:48];
      6'd30: next_byte = slot_d_ms[current_reg][47:40];
      6'd31: next_byte = slot_d_ms[current_reg][39:32];
      6'd32: next_byte = slot_d_ms[current_reg][31:24];
      6'd33: next_byte = slot_d_ms[current_reg][23:16];
      6'd34: next_byte = slot_d_ms[current_reg][15:8];
      6'd35: next_byte = slot_d_ms[current_reg][7:0];
      // The CRC is sent least significant byte first.
      6'd36: next_byte = ~crc_reg[7:0];
      6'd37: next_byte = ~crc_reg[15:8];
      6'd38: next_byte = ~crc_reg[23:16];
      default: next_byte = ~crc_reg[31:24];
    endcase
  end

  wire [31:0] crc_next;
  wire [31:0] crc_first;

  skd_twt_crc u_crc_next (
      .crc_in (crc_reg),
      .data   (next_byte),
      .crc_out(crc_next)
  );

  skd_twt_crc u_crc_first (
      .crc_in (CRC_INIT),
      .data   (`SKD_TWT_MASTER_TYPE),
      .crc_out(crc_first)
  );

  // MARK PIPELINE AND SLOT WRITES
  always @(posedge clk) begin
    if (take) begin
      slot_status[~current_reg] <= status;
      slot_tag[~current_reg]    <= mark_tag;
      slot_generation[~current_reg]    <= mark_generation;
      slot_reading_tag[~current_reg]   <= result_tag;
      slot_reading_flags[~current_reg] <= result_flags;
      slot_theta[~current_reg]  <= result_theta;
      slot_d_ms[~current_reg]    <= result_d_ms;
    end
    if (frame_reg[2]) begin
      slot_t1[slot_reg[2]] <= t1_sum;
    end
    slot_reg          <= {slot_reg[1:0], ~current_reg};
    skip_reg          <= {skip_reg[1:0], skip};
    slewing_reg       <= {slewing_reg[1:0], mark_slewing};
    tag_reg[0]        <= mark_tag;
    tag_reg[1]        <= tag_reg[0];
    tag_reg[2]        <= tag_reg[1];
    skip_index_reg[0] <= last_tag_reg[3:0];
    skip_index_reg[1] <= skip_index_reg[0];
    skip_index_reg[2] <= skip_index_reg[1];
    generation_reg[0] <= mark_generation;
    generation_reg[1] <= generation_reg[0];
    generation_reg[2] <= generation_reg[1];
  end

  always @(posedge clk) begin
    if (rst) begin
      live_reg  <= 3'b000;
      frame_reg <= 3'b000;
    end else begin
      live_reg  <= {live_reg[1:0] & {2{enable}}, take};
      frame_reg <= {frame_reg[1:0], take};
    end
  end

  // FRAME CONTROL
  always @(posedge clk) begin
    if (rst) begin
      current_reg  <= 1'b0;
      active_reg   <= 1'b0;
      pending_reg  <= 1'b0;
      open_reg     <= 1'b0;
      last_tag_reg <= {`SKD_TAG_W{1'b0}};
    end else begin
      if (start) begin
        current_reg <= ~current_reg;
      end
      if (start) begin
        active_reg <= 1'b1;
      end else if (finish) begin
        active_reg <= 1'b0;
      end
      if (!enable || start) begin
        pending_reg <= 1'b0;
      end else if (to_pending) begin
        pending_reg <= 1'b1;
      end
      if (!enable) begin
        open_reg <= 1'b0;
      end else if (take) begin
        open_reg <= 1'b1;
      end else if (finish && !pending_reg) begin
        open_reg <= 1'b0;
      end
      if (take) begin
        last_tag_reg <= mark_tag;
      end
    end
  end

  // OUTPUT REGISTER
  // Once offered, a byte and its last flag hold until they are transferred.
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
      last_reg  <= 1'b0;
      index_reg <= 6'd0;
    end else if (start) begin
      valid_reg <= 1'b1;
      last_reg  <= 1'b0;
      index_reg <= 6'd0;
    end else if (finish) begin
      valid_reg <= 1'b0;
      last_reg  <= 1'b0;
    end else if (transfer) begin
      last_reg  <= next_index == LAST_BYTE[5:0];
      index_reg <= next_index;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      data_reg <= `SKD_TWT_MASTER_TYPE;
      crc_reg  <= crc_first;
    end else if (transfer && !finish) begin
      data_reg <= next_byte;
      if (next_index < CRC_BYTE[5:0]) begin
        crc_reg <= crc_next;
      end
    end
  end

  // EVENTS
  reg event_frame_reg;
  reg event_skip_reg;

  always @(posedge clk) begin
    if (rst) begin
      event_frame_reg <= 1'b0;
      event_skip_reg  <= 1'b0;
    end else begin
      event_frame_reg <= finish;
      event_skip_reg  <= skip;
    end
  end

  assign m_tx_valid = valid_reg & ~rst;
  assign m_tx_data = data_reg;
  assign m_tx_last = last_reg;

  assign table_write = live_reg[2] & enable;
  assign table_tag = tag_reg[2];
  assign table_t1 = t1_sum;
  assign table_generation = generation_reg[2];
  assign table_slewing = slewing_reg[2];
  assign table_skip = live_reg[2] & enable & skip_reg[2];
  assign table_skip_index = skip_index_reg[2];

  assign event_tx_frame = event_frame_reg & ~rst;
  assign event_tx_skip = event_skip_reg & ~rst;
  assign last_mark_tag = last_tag_reg;

endmodule
