// Phase of A against oscillator B, unwrapped across B's 100 ns period.
`include "skd_defines.vh"

module skd_pm_bedge (
    input wire clk,
    input wire rst,
    input wire active,

    // EPOCH EDGE OF OSCILLATOR B
    input wire                     s_bedge_valid,
    input wire [`SKD_COARSE_W-1:0] s_bedge_coarse,
    input wire [  `SKD_FINE_W-1:0] s_bedge_fine,
    input wire [   `SKD_LAT_W-1:0] s_bedge_latency,

    // TIME BASE
    input wire [`SKD_COARSE_W-1:0] coarse_count,
    input wire                     epoch_tick,

    // RESULTS
    output wire        ab_done,
    output wire        ab_first,
    output wire        ab_step,
    output wire [63:0] ab_value,
    output wire        b_old
);

  localparam FINE_W = `SKD_FINE_W;
  localparam LAT_W = `SKD_LAT_W;
  localparam [5:0] B_PERIOD_CYCLES = 6'd48;
  localparam [25:0] B_PERIOD_FINE = 26'd6553600;  // 100 ns
  localparam [25:0] B_HALF_FINE = 26'd3276800;
  localparam [17:0] PERIOD_FINE_FLOOR = 18'd136533;  // 409600/3 rounded down

  // CYCLE RESIDUE MODULO 48
  reg [5:0] residue_reg;

  always @(posedge clk) begin
    if (rst) begin
      residue_reg <= 6'd0;
    end else if (residue_reg == B_PERIOD_CYCLES - 6'd1) begin
      residue_reg <= 6'd0;
    end else begin
      residue_reg <= residue_reg + 6'd1;
    end
  end

  // FIRST EDGE OF THE EPOCH
  reg  bedge_taken_reg;
  wire bedge_take = active & s_bedge_valid & ~bedge_taken_reg;

  always @(posedge clk) begin
    if (rst) begin
      bedge_taken_reg <= 1'b0;
    end else if (active && epoch_tick) begin
      bedge_taken_reg <= 1'b0;
    end else if (bedge_take) begin
      bedge_taken_reg <= 1'b1;
    end
  end

  // STAGE 1: AGE AND RESIDUE
  localparam AGE_LOW_W = 12;
  localparam AGE_HIGH_W = 32 - AGE_LOW_W;

  reg b1_valid_reg;
  reg [AGE_LOW_W-1:0] b1_age_reg;
  reg b1_recent_reg;
  reg [5:0] b1_residue_reg;
  reg [FINE_W-1:0] b1_fine_reg;
  reg [LAT_W-1:0] b1_latency_reg;

  // Only the low 12 bits of the age and whether the rest are zero are used.
  // The high part is zero when coarse - edge has no bits above 12, which is
  // tested without a carry chain: with a carry out of the low bits the high
  // halves are equal, and without one their sum x + ~y is zero, that is
  // x ^ ~y == (x | ~y) << 1.
  wire [AGE_LOW_W:0] age_low = {1'b0, coarse_count[AGE_LOW_W-1:0]} +
      {1'b0, ~s_bedge_coarse[AGE_LOW_W-1:0]} + {{AGE_LOW_W{1'b0}}, 1'b1};
  wire [AGE_HIGH_W-1:0] coarse_high = coarse_count[31:AGE_LOW_W];
  wire [AGE_HIGH_W-1:0] edge_high_inverted = ~s_bedge_coarse[31:AGE_LOW_W];
  wire high_equal = (coarse_high == ~edge_high_inverted);
  wire high_sum_zero = ((coarse_high ^ edge_high_inverted) ==
                        {(coarse_high[AGE_HIGH_W-2:0] | edge_high_inverted[AGE_HIGH_W-2:0]), 1'b0});
  wire age_recent = age_low[AGE_LOW_W] ? high_equal : high_sum_zero;

  always @(posedge clk) begin
    if (rst) begin
      b1_valid_reg <= 1'b0;
    end else begin
      b1_valid_reg <= bedge_take;
    end
    b1_age_reg     <= age_low[AGE_LOW_W-1:0];
    b1_recent_reg  <= age_recent;
    b1_residue_reg <= residue_reg;
    b1_fine_reg    <= s_bedge_fine;
    b1_latency_reg <= s_bedge_latency;
  end

  // STAGE 2: AGE MODULO 48
  // age mod 48 = 16 x ((age >> 4) mod 3) + (age mod 16), and below 4096
  // the bits of age >> 4 weigh 1 and 2 modulo three in turn.
  function [1:0] age_mod3;
    input [4:0] sum;
    begin
      case (sum)
        5'd0, 5'd3, 5'd6, 5'd9, 5'd12: age_mod3 = 2'd0;
        5'd1, 5'd4, 5'd7, 5'd10: age_mod3 = 2'd1;
        default: age_mod3 = 2'd2;
      endcase
    end
  endfunction

  reg [4:0] age_weight;
  integer j;

  always @(*) begin
    age_weight = 5'd0;
    for (j = 4; j < 12; j = j + 2) begin
      age_weight = age_weight + {4'd0, b1_age_reg[j]} + {3'd0, b1_age_reg[j+1], 1'b0};
    end
  end

  reg              b2_valid_reg;
  reg              b2_old_reg;
  reg [       5:0] b2_age_mod_reg;
  reg [       5:0] b2_residue_reg;
  reg [FINE_W-1:0] b2_fine_reg;
  reg [ LAT_W-1:0] b2_latency_reg;

  always @(posedge clk) begin
    if (rst) begin
      b2_valid_reg <= 1'b0;
      b2_old_reg   <= 1'b0;
    end else begin
      b2_valid_reg <= b1_valid_reg & b1_recent_reg;
      b2_old_reg   <= b1_valid_reg & ~b1_recent_reg;
    end
    b2_age_mod_reg <= {age_mod3(age_weight), b1_age_reg[3:0]};
    b2_residue_reg <= b1_residue_reg;
    b2_fine_reg    <= b1_fine_reg;
    b2_latency_reg <= b1_latency_reg;
  end

  assign b_old = b2_old_reg;

  // STAGE 3: RESIDUE OF THE EDGE'S COUNT
  wire [       6:0] residue_diff = {1'b0, b2_residue_reg} - {1'b0, b2_age_mod_reg};
  reg               b3_valid_reg;
  reg  [       5:0] b3_residue_reg;
  reg  [FINE_W-1:0] b3_fine_reg;
  reg  [ LAT_W-1:0] b3_latency_reg;

  always @(posedge clk) begin
    if (rst) begin
      b3_valid_reg <= 1'b0;
    end else begin
      b3_valid_reg <= b2_valid_reg;
    end
    b3_residue_reg <= residue_diff[6] ? residue_diff[5:0] + B_PERIOD_CYCLES : residue_diff[5:0];
    b3_fine_reg    <= b2_fine_reg;
    b3_latency_reg <= b2_latency_reg;
  end

  // STAGE 4: RAW TIME OF THE RESIDUE
  // residue x P rounded = residue x 136533 + round(residue / 3), and
  // round(m / 3) = ((m + 1) x 171) >> 9 for every residue below 48. The
  // fine time and the latency are summed here, so that each later stage
  // has one add.
  wire [   14:0] third_product = ({9'd0, b3_residue_reg} + 15'd1) * 15'd171;
  wire [    8:0] unused_third_bits = third_product[8:0];

  reg            b4_valid_reg;
  reg  [   23:0] b4_whole_reg;
  reg  [    5:0] b4_third_reg;
  reg  [LAT_W:0] b4_back_reg;  // fine plus latency

  always @(posedge clk) begin
    if (rst) begin
      b4_valid_reg <= 1'b0;
    end else begin
      b4_valid_reg <= b3_valid_reg;
    end
    b4_whole_reg <= {18'd0, b3_residue_reg} * {6'd0, PERIOD_FINE_FLOOR};
    b4_third_reg <= third_product[14:9];
    b4_back_reg  <= {{(LAT_W + 1 - FINE_W) {1'b0}}, b3_fine_reg} + {1'b0, b3_latency_reg};
  end

  // STAGES 5 AND 6: RAW PHASE
  reg           b5_valid_reg;
  reg [   23:0] b5_raw_reg;
  reg [LAT_W:0] b5_back_reg;

  always @(posedge clk) begin
    if (rst) begin
      b5_valid_reg <= 1'b0;
    end else begin
      b5_valid_reg <= b4_valid_reg;
    end
    b5_raw_reg  <= b4_whole_reg + {18'd0, b4_third_reg};
    b5_back_reg <= b4_back_reg;
  end

  reg        b6_valid_reg;
  reg [26:0] b6_raw_reg;

  always @(posedge clk) begin
    if (rst) begin
      b6_valid_reg <= 1'b0;
    end else begin
      b6_valid_reg <= b5_valid_reg;
    end
    b6_raw_reg <= {3'd0, b5_raw_reg} - {{(26 - LAT_W) {1'b0}}, b5_back_reg};
  end

  // STAGE 7: WHOLE PERIODS BELOW ZERO
  localparam [26:0] MINUS_ONE = 27'd0 - {1'b0, B_PERIOD_FINE};
  localparam [26:0] MINUS_TWO = 27'd0 - {B_PERIOD_FINE, 1'b0};

  reg        b7_valid_reg;
  reg [25:0] b7_raw_reg;
  reg [ 1:0] b7_wraps_reg;

  always @(posedge clk) begin
    if (rst) begin
      b7_valid_reg <= 1'b0;
    end else begin
      b7_valid_reg <= b6_valid_reg;
    end
    b7_raw_reg <= b6_raw_reg[25:0];
    if (!b6_raw_reg[26]) begin
      b7_wraps_reg <= 2'd0;
    end else if ($signed(b6_raw_reg) >= $signed(MINUS_ONE)) begin
      b7_wraps_reg <= 2'd1;
    end else if ($signed(b6_raw_reg) >= $signed(MINUS_TWO)) begin
      b7_wraps_reg <= 2'd2;
    end else begin
      b7_wraps_reg <= 2'd3;
    end
  end

  // STAGE 8: REDUCE MODULO 100 NS
  reg        b8_valid_reg;
  reg [25:0] b8_phase_reg;

  always @(posedge clk) begin
    if (rst) begin
      b8_valid_reg <= 1'b0;
    end else begin
      b8_valid_reg <= b7_valid_reg;
    end
    b8_phase_reg <= b7_raw_reg + B_PERIOD_FINE * b7_wraps_reg;
  end

  // STAGE 9: CHANGE SINCE THE LAST EDGE
  reg        have_b_reg;
  reg [25:0] last_phase_reg;
  reg        b9_valid_reg;
  reg        b9_first_reg;
  reg [25:0] b9_phase_reg;
  reg [26:0] b9_change_reg;

  always @(posedge clk) begin
    if (rst) begin
      b9_valid_reg <= 1'b0;
    end else begin
      b9_valid_reg <= b8_valid_reg;
    end
    b9_first_reg  <= ~have_b_reg;
    b9_phase_reg  <= b8_phase_reg;
    b9_change_reg <= {1'b0, b8_phase_reg} - {1'b0, last_phase_reg};
  end

  // STAGE 10: WRAPPED CANDIDATES AND THEIR SELECTS
  localparam [26:0] HALF_POS = {1'b0, B_HALF_FINE};
  localparam [26:0] HALF_NEG = 27'd0 - {1'b0, B_HALF_FINE};

  reg        b10_valid_reg;
  reg        b10_first_reg;
  reg [25:0] b10_phase_reg;
  reg [26:0] b10_change_reg;
  reg [26:0] b10_down_reg;
  reg [26:0] b10_up_reg;
  reg        b10_high_reg;
  reg        b10_low_reg;
  reg        b10_step_reg;

  always @(posedge clk) begin
    if (rst) begin
      b10_valid_reg <= 1'b0;
    end else begin
      b10_valid_reg <= b9_valid_reg;
    end
    b10_first_reg  <= b9_first_reg;
    b10_phase_reg  <= b9_phase_reg;
    b10_change_reg <= b9_change_reg;
    b10_down_reg   <= b9_change_reg - {1'b0, B_PERIOD_FINE};
    b10_up_reg     <= b9_change_reg + {1'b0, B_PERIOD_FINE};
    b10_high_reg   <= $signed(b9_change_reg) >= $signed(HALF_POS);
    b10_low_reg    <= $signed(b9_change_reg) < $signed(HALF_NEG);
    b10_step_reg   <= (b9_change_reg == HALF_NEG) | (b9_change_reg == HALF_POS);
  end

  // STAGE 11: UNWRAP
  reg        b11_valid_reg;
  reg        b11_first_reg;
  reg        b11_step_reg;
  reg [25:0] b11_phase_reg;
  reg [26:0] b11_change_reg;

  always @(posedge clk) begin
    if (rst) begin
      b11_valid_reg <= 1'b0;
    end else begin
      b11_valid_reg <= b10_valid_reg;
    end
    b11_first_reg <= b10_first_reg;
    b11_phase_reg <= b10_phase_reg;
    b11_step_reg  <= b10_step_reg;
    if (b10_high_reg) begin
      b11_change_reg <= b10_down_reg;
    end else if (b10_low_reg) begin
      b11_change_reg <= b10_up_reg;
    end else begin
      b11_change_reg <= b10_change_reg;
    end
  end

  // STAGES 12 AND 13: ACCUMULATE
  wire [63:0] ab_sum;
  reg  [63:0] ab_reg;

  skd_gref_add u_ab (
      .clk(clk),
      .a  (ab_reg),
      .b  ({{37{b11_change_reg[26]}}, b11_change_reg}),
      .sub(1'b0),
      .sum(ab_sum)
  );

  reg [ 1:0] b12_valid_reg;
  reg [ 1:0] b12_first_reg;
  reg [ 1:0] b12_step_reg;
  reg [25:0] b12_phase_reg [0:1];

  always @(posedge clk) begin
    if (rst) begin
      b12_valid_reg <= 2'b00;
    end else begin
      b12_valid_reg <= {b12_valid_reg[0], b11_valid_reg};
    end
    b12_first_reg    <= {b12_first_reg[0], b11_first_reg};
    b12_step_reg     <= {b12_step_reg[0], b11_step_reg};
    b12_phase_reg[0] <= b11_phase_reg;
    b12_phase_reg[1] <= b12_phase_reg[0];
  end

  assign ab_done  = b12_valid_reg[1];
  assign ab_first = b12_first_reg[1];
  assign ab_step  = b12_step_reg[1] & ~ab_first;

  always @(posedge clk) begin
    if (rst) begin
      have_b_reg     <= 1'b0;
      last_phase_reg <= 26'd0;
      ab_reg         <= 64'd0;
    end else if (ab_done) begin
      have_b_reg     <= 1'b1;
      last_phase_reg <= b12_phase_reg[1];
      if (ab_first) begin
        ab_reg <= {38'd0, b12_phase_reg[1]};
      end else if (!ab_step) begin
        ab_reg <= ab_sum;
      end
    end
  end

  assign ab_value = ab_reg;

endmodule
