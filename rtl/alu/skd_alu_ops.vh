// Opcodes and instruction fields of the skd_alu microprogram.
`ifndef SKD_ALU_OPS_VH
`define SKD_ALU_OPS_VH

// INSTRUCTION WORD
`define SKD_ALU_WORD_W      51
`define SKD_ALU_PC_W        12
`define SKD_ALU_OP          50:44
`define SKD_ALU_RD          43:38
`define SKD_ALU_RA          37:32
`define SKD_ALU_IMM         31:0
`define SKD_ALU_RB          5:0
`define SKD_ALU_SEL_A_HIGH  6
`define SKD_ALU_SEL_A_SIGNED 7
`define SKD_ALU_SEL_B_HIGH  8
`define SKD_ALU_SEL_B_SIGNED 9
`define SKD_ALU_MUL_SHIFT   17:12
`define SKD_ALU_OFFSET      31:20
`define SKD_ALU_TARGET      31:20

// OPCODES
`define SKD_OP_NOP    7'd0
`define SKD_OP_END    7'd1
`define SKD_OP_BR     7'd2
`define SKD_OP_CALL   7'd3
`define SKD_OP_RET    7'd4
`define SKD_OP_BEQZ   7'd5
`define SKD_OP_BNEZ   7'd6
`define SKD_OP_BLTZ   7'd7
`define SKD_OP_BGEZ   7'd8
`define SKD_OP_BLEZ   7'd9
`define SKD_OP_BGTZ   7'd10
`define SKD_OP_ADD    7'd16
`define SKD_OP_SUB    7'd17
`define SKD_OP_ADDS   7'd18
`define SKD_OP_SUBS   7'd19
`define SKD_OP_ADDC   7'd20
`define SKD_OP_ADC    7'd21
`define SKD_OP_SUBC   7'd22
`define SKD_OP_SBC    7'd23
`define SKD_OP_ADDI   7'd24
`define SKD_OP_AND    7'd25
`define SKD_OP_OR     7'd26
`define SKD_OP_XOR    7'd27
`define SKD_OP_ANDI   7'd28
`define SKD_OP_ORI    7'd29
`define SKD_OP_XORI   7'd30
`define SKD_OP_LIH    7'd31
`define SKD_OP_SLT    7'd32
`define SKD_OP_SLTU   7'd33
`define SKD_OP_MIN    7'd34
`define SKD_OP_MAX    7'd35
`define SKD_OP_SHL    7'd40
`define SKD_OP_SHR    7'd41
`define SKD_OP_SAR    7'd42
`define SKD_OP_SHLS   7'd43
`define SKD_OP_SHLV   7'd44
`define SKD_OP_SHRV   7'd45
`define SKD_OP_SARV   7'd46
`define SKD_OP_SHLSV  7'd47
`define SKD_OP_CLZ    7'd48
`define SKD_OP_CTZ    7'd49
`define SKD_OP_RSEED  7'd50
`define SKD_OP_MUL    7'd56
`define SKD_OP_MULSL  7'd57
`define SKD_OP_LD     7'd60
`define SKD_OP_ST     7'd61

// SATURATION FLAGS
`define SKD_ALU_SAT_W       5
`define SKD_ALU_SAT_ADD     0
`define SKD_ALU_SAT_SUB     1
`define SKD_ALU_SAT_MUL     2
`define SKD_ALU_SAT_SHIFT   3
`define SKD_ALU_SAT_RECIP   4

`endif
