// Formal harness of capture and merge: (coarse, channel) order, exactly once.
module skd_tsc_merge_formal (
    input logic        clk,
    input logic        rst_in,
    input logic [ 2:0] tdc_valid,
    input logic [23:0] tdc_code,
    input logic [ 2:0] armed,
    input logic [ 2:0] cal_active,
    input logic [ 1:0] watch_channel,
    input logic [31:0] watch_coarse
);

  localparam N_CH = 3;
  localparam ENTRY_W = 9;
  localparam SETTLE_BOUND = 16;  // cycles from acceptance to the stamp

  // The time read from the history plays no part in order or loss.
  logic [93:0] hist_rd_data;
  assign hist_rd_data = '0;

  // Reset in the first cycle, free afterwards.
  logic first = 1'b1;
  logic rst;
  always_ff @(posedge clk) first <= 1'b0;
  assign rst = first | rst_in;

  logic [31:0] coarse_count;
  always_ff @(posedge clk) coarse_count <= rst ? 32'd0 : coarse_count + 32'd1;

  logic                    group_valid;
  logic                    group_ready;
  logic [            31:0] group_coarse;
  logic [        N_CH-1:0] group_hits;
  logic [N_CH*ENTRY_W-1:0] code_head;
  logic [        N_CH-1:0] code_pop;
  logic [        N_CH-1:0] drop;
  logic                    capture_busy;
  logic                    group_overflow;
  logic                    hist_rd_en;
  logic [             6:0] hist_rd_addr;
  logic                    stamp_valid;
  logic [             4:0] stamp_channel;
  logic [             7:0] stamp_code;
  logic                    stamp_cal;
  logic [            31:0] stamp_coarse;
  logic [            93:0] stamp_time;
  logic                    emit_valid;
  logic [            93:0] emit_time;
  logic [            31:0] emit_coarse;
  logic                    merge_busy;

  skd_tsc_capture #(
      .N_CH       (N_CH),
      .CODE_DEPTH (2),
      .GROUP_DEPTH(6)
  ) u_capture (
      .clk           (clk),
      .rst           (rst),
      .tdc_valid     (tdc_valid),
      .tdc_code      (tdc_code),
      .coarse_count  (coarse_count),
      .armed         (armed),
      .cal_active    (cal_active),
      .m_group_valid (group_valid),
      .m_group_ready (group_ready),
      .m_group_coarse(group_coarse),
      .m_group_hits  (group_hits),
      .code_head     (code_head),
      .code_pop      (code_pop),
      .drop          (drop),
      .busy          (capture_busy),
      .group_overflow(group_overflow)
  );

  skd_tsc_merge #(
      .N_CH(N_CH)
  ) u_merge (
      .clk            (clk),
      .rst            (rst),
      .s_group_valid  (group_valid),
      .s_group_ready  (group_ready),
      .s_group_coarse (group_coarse),
      .s_group_hits   (group_hits),
      .code_head      (code_head),
      .code_pop       (code_pop),
      .hist_rd_en     (hist_rd_en),
      .hist_rd_addr   (hist_rd_addr),
      .hist_rd_data   (hist_rd_data),
      .m_stamp_valid  (stamp_valid),
      .m_stamp_channel(stamp_channel),
      .m_stamp_code   (stamp_code),
      .m_stamp_cal    (stamp_cal),
      .m_stamp_coarse (stamp_coarse),
      .m_stamp_time   (stamp_time),
      .emit_valid     (emit_valid),
      .emit_time      (emit_time),
      .emit_coarse    (emit_coarse),
      .busy           (merge_busy)
  );

  // ORDER: (coarse, channel) strictly increasing between stamps
  logic        seen;
  logic [31:0] last_coarse;
  logic [ 4:0] last_channel;
  always_ff @(posedge clk) begin
    if (rst) begin
      seen <= 1'b0;
    end else if (stamp_valid) begin
      seen         <= 1'b1;
      last_coarse  <= stamp_coarse;
      last_channel <= stamp_channel;
    end
  end

  // EXACTLY ONCE: one hit, chosen freely, is followed from capture to stamp
  // The watched channel and coarse count are held for the whole trace.
  logic [ 1:0] watch_channel_before;
  logic [31:0] watch_coarse_before;
  always_ff @(posedge clk) begin
    watch_channel_before <= watch_channel;
    watch_coarse_before  <= watch_coarse;
  end
  logic [7:0] watch_code;
  logic       watch_cal;
  logic       watch_in;
  logic [1:0] watch_out;
  logic [7:0] watch_age;
  logic       watch_accept;
  logic       watch_stamp;

  assign watch_accept = !rst && |(u_capture.accepted & (3'b001 << watch_channel))
                     && u_capture.in_coarse_reg == watch_coarse;
  assign watch_stamp  = !rst && stamp_valid && stamp_channel == {3'b000, watch_channel}
                     && stamp_coarse == watch_coarse;

  always_ff @(posedge clk) begin
    if (rst) begin
      watch_in  <= 1'b0;
      watch_out <= 2'd0;
      watch_age <= 8'd0;
    end else begin
      if (watch_accept) begin
        watch_in <= 1'b1;
        watch_code <= watch_channel == 2'd0 ? u_capture.in_code_reg[7:0]
                    : watch_channel == 2'd1 ? u_capture.in_code_reg[15:8]
                    : u_capture.in_code_reg[23:16];
        watch_cal <= |(u_capture.in_cal_reg & (3'b001 << watch_channel));
      end
      if (watch_stamp) watch_out <= watch_out + 2'd1;
      if (watch_in && watch_age != 8'hFF) watch_age <= watch_age + 8'd1;
    end
  end

  always_comb begin
    assume (watch_channel < N_CH);
    if (!first)
      assume (watch_channel == watch_channel_before && watch_coarse == watch_coarse_before);
    if (!rst) begin
`ifndef ONCE
      // merge order
      if (stamp_valid && seen) begin
        assert (stamp_coarse > last_coarse
                || (stamp_coarse == last_coarse && stamp_channel > last_channel));
      end
      assert (!group_overflow);
`else
      // no loss, no duplication, same code
      assert (watch_out <= {1'b0, watch_in});
      if (watch_stamp) begin
        assert (watch_in && watch_out == 2'd0);
        assert (stamp_code == watch_code && stamp_cal == watch_cal);
      end
      if (watch_in && watch_age >= SETTLE_BOUND) assert (watch_out == 2'd1);
`endif
    end
  end

endmodule
