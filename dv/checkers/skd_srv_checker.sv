// Bound checker for skd_srv: DAC frames, actuation pulses and the load/store port.
module skd_srv_checker (
    input logic clk,
    input logic rst,
    input logic epoch_tick,
    input logic s_ls_rd,
    input logic [11:0] s_ls_addr,
    input logic [63:0] s_ls_rdata,
    input logic loop_step_valid,
    input logic loop_slew_valid,
    input logic dac_sclk,
    input logic dac_cs_n,
    input logic dac_limit,
    input logic spi_start,
    input logic s_reg_req,
    input logic s_reg_ack
);

  localparam FRAME_BITS = 24;

  logic reset_seen;
  logic after_reset;

  always @(posedge clk) begin
    after_reset <= rst;
    if (rst) begin
      reset_seen <= 1'b1;
    end
  end

  initial reset_seen = 1'b0;

  // DAC FRAMES
  // Every frame has exactly 24 rising edges of sclk, and at most one frame
  // starts between two ticks.
  int unsigned edges;
  int unsigned starts;
  logic        last_sclk;

  always @(posedge clk) begin
    last_sclk <= dac_sclk;
    if (rst) begin
      edges  <= 0;
      starts <= 0;
    end else begin
      if (dac_sclk && !last_sclk) begin
        edges <= edges + 1;
      end
      if (!dac_cs_n && $past(dac_cs_n)) begin
        edges <= 0;
      end
      if (dac_cs_n && !$past(dac_cs_n) && reset_seen && !$past(rst)) begin
        assert (edges == FRAME_BITS)
        else $error("skd_srv: DAC frame of %0d bits", edges);
      end
      if (epoch_tick) begin
        starts <= spi_start;
      end else if (spi_start) begin
        starts <= starts + 1;
      end
      assert (starts <= 1)
      else $error("skd_srv: two DAC frames in one epoch");
    end
  end

  property sclk_only_in_frame;
    @(posedge clk) disable iff (rst || !reset_seen) dac_sclk |-> !dac_cs_n;
  endproperty
  assert property (sclk_only_in_frame)
  else $error("skd_srv: sclk outside a frame");

  property frame_starts_at_tick;
    @(posedge clk) disable iff (rst) spi_start |-> epoch_tick;
  endproperty
  assert property (frame_starts_at_tick)
  else $error("skd_srv: DAC frame started away from a tick");

  // PULSES AND PORTS
  property single_step_pulse;
    @(posedge clk) disable iff (rst) loop_step_valid |=> !loop_step_valid;
  endproperty
  assert property (single_step_pulse)
  else $error("skd_srv: step pulse longer than one cycle");

  property single_slew_pulse;
    @(posedge clk) disable iff (rst) loop_slew_valid |=> !loop_slew_valid;
  endproperty
  assert property (single_slew_pulse)
  else $error("skd_srv: slew pulse longer than one cycle");

  property quiet_after_reset;
    @(posedge clk) rst || (reset_seen && after_reset) |->
        !loop_step_valid && !loop_slew_valid && !dac_limit && !s_reg_ack && dac_cs_n && !dac_sclk;
  endproperty
  assert property (quiet_after_reset)
  else $error("skd_srv: output active during or just after reset");

  property read_data_only_after_read;
    @(posedge clk) disable iff (rst || !reset_seen) !$past(
        s_ls_rd && s_ls_addr[11:8] == 4'h1, 2
    ) |-> s_ls_rdata == 64'd0;
  endproperty
  assert property (read_data_only_after_read)
  else $error("skd_srv: read data without a read two cycles before");

  property ack_follows_request;
    @(posedge clk) disable iff (rst) s_reg_req && !after_reset |=> s_reg_ack;
  endproperty
  assert property (ack_follows_request)
  else $error("skd_srv: register request without acknowledge");

endmodule
