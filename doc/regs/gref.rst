GNSS reference registers (0x1400)
=================================

Every access is acknowledged two cycles after its request. An offset not
listed returns SLVERR. Writes to read-only registers are ignored. Counters
saturate at 2^32 - 1 and are cleared by any write.

====== ============= ====== =========== ===========================================
offset name          access reset       fields
====== ============= ====== =========== ===========================================
0x000  CTRL          RW     0           0 ACQUIRE: force acquisition at the next
                                        decision, reads 1 while pending
0x004  STATUS        R/W1C  0x00000001  1:0 mode, 2 last epoch valid, 3 config
                                        pending, 8 FULL_ERROR (W1C), 9
                                        CONFIG_ERROR (W1C), 20:16 FIFO level
0x008  CORRECTION    W      --          31:24 tag, 23:0 signed correction
0x00C  START         R      1096        S in force, cycles after the tick
0x010  WINDOW        RW sh. 6553600     tracking window W, fine units
0x014  GATE          RW sh. 1310720     innovation gate, fine units
0x018  GROWTH        RW sh. 65536       holdover widening per epoch, fine units
0x01C  DEADLINE      RW sh. 1000        29:0 correction deadline, cycles
0x020  LATENCY       RW sh. 200         15:0 worst record latency, cycles
0x024  COUNTS        RW sh. 0x0404      7:0 H (holdover), 15:8 G (lock)
0x030  EARLY         RW     0           counter
0x034  DUPLICATE     RW     0           counter
0x038  MISSING       RW     0           counter
0x03C  NO_CORRECTION RW     0           counter
0x040  OUTLIER       RW     0           counter
0x044  STALE         RW     0           counter
0x048  FULL          RW     0           counter
0x04C  LOST          RW     0           counter
0x050  OFFSET_LO     R      0           corrected offset oc, bits 31:0
0x054  OFFSET_HI     R      0           bits 63:32
0x058  RESIDUAL_LO   R      0           residual e, bits 31:0
0x05C  RESIDUAL_HI   R      0           bits 63:32
====== ============= ====== =========== ===========================================

"sh." marks shadowed registers, applied at a tick as the unit notes say.

Load/store words (0x040 to 0x07F)
---------------------------------

Reads return data two cycles after ``s_ls_rd``. Unlisted words read 0.

====== =========== ====== ============================================================
word   name        access content
====== =========== ====== ============================================================
0x040  STATUS      R      1:0 mode after the decision, 2 valid, 3 pulse found, 4
                          correction found, 5 gate_ok, 6 lock_ok, 9:8 mode of the
                          epoch's window, 23:16 tag t, 47:32 holdover epochs, 55:48
                          good count, 63:56 bad count
0x041  OFFSET      R      oc (0 without a pulse)
0x042  RESIDUAL    R      e (0 without a pulse)
0x043  PREDICTED   RW     predicted phase for the next gate, reset 0
0x044  INNOVATION  R      oc - PREDICTED (0 without a pulse)
0x045  HOLD_EXTRA  R      holdover widening X
0x048  counters    R      EARLY, DUPLICATE, MISSING, NO_CORRECTION, OUTLIER,
                          STALE, FULL, LOST at 0x048 to 0x04F
====== =========== ====== ============================================================
