// Latency subtraction, loopback gate tag and largest announced latency.
`include "skd_defines.vh"

module skd_lbk_corr #(
    parameter N_CH = 18
) (
    input wire clk,
    input wire rst,
    input wire accept,

    // FINE-TIMED RECORDS
    input wire                     s_fine_valid,
    input wire [    `SKD_CH_W-1:0] s_fine_channel,
    input wire [  `SKD_CODE_W-1:0] s_fine_code,
    input wire                     s_fine_cal,
    input wire [`SKD_COARSE_W-1:0] s_fine_coarse,
    input wire [  `SKD_TIME_W-1:0] s_fine_time,
    input wire [  `SKD_FINE_W-1:0] s_fine_fine,
    input wire                     s_fine_uncal,

    // CORRECTED RECORDS
    output reg                     m_corr_valid,
    output reg [    `SKD_CH_W-1:0] m_corr_channel,
    output reg [  `SKD_CODE_W-1:0] m_corr_code,
    output reg                     m_corr_cal,
    output reg [`SKD_COARSE_W-1:0] m_corr_coarse,
    output reg [  `SKD_TIME_W-1:0] m_corr_time,
    output reg [  `SKD_FINE_W-1:0] m_corr_fine,
    output reg [   `SKD_LAT_W-1:0] m_corr_latency,
    output reg                     m_corr_uncal,
    output reg                     m_corr_gate,
    output reg                     m_corr_lat_range,

    // LATENCY TABLE AND ITS WRITES
    input  wire [N_CH*`SKD_LAT_W-1:0] lat_use_flat,
    input  wire [           N_CH-1:0] lat_range_flat,
    input  wire [N_CH*`SKD_LAT_W-1:0] lat_announce_flat,
    input  wire                       lat_write,
    input  wire [     `SKD_LAT_W-1:0] lat_write_value,
    output reg  [     `SKD_LAT_W-1:0] lat_max,

    // OPEN GATE
    input wire                   gate_valid,
    input wire [  `SKD_CH_W-1:0] gate_channel,
    input wire [`SKD_TIME_W-1:0] gate_low,
    input wire [`SKD_TIME_W-1:0] gate_high
);

  localparam TIME_W = `SKD_TIME_W;
  localparam CH_W = `SKD_CH_W;
  localparam LAT_W = `SKD_LAT_W;
  localparam NS_W = `SKD_NS_W;
  localparam SEC_W = `SKD_SEC_W;
  localparam FRAC_W = `SKD_FRAC_W;
  localparam FRAC_LSB = `SKD_TIME_FRAC_LSB;
  localparam NS_LSB = `SKD_TIME_NS_LSB;
  localparam SEC_LSB = `SKD_TIME_SEC_LSB;
  localparam LAT_NS_W = LAT_W - FRAC_W;
  localparam SEC_LOW_W = 32;
  localparam [NS_W:0] NS_PER_SEC = {1'b0, `SKD_NS_PER_SEC};
  localparam SEG_W = 32;
  localparam TREE_LEAVES = 32;
  localparam TREE_LEVELS = 5;
  localparam TREE_NODES = TREE_LEAVES - 1;
  localparam BUMP_HOLD = 5'd16;  // cycles a written latency is held in lat_max
  localparam STAGES = 6;

  // RECORD FIELDS CARRIED ALONG THE PIPELINE
  localparam CARRY_W = `SKD_CH_W + `SKD_CODE_W + 1 + `SKD_COARSE_W + `SKD_FINE_W + 1;

  reg  [ STAGES-1:0] valid_reg;
  reg  [CARRY_W-1:0] carry_reg [0:STAGES-2];
  wire [CARRY_W-1:0] carry_in;

  assign carry_in = {
    s_fine_channel, s_fine_code, s_fine_cal, s_fine_coarse, s_fine_fine, s_fine_uncal
  };

  // STAGE 1: LATENCY LOOKUP
  reg     [TIME_W-1:0] time1_reg;
  reg     [ LAT_W-1:0] lat1_reg;
  reg                  range1_reg;
  reg     [ LAT_W-1:0] lat_lookup;
  reg                  range_lookup;
  integer              lookup;

  // An AND-OR select, so that a channel number of N_CH or more reads zero.
  always @* begin
    lat_lookup   = {LAT_W{1'b0}};
    range_lookup = 1'b0;
    for (lookup = 0; lookup < N_CH; lookup = lookup + 1) begin
      lat_lookup = lat_lookup |
          (lat_use_flat[lookup*LAT_W+:LAT_W] & {LAT_W{s_fine_channel == lookup[CH_W-1:0]}});
      range_lookup = range_lookup | (lat_range_flat[lookup] && s_fine_channel == lookup[CH_W-1:0]);
    end
  end

  always @(posedge clk) begin
    time1_reg  <= s_fine_time;
    lat1_reg   <= lat_lookup;
    range1_reg <= range_lookup;
  end

  // STAGE 2: FRACTION AND SECONDS DECREMENT
  reg  [    FRAC_W:0] frac2_reg;
  reg  [    NS_W-1:0] ns2_reg;
  reg  [   SEC_W-1:0] sec2_reg;
  reg  [ SEC_LOW_W:0] sec_low_dec2_reg;
  reg  [LAT_NS_W-1:0] lat_ns2_reg;
  reg  [   LAT_W-1:0] lat2_reg;
  reg                 range2_reg;
  wire [  FRAC_W-1:0] frac1;
  wire [    NS_W-1:0] ns1;
  wire [   SEC_W-1:0] sec1;

  assign frac1 = time1_reg[FRAC_LSB+:FRAC_W];
  assign ns1   = time1_reg[NS_LSB+:NS_W];
  assign sec1  = time1_reg[SEC_LSB+:SEC_W];

  always @(posedge clk) begin
    frac2_reg        <= {1'b0, frac1} - {1'b0, lat1_reg[FRAC_W-1:0]};
    sec_low_dec2_reg <= {1'b0, sec1[SEC_LOW_W-1:0]} - 1'b1;
    ns2_reg          <= ns1;
    sec2_reg         <= sec1;
    lat_ns2_reg      <= lat1_reg[LAT_W-1:FRAC_W];
    lat2_reg         <= lat1_reg;
    range2_reg       <= range1_reg;
  end

  // STAGE 3: NANOSECONDS
  reg [FRAC_W-1:0] frac3_reg;
  reg [    NS_W:0] ns3_reg;
  reg [ SEC_W-1:0] sec3_reg;
  reg [ SEC_W-1:0] sec_dec3_reg;
  reg [ LAT_W-1:0] lat3_reg;
  reg              range3_reg;

  always @(posedge clk) begin
    frac3_reg <= frac2_reg[FRAC_W-1:0];
    ns3_reg <= {1'b0, ns2_reg} - {{(NS_W + 1 - LAT_NS_W) {1'b0}}, lat_ns2_reg} - frac2_reg[FRAC_W];
    sec3_reg <= sec2_reg;
    sec_dec3_reg <= {
      sec2_reg[SEC_W-1:SEC_LOW_W] - sec_low_dec2_reg[SEC_LOW_W], sec_low_dec2_reg[SEC_LOW_W-1:0]
    };
    lat3_reg <= lat2_reg;
    range3_reg <= range2_reg;
  end

  // STAGE 4: BORROW THROUGH THE SECOND
  reg  [TIME_W-1:0] time4_reg;
  reg  [ LAT_W-1:0] lat4_reg;
  reg               range4_reg;
  wire              ns_negative;
  wire [  NS_W-1:0] ns_wrapped;

  assign ns_negative = ns3_reg[NS_W];
  assign ns_wrapped  = ns3_reg[NS_W-1:0] + NS_PER_SEC[NS_W-1:0];

  always @(posedge clk) begin
    if (ns_negative) begin
      time4_reg <= {sec_dec3_reg, ns_wrapped, frac3_reg};
    end else begin
      time4_reg <= {sec3_reg, ns3_reg[NS_W-1:0], frac3_reg};
    end
    lat4_reg   <= lat3_reg;
    range4_reg <= range3_reg;
  end

  // STAGE 5: GATE COMPARE BY SEGMENT
  // The seconds wrap modulo 2^48, so their top two bits are taken relative
  // to the quadrant of gate_low, which puts gate_low in quadrant 2. Times
  // within 2^46 s of the gate then keep their order across the wrap.
  localparam QUAD_W = 2;
  localparam [QUAD_W-1:0] QUAD_LOW = 2'd2;

  reg  [   TIME_W-1:0] time5_reg;
  reg  [    LAT_W-1:0] lat5_reg;
  reg                  range5_reg;
  reg                  gate_candidate5_reg;
  reg  [          2:0] below_low5_reg;
  reg  [          2:1] equal_low5_reg;
  reg  [          2:0] above_high5_reg;
  reg  [          2:1] equal_high5_reg;
  wire [`SKD_CH_W-1:0] channel4;
  wire                 cal4;
  wire [   QUAD_W-1:0] low_quadrant;
  wire [   TIME_W-1:0] time_key;
  wire [   TIME_W-1:0] low_key;
  wire [   TIME_W-1:0] high_key;

  assign channel4 = carry_reg[3][CARRY_W-1-:`SKD_CH_W];
  assign cal4 = carry_reg[3][CARRY_W-`SKD_CH_W-`SKD_CODE_W-1];

  assign low_quadrant = gate_low[TIME_W-1-:QUAD_W];
  assign time_key = {
    time4_reg[TIME_W-1-:QUAD_W] - low_quadrant + QUAD_LOW, time4_reg[TIME_W-QUAD_W-1:0]
  };
  assign low_key = {QUAD_LOW, gate_low[TIME_W-QUAD_W-1:0]};
  assign high_key = {
    gate_high[TIME_W-1-:QUAD_W] - low_quadrant + QUAD_LOW, gate_high[TIME_W-QUAD_W-1:0]
  };

  always @(posedge clk) begin
    time5_reg           <= time4_reg;
    lat5_reg            <= lat4_reg;
    range5_reg          <= range4_reg;
    gate_candidate5_reg <= gate_valid && channel4 == gate_channel && !cal4;
    below_low5_reg[0]   <= time_key[SEG_W-1:0] < low_key[SEG_W-1:0];
    below_low5_reg[1]   <= time_key[2*SEG_W-1:SEG_W] < low_key[2*SEG_W-1:SEG_W];
    below_low5_reg[2]   <= time_key[TIME_W-1:2*SEG_W] < low_key[TIME_W-1:2*SEG_W];
    equal_low5_reg[1]   <= time_key[2*SEG_W-1:SEG_W] == low_key[2*SEG_W-1:SEG_W];
    equal_low5_reg[2]   <= time_key[TIME_W-1:2*SEG_W] == low_key[TIME_W-1:2*SEG_W];
    above_high5_reg[0]  <= time_key[SEG_W-1:0] > high_key[SEG_W-1:0];
    above_high5_reg[1]  <= time_key[2*SEG_W-1:SEG_W] > high_key[2*SEG_W-1:SEG_W];
    above_high5_reg[2]  <= time_key[TIME_W-1:2*SEG_W] > high_key[TIME_W-1:2*SEG_W];
    equal_high5_reg[1]  <= time_key[2*SEG_W-1:SEG_W] == high_key[2*SEG_W-1:SEG_W];
    equal_high5_reg[2]  <= time_key[TIME_W-1:2*SEG_W] == high_key[TIME_W-1:2*SEG_W];
  end

  // STAGE 6: GATE DECISION AND OUTPUT
  wire below_low;
  wire above_high;

  assign below_low = below_low5_reg[2] ||
      (equal_low5_reg[2] && below_low5_reg[1]) ||
      (equal_low5_reg[2] && equal_low5_reg[1] && below_low5_reg[0]);
  assign above_high = above_high5_reg[2] ||
      (equal_high5_reg[2] && above_high5_reg[1]) ||
      (equal_high5_reg[2] && equal_high5_reg[1] && above_high5_reg[0]);

  always @(posedge clk) begin
    {m_corr_channel, m_corr_code, m_corr_cal, m_corr_coarse, m_corr_fine, m_corr_uncal} <= carry_reg[STAGES-2];
    m_corr_time <= time5_reg;
    m_corr_latency <= lat5_reg;
    m_corr_lat_range <= range5_reg;
    m_corr_gate <= valid_reg[STAGES-2] && gate_candidate5_reg && !below_low && !above_high;
  end

  // VALID AND CARRIED FIELDS
  integer stage;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg    <= {STAGES{1'b0}};
      m_corr_valid <= 1'b0;
    end else begin
      valid_reg    <= {valid_reg[STAGES-2:0], s_fine_valid && accept};
      m_corr_valid <= valid_reg[STAGES-2];
    end
  end

  always @(posedge clk) begin
    carry_reg[0] <= carry_in;
    for (stage = 1; stage < STAGES - 1; stage = stage + 1) begin
      carry_reg[stage] <= carry_reg[stage-1];
    end
  end

  // LARGEST ANNOUNCED LATENCY
  // A pipelined maximum tree over the announced latencies lags them by its
  // depth, so a latency put in use at once is also held in a bump register,
  // which keeps lat_max from ever falling below a latency that records may
  // still carry.
  wire [LAT_W-1:0] leaf           [0:TREE_LEAVES-1];
  reg  [LAT_W-1:0] node_reg       [ 0:TREE_NODES-1];
  reg  [LAT_W-1:0] bump_reg;
  reg  [      4:0] bump_count_reg;
  wire [LAT_W-1:0] bump_held;
  wire [LAT_W-1:0] bump_next;

  genvar leaf_index;
  genvar level;
  genvar node;

  generate
    for (leaf_index = 0; leaf_index < TREE_LEAVES; leaf_index = leaf_index + 1) begin : g_leaf
      if (leaf_index < N_CH) begin : g_used
        assign leaf[leaf_index] = lat_announce_flat[leaf_index*LAT_W+:LAT_W];
      end else begin : g_unused
        assign leaf[leaf_index] = {LAT_W{1'b0}};
      end
    end

    for (level = 1; level <= TREE_LEVELS; level = level + 1) begin : g_level
      for (node = 0; node < (TREE_LEAVES >> level); node = node + 1) begin : g_node
        localparam BASE = TREE_LEAVES - (TREE_LEAVES >> (level - 1));
        localparam CHILD_BASE = (level == 1) ? 0 : TREE_LEAVES - (TREE_LEAVES >> (level - 2));
        wire [LAT_W-1:0] left;
        wire [LAT_W-1:0] right;
        if (level == 1) begin : g_from_leaves
          assign left  = leaf[2*node];
          assign right = leaf[2*node+1];
        end else begin : g_from_nodes
          assign left  = node_reg[CHILD_BASE+2*node];
          assign right = node_reg[CHILD_BASE+2*node+1];
        end
        always @(posedge clk) begin
          if (rst) begin
            node_reg[BASE+node] <= {LAT_W{1'b0}};
          end else begin
            node_reg[BASE+node] <= (left > right) ? left : right;
          end
        end
      end
    end
  endgenerate

  assign bump_held = (bump_count_reg != 5'd0) ? bump_reg : {LAT_W{1'b0}};
  assign bump_next = (lat_write && lat_write_value > bump_held) ? lat_write_value : bump_held;

  always @(posedge clk) begin
    if (rst) begin
      bump_reg       <= {LAT_W{1'b0}};
      bump_count_reg <= 5'd0;
      lat_max        <= {LAT_W{1'b0}};
    end else begin
      bump_reg <= bump_next;
      if (lat_write) begin
        bump_count_reg <= BUMP_HOLD;
      end else if (bump_count_reg != 5'd0) begin
        bump_count_reg <= bump_count_reg - 5'd1;
      end
      lat_max <= (node_reg[TREE_NODES-1] > bump_reg) ? node_reg[TREE_NODES-1] : bump_reg;
    end
  end

endmodule
