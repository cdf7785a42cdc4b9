// SPI master of the EFC DAC: one 24-bit frame, command then code, MSB first.
module skd_srv_spi #(
    parameter CODE_W = 20,
    parameter DIV_W  = 8
) (
    input  wire              clk,
    input  wire              rst,
    input  wire              start,
    input  wire [CODE_W-1:0] code,
    input  wire [ DIV_W-1:0] half_period,  // cycles per half clock, 0 counts as 1
    output wire              busy,
    output wire              dac_sclk,
    output wire              dac_mosi,
    output wire              dac_cs_n
);

  localparam [3:0] COMMAND = 4'b0001;
  localparam FRAME_W = 4 + CODE_W;
  localparam BIT_W = 5;

  // STATES
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_LOW = 2'd1;  // sclk low, mosi holds the bit
  localparam [1:0] STATE_HIGH = 2'd2;  // sclk high, the DAC samples
  localparam [1:0] STATE_TAIL = 2'd3;  // cs_n held low for one more half period

  reg  [        1:0] state_reg;
  reg  [        1:0] state_next;
  reg  [FRAME_W-1:0] shift_reg;
  reg  [FRAME_W-1:0] shift_next;
  reg  [  BIT_W-1:0] bits_reg;
  reg  [  BIT_W-1:0] bits_next;
  reg  [  DIV_W-1:0] count_reg;
  reg  [  DIV_W-1:0] count_next;
  reg  [  DIV_W-1:0] period_reg;
  reg  [  DIV_W-1:0] period_next;

  wire               half_done = (count_reg == {DIV_W{1'b0}});
  wire [  DIV_W-1:0] reload = (period_reg == {DIV_W{1'b0}}) ? {DIV_W{1'b0}} : period_reg - 1'b1;

  always @(*) begin
    state_next  = state_reg;
    shift_next  = shift_reg;
    bits_next   = bits_reg;
    period_next = period_reg;
    count_next  = half_done ? reload : count_reg - 1'b1;
    case (state_reg)
      STATE_IDLE: begin
        count_next = count_reg;
        if (start) begin
          state_next  = STATE_LOW;
          shift_next  = {COMMAND, code};
          bits_next   = FRAME_W[BIT_W-1:0];
          period_next = half_period;
          count_next  = (half_period == {DIV_W{1'b0}}) ? {DIV_W{1'b0}} : half_period - 1'b1;
        end
      end
      STATE_LOW: begin
        if (half_done) begin
          state_next = STATE_HIGH;
        end
      end
      STATE_HIGH: begin
        if (half_done) begin
          shift_next = {shift_reg[FRAME_W-2:0], 1'b0};
          bits_next  = bits_reg - 1'b1;
          state_next = (bits_reg == 1) ? STATE_TAIL : STATE_LOW;
        end
      end
      default: begin
        if (half_done) begin
          state_next = STATE_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg  <= STATE_IDLE;
      shift_reg  <= {FRAME_W{1'b0}};
      bits_reg   <= {BIT_W{1'b0}};
      count_reg  <= {DIV_W{1'b0}};
      period_reg <= {DIV_W{1'b0}};
    end else begin
      state_reg  <= state_next;
      shift_reg  <= shift_next;
      bits_reg   <= bits_next;
      count_reg  <= count_next;
      period_reg <= period_next;
    end
  end

  // BOARD OUTPUTS
  // The pins come from flops and are gated with rst, so that they idle in
  // the first reset cycle, when the flops may still hold a drawn value.
  reg sclk_reg;
  reg mosi_reg;
  reg cs_n_reg;

  always @(posedge clk) begin
    if (rst) begin
      sclk_reg <= 1'b0;
      mosi_reg <= 1'b0;
      cs_n_reg <= 1'b1;
    end else begin
      sclk_reg <= (state_next == STATE_HIGH);
      mosi_reg <= ((state_next == STATE_LOW) || (state_next == STATE_HIGH)) && shift_next[FRAME_W-1];
      cs_n_reg <= (state_next == STATE_IDLE);
    end
  end

  assign busy = (state_reg != STATE_IDLE);
  assign dac_cs_n = cs_n_reg | rst;
  assign dac_sclk = sclk_reg & ~rst;
  assign dac_mosi = mosi_reg & ~rst;

endmodule
