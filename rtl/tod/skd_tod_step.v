// Step requests: checks, preparation of the new offsets and application at a tick.
module skd_tod_step (
    input wire clk,
    input wire rst,

    // HOST REQUEST
    input wire        host_go,
    input wire [47:0] host_sec,        // signed
    input wire [16:0] host_intervals,
    input wire [29:0] host_ns,
    input wire [15:0] host_frac,

    // LOOP REQUEST
    input wire        loop_valid,
    input wire [93:0] loop_amount,

    // GRID
    input wire [29:0] active_ns,
    input wire [16:0] active_eps,
    input wire        tick_early,
    input wire        interval_switch,

    // OFFSETS IN FORCE
    output wire [47:0] grid_offset_sec,
    output wire [29:0] grid_offset_ns,
    output wire [15:0] grid_offset_frac,
    output wire [47:0] total_offset_sec,
    output wire [29:0] total_offset_ns,
    output wire [15:0] total_offset_frac,
    output wire [15:0] shift_sec_less,     // shift seconds, less one unless the ns are zero
    output wire [29:0] shift_neg_ns,       // (10^9 - shift ns) modulo 10^9
    output wire        offset_switch,

    // GRID SHIFT OF THE APPLIED STEP
    output wire        shift_apply,
    output wire [47:0] shift_sec,
    output wire [29:0] shift_ns,
    output wire [29:0] shift_ns_less,
    output wire [16:0] shift_intervals,
    output wire [16:0] shift_eps_less,

    // STATUS
    output wire step_applied,
    output wire step_refused,
    output wire host_pending,
    output wire loop_pending
);

  localparam [29:0] NS_PER_SEC = 30'd1000000000;
  localparam Q_W = 17;
  // The offsets switch 12 cycles before tod_time shows the step, and an
  // output takes the negated shift two cycles after the tod_time it starts
  // from, so the outputs see the new shift 14 cycles after the switch.
  localparam [3:0] PULSE_SHIFT_DELAY = 4'd14;
  // Steps apply at least 2^GAP_W cycles apart, the span over which the
  // stamp unit's reorder buffer tells two step generations apart.
  localparam GAP_W = 10;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_CHECK = 3'd1;
  localparam [2:0] STATE_MUL = 3'd2;
  localparam [2:0] STATE_ADD = 3'd3;
  localparam [2:0] STATE_READY = 3'd4;

  // PENDING REQUESTS
  reg host_pend_reg;
  reg [47:0] host_sec_reg;
  reg [16:0] host_q_reg;
  reg [29:0] host_ns_reg;
  reg [15:0] host_frac_reg;
  reg loop_pend_reg;
  reg [93:0] loop_amount_reg;

  // PREPARATION
  reg [2:0] state_reg;
  reg source_host_reg;
  reg [4:0] count_reg;
  reg [47:0] prep_sec_reg;
  reg [16:0] prep_q_reg;
  reg [29:0] prep_r_ns_reg;
  reg [15:0] prep_r_frac_reg;
  reg [29:0] prep_qi_reg;
  reg [1:0] prep_carry_reg;
  reg prep_bit_reg;
  reg [47:0] new_grid_sec_reg;
  reg [29:0] new_grid_ns_reg;
  reg [15:0] new_grid_frac_reg;
  reg [47:0] new_shift_sec_reg;
  reg [29:0] new_shift_ns_reg;
  reg [47:0] new_total_sec_reg;
  reg [29:0] new_total_ns_reg;
  reg [15:0] new_total_frac_reg;
  reg [15:0] new_sec_less_reg;
  reg [29:0] new_neg_ns_reg;
  reg neg_borrow_reg;

  // OFFSETS IN FORCE
  reg [47:0] grid_sec_reg;
  reg [29:0] grid_ns_reg;
  reg [15:0] grid_frac_reg;
  reg [47:0] shift_sec_off_reg;
  reg [29:0] shift_ns_off_reg;
  reg [15:0] sec_less_off_reg;
  reg [29:0] neg_ns_off_reg;
  reg [3:0] pulse_wait_reg;
  reg [47:0] total_sec_reg;
  reg [29:0] total_ns_reg;
  reg [15:0] total_frac_reg;
  reg switch_reg;

  // APPLIED SHIFT
  reg apply_reg;
  reg [47:0] applied_sec_reg;
  reg [29:0] applied_ns_reg;
  reg [29:0] applied_ns_less_reg;
  reg [16:0] applied_q_reg;
  reg [16:0] applied_eps_less_reg;
  reg refused_reg;

  // SPACING OF APPLIED STEPS
  reg [GAP_W-1:0] gap_left_reg;  // cycles before another step may apply
  reg gap_open_reg;

  wire new_request = host_go | loop_valid;
  wire host_ok = ~host_sec_reg[47] && (host_q_reg < active_eps) && (host_ns_reg < active_ns);
  wire loop_ok = (loop_amount_reg[93:46] == 48'd0) && (loop_amount_reg[45:16] < active_ns);
  wire pick_host = host_pend_reg;
  wire check_ok = pick_host ? host_ok : loop_ok;
  wire apply_now = (state_reg == STATE_READY) & tick_early & ~interval_switch & gap_open_reg;

  // NEGATED SHIFT FOR THE PULSE OUTPUTS, TWO HALVES
  wire shift_ns_zero = (new_shift_ns_reg == 30'd0);
  wire [15:0] neg_lo = {1'b0, NS_PER_SEC[14:0]} - {1'b0, new_shift_ns_reg[14:0]};
  wire [14:0] neg_hi = NS_PER_SEC[29:15] - new_shift_ns_reg[29:15] - {14'd0, neg_borrow_reg};

  // INTERVALS TIMES THE INTERVAL, MOST SIGNIFICANT BIT FIRST
  // The product is accumulated in 15-bit halves, the high half one bit
  // behind the low half with its carry, and it is complete one cycle after
  // the last bit. No partial product exceeds the final one, below 10^9.
  wire [16:0] qi_low = {1'b0, prep_qi_reg[14:0], 1'b0} +
      {2'b0, prep_q_reg[Q_W-1] ? active_ns[14:0] : 15'd0};
  wire [14:0] qi_high = {prep_qi_reg[28:15], 1'b0} + (prep_bit_reg ? active_ns[29:15] : 15'd0) +
      {13'd0, prep_carry_reg};

  // SHARED ADDER
  // Three sums go through one pipelined time adder with registered operands:
  // the grid offset plus the remainder, the shift offset plus the whole part,
  // and then their total.
  reg [47:0] add_a_sec;
  reg [29:0] add_a_ns;
  reg [15:0] add_a_frac;
  reg [47:0] add_b_sec;
  reg [29:0] add_b_ns;
  reg [15:0] add_b_frac;
  reg [47:0] add_a_sec_reg;
  reg [29:0] add_a_ns_reg;
  reg [15:0] add_a_frac_reg;
  reg [47:0] add_b_sec_reg;
  reg [29:0] add_b_ns_reg;
  reg [15:0] add_b_frac_reg;
  wire [47:0] add_sec;
  wire [29:0] add_ns;
  wire [15:0] add_frac;

  always @(*) begin
    add_a_sec  = grid_sec_reg;
    add_a_ns   = grid_ns_reg;
    add_a_frac = grid_frac_reg;
    add_b_sec  = 48'd0;
    add_b_ns   = prep_r_ns_reg;
    add_b_frac = prep_r_frac_reg;
    if (count_reg == 5'd1) begin
      add_a_sec  = shift_sec_off_reg;
      add_a_ns   = shift_ns_off_reg;
      add_a_frac = 16'd0;
      add_b_sec  = prep_sec_reg;
      add_b_ns   = prep_qi_reg;
      add_b_frac = 16'd0;
    end else if (count_reg == 5'd6) begin
      add_a_sec  = add_sec;
      add_a_ns   = add_ns;
      add_a_frac = add_frac;
      add_b_sec  = new_grid_sec_reg;
      add_b_ns   = new_grid_ns_reg;
      add_b_frac = new_grid_frac_reg;
    end
  end

  skd_tod_offset u_adder (
      .clk        (clk),
      .rst        (rst),
      .time_sec   (add_a_sec_reg),
      .time_ns    (add_a_ns_reg),
      .time_frac  (add_a_frac_reg),
      .offset_sec (add_b_sec_reg),
      .offset_ns  (add_b_ns_reg),
      .offset_frac(add_b_frac_reg),
      .sum_sec    (add_sec),
      .sum_ns     (add_ns),
      .sum_frac   (add_frac)
  );

  always @(posedge clk) begin
    if (rst) begin
      host_pend_reg        <= 1'b0;
      host_sec_reg         <= 48'd0;
      host_q_reg           <= 17'd0;
      host_ns_reg          <= 30'd0;
      host_frac_reg        <= 16'd0;
      loop_pend_reg        <= 1'b0;
      loop_amount_reg      <= 94'd0;
      state_reg            <= STATE_IDLE;
      source_host_reg      <= 1'b0;
      count_reg            <= 5'd0;
      prep_sec_reg         <= 48'd0;
      prep_q_reg           <= 17'd0;
      prep_r_ns_reg        <= 30'd0;
      prep_r_frac_reg      <= 16'd0;
      prep_qi_reg          <= 30'd0;
      prep_carry_reg       <= 2'd0;
      prep_bit_reg         <= 1'b0;
      new_grid_sec_reg     <= 48'd0;
      new_grid_ns_reg      <= 30'd0;
      new_grid_frac_reg    <= 16'd0;
      new_shift_sec_reg    <= 48'd0;
      new_shift_ns_reg     <= 30'd0;
      new_total_sec_reg    <= 48'd0;
      new_total_ns_reg     <= 30'd0;
      new_total_frac_reg   <= 16'd0;
      new_sec_less_reg     <= 16'd0;
      new_neg_ns_reg       <= 30'd0;
      neg_borrow_reg       <= 1'b0;
      grid_sec_reg         <= 48'd0;
      grid_ns_reg          <= 30'd0;
      grid_frac_reg        <= 16'd0;
      shift_sec_off_reg    <= 48'd0;
      shift_ns_off_reg     <= 30'd0;
      sec_less_off_reg     <= 16'hFFFF;
      neg_ns_off_reg       <= 30'd0;
      pulse_wait_reg       <= 4'd0;
      total_sec_reg        <= 48'd0;
      total_ns_reg         <= 30'd0;
      total_frac_reg       <= 16'd0;
      switch_reg           <= 1'b0;
      apply_reg            <= 1'b0;
      applied_sec_reg      <= 48'd0;
      applied_ns_reg       <= 30'd0;
      applied_ns_less_reg  <= 30'd0;
      applied_q_reg        <= 17'd0;
      applied_eps_less_reg <= 17'd0;
      add_a_sec_reg        <= 48'd0;
      add_a_ns_reg         <= 30'd0;
      add_a_frac_reg       <= 16'd0;
      add_b_sec_reg        <= 48'd0;
      add_b_ns_reg         <= 30'd0;
      add_b_frac_reg       <= 16'd0;
      refused_reg          <= 1'b0;
      gap_left_reg         <= {GAP_W{1'b0}};
      gap_open_reg         <= 1'b1;
    end else begin
      refused_reg <= 1'b0;
      apply_reg <= apply_now;

      add_a_sec_reg <= add_a_sec;
      add_a_ns_reg <= add_a_ns;
      add_a_frac_reg <= add_a_frac;
      add_b_sec_reg <= add_b_sec;
      add_b_ns_reg <= add_b_ns;
      add_b_frac_reg <= add_b_frac;
      switch_reg <= apply_now;

      // PREPARATION SEQUENCE
      case (state_reg)
        STATE_IDLE: begin
          if (host_pend_reg || loop_pend_reg) begin
            state_reg <= STATE_CHECK;
          end
        end
        STATE_CHECK: begin
          source_host_reg <= pick_host;
          prep_sec_reg    <= pick_host ? host_sec_reg : 48'd0;
          prep_q_reg      <= pick_host ? host_q_reg : 17'd0;
          prep_r_ns_reg   <= pick_host ? host_ns_reg : loop_amount_reg[45:16];
          prep_r_frac_reg <= pick_host ? host_frac_reg : loop_amount_reg[15:0];
          prep_qi_reg     <= 30'd0;
          prep_carry_reg  <= 2'd0;
          prep_bit_reg    <= 1'b0;
          count_reg       <= Q_W[4:0];
          if (check_ok) begin
            state_reg <= STATE_MUL;
          end else begin
            state_reg   <= STATE_IDLE;
            refused_reg <= 1'b1;
            if (pick_host) begin
              host_pend_reg <= 1'b0;
            end else begin
              loop_pend_reg <= 1'b0;
            end
          end
        end
        STATE_MUL: begin
          prep_qi_reg    <= {qi_high, qi_low[14:0]};
          prep_carry_reg <= qi_low[16:15];
          prep_bit_reg   <= prep_q_reg[Q_W-1];
          prep_q_reg     <= {prep_q_reg[Q_W-2:0], prep_q_reg[Q_W-1]};
          if (count_reg == 5'd1) begin
            state_reg <= STATE_ADD;
            count_reg <= 5'd0;
          end else begin
            count_reg <= count_reg - 5'd1;
          end
        end
        STATE_ADD: begin
          count_reg <= count_reg + 5'd1;
          if (count_reg == 5'd0) begin
            prep_qi_reg[29:15] <= qi_high;
          end
          if (count_reg == 5'd5) begin
            new_grid_sec_reg  <= add_sec;
            new_grid_ns_reg   <= add_ns;
            new_grid_frac_reg <= add_frac;
          end
          if (count_reg == 5'd6) begin
            new_shift_sec_reg <= add_sec;
            new_shift_ns_reg  <= add_ns;
          end
          if (count_reg == 5'd7) begin
            new_sec_less_reg     <= new_shift_sec_reg[15:0] - {15'd0, shift_ns_zero};
            new_neg_ns_reg[14:0] <= neg_lo[14:0];
            neg_borrow_reg       <= neg_lo[15];
          end
          if (count_reg == 5'd8) begin
            new_neg_ns_reg[29:15] <= shift_ns_zero ? 15'd0 : neg_hi;
            if (shift_ns_zero) begin
              new_neg_ns_reg[14:0] <= 15'd0;
            end
          end
          if (count_reg == 5'd11) begin
            new_total_sec_reg  <= add_sec;
            new_total_ns_reg   <= add_ns;
            new_total_frac_reg <= add_frac;
            state_reg          <= STATE_READY;
          end
        end
        default: begin
          if (apply_now) begin
            state_reg <= STATE_IDLE;
          end
        end
      endcase

      // APPLY
      if (apply_now) begin
        grid_sec_reg         <= new_grid_sec_reg;
        grid_ns_reg          <= new_grid_ns_reg;
        grid_frac_reg        <= new_grid_frac_reg;
        shift_sec_off_reg    <= new_shift_sec_reg;
        shift_ns_off_reg     <= new_shift_ns_reg;
        total_sec_reg        <= new_total_sec_reg;
        total_ns_reg         <= new_total_ns_reg;
        total_frac_reg       <= new_total_frac_reg;
        applied_sec_reg      <= prep_sec_reg;
        applied_ns_reg       <= prep_qi_reg;
        applied_ns_less_reg  <= prep_qi_reg - NS_PER_SEC;
        applied_q_reg        <= prep_q_reg;
        applied_eps_less_reg <= active_eps - prep_q_reg;
        if (source_host_reg) begin
          host_pend_reg <= 1'b0;
          if (loop_pend_reg) begin
            loop_pend_reg <= 1'b0;
            refused_reg   <= 1'b1;
          end
        end else begin
          loop_pend_reg <= 1'b0;
        end
      end

      // STEP SPACING
      // The flag opens 2^GAP_W cycles after the apply cycle, so a ready
      // step waits in STATE_READY for the first tick after that.
      if (apply_now) begin
        gap_left_reg <= {GAP_W{1'b1}};
        gap_open_reg <= 1'b0;
      end else if (gap_left_reg != {GAP_W{1'b0}}) begin
        gap_left_reg <= gap_left_reg - {{(GAP_W - 1) {1'b0}}, 1'b1};
        if (gap_left_reg == {{(GAP_W - 1) {1'b0}}, 1'b1}) begin
          gap_open_reg <= 1'b1;
        end
      end

      // SHIFT FOR THE PULSE OUTPUTS
      // The prepared values are only replaced by a new preparation, which
      // takes longer than the wait.
      if (apply_now) begin
        pulse_wait_reg <= PULSE_SHIFT_DELAY;
      end else if (pulse_wait_reg != 4'd0) begin
        pulse_wait_reg <= pulse_wait_reg - 4'd1;
      end
      if (pulse_wait_reg == 4'd1) begin
        sec_less_off_reg <= new_sec_less_reg;
        neg_ns_off_reg   <= new_neg_ns_reg;
      end

      // NEW REQUESTS
      // A request restarts the preparation, which then takes the host's
      // request first.
      if (host_go) begin
        host_pend_reg <= 1'b1;
        host_sec_reg  <= host_sec;
        host_q_reg    <= host_intervals;
        host_ns_reg   <= host_ns;
        host_frac_reg <= host_frac;
      end
      if (loop_valid) begin
        loop_pend_reg   <= 1'b1;
        loop_amount_reg <= loop_amount;
      end
      if ((new_request && !apply_now) || (interval_switch && state_reg != STATE_IDLE)) begin
        state_reg <= STATE_CHECK;
      end
    end
  end

  assign grid_offset_sec   = grid_sec_reg;
  assign grid_offset_ns    = grid_ns_reg;
  assign grid_offset_frac  = grid_frac_reg;
  assign total_offset_sec  = total_sec_reg;
  assign total_offset_ns   = total_ns_reg;
  assign total_offset_frac = total_frac_reg;
  assign shift_sec_less    = sec_less_off_reg;
  assign shift_neg_ns      = neg_ns_off_reg;
  assign offset_switch     = switch_reg;
  assign shift_apply       = apply_reg;
  assign shift_sec         = applied_sec_reg;
  assign shift_ns          = applied_ns_reg;
  assign shift_ns_less     = applied_ns_less_reg;
  assign shift_intervals   = applied_q_reg;
  assign shift_eps_less    = applied_eps_less_reg;
  assign step_applied      = apply_reg;
  assign step_refused      = refused_reg;
  assign host_pending      = host_pend_reg;
  assign loop_pending      = loop_pend_reg;

endmodule
