// Microcoded fixed-point sequencer of the statistics engine.
`include "skd_defines.vh"
`include "skd_alu_ops.vh"

module skd_alu (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       program_start,
    output wire                       m_ls_rd,
    output wire                       m_ls_wr,
    output wire [ `SKD_LS_ADDR_W-1:0] m_ls_addr,
    output wire [ `SKD_LS_DATA_W-1:0] m_ls_wdata,
    input  wire [ `SKD_LS_DATA_W-1:0] m_ls_rdata,
    output wire                       saturation,
    output wire                       overrun,
    input  wire                       s_reg_req,
    input  wire                       s_reg_write,
    input  wire [`SKD_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`SKD_REG_DATA_W-1:0] s_reg_wdata,
    output wire                       s_reg_ack,
    output wire [`SKD_REG_DATA_W-1:0] s_reg_rdata,
    output wire                       s_reg_err
);

  localparam WORD_W = `SKD_ALU_WORD_W;
  localparam PC_W = `SKD_ALU_PC_W;
  localparam DATA_W = `SKD_LS_DATA_W;
  localparam REG_ADDR_W = 6;
  localparam STACK_DEPTH = 4;
  localparam STACK_PTR_W = 3;
  localparam CYCLE_W = 16;
  localparam COUNT_W = 32;
  localparam [CYCLE_W-1:0] CYCLE_LIMIT = {CYCLE_W{1'b1}};

  // HOST REGISTER OFFSETS
  localparam [`SKD_REG_ADDR_W-1:0] REG_STATUS = 10'h000;
  localparam [`SKD_REG_ADDR_W-1:0] REG_SAT_FLAGS = 10'h004;
  localparam [`SKD_REG_ADDR_W-1:0] REG_OVERRUN_COUNT = 10'h008;
  localparam [`SKD_REG_ADDR_W-1:0] REG_RUN_COUNT = 10'h00C;
  localparam [`SKD_REG_ADDR_W-1:0] REG_LAST_CYCLES = 10'h010;
  localparam [`SKD_REG_ADDR_W-1:0] REG_WORST_CYCLES = 10'h014;
  localparam [`SKD_REG_ADDR_W-1:0] REG_TIMEOUT_COUNT = 10'h018;

  // STATUS BITS
  localparam STATUS_RUNNING = 0;
  localparam STATUS_OVERRUN = 1;
  localparam STATUS_TIMEOUT = 2;

  // RUN CONTROL
  reg run_reg;
  reg run_next;
  reg after_reset_reg;
  reg [CYCLE_W-1:0] cycle_reg;
  reg [CYCLE_W-1:0] cycle_next;

  // FETCH
  reg [PC_W-1:0] pc_reg;
  reg [PC_W-1:0] pc_next;
  reg fetch_reg;
  reg fetch_next;
  reg [WORD_W-1:0] ir_reg;
  reg ir_valid_reg;
  reg ir_valid_next;
  wire [WORD_W-1:0] rom_data;

  // RETURN STACK
  reg [PC_W-1:0] stack_reg[0:STACK_DEPTH-1];
  reg [STACK_PTR_W-1:0] stack_ptr_reg;
  reg [STACK_PTR_W-1:0] stack_ptr_next;

  // E1 STAGE
  reg e1_exec_reg;
  reg e1_mul_reg;
  reg e1_load_reg;
  reg e1_store_reg;
  reg e1_branch_reg;
  reg [6:0] e1_op_reg;
  reg [REG_ADDR_W-1:0] e1_rd_reg;
  reg [DATA_W-1:0] e1_a_reg;
  reg e1_a_zero_reg;
  reg [DATA_W-1:0] e1_b_reg;
  reg [31:0] e1_imm_reg;
  reg [DATA_W-1:0] e1_addend_reg;
  reg e1_subtract_reg;
  reg e1_carry_in_reg;
  reg [31:0] e1_half_a_reg;
  reg [31:0] e1_half_b_reg;

  // LOAD PIPELINE (E2 to E4)
  reg load_e2_reg;
  reg load_e3_reg;
  reg load_e4_reg;
  reg [REG_ADDR_W-1:0] load_rd_e2_reg;
  reg [REG_ADDR_W-1:0] load_rd_e3_reg;
  reg [REG_ADDR_W-1:0] load_rd_e4_reg;
  reg [REG_ADDR_W-1:0] mul_rd_e2_reg;
  reg [REG_ADDR_W-1:0] mul_rd_e3_reg;
  reg [REG_ADDR_W-1:0] mul_rd_e4_reg;

  // LOAD/STORE PORT
  reg ls_rd_reg;
  reg ls_wr_reg;
  reg [`SKD_LS_ADDR_W-1:0] ls_addr_reg;
  reg [DATA_W-1:0] ls_wdata_reg;

  // FLAGS
  reg carry_reg;
  reg [`SKD_ALU_SAT_W-1:0] sat_reg;
  reg [`SKD_ALU_SAT_W-1:0] sat_next;
  reg saturation_reg;
  reg overrun_reg;

  // HOST STATE
  reg overrun_seen_reg;
  reg timeout_seen_reg;
  wire [COUNT_W-1:0] overrun_count;
  wire [COUNT_W-1:0] run_count;
  wire [COUNT_W-1:0] timeout_count;
  reg [CYCLE_W-1:0] last_cycles_reg;
  reg [CYCLE_W-1:0] worst_cycles_reg;
  reg reg_ack_reg;
  reg reg_err_reg;
  reg [`SKD_REG_DATA_W-1:0] reg_rdata_reg;

  // DECODE
  wire [6:0] op = ir_reg[`SKD_ALU_OP];
  wire [REG_ADDR_W-1:0] rd = ir_reg[`SKD_ALU_RD];
  wire [REG_ADDR_W-1:0] ra = ir_reg[`SKD_ALU_RA];
  wire [31:0] imm = ir_reg[`SKD_ALU_IMM];
  wire [REG_ADDR_W-1:0] rb = imm[`SKD_ALU_RB];
  wire [PC_W-1:0] target = imm[`SKD_ALU_TARGET];

  wire op_branch = (op >= `SKD_OP_BEQZ) && (op <= `SKD_OP_BGTZ);
  wire op_exec = (op >= `SKD_OP_ADD) && (op <= `SKD_OP_RSEED);
  wire op_mul = (op == `SKD_OP_MUL) || (op == `SKD_OP_MULSL);
  wire op_immediate = (op == `SKD_OP_ADDI) || (op == `SKD_OP_ANDI) ||
                      (op == `SKD_OP_ORI) || (op == `SKD_OP_XORI);
  wire op_subtract = (op == `SKD_OP_SUB) || (op == `SKD_OP_SUBS) || (op == `SKD_OP_SUBC) ||
                     (op == `SKD_OP_SBC) || (op == `SKD_OP_SLT) || (op == `SKD_OP_SLTU) ||
                     (op == `SKD_OP_MIN) || (op == `SKD_OP_MAX);
  wire op_carry_in = (op == `SKD_OP_ADC) || (op == `SKD_OP_SBC);

  // A conditional branch resolves in E1 and annuls the instruction in D.
  wire e1_zero = e1_a_zero_reg;
  wire e1_negative = e1_a_reg[DATA_W-1];
  reg e1_condition;

  always @(*) begin
    case (e1_op_reg)
      `SKD_OP_BEQZ: e1_condition = e1_zero;
      `SKD_OP_BNEZ: e1_condition = !e1_zero;
      `SKD_OP_BLTZ: e1_condition = e1_negative;
      `SKD_OP_BGEZ: e1_condition = !e1_negative;
      `SKD_OP_BLEZ: e1_condition = e1_negative || e1_zero;
      default:      e1_condition = !e1_negative && !e1_zero;
    endcase
  end

  wire e1_taken = e1_branch_reg && e1_condition;
  wire [PC_W-1:0] e1_target = e1_imm_reg[`SKD_ALU_TARGET];
  wire issue = ir_valid_reg && !e1_taken;

  // RUN CONTROL
  wire start_accept = program_start && !run_reg && !after_reset_reg;
  wire start_overrun = program_start && run_reg && !after_reset_reg;
  wire issue_end = issue && (op == `SKD_OP_END);
  wire run_timeout = run_reg && !issue_end && (cycle_reg == CYCLE_LIMIT - 1'b1);
  wire run_done = run_reg && (issue_end || run_timeout);
  wire [CYCLE_W-1:0] run_cycles = cycle_reg + 1'b1;

  always @(*) begin
    run_next       = run_reg;
    cycle_next     = cycle_reg;
    pc_next        = pc_reg;
    fetch_next     = fetch_reg;
    ir_valid_next  = fetch_reg;
    stack_ptr_next = stack_ptr_reg;
    if (run_reg) begin
      cycle_next = cycle_reg + 1'b1;
    end
    if (fetch_reg) begin
      pc_next = pc_reg + 1'b1;
    end

    // control transfers
    if (e1_taken) begin
      pc_next       = e1_target;
      ir_valid_next = 1'b0;
    end else if (issue) begin
      case (op)
        `SKD_OP_BR: begin
          pc_next       = target;
          ir_valid_next = 1'b0;
        end
        `SKD_OP_CALL: begin
          pc_next        = target;
          ir_valid_next  = 1'b0;
          stack_ptr_next = stack_ptr_reg + 1'b1;
        end
        `SKD_OP_RET: begin
          pc_next        = stack_reg[stack_ptr_reg[1:0]-1'b1];
          ir_valid_next  = 1'b0;
          stack_ptr_next = stack_ptr_reg - 1'b1;
        end
        default: begin
        end
      endcase
    end

    // start and stop
    if (run_done) begin
      run_next      = 1'b0;
      fetch_next    = 1'b0;
      ir_valid_next = 1'b0;
    end
    if (start_accept) begin
      run_next       = 1'b1;
      cycle_next     = {CYCLE_W{1'b0}};
      pc_next        = {PC_W{1'b0}};
      fetch_next     = 1'b1;
      ir_valid_next  = 1'b0;
      stack_ptr_next = {STACK_PTR_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      run_reg         <= 1'b0;
      after_reset_reg <= 1'b1;
      cycle_reg       <= {CYCLE_W{1'b0}};
      pc_reg          <= {PC_W{1'b0}};
      fetch_reg       <= 1'b0;
      ir_valid_reg    <= 1'b0;
      stack_ptr_reg   <= {STACK_PTR_W{1'b0}};
    end else begin
      run_reg         <= run_next;
      after_reset_reg <= 1'b0;
      cycle_reg       <= cycle_next;
      pc_reg          <= pc_next;
      fetch_reg       <= fetch_next;
      ir_valid_reg    <= ir_valid_next;
      stack_ptr_reg   <= stack_ptr_next;
    end
  end

  // The return address is pc_reg, which runs one word ahead of the
  // instruction in D.
  always @(posedge clk) begin
    ir_reg <= rom_data;
    if (issue && (op == `SKD_OP_CALL) && !run_done) begin
      stack_reg[stack_ptr_reg[1:0]] <= pc_reg;
    end
  end

  skd_alu_rom u_rom (
      .addr(pc_reg),
      .data(rom_data)
  );

  // REGISTER FILE
  wire [    DATA_W-1:0] read_a_data;
  wire [    DATA_W-1:0] read_b_data;
  wire                  exec_write_en;
  wire [REG_ADDR_W-1:0] exec_write_addr;
  wire [    DATA_W-1:0] exec_write_data;
  wire                  mul_valid;
  wire [    DATA_W-1:0] mul_result;
  wire                  mul_clamped;
  wire                  late_write_en = load_e4_reg || (mul_valid && (mul_rd_e4_reg != 0));
  wire [REG_ADDR_W-1:0] late_write_addr = load_e4_reg ? load_rd_e4_reg : mul_rd_e4_reg;
  wire [    DATA_W-1:0] late_write_data = load_e4_reg ? m_ls_rdata : mul_result;

  skd_alu_regfile u_regfile (
      .clk         (clk),
      .rst         (rst),
      .read_a_addr (ra),
      .read_a_data (read_a_data),
      .read_b_addr (rb),
      .read_b_data (read_b_data),
      .write_a_en  (exec_write_en),
      .write_a_addr(exec_write_addr),
      .write_a_data(exec_write_data),
      .write_l_en  (late_write_en),
      .write_l_addr(late_write_addr),
      .write_l_data(late_write_data)
  );

  // ISSUE TO E1
  always @(posedge clk) begin
    if (rst) begin
      e1_exec_reg   <= 1'b0;
      e1_mul_reg    <= 1'b0;
      e1_load_reg   <= 1'b0;
      e1_store_reg  <= 1'b0;
      e1_branch_reg <= 1'b0;
    end else begin
      e1_exec_reg   <= issue && op_exec;
      e1_mul_reg    <= issue && op_mul;
      e1_load_reg   <= issue && (op == `SKD_OP_LD);
      e1_store_reg  <= issue && (op == `SKD_OP_ST);
      e1_branch_reg <= issue && op_branch;
    end
  end

  // The addend of the adder, the multiplier halves and the zero test of a
  // branch are formed here, so that E1 starts its add, its products and the
  // branch decision straight from registers.
  wire [DATA_W-1:0] addend = op_immediate ? {{32{imm[31]}}, imm} : read_b_data;

  always @(posedge clk) begin
    e1_op_reg       <= op;
    e1_rd_reg       <= rd;
    e1_a_reg        <= read_a_data;
    e1_a_zero_reg   <= (read_a_data == {DATA_W{1'b0}});
    e1_b_reg        <= read_b_data;
    e1_imm_reg      <= imm;
    e1_addend_reg   <= op_subtract ? ~addend : addend;
    e1_subtract_reg <= op_subtract;
    e1_carry_in_reg <= op_carry_in;
    e1_half_a_reg   <= imm[`SKD_ALU_SEL_A_HIGH] ? read_a_data[63:32] : read_a_data[31:0];
    e1_half_b_reg   <= imm[`SKD_ALU_SEL_B_HIGH] ? read_b_data[63:32] : read_b_data[31:0];
  end

  // CLASS A
  wire                      carry_write;
  wire                      carry_value;
  wire [`SKD_ALU_SAT_W-1:0] exec_clamped;

  skd_alu_exec u_exec (
      .clk        (clk),
      .rst        (rst),
      .issue      (e1_exec_reg),
      .op         (e1_op_reg),
      .rd         (e1_rd_reg),
      .operand_a  (e1_a_reg),
      .operand_b  (e1_b_reg),
      .addend     (e1_addend_reg),
      .subtract   (e1_subtract_reg),
      .add_carry  (e1_carry_in_reg),
      .imm        (e1_imm_reg),
      .carry_flag (carry_reg),
      .write_en   (exec_write_en),
      .write_addr (exec_write_addr),
      .write_data (exec_write_data),
      .carry_write(carry_write),
      .carry_next (carry_value),
      .clamped    (exec_clamped)
  );

  always @(posedge clk) begin
    if (rst) begin
      carry_reg <= 1'b0;
    end else if (carry_write) begin
      carry_reg <= carry_value;
    end
  end

  // CLASS M
  skd_alu_mul u_mul (
      .clk         (clk),
      .rst         (rst),
      .issue       (e1_mul_reg),
      .saturate    (e1_op_reg == `SKD_OP_MULSL),
      .signed_a    (e1_imm_reg[`SKD_ALU_SEL_A_SIGNED]),
      .signed_b    (e1_imm_reg[`SKD_ALU_SEL_B_SIGNED]),
      .shift       (e1_imm_reg[`SKD_ALU_MUL_SHIFT]),
      .half_a      (e1_half_a_reg),
      .half_b      (e1_half_b_reg),
      .result_valid(mul_valid),
      .result      (mul_result),
      .clamped     (mul_clamped)
  );

  // CLASS L AND STORES
  wire [`SKD_LS_ADDR_W-1:0] ls_address = e1_a_reg[`SKD_LS_ADDR_W-1:0] + e1_imm_reg[`SKD_ALU_OFFSET];

  always @(posedge clk) begin
    if (rst) begin
      ls_rd_reg   <= 1'b0;
      ls_wr_reg   <= 1'b0;
      load_e2_reg <= 1'b0;
      load_e3_reg <= 1'b0;
      load_e4_reg <= 1'b0;
    end else begin
      ls_rd_reg   <= e1_load_reg;
      ls_wr_reg   <= e1_store_reg;
      load_e2_reg <= e1_load_reg && (e1_rd_reg != 0);
      load_e3_reg <= load_e2_reg;
      load_e4_reg <= load_e3_reg;
    end
  end

  always @(posedge clk) begin
    ls_addr_reg    <= (e1_load_reg || e1_store_reg) ? ls_address : {`SKD_LS_ADDR_W{1'b0}};
    ls_wdata_reg   <= e1_store_reg ? e1_b_reg : {DATA_W{1'b0}};
    load_rd_e2_reg <= e1_rd_reg;
    load_rd_e3_reg <= load_rd_e2_reg;
    load_rd_e4_reg <= load_rd_e3_reg;
    mul_rd_e2_reg  <= e1_rd_reg;
    mul_rd_e3_reg  <= mul_rd_e2_reg;
    mul_rd_e4_reg  <= mul_rd_e3_reg;
  end

  assign m_ls_rd = ls_rd_reg & ~rst;
  assign m_ls_wr = ls_wr_reg & ~rst;
  assign m_ls_addr = ls_addr_reg;
  assign m_ls_wdata = ls_wdata_reg;

  // SATURATION FLAGS
  wire [`SKD_ALU_SAT_W-1:0] sat_set = exec_clamped | ({`SKD_ALU_SAT_W{mul_clamped}} &
                                                      (1 << `SKD_ALU_SAT_MUL));
  wire sat_clear_write = s_reg_req && s_reg_write && (s_reg_addr == REG_SAT_FLAGS) && !after_reset_reg;
  wire [`SKD_ALU_SAT_W-1:0] sat_clear = sat_clear_write ? s_reg_wdata[`SKD_ALU_SAT_W-1:0] :
                                                          {`SKD_ALU_SAT_W{1'b0}};
  wire [`SKD_ALU_SAT_W-1:0] sat_kept = sat_reg & ~sat_clear;

  always @(*) begin
    sat_next = sat_kept | sat_set;
  end

  always @(posedge clk) begin
    if (rst) begin
      sat_reg        <= {`SKD_ALU_SAT_W{1'b0}};
      saturation_reg <= 1'b0;
      overrun_reg    <= 1'b0;
    end else begin
      sat_reg        <= sat_next;
      saturation_reg <= |(sat_set & ~sat_kept);
      overrun_reg    <= start_overrun;
    end
  end

  assign saturation = saturation_reg;
  assign overrun = overrun_reg;

  // HOST REGISTERS
  wire host_ok = s_reg_req && !after_reset_reg;
  wire host_write = host_ok && s_reg_write;
  wire status_write = host_write && (s_reg_addr == REG_STATUS);

  always @(posedge clk) begin
    if (rst) begin
      overrun_seen_reg <= 1'b0;
      timeout_seen_reg <= 1'b0;
      last_cycles_reg  <= {CYCLE_W{1'b0}};
      worst_cycles_reg <= {CYCLE_W{1'b0}};
    end else begin
      // status bits, write one to clear, an event in the same cycle wins
      overrun_seen_reg <= start_overrun ||
          (overrun_seen_reg && !(status_write && s_reg_wdata[STATUS_OVERRUN]));
      timeout_seen_reg <= run_timeout ||
          (timeout_seen_reg && !(status_write && s_reg_wdata[STATUS_TIMEOUT]));

      // cycle counts of the last and the worst run
      if (run_done) begin
        last_cycles_reg <= run_cycles;
      end
      if (run_done && (run_cycles > worst_cycles_reg)) begin
        worst_cycles_reg <= run_cycles;
      end else if (host_write && (s_reg_addr == REG_WORST_CYCLES)) begin
        worst_cycles_reg <= {CYCLE_W{1'b0}};
      end
    end
  end

  // counters saturate and clear on any write, an event in the same cycle wins
  skd_event_counter #(
      .WIDTH     (COUNT_W),
      .CLEAR_RULE("EVENT_WINS")
  ) u_overrun_count (
      .clk  (clk),
      .rst  (rst),
      .clear(host_write && (s_reg_addr == REG_OVERRUN_COUNT)),
      .step (start_overrun),
      .count(overrun_count)
  );

  skd_event_counter #(
      .WIDTH     (COUNT_W),
      .CLEAR_RULE("EVENT_WINS")
  ) u_run_count (
      .clk  (clk),
      .rst  (rst),
      .clear(host_write && (s_reg_addr == REG_RUN_COUNT)),
      .step (run_done),
      .count(run_count)
  );

  skd_event_counter #(
      .WIDTH     (COUNT_W),
      .CLEAR_RULE("EVENT_WINS")
  ) u_timeout_count (
      .clk  (clk),
      .rst  (rst),
      .clear(host_write && (s_reg_addr == REG_TIMEOUT_COUNT)),
      .step (run_timeout),
      .count(timeout_count)
  );

  reg [`SKD_REG_DATA_W-1:0] reg_read_value;
  reg                       reg_unmapped;

  always @(*) begin
    reg_unmapped = 1'b0;
    case (s_reg_addr)
      REG_STATUS: begin
        reg_read_value                 = {`SKD_REG_DATA_W{1'b0}};
        reg_read_value[STATUS_RUNNING] = run_reg;
        reg_read_value[STATUS_OVERRUN] = overrun_seen_reg;
        reg_read_value[STATUS_TIMEOUT] = timeout_seen_reg;
      end
      REG_SAT_FLAGS: reg_read_value = {{(`SKD_REG_DATA_W - `SKD_ALU_SAT_W) {1'b0}}, sat_reg};
      REG_OVERRUN_COUNT: reg_read_value = overrun_count;
      REG_RUN_COUNT: reg_read_value = run_count;
      REG_LAST_CYCLES: reg_read_value = {16'd0, last_cycles_reg};
      REG_WORST_CYCLES: reg_read_value = {16'd0, worst_cycles_reg};
      REG_TIMEOUT_COUNT: reg_read_value = timeout_count;
      default: begin
        reg_read_value = {`SKD_REG_DATA_W{1'b0}};
        reg_unmapped   = 1'b1;
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      reg_ack_reg   <= 1'b0;
      reg_err_reg   <= 1'b0;
      reg_rdata_reg <= {`SKD_REG_DATA_W{1'b0}};
    end else begin
      reg_ack_reg   <= host_ok;
      reg_err_reg   <= host_ok && reg_unmapped;
      reg_rdata_reg <= (host_ok && !s_reg_write) ? reg_read_value : {`SKD_REG_DATA_W{1'b0}};
    end
  end

  assign s_reg_ack   = reg_ack_reg & ~rst;
  assign s_reg_err   = reg_err_reg;
  assign s_reg_rdata = reg_rdata_reg;

endmodule
