// Range and monotonicity of the tables that the builder writes.
module skd_dnl_mono_formal #(
    parameter int CODE_W = 2
) (
    input logic        clk,
    input logic        rst,
    input logic [ 1:0] clear_ready,
    input logic [ 1:0] build_ready,
    input logic [ 5:0] k_index,
    input logic [ 1:0] bank,
    input logic        hist_issue,
    input logic [20:0] bin_count,
    input logic        table_grant
);

  localparam int N_CH = 2;
  localparam int BIN_W = 21;
  localparam int TABLE_ADDR_W = 1 + CODE_W;
  localparam int CODES = 1 << CODE_W;
  localparam logic [17:0] PERIOD_FINE = 18'd136533;
  localparam logic [12:0] P_LO = 13'd5461;  // P_f - 2^17

  logic                    sweep_start;
  logic                    sweep_end;
  logic                    sweep_build;
  logic                    sweep_channel;
  logic                    sweep_bank;
  logic                    sweep_ok;
  logic                    hist_valid;
  logic [      CODE_W-1:0] hist_code;
  logic                    hist_pending;
  logic                    bin_valid;
  logic                    table_valid;
  logic                    table_bank;
  logic [TABLE_ADDR_W-1:0] table_addr;
  logic [            17:0] table_wdata;

  skd_dnl_build #(
      .N_CH        (N_CH),
      .CODE_W      (CODE_W),
      .BIN_W       (BIN_W),
      .CH_ADDR_W   (1),
      .TABLE_ADDR_W(TABLE_ADDR_W)
  ) u_build (
      .clk          (clk),
      .rst          (rst),
      .clear_ready  (clear_ready),
      .build_ready  (build_ready),
      .k_index      (k_index),
      .bank         (bank),
      .sweep_start  (sweep_start),
      .sweep_end    (sweep_end),
      .sweep_build  (sweep_build),
      .sweep_channel(sweep_channel),
      .sweep_bank   (sweep_bank),
      .sweep_ok     (sweep_ok),
      .hist_valid   (hist_valid),
      .hist_code    (hist_code),
      .hist_issue   (hist_issue),
      .hist_pending (hist_pending),
      .bin_valid    (bin_valid),
      .bin_count    (bin_count),
      .table_valid  (table_valid),
      .table_bank   (table_bank),
      .table_addr   (table_addr),
      .table_wdata  (table_wdata),
      .table_grant  (table_grant)
  );

  // HISTOGRAM PORT
  // An issued bin comes back two cycles later with any count, as from a
  // RAM that holds any value. Only build sweeps return bins.
  logic p1_valid;
  logic p1_build;
  logic p2_valid;
  logic p2_build;

  always_ff @(posedge clk) begin
    if (rst) begin
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
    end else begin
      p1_valid <= hist_issue;
      p2_valid <= p1_valid;
    end
    p1_build <= sweep_build;
    p2_build <= p1_build;
  end

  assign bin_valid    = p2_valid & p2_build;
  assign hist_pending = p1_valid | p2_valid;

  // WRITTEN TABLE
  logic              init_done;
  logic              write_seen;
  logic [      17:0] last_wdata;
  logic [CODE_W-1:0] expect_code;
  logic [  CODE_W:0] write_count;
  logic              decreased;
  logic              out_of_order;

  wire               table_write = table_valid & table_grant;
  wire  [CODE_W-1:0] write_code = table_addr[CODE_W-1:0];

  always_ff @(posedge clk) begin
    if (rst || sweep_start) begin
      write_seen   <= 1'b0;
      expect_code  <= '0;
      write_count  <= '0;
      decreased    <= 1'b0;
      out_of_order <= 1'b0;
    end else if (table_write) begin
      write_seen   <= 1'b1;
      last_wdata   <= table_wdata;
      expect_code  <= expect_code + 1'b1;
      write_count  <= write_count + 1'b1;
      decreased    <= decreased | (write_seen && table_wdata < last_wdata);
      out_of_order <= out_of_order | (write_code != expect_code);
    end
  end

  initial init_done = 1'b0;

  always_ff @(posedge clk) begin
    init_done <= 1'b1;
  end

  // ASSUMPTIONS
  always_comb begin
    if (!init_done) assume (rst);
    assume (!hist_issue || hist_valid);
    assume (k_index[2:0] <= 3'd4);
    assume (k_index[5:3] <= 3'd4);
`ifdef FIXED_K
    assume (k_index == 6'd0);
`endif
  end

  // MULTIPLIER INPUT AT M5
  // The input that M1 took four cycles earlier, and its product in the
  // split form of the builder, 2x + x_hi P_lo + floor(x_lo P_lo / 2^16).
  logic [23:0] m4_x;
  logic [23:0] m5_x;

  always_ff @(posedge clk) begin
    m4_x <= u_build.m3_x_reg;
    m5_x <= m4_x;
  end

  wire [20:0] high_product = m5_x[23:16] * P_LO;
  wire [28:0] low_product = m5_x[15:0] * P_LO;
  wire [26:0] split_product = {2'b00, m5_x, 1'b0} + {6'd0, high_product} +
      {14'd0, low_product[28:16]};

  // PROPERTIES
  // Each define selects one link of the monotonicity proof. The default
  // build checks range and write order.
`ifdef ORDER
  // MULTIPLIER INPUT ORDER
  logic              x_seen;
  logic [      23:0] last_x;

  always_ff @(posedge clk) begin
    if (rst || sweep_start) begin
      x_seen <= 1'b0;
    end else if (u_build.m1_valid_reg) begin
      x_seen <= 1'b1;
      last_x <= u_build.m1_x_reg;
    end
  end

  a_input_monotonic :
  assert property (@(posedge clk)
      rst || !u_build.m1_valid_reg || !x_seen || u_build.m1_x_reg >= last_x ||
      u_build.overflow_reg);

`elsif MULTIPLY
  // PRODUCT AGAINST ITS INPUT
  a_product_split :
  assert property (@(posedge clk)
      rst || !u_build.m5_valid_reg || u_build.m5_product_reg == split_product);

`elsif WRITTEN
  // ORDERED PRODUCTS
  // m5_product_reg is cut to a free value. The product lemmas allow any
  // value that keeps the order of the inputs.
  logic              product_seen;
  logic [      23:0] last_product_x;
  logic [      26:0] last_product;

  always_ff @(posedge clk) begin
    if (rst || sweep_start) begin
      product_seen <= 1'b0;
    end else if (u_build.m5_valid_reg) begin
      product_seen   <= 1'b1;
      last_product_x <= m5_x;
      last_product   <= u_build.m5_product_reg;
    end
  end

  always_comb begin
    if (product_seen && u_build.m5_valid_reg && m5_x >= last_product_x) begin
      assume (u_build.m5_product_reg >= last_product);
    end
  end

  // A sum of bins past 2^22 wraps and can only come from corrupt bins, and
  // such a table fails its check.
  a_monotonic_unless_overflow :
  assert property (@(posedge clk)
      rst || !table_write || !write_seen || table_wdata >= last_wdata || u_build.overflow_reg);

  a_passed_table_monotonic :
  assert property (@(posedge clk) rst || !(sweep_end && sweep_ok) || !decreased);

`else
  a_entry_in_period :
  assert property (@(posedge clk) rst || !table_valid || table_wdata <= PERIOD_FINE);

  a_write_in_build :
  assert property (@(posedge clk) rst || !table_valid || sweep_build);

  a_passed_table_whole :
  assert property (@(posedge clk)
      rst || !(sweep_end && sweep_ok) || (!out_of_order && write_count == CODES));

  c_build_passes :
  cover property (@(posedge clk) !rst && sweep_end && sweep_ok);

`endif

endmodule
