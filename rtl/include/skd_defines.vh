// Shared widths, fields and codes of the Skiddaw-GNSSDO block.
`ifndef SKD_DEFINES_VH
`define SKD_DEFINES_VH

// TIME OF DAY (port and record format)
`define SKD_SEC_W          48
`define SKD_NS_W           30
`define SKD_FRAC_W         16
`define SKD_TIME_W         94        // {sec, ns, frac}
`define SKD_TIME_FRAC_LSB  0
`define SKD_TIME_NS_LSB    16
`define SKD_TIME_SEC_LSB   46
`define SKD_NS_PER_SEC     30'd1000000000

// TIME OF DAY (internal fraction below 2^-48 ns, mod-12 digit)
`define SKD_TOD_FRAC_W     48
`define SKD_TOD_SUB_W      4         // 0 to 11, units of 2^-48/12 ns
`define SKD_RATE_W         32        // signed, 2^-48 per LSB
`define SKD_SLEW_W         48        // slew bound and remainder, 2^-48/12 ns units

// COARSE COUNT AND FINE UNITS
`define SKD_COARSE_W       32
`define SKD_FINE_W         18        // 2^-16 ns, 0 to SKD_PERIOD_FINE
`define SKD_PERIOD_FINE    18'd136533
`define SKD_LAT_W          24        // latency estimate, 2^-16 ns, unsigned
`define SKD_OFFSET_W       26        // signed event-to-edge offset, 2^-16 ns
`define SKD_CODE_W         8
`define SKD_CH_W           5
`define SKD_HIST_DEPTH     128       // ToD history entries
`define SKD_HIST_ADDR_W    7

// CHANNEL NUMBERING (user 0 to N_IN-1, then GNSS, oscillator B, fiber marks)
`define SKD_CH_GNSS(n_in)     ((n_in))
`define SKD_CH_B(n_in)        ((n_in) + 1)
`define SKD_CH_FIB(n_in, p)   ((n_in) + 2 + (p))

// FIBER PORTS
`define SKD_FIB_W          2         // port number
`define SKD_TAG_W          16        // exchange and epoch tag
`define SKD_GEN_W          8         // time generation (steps and slews)
`define SKD_STEP_GEN_W     2         // step generation of the reorder keys
`define SKD_BOUND_W        34        // delivery bound {step generation, key}
`define SKD_DIFF_W         64        // signed time differences, fine units
`define SKD_PHASE_W        30        // link mark phase, ns
`define SKD_BYTE_W         8
`define SKD_TWT_MASTER_TYPE  8'h4D
`define SKD_TWT_REPLY_TYPE   8'h52
`define SKD_TWT_MASTER_LEN   40
`define SKD_TWT_REPLY_LEN    45
`define SKD_TWT_PORT_STRIDE  10'h100

// STREAM RECORD FIELDS (128 bits)
`define SKD_REC_W          128
`define SKD_REC_TIME       93:0
`define SKD_REC_CHANNEL    100:96
`define SKD_REC_FLAGS      111:104
`define SKD_REC_SEQ        127:112
`define SKD_FLAG_W         8
`define SKD_FLAG_UNCAL     0
`define SKD_FLAG_COLLIDE   1
`define SKD_FLAG_LOSS      2
`define SKD_FLAG_LAT_RANGE 3

// LOOPBACK DECISION KINDS
`define SKD_LBK_SAMPLE     2'd0
`define SKD_LBK_COLLIDE    2'd1
`define SKD_LBK_MISSING    2'd2

// HOST REGISTER WINDOWS (byte address bits 15:10)
`define SKD_AXI_ADDR_W     16
`define SKD_REG_ADDR_W     10        // byte address inside a unit window
`define SKD_REG_DATA_W     32
`define SKD_WIN_CSR        6'd0      // 0x0000
`define SKD_WIN_TOD        6'd1      // 0x0400
`define SKD_WIN_TSC        6'd2      // 0x0800
`define SKD_WIN_DNL        6'd3      // 0x0C00
`define SKD_WIN_LBK        6'd4      // 0x1000
`define SKD_WIN_GREF       6'd5      // 0x1400
`define SKD_WIN_PM         6'd6      // 0x1800
`define SKD_WIN_ALU        6'd7      // 0x1C00
`define SKD_WIN_AVAR       6'd8      // 0x2000
`define SKD_WIN_ENS        6'd9      // 0x2400
`define SKD_WIN_SRV        6'd10     // 0x2800
`define SKD_WIN_TWT        6'd11     // 0x2C00
`define SKD_NUM_UNIT_WIN   11        // windows 1 to 11 are forwarded to units
`define SKD_REG_ACK_MAX    16        // cycles from request to acknowledge

// MICROPROGRAM LOAD/STORE SPACE (64-bit word addresses)
`define SKD_LS_ADDR_W      12
`define SKD_LS_DATA_W      64
`define SKD_LS_RD_LATENCY  2         // ls_rdata valid two cycles after ls_rd
`define SKD_LS_BASE_TOD    12'h000   // 0x000 to 0x03F
`define SKD_LS_BASE_GREF   12'h040   // 0x040 to 0x07F
`define SKD_LS_BASE_PM     12'h080   // 0x080 to 0x0BF
`define SKD_LS_BASE_SRV    12'h100   // 0x100 to 0x1FF
`define SKD_LS_BASE_ENS    12'h200   // 0x200 to 0x2FF
`define SKD_LS_BASE_AVAR   12'h300   // 0x300 to 0x7FF

// INTERRUPT SOURCES (bit of the interrupt status register)
`define SKD_IRQ_W              17
`define SKD_IRQ_EPOCH          0
`define SKD_IRQ_CAL_DONE       1
`define SKD_IRQ_CAL_ERROR      2
`define SKD_IRQ_LOCK           3
`define SKD_IRQ_HOLDOVER       4
`define SKD_IRQ_STREAM_LOSS    5
`define SKD_IRQ_CAPTURE_DROP   6
`define SKD_IRQ_SATURATION     7
`define SKD_IRQ_OVERRUN        8
`define SKD_IRQ_DAC_LIMIT      9
`define SKD_IRQ_STEP_DONE      10
`define SKD_IRQ_STEP_REFUSED   11
`define SKD_IRQ_PULSE_SKIPPED  12
`define SKD_IRQ_LBK_FAULT      13
`define SKD_IRQ_MEMBER_DROP    14
`define SKD_IRQ_CONFIG_ERROR   15
`define SKD_IRQ_FIBER          16

`endif
