skd_srv registers
=================

Window 0x2800. Configuration registers are shadowed: a write lands in the
shadow copy, a read returns the shadow copy, and the loop takes the value at
the next ``epoch_tick``. Counters saturate at 2^32 - 1 and are cleared by a
write of any value. When an event comes in the cycle of that write, the event
is counted and the write is lost. Unmapped offsets answer with an error.

====== ==================== ====== ========== ======================================
offset name                 access reset      fields
====== ==================== ====== ========== ======================================
0x00   CTRL                 RW     0x0        0 ENABLE (``loop_rate_enable`` and the
                                              servo program), shadowed
0x04   LOOP                 RW     0x606      3:0 TC_LOG2 (m, 4 to 12), 11:8 FIT_LOG2
                                              (h, 4 to 10), shadowed
0x08   EFC_GAIN             RW     1844674    g in 2^-64 per LSB (about 1e-13),
                                              shadowed
0x0C   DAC_MIN              RW     0x00000    19:0 lowest code, shadowed
0x10   DAC_MAX              RW     0xFFFFF    19:0 highest code, shadowed
0x14   DAC_BASE             RW     0x80000    19:0 D_base, shadowed
0x18   SLEW_BOUND_LOW       RW     0x0        31:0 of b (2^-48/12 ns per cycle),
                                              shadowed
0x1C   SLEW_BOUND_HIGH      RW     0x10       15:0 are bits 47:32 of b (reset b =
                                              2^36), shadowed
0x20   ACQ_THRESHOLD        RW     65536      fine units (1 ns), shadowed
0x24   SPI_DIV              RW     4          7:0 cycles per half period of
                                              ``dac_sclk``, shadowed
0x30   STATUS               R/W1C  0x0        0 ``tod_slewing``, 1 DAC frame in
                                              progress, 2 DAC_LIMIT (sticky, write
                                              one to clear), 3 holdover, 4
                                              integrator held: the last run with
                                              ENABLE set did not update the
                                              integrator from e_T (acquisition,
                                              holdover, no valid e_T, a slew seen
                                              or a clamped code), 5 program state
                                              ready
0x34   DAC_CODE             R      0x80000    code of the last frame started
0x38   RATE                 R      0x0        ``loop_rate``
0x3C   DAC_LIMIT_COUNT      RC     0x0        writes of an out-of-range code
0x40   DAC_UPDATE_COUNT     RC     0x0        frames started
0x44   STEP_COUNT           RC     0x0        step requests
0x48   SLEW_COUNT           RC     0x0        slew requests
====== ==================== ====== ========== ======================================

Writes to the read-only offsets 0x34 and 0x38 are ignored without error.
