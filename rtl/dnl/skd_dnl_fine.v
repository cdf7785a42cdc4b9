// Table lookup and fine-time subtraction on the record path.
`include "skd_defines.vh"

module skd_dnl_fine #(
    parameter N_CH         = 18,
    parameter CODE_W       = `SKD_CODE_W,
    parameter TABLE_ADDR_W = $clog2(N_CH) + CODE_W
) (
    input wire clk,
    input wire rst,
    input wire run,

    // STAMPED RECORDS
    input wire                     s_stamp_valid,
    input wire [    `SKD_CH_W-1:0] s_stamp_channel,
    input wire [       CODE_W-1:0] s_stamp_code,
    input wire                     s_stamp_cal,
    input wire [`SKD_COARSE_W-1:0] s_stamp_coarse,
    input wire [  `SKD_TIME_W-1:0] s_stamp_time,

    // TABLE STATE
    input wire [N_CH-1:0] bank,
    input wire [N_CH-1:0] uncal,

    // LOOKUP PORT
    output wire                    lookup_valid,
    output wire                    lookup_bank,
    output wire [TABLE_ADDR_W-1:0] lookup_addr,
    input  wire [ `SKD_FINE_W-1:0] lookup_rdata0,
    input  wire [ `SKD_FINE_W-1:0] lookup_rdata1,

    // FINE RECORDS
    output wire                     m_fine_valid,
    output wire [    `SKD_CH_W-1:0] m_fine_channel,
    output wire [       CODE_W-1:0] m_fine_code,
    output wire                     m_fine_cal,
    output wire [`SKD_COARSE_W-1:0] m_fine_coarse,
    output wire [  `SKD_TIME_W-1:0] m_fine_time,
    output wire [  `SKD_FINE_W-1:0] m_fine_fine,
    output wire                     m_fine_uncal
);

  localparam CH_W = `SKD_CH_W;
  localparam CH_ADDR_W = TABLE_ADDR_W - CODE_W;
  localparam FINE_W = `SKD_FINE_W;
  localparam FRAC_W = `SKD_FRAC_W;
  localparam NS_W = `SKD_NS_W;
  localparam SEC_W = `SKD_SEC_W;
  localparam SEC_LO_W = 32;
  localparam SEC_HI_W = SEC_W - SEC_LO_W;
  localparam FINE_HI_W = FINE_W - FRAC_W;
  localparam LINEAR_W = CODE_W + FINE_W;
  localparam [LINEAR_W-1:0] PERIOD_FINE = {{CODE_W{1'b0}}, `SKD_PERIOD_FINE};
  localparam [NS_W-1:0] NS_PER_SEC = `SKD_NS_PER_SEC;

  // RECORD FIELDS CARRIED ALONG
  localparam REC_W = CH_W + CODE_W + 1 + `SKD_COARSE_W;

  wire [REC_W-1:0] stamp_fields = {s_stamp_channel, s_stamp_code, s_stamp_cal, s_stamp_coarse};

  // STAGE 1: INPUT REGISTER AND BANK SAMPLE
  reg s1_valid_reg;
  reg [REC_W-1:0] s1_fields_reg;
  reg [`SKD_TIME_W-1:0] s1_time_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s_stamp_valid & run;
    end
    s1_fields_reg <= stamp_fields;
    s1_time_reg   <= s_stamp_time;
  end

  wire [CH_W-1:0] s1_channel = s1_fields_reg[REC_W-1-:CH_W];
  wire [CODE_W-1:0] s1_code = s1_fields_reg[REC_W-CH_W-1-:CODE_W];
  wire s1_in_range = ({{(32 - CH_W) {1'b0}}, s1_channel} < N_CH);

  // Channel selects compare the index with every channel, so an index past
  // the last channel reads zero instead of a bit beyond the vector.
  function channel_bit;
    input [N_CH-1:0] vector;
    input [CH_ADDR_W-1:0] index;
    integer channel;
    begin
      channel_bit = 1'b0;
      for (channel = 0; channel < N_CH; channel = channel + 1) begin
        if ({{(32 - CH_ADDR_W) {1'b0}}, index} == channel) channel_bit = vector[channel];
      end
    end
  endfunction

  // The bank and the UNCAL flag are sampled here once for the record, so a
  // swap in any other cycle cannot give the record parts of two tables.
  wire s1_bank = s1_in_range & channel_bit(bank, s1_channel[CH_ADDR_W-1:0]);
  wire s1_uncal = ~s1_in_range | channel_bit(uncal, s1_channel[CH_ADDR_W-1:0]);
  wire [LINEAR_W-1:0] s1_linear_product = s1_code * PERIOD_FINE;

  wire [CODE_W-1:0] unused_linear_bits = s1_linear_product[CODE_W-1:0];

  assign lookup_valid = s1_valid_reg & ~s1_uncal;
  assign lookup_bank  = s1_bank;
  assign lookup_addr  = {s1_channel[CH_ADDR_W-1:0], s1_code};

  // STAGE 2: TABLE OR LINEAR VALUE
  reg                   s2_valid_reg;
  reg [      REC_W-1:0] s2_fields_reg;
  reg [`SKD_TIME_W-1:0] s2_time_reg;
  reg                   s2_bank_reg;
  reg                   s2_uncal_reg;
  reg [     FINE_W-1:0] s2_linear_reg;

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
    s2_fields_reg <= s1_fields_reg;
    s2_time_reg   <= s1_time_reg;
    s2_bank_reg   <= s1_bank;
    s2_uncal_reg  <= s1_uncal;
    s2_linear_reg <= s1_linear_product[LINEAR_W-1:CODE_W];
  end

  wire [     FINE_W-1:0] s2_table = s2_bank_reg ? lookup_rdata1 : lookup_rdata0;
  wire [     FINE_W-1:0] s2_fine = s2_uncal_reg ? s2_linear_reg : s2_table;

  // STAGE 3: FINE VALUE REGISTERED
  reg                    s3_valid_reg;
  reg  [      REC_W-1:0] s3_fields_reg;
  reg  [`SKD_TIME_W-1:0] s3_time_reg;
  reg                    s3_uncal_reg;
  reg  [     FINE_W-1:0] s3_fine_reg;

  always @(posedge clk) begin
    if (rst) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
    s3_fields_reg <= s2_fields_reg;
    s3_time_reg   <= s2_time_reg;
    s3_uncal_reg  <= s2_uncal_reg;
    s3_fine_reg   <= s2_fine;
  end

  // STAGE 4: FRACTION BORROW AND SECONDS LOW DECREMENT
  wire [SEC_W-1:0] s3_sec = s3_time_reg[`SKD_TIME_SEC_LSB+:SEC_W];
  wire [FRAC_W:0] s3_frac_diff = {1'b0, s3_time_reg[`SKD_TIME_FRAC_LSB+:FRAC_W]} -
      {1'b0, s3_fine_reg[FRAC_W-1:0]};
  wire [SEC_LO_W:0] s3_sec_lo_dec = {1'b0, s3_sec[SEC_LO_W-1:0]} - 1'b1;

  reg s4_valid_reg;
  reg [REC_W-1:0] s4_fields_reg;
  reg s4_uncal_reg;
  reg [FINE_W-1:0] s4_fine_reg;
  reg [FRAC_W-1:0] s4_frac_reg;
  reg s4_frac_borrow_reg;
  reg [NS_W-1:0] s4_ns_reg;
  reg [SEC_W-1:0] s4_sec_reg;
  reg [SEC_LO_W-1:0] s4_sec_lo_dec_reg;
  reg s4_sec_lo_borrow_reg;

  always @(posedge clk) begin
    if (rst) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
    s4_fields_reg        <= s3_fields_reg;
    s4_uncal_reg         <= s3_uncal_reg;
    s4_fine_reg          <= s3_fine_reg;
    s4_frac_reg          <= s3_frac_diff[FRAC_W-1:0];
    s4_frac_borrow_reg   <= s3_frac_diff[FRAC_W];
    s4_ns_reg            <= s3_time_reg[`SKD_TIME_NS_LSB+:NS_W];
    s4_sec_reg           <= s3_sec;
    s4_sec_lo_dec_reg    <= s3_sec_lo_dec[SEC_LO_W-1:0];
    s4_sec_lo_borrow_reg <= s3_sec_lo_dec[SEC_LO_W];
  end

  // STAGE 5: NANOSECOND BORROW AND SECONDS HIGH DECREMENT
  wire [NS_W:0] s4_ns_diff = {1'b0, s4_ns_reg} -
      {{(NS_W + 1 - FINE_HI_W) {1'b0}}, s4_fine_reg[FINE_W-1:FRAC_W]} -
      {{NS_W{1'b0}}, s4_frac_borrow_reg};
  wire [SEC_HI_W-1:0] s4_sec_hi_dec = s4_sec_reg[SEC_W-1:SEC_LO_W] -
      {{(SEC_HI_W - 1) {1'b0}}, s4_sec_lo_borrow_reg};

  reg s5_valid_reg;
  reg [REC_W-1:0] s5_fields_reg;
  reg s5_uncal_reg;
  reg [FINE_W-1:0] s5_fine_reg;
  reg [FRAC_W-1:0] s5_frac_reg;
  reg [NS_W:0] s5_ns_diff_reg;
  reg [SEC_W-1:0] s5_sec_reg;
  reg [SEC_W-1:0] s5_sec_dec_reg;

  always @(posedge clk) begin
    if (rst) begin
      s5_valid_reg <= 1'b0;
    end else begin
      s5_valid_reg <= s4_valid_reg;
    end
    s5_fields_reg  <= s4_fields_reg;
    s5_uncal_reg   <= s4_uncal_reg;
    s5_fine_reg    <= s4_fine_reg;
    s5_frac_reg    <= s4_frac_reg;
    s5_ns_diff_reg <= s4_ns_diff;
    s5_sec_reg     <= s4_sec_reg;
    s5_sec_dec_reg <= {s4_sec_hi_dec, s4_sec_lo_dec_reg};
  end

  // STAGE 6: SECOND WRAP AND OUTPUT REGISTER
  wire s5_wrap = s5_ns_diff_reg[NS_W];
  wire [NS_W-1:0] s5_ns = s5_wrap ? s5_ns_diff_reg[NS_W-1:0] + NS_PER_SEC :
      s5_ns_diff_reg[NS_W-1:0];
  wire [SEC_W-1:0] s5_sec = s5_wrap ? s5_sec_dec_reg : s5_sec_reg;

  reg out_valid_reg;
  reg [REC_W-1:0] out_fields_reg;
  reg out_uncal_reg;
  reg [FINE_W-1:0] out_fine_reg;
  reg [`SKD_TIME_W-1:0] out_time_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= s5_valid_reg;
    end
    out_fields_reg <= s5_fields_reg;
    out_uncal_reg  <= s5_uncal_reg;
    out_fine_reg   <= s5_fine_reg;
    out_time_reg   <= {s5_sec, s5_ns, s5_frac_reg};
  end

  assign m_fine_valid   = out_valid_reg & ~rst;
  assign m_fine_channel = out_fields_reg[REC_W-1-:CH_W];
  assign m_fine_code    = out_fields_reg[REC_W-CH_W-1-:CODE_W];
  assign m_fine_cal     = out_fields_reg[`SKD_COARSE_W];
  assign m_fine_coarse  = out_fields_reg[`SKD_COARSE_W-1:0];
  assign m_fine_time    = out_time_reg;
  assign m_fine_fine    = out_fine_reg;
  assign m_fine_uncal   = out_uncal_reg;

endmodule
