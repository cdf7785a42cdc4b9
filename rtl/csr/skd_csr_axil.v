// AXI4-Lite slave that serves local registers and forwards unit windows.
`include "skd_defines.vh"

module skd_csr_axil #(
    parameter N_WIN = `SKD_NUM_UNIT_WIN
) (
    input wire clk,
    input wire rst,

    input  wire [`SKD_AXI_ADDR_W-1:0] s_axil_awaddr,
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
    input  wire                       s_axil_arvalid,
    output wire                       s_axil_arready,
    output wire [               31:0] s_axil_rdata,
    output wire [                1:0] s_axil_rresp,
    output wire                       s_axil_rvalid,
    input  wire                       s_axil_rready,

    // local register port
    output wire                       local_write,
    output wire                       local_read,
    output wire [`SKD_REG_ADDR_W-1:0] local_addr,
    output wire [               31:0] local_wdata,
    input  wire [               31:0] local_rdata,
    input  wire                       local_err,

    // unit windows
    output wire [                N_WIN-1:0] m_reg_req,
    output wire                             m_reg_write,
    output wire [      `SKD_REG_ADDR_W-1:0] m_reg_addr,
    output wire [      `SKD_REG_DATA_W-1:0] m_reg_wdata,
    input  wire [                N_WIN-1:0] m_reg_ack,
    input  wire [N_WIN*`SKD_REG_DATA_W-1:0] m_reg_rdata,
    input  wire [                N_WIN-1:0] m_reg_err
);

  localparam WIN_W = `SKD_AXI_ADDR_W - `SKD_REG_ADDR_W;
  localparam RESP_OKAY = 2'b00;
  localparam RESP_SLVERR = 2'b10;
  localparam TIMEOUT = 6'd31;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOCAL = 3'd1;
  localparam [2:0] ST_LOCAL_DATA = 3'd2;
  localparam [2:0] ST_UNIT = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

  // READY AFTER RESET
  // The request channels open one cycle after reset falls, so no transfer is
  // taken in the cycle that reset is released. The flops start from any
  // value, so readies and responses are also gated with rst itself.
  reg open_reg;

  always @(posedge clk) begin
    if (rst) begin
      open_reg <= 1'b0;
    end else begin
      open_reg <= 1'b1;
    end
  end

  // REQUEST HOLDING
  reg                        aw_full_reg;
  reg  [`SKD_AXI_ADDR_W-1:0] aw_addr_reg;
  reg                        w_full_reg;
  reg  [               31:0] w_data_reg;
  reg  [                3:0] w_strb_reg;
  reg                        ar_full_reg;
  reg  [`SKD_AXI_ADDR_W-1:0] ar_addr_reg;
  reg                        b_valid_reg;
  reg  [                1:0] b_resp_reg;
  reg                        r_valid_reg;
  reg  [                1:0] r_resp_reg;
  reg  [               31:0] r_data_reg;

  // A write slot is free again only once its response has been taken.
  wire                       write_slot_free = ~aw_full_reg & ~b_valid_reg;
  wire                       read_slot_free = ~ar_full_reg & ~r_valid_reg;

  wire                       channels_open = open_reg & ~rst;

  assign s_axil_awready = channels_open & write_slot_free;
  assign s_axil_wready  = channels_open & ~w_full_reg & ~b_valid_reg;
  assign s_axil_arready = channels_open & read_slot_free;

  // ACCESS ENGINE
  reg  [                2:0] state_reg;
  reg                        op_write_reg;
  reg  [`SKD_AXI_ADDR_W-1:0] op_addr_reg;
  reg  [               31:0] op_wdata_reg;
  reg                        last_was_write_reg;
  reg  [          N_WIN-1:0] req_reg;
  reg  [          N_WIN-1:0] sel_reg;
  reg  [                5:0] wait_count_reg;
  reg  [                1:0] op_resp_reg;
  reg  [               31:0] op_rdata_reg;

  wire                       write_ready = aw_full_reg & w_full_reg & ~b_valid_reg;
  wire                       read_ready = ar_full_reg & ~r_valid_reg;
  wire                       pick_write = write_ready & (~read_ready | ~last_was_write_reg);
  wire                       pick_read = read_ready & ~pick_write;

  wire [          WIN_W-1:0] op_window = op_addr_reg[`SKD_AXI_ADDR_W-1:`SKD_REG_ADDR_W];
  wire                       op_local = (op_window == {WIN_W{1'b0}});
  wire                       op_mapped = (op_window != {WIN_W{1'b0}}) && (op_window <= N_WIN);

  // One-hot window select of the operation in flight
  wire [          N_WIN-1:0] op_window_onehot;

  genvar win;
  generate
    for (win = 0; win < N_WIN; win = win + 1) begin : g_window
      assign op_window_onehot[win] = (op_window == win + 1);
    end
  endgenerate

  wire unit_ack = |(m_reg_ack & sel_reg);
  wire unit_err = |(m_reg_err & m_reg_ack & sel_reg);
  reg [`SKD_REG_DATA_W-1:0] unit_rdata;

  integer index;
  always @(*) begin
    unit_rdata = {`SKD_REG_DATA_W{1'b0}};
    for (index = 0; index < N_WIN; index = index + 1) begin
      if (sel_reg[index]) begin
        unit_rdata = unit_rdata | m_reg_rdata[index*`SKD_REG_DATA_W+:`SKD_REG_DATA_W];
      end
    end
  end

  wire partial_write = op_write_reg & (w_strb_reg != 4'hF);

  always @(posedge clk) begin
    if (rst) begin
      aw_full_reg        <= 1'b0;
      aw_addr_reg        <= {`SKD_AXI_ADDR_W{1'b0}};
      w_full_reg         <= 1'b0;
      w_data_reg         <= 32'd0;
      w_strb_reg         <= 4'd0;
      ar_full_reg        <= 1'b0;
      ar_addr_reg        <= {`SKD_AXI_ADDR_W{1'b0}};
      b_valid_reg        <= 1'b0;
      b_resp_reg         <= RESP_OKAY;
      r_valid_reg        <= 1'b0;
      r_resp_reg         <= RESP_OKAY;
      r_data_reg         <= 32'd0;
      state_reg          <= ST_IDLE;
      op_write_reg       <= 1'b0;
      op_addr_reg        <= {`SKD_AXI_ADDR_W{1'b0}};
      op_wdata_reg       <= 32'd0;
      last_was_write_reg <= 1'b0;
      req_reg            <= {N_WIN{1'b0}};
      sel_reg            <= {N_WIN{1'b0}};
      wait_count_reg     <= 6'd0;
      op_resp_reg        <= RESP_OKAY;
      op_rdata_reg       <= 32'd0;
    end else begin
      // channel capture
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full_reg <= 1'b1;
        aw_addr_reg <= s_axil_awaddr;
      end

      if (s_axil_wvalid && s_axil_wready) begin
        w_full_reg <= 1'b1;
        w_data_reg <= s_axil_wdata;
        w_strb_reg <= s_axil_wstrb;
      end

      if (s_axil_arvalid && s_axil_arready) begin
        ar_full_reg <= 1'b1;
        ar_addr_reg <= s_axil_araddr;
      end

      // responses
      if (b_valid_reg && s_axil_bready) begin
        b_valid_reg <= 1'b0;
      end

      if (r_valid_reg && s_axil_rready) begin
        r_valid_reg <= 1'b0;
      end

      req_reg <= {N_WIN{1'b0}};

      case (state_reg)
        ST_IDLE: begin
          if (pick_write) begin
            op_write_reg       <= 1'b1;
            op_addr_reg        <= aw_addr_reg;
            op_wdata_reg       <= w_data_reg;
            last_was_write_reg <= 1'b1;
            state_reg          <= ST_LOCAL;
          end else if (pick_read) begin
            op_write_reg       <= 1'b0;
            op_addr_reg        <= ar_addr_reg;
            last_was_write_reg <= 1'b0;
            state_reg          <= ST_LOCAL;
          end
        end

        // decode: local, unit window or unmapped
        ST_LOCAL: begin
          if (partial_write || !(op_local || op_mapped)) begin
            op_resp_reg  <= RESP_SLVERR;
            op_rdata_reg <= 32'd0;
            state_reg    <= ST_DONE;
          end else if (op_local) begin
            state_reg <= ST_LOCAL_DATA;
          end else begin
            req_reg        <= op_window_onehot;
            sel_reg        <= op_window_onehot;
            wait_count_reg <= 6'd0;
            state_reg      <= ST_UNIT;
          end
        end

        ST_LOCAL_DATA: begin
          op_resp_reg  <= local_err ? RESP_SLVERR : RESP_OKAY;
          op_rdata_reg <= op_write_reg ? 32'd0 : local_rdata;
          state_reg    <= ST_DONE;
        end

        ST_UNIT: begin
          if (unit_ack) begin
            op_resp_reg  <= unit_err ? RESP_SLVERR : RESP_OKAY;
            op_rdata_reg <= op_write_reg ? 32'd0 : unit_rdata;
            state_reg    <= ST_DONE;
          end else if (wait_count_reg == TIMEOUT) begin
            op_resp_reg  <= RESP_SLVERR;
            op_rdata_reg <= 32'd0;
            state_reg    <= ST_DONE;
          end else begin
            wait_count_reg <= wait_count_reg + 1'b1;
          end
        end

        ST_DONE: begin
          sel_reg <= {N_WIN{1'b0}};
          if (op_write_reg) begin
            aw_full_reg <= 1'b0;
            w_full_reg  <= 1'b0;
            b_valid_reg <= 1'b1;
            b_resp_reg  <= op_resp_reg;
          end else begin
            ar_full_reg <= 1'b0;
            r_valid_reg <= 1'b1;
            r_resp_reg  <= op_resp_reg;
            r_data_reg  <= op_rdata_reg;
          end
          state_reg <= ST_IDLE;
        end

        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // The unit request pulse is formed from the registered one-hot select, so a
  // window sees exactly one cycle of request per access.
  assign m_reg_req   = req_reg;
  assign m_reg_write = op_write_reg;
  assign m_reg_addr  = {op_addr_reg[`SKD_REG_ADDR_W-1:2], 2'b00};
  assign m_reg_wdata = op_wdata_reg;

  assign local_write = (state_reg == ST_LOCAL) & op_local & op_write_reg & ~partial_write;
  assign local_read  = (state_reg == ST_LOCAL) & op_local & ~op_write_reg;
  assign local_addr  = {op_addr_reg[`SKD_REG_ADDR_W-1:2], 2'b00};
  assign local_wdata = op_wdata_reg;

  wire [1:0] unused_byte_offset = op_addr_reg[1:0];

  assign s_axil_bvalid = b_valid_reg & ~rst;
  assign s_axil_bresp  = b_resp_reg;
  assign s_axil_rvalid = r_valid_reg & ~rst;
  assign s_axil_rresp  = r_resp_reg;
  assign s_axil_rdata  = r_data_reg;

endmodule
