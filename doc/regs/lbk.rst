Loopback registers (window 0x1000)
==================================

Offsets are bytes within the window. Every register is 32 bits wide. A request
is acknowledged exactly two cycles after it, and a write takes effect at the
end of the cycle before the acknowledge. An offset not listed here, an offset
that is not a multiple of 4, a channel of N_CH or more, and a write to a
read-only register return ``s_reg_err`` (SLVERR) and change nothing.

Shadowed registers read back the last value written. Their values are put in
force at the next epoch tick. A write that lands in the tick cycle itself
takes effect at the tick after. Counters saturate at 2^32 - 1, and a write of
any value clears them. A clear in the cycle of a count wins, and that count is
lost.

Unit registers
--------------

====== ============ ====== =========== ======== ================================================
offset name         access reset       applied  fields
====== ============ ====== =========== ======== ================================================
0x000  ENABLE       RW     0           tick     bit ch: channel ch gets one injection per epoch
0x004  GAIN         RW     0x0000_0502 tick     3:0 ka, 11:8 kb (alpha 2^-ka, beta 2^-kb)
0x008  GATE_HALF    RW     136533      tick     19:0 half-width H in fine units, writes above
                                                273066 are stored as 273066
0x00C  GUARD        RW     64          tick     15:0 guard after a live record, in cycles
0x010  STATUS       RO     0           --       0 gate active, 1 injection open,
                                                12:8 channel of the last injection
0x014  LAT_MAX      RO     0           --       23:0 ``lat_max``, largest announced latency
0x020  SAMPLES      RW     0           at once  SAMPLE decisions
0x024  COLLISIONS   RW     0           at once  COLLIDE decisions
0x028  MISSING      RW     0           at once  MISSING decisions (and kind code 3)
0x02C  SKIPPED      RW     0           at once  slots that could not be placed in their epoch
====== ============ ====== =========== ======== ================================================

Channel registers
-----------------

Channel ch has its register at base + 4 ch, for ch from 0 to N_CH - 1, where
N_CH = N_IN + 2 + N_FIB (22 in the large build, 8 in the small).

====== ============ ====== ======= ======== =======================================================
base   name         access reset   applied  fields
====== ============ ====== ======= ======== =======================================================
0x080  PATH         RW     0       tick     23:0 board path offset D_path, fine units
0x100  START        RW     0       tick     31:0 start of the live window, cycles after the tick
0x180  LENGTH       RW     0       tick     31:0 length of the live window, cycles
0x200  INIT         RW     0       at once  23:0 initial latency, fine units. A write loads the
                                            estimate and clears the drift. A value more
                                            than 4 P_f above the channel's recent
                                            latencies is put in use later (unit notes,
                                            Latency rises).
0x280  ESTIMATE     RO     0       --       31:0 estimate E, signed, fine units
0x300  DRIFT        RO     0       --       31:0 drift V, signed, 2^-kb fine units per epoch
0x380  LAT_USE      RO     0       --       23:0 latency in use, 31 range flag
====== ============ ====== ======= ======== =======================================================
