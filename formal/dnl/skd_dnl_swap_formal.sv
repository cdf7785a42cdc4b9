// Table-swap atomicity of the fine-time path at 2 channels and 4 codes.
module skd_dnl_swap_formal (
    input logic        clk,
    input logic        rst,
    input logic        stamp_valid,
    input logic [ 4:0] stamp_channel,
    input logic [ 1:0] stamp_code,
    input logic [93:0] stamp_time,
    input logic [ 1:0] bank,
    input logic [ 1:0] uncal,
    input logic        host_valid,
    input logic        host_bank,
    input logic        host_write,
    input logic [ 2:0] host_addr,
    input logic [17:0] host_wdata,
    input logic        build_valid,
    input logic        build_bank,
    input logic [ 2:0] build_addr,
    input logic [17:0] build_wdata
);

  localparam int N_CH = 2;
  localparam int CODE_W = 2;
  localparam int ADDR_W = 3;
  localparam int LATENCY = 6;

  logic              lookup_valid;
  logic              lookup_bank;
  logic [ADDR_W-1:0] lookup_addr;
  logic [      17:0] rdata0;
  logic [      17:0] rdata1;
  logic              host_grant;
  logic              build_grant;
  logic              fine_valid;
  logic [       4:0] fine_channel;
  logic [CODE_W-1:0] fine_code;
  logic              fine_cal;
  logic [      31:0] fine_coarse;
  logic [      93:0] fine_time;
  logic [      17:0] fine_fine;
  logic              fine_uncal;

  skd_dnl_fine #(
      .N_CH        (N_CH),
      .CODE_W      (CODE_W),
      .TABLE_ADDR_W(ADDR_W)
  ) u_fine (
      .clk            (clk),
      .rst            (rst),
      .run            (1'b1),
      .s_stamp_valid  (stamp_valid),
      .s_stamp_channel(stamp_channel),
      .s_stamp_code   (stamp_code),
      .s_stamp_cal    (1'b0),
      .s_stamp_coarse (32'd0),
      .s_stamp_time   (stamp_time),
      .bank           (bank),
      .uncal          (uncal),
      .lookup_valid   (lookup_valid),
      .lookup_bank    (lookup_bank),
      .lookup_addr    (lookup_addr),
      .lookup_rdata0  (rdata0),
      .lookup_rdata1  (rdata1),
      .m_fine_valid   (fine_valid),
      .m_fine_channel (fine_channel),
      .m_fine_code    (fine_code),
      .m_fine_cal     (fine_cal),
      .m_fine_coarse  (fine_coarse),
      .m_fine_time    (fine_time),
      .m_fine_fine    (fine_fine),
      .m_fine_uncal   (fine_uncal)
  );

  skd_dnl_table #(
      .N_CH        (N_CH),
      .CODE_W      (CODE_W),
      .TABLE_ADDR_W(ADDR_W)
  ) u_table (
      .clk         (clk),
      .rst         (rst),
      .lookup_valid(lookup_valid),
      .lookup_bank (lookup_bank),
      .lookup_addr (lookup_addr),
      .rdata0      (rdata0),
      .rdata1      (rdata1),
      .host_valid  (host_valid),
      .host_bank   (host_bank),
      .host_write  (host_write),
      .host_addr   (host_addr),
      .host_wdata  (host_wdata),
      .host_grant  (host_grant),
      .build_valid (build_valid),
      .build_bank  (build_bank),
      .build_addr  (build_addr),
      .build_wdata (build_wdata),
      .build_grant (build_grant)
  );

  // SHADOW BANKS
  // Entries count only once written after reset, because the RAMs start
  // from any value.
  logic [1:0][7:0][17:0] shadow;
  logic [1:0][7:0]       written;
  logic                  init_done;

  always_ff @(posedge clk) begin
    if (rst) begin
      written[0] <= '0;
      written[1] <= '0;
    end else begin
      if (host_grant && host_write) begin
        shadow[host_bank][host_addr]  <= host_wdata;
        written[host_bank][host_addr] <= 1'b1;
      end
      if (build_grant) begin
        shadow[build_bank][build_addr]  <= build_wdata;
        written[build_bank][build_addr] <= 1'b1;
      end
    end
  end

  // EXPECTED FINE VALUE PER RECORD
  // The entry in force for the record's bank in its lookup cycle, carried
  // along the pipeline with a flag for entries that are known.
  logic [LATENCY-1:0][17:0] expect_fine;
  logic [LATENCY-1:0]       expect_known;
  logic [LATENCY-1:0]       expect_valid;

  wire                      lookup_known = written[lookup_bank][lookup_addr];

  always_ff @(posedge clk) begin
    if (rst) begin
      expect_valid <= '0;
    end else begin
      expect_valid[1] <= lookup_valid;
      for (int i = 2; i < LATENCY; i++) begin
        expect_valid[i] <= expect_valid[i-1];
      end
    end
    expect_fine[1]  <= shadow[lookup_bank][lookup_addr];
    expect_known[1] <= lookup_known;
    for (int i = 2; i < LATENCY; i++) begin
      expect_fine[i]  <= expect_fine[i-1];
      expect_known[i] <= expect_known[i-1];
    end
  end

  initial init_done = 1'b0;

  always_ff @(posedge clk) begin
    init_done <= 1'b1;
  end

  // ASSUMPTIONS
  always_comb begin
    if (!init_done) assume (rst);
    assume (stamp_channel < N_CH);
    // The time arithmetic plays no part in the bank choice and only slows
    // the solver, so it is held at zero.
    assume (stamp_time == '0);
  end

  // PROPERTIES
  // A table record carries the entry of one bank, the one sampled for it.
  wire record_from_table = fine_valid && !fine_uncal;

  a_one_lookup_per_record :
  assert property (@(posedge clk) rst || !record_from_table || expect_valid[LATENCY-1]);

  a_entry_from_sampled_bank :
  assert property (@(posedge clk)
      rst || !record_from_table || !expect_known[LATENCY-1] ||
      fine_fine == expect_fine[LATENCY-1]);

  a_uncal_has_no_lookup :
  assert property (@(posedge clk) rst || !fine_valid || !fine_uncal || !expect_valid[LATENCY-1]);

endmodule
