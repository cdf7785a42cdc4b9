TOD registers
=============

Window 1 (byte base 0x0400). Every register is 32 bits. Shadowed registers
are taken at a tick as the unit section describes. Other registers act at
once.

=========== ================= ====== ========== ==========================================
offset      name              access reset      fields
=========== ================= ====== ========== ==========================================
0x000       CONTROL           W      0          bit 0 SNAPSHOT, bit 1 STEP (go), bit 2 SLEW
                                                (go), reads 0
0x004       STATUS            R      0          bit 0 slewing, 1 host step pending, 2 loop
                                                step pending, 3 interval pending, 4 rate
                                                taken from the loop, 5 bound pending,
                                                6 slew pending
0x008       EVENTS            R/W1C  0          bit 0 config error, 1 step refused, 2 step
                                                done, 3 pulse skipped (sticky)
0x010       SNAP_COARSE       R      0          coarse count of the snapshot
0x014       SNAP_SEC_LO       R      0          seconds 31:0 of the snapshot
0x018       SNAP_SEC_HI       R      0          seconds 47:32 in bits 15:0
0x01C       SNAP_NS           R      0          nanoseconds in bits 29:0
0x020       SNAP_FRAC         R      0          2^-16 ns in bits 15:0
0x030       INTERVAL          RW     10         requested interval, us, bits 19:0
                                                (shadowed, at a whole-second tick)
0x034       INTERVAL_ACTIVE   R      10         interval in force, us
0x038       RATE              RW     0          signed rate, 2^-48 (shadowed)
0x03C       RATE_ACTIVE       R      0          rate in force
0x040       SLEW_BOUND_LO     RW     0          bound bits 31:0, u = 2^-48/12 ns
0x044       SLEW_BOUND_HI     RW     0          bound bits 47:32 in 15:0, the write requests
                                                the bound (shadowed)
0x048       BOUND_ACTIVE_LO   R      0          bound in force, bits 31:0
0x04C       BOUND_ACTIVE_HI   R      0          bound in force, bits 47:32
0x050       STEP_SEC_LO       RW     0          step seconds 31:0
0x054       STEP_SEC_HI       RW     0          step seconds 47:32 (signed) in 15:0
0x058       STEP_INTERVALS    RW     0          whole intervals Q, bits 16:0
0x05C       STEP_NS           RW     0          remainder ns, bits 29:0
0x060       STEP_FRAC         RW     0          remainder 2^-16 ns, bits 15:0
0x068       SLEW_COUNT        RW     0          whole cycles n at the bound
0x06C       SLEW_REM_LO       RW     0          remainder bits 31:0, u
0x070       SLEW_REM_HI       RW     0          remainder bits 47:32 in 15:0, bit 31
                                                negative
0x078       SKIP_TOTAL        R/C    0          skipped targets of all outputs, saturating
0x100+32k   OUT_PERIOD        RW     10^9       output k period, ns (divides 10^9, at least
                                                1,000)
0x104+32k   OUT_PHASE_NS      RW     0          phase ns, below 10^9
0x108+32k   OUT_PHASE_FRAC    RW     0          phase 2^-16 ns, bits 15:0
0x10C+32k   OUT_WIDTH         RW     1          pulse width, cycles, 1 to 65,535
0x110+32k   OUT_ENABLE        RW     0          bit 0 enable, writing 1 restarts the output
0x114+32k   OUT_SKIPPED       R/C    0          skipped targets, saturating
=========== ================= ====== ========== ==========================================

R/C registers are cleared by a write of any value. A write that is refused
(interval, bound, period, phase or width out of range) keeps the old value and
pulses ``config_error``. Output blocks exist for k = 0 to N_OUT - 1. Every
other offset answers with an error.
