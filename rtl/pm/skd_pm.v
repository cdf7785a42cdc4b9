// Phase measurement of A, B and the output time against GNSS.
`include "skd_defines.vh"

module skd_pm (
    input wire clk,
    input wire rst,

    // ACCEPTED REFERENCE PULSE
    input wire                     s_ref_valid,
    input wire [`SKD_COARSE_W-1:0] s_ref_coarse,
    input wire [`SKD_OFFSET_W-1:0] s_ref_offset,
    input wire [  `SKD_TIME_W-1:0] s_ref_time,

    // EPOCH EDGE OF OSCILLATOR B
    input wire                     s_bedge_valid,
    input wire [`SKD_COARSE_W-1:0] s_bedge_coarse,
    input wire [  `SKD_FINE_W-1:0] s_bedge_fine,
    input wire [   `SKD_LAT_W-1:0] s_bedge_latency,

    // TIME BASE
    input wire [`SKD_COARSE_W-1:0] coarse_count,
    input wire                     epoch_tick,
    input wire [  `SKD_TIME_W-1:0] grid_time,
    input wire [             19:0] interval_us,
    input wire                     program_start,

    // HOST REGISTERS
    input  wire                       s_reg_req,
    input  wire                       s_reg_write,
    input  wire [`SKD_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`SKD_REG_DATA_W-1:0] s_reg_wdata,
    output reg                        s_reg_ack,
    output reg  [`SKD_REG_DATA_W-1:0] s_reg_rdata,
    output reg                        s_reg_err,

    // MICROPROGRAM LOAD/STORE
    input  wire                      s_ls_rd,
    input  wire                      s_ls_wr,
    input  wire [`SKD_LS_ADDR_W-1:0] s_ls_addr,
    input  wire [`SKD_LS_DATA_W-1:0] s_ls_wdata,
    output reg  [`SKD_LS_DATA_W-1:0] s_ls_rdata
);

  localparam [5:0] B_PERIOD_CYCLES = 6'd48;
  localparam [25:0] B_PERIOD_FINE = 26'd6553600;  // 100 ns
  localparam [25:0] B_HALF_FINE = 26'd3276800;
  localparam [17:0] PERIOD_FINE_FLOOR = 18'd136533;  // 409600/3 rounded down
  localparam [12:0] PERIOD_LOW = 13'd5461;  // 136533 - 2^17

  // RESET QUALIFIER
  reg active_reg;

  always @(posedge clk) begin
    active_reg <= ~rst;
  end

  wire active = active_reg & ~rst;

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

  // NOMINAL CYCLES SINCE THE LAST REFERENCE
  reg  [19:0] interval_us_reg;
  reg  [31:0] interval_cycles_reg;
  reg  [31:0] nominal_reg;
  reg         interval_moved_reg;
  wire        ref_take = active & s_ref_valid;

  always @(posedge clk) begin
    interval_us_reg     <= interval_us;
    interval_cycles_reg <= {3'd0, interval_us, 9'd0} - {7'd0, interval_us, 5'd0};
  end

  always @(posedge clk) begin
    if (rst) begin
      nominal_reg        <= 32'd0;
      interval_moved_reg <= 1'b0;
    end else begin
      nominal_reg <= (ref_take ? 32'd0 : nominal_reg) + ((active && epoch_tick) ? interval_cycles_reg : 32'd0);
      if (interval_us != interval_us_reg) begin
        interval_moved_reg <= 1'b1;
      end else if (ref_take) begin
        interval_moved_reg <= 1'b0;
      end
    end
  end

  // EPOCH FLAGS
  reg                     ag_valid_reg;
  reg                     ag_restart_reg;
  reg                     et_valid_reg;
  reg                     ab_valid_reg;
  reg                     ab_restart_reg;
  reg                     bedge_taken_reg;

  // REFERENCE, STAGE 1
  reg                     r1_valid_reg;
  reg [             31:0] r1_span_reg;
  reg [             31:0] r1_nominal_reg;
  reg [`SKD_OFFSET_W-1:0] r1_offset_reg;
  reg [  `SKD_TIME_W-1:0] r1_time_reg;
  reg [  `SKD_TIME_W-1:0] r1_grid_reg;
  reg                     r1_restart_reg;
  reg                     have_prev_reg;
  reg [             31:0] prev_coarse_reg;

  always @(posedge clk) begin
    if (rst) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= ref_take;
    end
    r1_span_reg    <= s_ref_coarse - prev_coarse_reg;
    r1_nominal_reg <= nominal_reg + ((active && epoch_tick) ? interval_cycles_reg : 32'd0);
    r1_offset_reg  <= s_ref_offset;
    r1_time_reg    <= s_ref_time;
    r1_grid_reg    <= grid_time;
    r1_restart_reg <= ~have_prev_reg | interval_moved_reg | (interval_us != interval_us_reg);
  end

  always @(posedge clk) begin
    if (rst) begin
      have_prev_reg   <= 1'b0;
      prev_coarse_reg <= 32'd0;
    end else if (ref_take) begin
      have_prev_reg   <= 1'b1;
      prev_coarse_reg <= s_ref_coarse;
    end
  end

  // OUTPUT TIME AGAINST THE GRID
  wire [47:0] time_error;
  wire        time_far;

  skd_gref_time_diff u_time_error (
      .clk   (clk),
      .time_a(r1_time_reg),
      .time_b(r1_grid_reg),
      .diff  (time_error),
      .far   (time_far)
  );

  // REFERENCE, STAGE 2: DEVIATION FROM THE NOMINAL COUNT
  // The count wraps at 2^32, so the deviation is exact while it stays below
  // 2^31 cycles, however many wraps lie between two references.
  reg                     r2_valid_reg;
  reg [             31:0] r2_deviation_reg;
  reg                     r2_restart_reg;
  reg [`SKD_OFFSET_W-1:0] r2_offset_reg;

  always @(posedge clk) begin
    if (rst) begin
      r2_valid_reg <= 1'b0;
    end else begin
      r2_valid_reg <= r1_valid_reg;
    end
    r2_deviation_reg <= r1_span_reg - r1_nominal_reg;
    r2_restart_reg   <= r1_restart_reg;
    r2_offset_reg    <= r1_offset_reg;
  end

  // REFERENCE, STAGE 3: RANGE AND ORIGIN
  wire        deviation_fits = (r2_deviation_reg[31:15] == 17'd0) || (r2_deviation_reg[31:15] == 17'h1FFFF);
  reg r3_valid_reg;
  reg r3_restart_reg;
  reg r3_fault_reg;
  reg [15:0] r3_deviation_reg;
  reg [63:0] r3_phase_reg;
  reg [1:0] r3_third_reg;
  reg [`SKD_OFFSET_W-1:0] r3_offset_reg;
  reg [63:0] phase_reg;  // A's accumulated deviation, whole fine units
  reg [1:0] third_reg;  // and thirds of a fine unit

  always @(posedge clk) begin
    if (rst) begin
      r3_valid_reg <= 1'b0;
      r3_fault_reg <= 1'b0;
    end else begin
      r3_valid_reg <= r2_valid_reg;
      r3_fault_reg <= r2_valid_reg & ~r2_restart_reg & ~deviation_fits;
    end
    r3_restart_reg <= r2_restart_reg | ~deviation_fits;
    r3_deviation_reg <= (r2_restart_reg | ~deviation_fits) ? 16'd0 : r2_deviation_reg[15:0];
    r3_phase_reg     <= (r2_restart_reg | ~deviation_fits) ? {{(64 - `SKD_OFFSET_W) {r2_offset_reg[`SKD_OFFSET_W-1]}}, r2_offset_reg} : phase_reg;
    r3_third_reg <= (r2_restart_reg | ~deviation_fits) ? 2'd0 : third_reg;
    r3_offset_reg <= r2_offset_reg;
  end

  // DEVIATION TIMES THE PERIOD
  // P is 136533 1/3 fine units: the whole part is a multiply and the third
  // goes to the division by three together with the carried thirds.
  wire [17:0] carry_quotient;
  wire [ 1:0] carry_third;

  skd_pm_div3 u_div3 (
      .clk      (clk),
      .value    ({r3_deviation_reg[15], r3_deviation_reg} + {15'd0, r3_third_reg}),
      .quotient (carry_quotient),
      .remainder(carry_third)
  );

  reg [29:0] low_product_reg;
  reg [15:0] r4_deviation_reg;
  reg [33:0] whole_reg;
  reg [33:0] whole2_reg;
  reg [33:0] whole3_reg;
  reg [33:0] whole4_reg;

  always @(posedge clk) begin
    low_product_reg <= $signed(r3_deviation_reg) * $signed({1'b0, PERIOD_LOW});
    r4_deviation_reg <= r3_deviation_reg;
    whole_reg        <= {{1{r4_deviation_reg[15]}}, r4_deviation_reg, 17'd0} + {{4{low_product_reg[29]}}, low_product_reg};
    whole2_reg <= whole_reg;
    whole3_reg <= whole2_reg;
    whole4_reg <= whole3_reg;
  end

  // Stage alignment: the quotient leaves the divider five cycles after stage
  // 3, together with whole4_reg.
  wire [63:0] step_sum;
  wire [63:0] phase_next;
  wire [63:0] ag_value;
  reg [63:0] phase_hold_reg[0:4];
  reg [`SKD_OFFSET_W-1:0] offset_hold_reg[0:4];
  integer k;

  always @(posedge clk) begin
    phase_hold_reg[0]  <= r3_phase_reg;
    offset_hold_reg[0] <= r3_offset_reg;
    for (k = 1; k < 5; k = k + 1) begin
      phase_hold_reg[k]  <= phase_hold_reg[k-1];
      offset_hold_reg[k] <= offset_hold_reg[k-1];
    end
  end

  skd_gref_add u_step (
      .clk(clk),
      .a  ({{30{whole4_reg[33]}}, whole4_reg}),
      .b  ({{46{carry_quotient[17]}}, carry_quotient}),
      .sub(1'b0),
      .sum(step_sum)
  );

  reg [63:0] phase_base_reg[0:1];
  reg [`SKD_OFFSET_W-1:0] offset_base_reg[0:1];
  reg [1:0] third_next_reg[0:1];

  always @(posedge clk) begin
    phase_base_reg[0]  <= phase_hold_reg[4];
    phase_base_reg[1]  <= phase_base_reg[0];
    offset_base_reg[0] <= offset_hold_reg[4];
    offset_base_reg[1] <= offset_base_reg[0];
    third_next_reg[0]  <= carry_third;
    third_next_reg[1]  <= third_next_reg[0];
  end

  skd_gref_add u_phase (
      .clk(clk),
      .a  (phase_base_reg[1]),
      .b  (step_sum),
      .sub(1'b0),
      .sum(phase_next)
  );

  reg [`SKD_OFFSET_W-1:0] offset_round_reg[0:1];
  reg [1:0] third_final_reg[0:1];

  always @(posedge clk) begin
    offset_round_reg[0] <= offset_base_reg[1] - {{(`SKD_OFFSET_W - 1) {1'b0}}, (third_next_reg[1] == 2'd2)};
    offset_round_reg[1] <= offset_round_reg[0];
    third_final_reg[0] <= third_next_reg[1];
    third_final_reg[1] <= third_final_reg[0];
  end

  skd_gref_add u_ag (
      .clk(clk),
      .a  (phase_next),
      .b  ({{(64 - `SKD_OFFSET_W) {offset_round_reg[1][`SKD_OFFSET_W-1]}}, offset_round_reg[1]}),
      .sub(1'b1),
      .sum(ag_value)
  );

  // Stage 3 to the x_AG result: divider 5, step 2, phase 2, x_AG 2.
  localparam AG_DEPTH = 11;
  localparam PHASE_AT = 9;

  reg [AG_DEPTH-1:0] ag_pipe_reg;
  reg [AG_DEPTH-1:0] ag_restart_pipe_reg;
  reg [AG_DEPTH-1:0] ag_fault_pipe_reg;

  always @(posedge clk) begin
    if (rst) begin
      ag_pipe_reg         <= {AG_DEPTH{1'b0}};
      ag_restart_pipe_reg <= {AG_DEPTH{1'b0}};
      ag_fault_pipe_reg   <= {AG_DEPTH{1'b0}};
    end else begin
      ag_pipe_reg         <= {ag_pipe_reg[AG_DEPTH-2:0], r3_valid_reg};
      ag_restart_pipe_reg <= {ag_restart_pipe_reg[AG_DEPTH-2:0], r3_restart_reg};
      ag_fault_pipe_reg   <= {ag_fault_pipe_reg[AG_DEPTH-2:0], r3_fault_reg};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      phase_reg <= 64'd0;
      third_reg <= 2'd0;
    end else if (ag_pipe_reg[PHASE_AT-1]) begin
      phase_reg <= phase_next;
      third_reg <= third_final_reg[1];
    end
  end

  // B EDGE, STAGE 1: AGE AND RESIDUE
  wire                   bedge_take = active & s_bedge_valid & ~bedge_taken_reg;
  reg                    b1_valid_reg;
  reg  [           31:0] b1_age_reg;
  reg  [            5:0] b1_residue_reg;
  reg  [`SKD_FINE_W-1:0] b1_fine_reg;
  reg  [ `SKD_LAT_W-1:0] b1_latency_reg;

  always @(posedge clk) begin
    if (rst) begin
      b1_valid_reg <= 1'b0;
    end else begin
      b1_valid_reg <= bedge_take;
    end
    b1_age_reg     <= coarse_count - s_bedge_coarse;
    b1_residue_reg <= residue_reg;
    b1_fine_reg    <= s_bedge_fine;
    b1_latency_reg <= s_bedge_latency;
  end

  // B EDGE, STAGE 2: AGE MODULO 48
  // age mod 48 = 16 x ((age >> 4) mod 3) + (age mod 16).
  reg [4:0] age_weight;
  integer j;

  always @(*) begin
    age_weight = 5'd0;
    for (j = 4; j < 12; j = j + 2) begin
      age_weight = age_weight + {4'd0, b1_age_reg[j]} + {3'd0, b1_age_reg[j+1], 1'b0};
    end
  end

  reg                   b2_valid_reg;
  reg                   b2_old_reg;
  reg [            5:0] b2_age_mod_reg;
  reg [            5:0] b2_residue_reg;
  reg [`SKD_FINE_W-1:0] b2_fine_reg;
  reg [ `SKD_LAT_W-1:0] b2_latency_reg;

  always @(posedge clk) begin
    if (rst) begin
      b2_valid_reg <= 1'b0;
      b2_old_reg   <= 1'b0;
    end else begin
      b2_valid_reg <= b1_valid_reg & (b1_age_reg[31:12] == 20'd0);
      b2_old_reg   <= b1_valid_reg & (b1_age_reg[31:12] != 20'd0);
    end
    b2_age_mod_reg <= {u_age_mod3(age_weight), b1_age_reg[3:0]};
    b2_residue_reg <= b1_residue_reg;
    b2_fine_reg    <= b1_fine_reg;
    b2_latency_reg <= b1_latency_reg;
  end

  function [1:0] u_age_mod3;
    input [4:0] sum;
    begin
      case (sum)
        5'd0, 5'd3, 5'd6, 5'd9, 5'd12: u_age_mod3 = 2'd0;
        5'd1, 5'd4, 5'd7, 5'd10: u_age_mod3 = 2'd1;
        default: u_age_mod3 = 2'd2;
      endcase
    end
  endfunction

  // B EDGE, STAGE 3: RESIDUE OF THE EDGE'S COUNT
  wire [            6:0] residue_diff = {1'b0, b2_residue_reg} - {1'b0, b2_age_mod_reg};
  reg                    b3_valid_reg;
  reg  [            5:0] b3_residue_reg;
  reg  [`SKD_FINE_W-1:0] b3_fine_reg;
  reg  [ `SKD_LAT_W-1:0] b3_latency_reg;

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

  // B EDGE, STAGE 4: RAW TIME OF THE RESIDUE
  // residue x P rounded = residue x 136533 + round(residue / 3), and
  // round(m / 3) = ((m + 1) x 171) >> 9 for every residue below 48.
  reg                    b4_valid_reg;
  reg  [           23:0] b4_whole_reg;
  reg  [            5:0] b4_third_reg;
  reg  [`SKD_FINE_W-1:0] b4_fine_reg;
  reg  [ `SKD_LAT_W-1:0] b4_latency_reg;
  wire [           14:0] third_product = ({9'd0, b3_residue_reg} + 15'd1) * 15'd171;

  always @(posedge clk) begin
    if (rst) begin
      b4_valid_reg <= 1'b0;
    end else begin
      b4_valid_reg <= b3_valid_reg;
    end
    b4_whole_reg   <= {18'd0, b3_residue_reg} * {6'd0, PERIOD_FINE_FLOOR};
    b4_third_reg   <= third_product[14:9];
    b4_fine_reg    <= b3_fine_reg;
    b4_latency_reg <= b3_latency_reg;
  end

  reg                  b5_valid_reg;
  reg [          25:0] b5_raw_reg;
  reg [`SKD_LAT_W-1:0] b5_latency_reg;

  always @(posedge clk) begin
    if (rst) begin
      b5_valid_reg <= 1'b0;
    end else begin
      b5_valid_reg <= b4_valid_reg;
    end
    b5_raw_reg     <= {2'b00, b4_whole_reg} + {20'd0, b4_third_reg} - {8'd0, b4_fine_reg};
    b5_latency_reg <= b4_latency_reg;
  end

  reg        b6_valid_reg;
  reg [26:0] b6_raw_reg;

  always @(posedge clk) begin
    if (rst) begin
      b6_valid_reg <= 1'b0;
    end else begin
      b6_valid_reg <= b5_valid_reg;
    end
    b6_raw_reg <= {b5_raw_reg[25], b5_raw_reg} - {3'd0, b5_latency_reg};
  end

  // B EDGE, STAGE 7: REDUCE MODULO 100 NS
  wire [26:0] minus_one = 27'd0 - {1'b0, B_PERIOD_FINE};
  wire [26:0] minus_two = 27'd0 - {B_PERIOD_FINE, 1'b0};
  reg         b7_valid_reg;
  reg  [26:0] b7_raw_reg;
  reg  [ 1:0] b7_wraps_reg;

  always @(posedge clk) begin
    if (rst) begin
      b7_valid_reg <= 1'b0;
    end else begin
      b7_valid_reg <= b6_valid_reg;
    end
    b7_raw_reg <= b6_raw_reg;
    if (!b6_raw_reg[26]) begin
      b7_wraps_reg <= 2'd0;
    end else if ($signed(b6_raw_reg) >= $signed(minus_one)) begin
      b7_wraps_reg <= 2'd1;
    end else if ($signed(b6_raw_reg) >= $signed(minus_two)) begin
      b7_wraps_reg <= 2'd2;
    end else begin
      b7_wraps_reg <= 2'd3;
    end
  end

  reg        b8_valid_reg;
  reg [25:0] b8_phase_reg;

  always @(posedge clk) begin
    if (rst) begin
      b8_valid_reg <= 1'b0;
    end else begin
      b8_valid_reg <= b7_valid_reg;
    end
    b8_phase_reg <= b7_raw_reg[25:0] + B_PERIOD_FINE * b7_wraps_reg;
  end

  // B EDGE, STAGE 9: CHANGE SINCE THE LAST EDGE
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

  reg        b10_valid_reg;
  reg        b10_first_reg;
  reg [25:0] b10_phase_reg;
  reg [26:0] b10_change_reg;
  reg [26:0] b10_down_reg;
  reg [26:0] b10_up_reg;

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
  end

  // B EDGE, STAGE 11: UNWRAP
  wire [26:0] half_pos = {1'b0, B_HALF_FINE};
  wire [26:0] half_neg = 27'd0 - {1'b0, B_HALF_FINE};
  reg         b11_valid_reg;
  reg         b11_first_reg;
  reg         b11_step_reg;
  reg  [25:0] b11_phase_reg;
  reg  [26:0] b11_change_reg;

  always @(posedge clk) begin
    if (rst) begin
      b11_valid_reg <= 1'b0;
    end else begin
      b11_valid_reg <= b10_valid_reg;
    end
    b11_first_reg <= b10_first_reg;
    b11_phase_reg <= b10_phase_reg;
    b11_step_reg  <= (b10_change_reg == half_neg) | (b10_change_reg == half_pos);
    if ($signed(b10_change_reg) >= $signed(half_pos)) begin
      b11_change_reg <= b10_down_reg;
    end else if ($signed(b10_change_reg) < $signed(half_neg)) begin
      b11_change_reg <= b10_up_reg;
    end else begin
      b11_change_reg <= b10_change_reg;
    end
  end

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

  wire ab_done = b12_valid_reg[1];
  wire ab_first = b12_first_reg[1];
  wire ab_step = b12_step_reg[1] & ~ab_first;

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

  // EPOCH RESULTS
  wire [63:0] bg_value;
  reg  [63:0] ag_reg;
  reg  [63:0] et_reg;
  reg  [ 2:0] et_pipe_reg;

  skd_gref_add u_bg (
      .clk(clk),
      .a  (ag_reg),
      .b  (ab_reg),
      .sub(1'b1),
      .sum(bg_value)
  );

  always @(posedge clk) begin
    if (rst) begin
      et_pipe_reg <= 3'd0;
    end else begin
      et_pipe_reg <= {et_pipe_reg[1:0], r1_valid_reg};
    end
  end

  reg ag_fault_reg;
  reg ab_step_event_reg;
  reg b_old_event_reg;

  always @(posedge clk) begin
    if (rst) begin
      ag_reg            <= 64'd0;
      et_reg            <= 64'd0;
      ag_valid_reg      <= 1'b0;
      ag_restart_reg    <= 1'b0;
      et_valid_reg      <= 1'b0;
      ab_valid_reg      <= 1'b0;
      ab_restart_reg    <= 1'b0;
      bedge_taken_reg   <= 1'b0;
      ag_fault_reg      <= 1'b0;
      ab_step_event_reg <= 1'b0;
      b_old_event_reg   <= 1'b0;
    end else begin
      ag_fault_reg      <= ag_pipe_reg[AG_DEPTH-1] & ag_fault_pipe_reg[AG_DEPTH-1];
      ab_step_event_reg <= ab_done & ab_step;
      b_old_event_reg   <= b2_old_reg;
      if (active && epoch_tick) begin
        ag_valid_reg    <= 1'b0;
        et_valid_reg    <= 1'b0;
        ab_valid_reg    <= 1'b0;
        bedge_taken_reg <= 1'b0;
      end else begin
        if (bedge_take) begin
          bedge_taken_reg <= 1'b1;
        end
        if (ag_pipe_reg[AG_DEPTH-1]) begin
          ag_reg         <= ag_value;
          ag_valid_reg   <= 1'b1;
          ag_restart_reg <= ag_restart_pipe_reg[AG_DEPTH-1];
        end
        if (et_pipe_reg[2]) begin
          et_reg       <= {{16{time_error[47]}}, time_error};
          et_valid_reg <= ~time_far;
        end
        if (ab_done) begin
          ab_valid_reg   <= ~ab_step;
          ab_restart_reg <= ab_first;
        end
      end
    end
  end

  // PUBLISHED SET
  // The set of an epoch is frozen at the program start, so the program
  // reads one consistent set however long it runs.
  reg [63:0] pub_ag_reg;
  reg [63:0] pub_ab_reg;
  reg [63:0] pub_bg_reg;
  reg [63:0] pub_et_reg;
  reg [ 5:0] pub_flags_reg;
  reg [ 7:0] pub_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      pub_ag_reg    <= 64'd0;
      pub_ab_reg    <= 64'd0;
      pub_bg_reg    <= 64'd0;
      pub_et_reg    <= 64'd0;
      pub_flags_reg <= 6'd0;
      pub_count_reg <= 8'd0;
    end else if (active && program_start) begin
      pub_ag_reg <= ag_valid_reg ? ag_reg : 64'd0;
      pub_ab_reg <= ab_valid_reg ? ab_reg : 64'd0;
      pub_bg_reg <= (ag_valid_reg && ab_valid_reg) ? bg_value : 64'd0;
      pub_et_reg <= et_valid_reg ? et_reg : 64'd0;
      pub_flags_reg <= {
        ab_valid_reg & ab_restart_reg,
        ag_valid_reg & ag_restart_reg,
        et_valid_reg,
        ag_valid_reg & ab_valid_reg,
        ab_valid_reg,
        ag_valid_reg
      };
      pub_count_reg <= pub_count_reg + 8'd1;
    end
  end

  // COUNTERS
  localparam NUM_COUNTERS = 3;
  localparam [9:0] REG_STATUS = 10'h000;
  localparam [9:0] REG_COUNTER_BASE = 10'h004;  // 0x004 to 0x00C
  localparam [9:0] REG_X_AG_LOW = 10'h010;
  localparam [9:0] REG_X_AG_HIGH = 10'h014;
  localparam [9:0] REG_X_AB_LOW = 10'h018;
  localparam [9:0] REG_X_AB_HIGH = 10'h01C;
  localparam [9:0] REG_X_BG_LOW = 10'h020;
  localparam [9:0] REG_X_BG_HIGH = 10'h024;
  localparam [9:0] REG_E_T_LOW = 10'h028;
  localparam [9:0] REG_E_T_HIGH = 10'h02C;
  localparam [11:0] LS_VALID = 12'h080;
  localparam [11:0] LS_X_AG = 12'h081;
  localparam [11:0] LS_X_AB = 12'h082;
  localparam [11:0] LS_X_BG = 12'h083;
  localparam [11:0] LS_E_T = 12'h084;
  localparam [11:0] LS_COUNTER_BASE = 12'h088;

  wire host_req = active & s_reg_req;
  wire host_write = host_req & s_reg_write;
  wire [9:0] host_addr = {s_reg_addr[9:2], 2'b00};
  wire [NUM_COUNTERS-1:0] events = {b_old_event_reg, ag_fault_reg, ab_step_event_reg};
  reg [31:0] counter_reg[0:NUM_COUNTERS-1];
  integer c;

  always @(posedge clk) begin
    for (c = 0; c < NUM_COUNTERS; c = c + 1) begin
      if (rst) begin
        counter_reg[c] <= 32'd0;
      end else if (host_write && host_addr == REG_COUNTER_BASE + 10'd4 * c[9:0]) begin
        counter_reg[c] <= {31'd0, events[c]};
      end else if (events[c] && counter_reg[c] != 32'hFFFF_FFFF) begin
        counter_reg[c] <= counter_reg[c] + 32'd1;
      end
    end
  end

  // HOST READ
  reg       read_pending_reg;
  reg [9:0] read_addr_reg;

  always @(posedge clk) begin
    if (rst) begin
      read_pending_reg <= 1'b0;
      read_addr_reg    <= 10'd0;
      s_reg_ack        <= 1'b0;
      s_reg_rdata      <= 32'd0;
      s_reg_err        <= 1'b0;
    end else begin
      read_pending_reg <= host_req;
      if (host_req) begin
        read_addr_reg <= host_addr;
      end
      s_reg_ack   <= read_pending_reg;
      s_reg_err   <= 1'b0;
      s_reg_rdata <= 32'd0;
      if (read_pending_reg) begin
        case (read_addr_reg)
          REG_STATUS:               s_reg_rdata <= {16'd0, pub_count_reg, 2'd0, pub_flags_reg};
          REG_COUNTER_BASE:         s_reg_rdata <= counter_reg[0];
          REG_COUNTER_BASE + 10'd4: s_reg_rdata <= counter_reg[1];
          REG_COUNTER_BASE + 10'd8: s_reg_rdata <= counter_reg[2];
          REG_X_AG_LOW:             s_reg_rdata <= pub_ag_reg[31:0];
          REG_X_AG_HIGH:            s_reg_rdata <= pub_ag_reg[63:32];
          REG_X_AB_LOW:             s_reg_rdata <= pub_ab_reg[31:0];
          REG_X_AB_HIGH:            s_reg_rdata <= pub_ab_reg[63:32];
          REG_X_BG_LOW:             s_reg_rdata <= pub_bg_reg[31:0];
          REG_X_BG_HIGH:            s_reg_rdata <= pub_bg_reg[63:32];
          REG_E_T_LOW:              s_reg_rdata <= pub_et_reg[31:0];
          REG_E_T_HIGH:             s_reg_rdata <= pub_et_reg[63:32];
          default:                  s_reg_err <= 1'b1;
        endcase
      end
    end
  end

  // LOAD/STORE READ
  reg        ls_read_reg;
  reg [11:0] ls_addr_reg;

  always @(posedge clk) begin
    if (rst) begin
      ls_read_reg <= 1'b0;
      ls_addr_reg <= 12'd0;
      s_ls_rdata  <= 64'd0;
    end else begin
      ls_read_reg <= active & s_ls_rd & (s_ls_addr >= LS_VALID) & (s_ls_addr < LS_VALID + 12'h040);
      ls_addr_reg <= s_ls_addr;
      s_ls_rdata  <= 64'd0;
      if (ls_read_reg) begin
        case (ls_addr_reg)
          LS_VALID:                s_ls_rdata <= {48'd0, pub_count_reg, 2'd0, pub_flags_reg};
          LS_X_AG:                 s_ls_rdata <= pub_ag_reg;
          LS_X_AB:                 s_ls_rdata <= pub_ab_reg;
          LS_X_BG:                 s_ls_rdata <= pub_bg_reg;
          LS_E_T:                  s_ls_rdata <= pub_et_reg;
          LS_COUNTER_BASE:         s_ls_rdata <= {32'd0, counter_reg[0]};
          LS_COUNTER_BASE + 12'd1: s_ls_rdata <= {32'd0, counter_reg[1]};
          LS_COUNTER_BASE + 12'd2: s_ls_rdata <= {32'd0, counter_reg[2]};
          default:                 s_ls_rdata <= 64'd0;
        endcase
      end
    end
  end

endmodule
