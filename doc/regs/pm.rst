Phase measurement registers (0x1800)
====================================

Every access is acknowledged two cycles after its request. An offset not
listed returns SLVERR. Counters saturate at 2^32 - 1 and are cleared by any
write. The measurement registers show the set published at the last program
start.

====== =========== ====== ===== ==============================================
offset name        access reset fields
====== =========== ====== ===== ==============================================
0x000  STATUS      R      0     5:0 published flags, 15:8 published set count
0x004  AB_STEP     RW     0     counter of invalid A-B samples
0x008  AG_RESTART  RW     0     counter of x_AG origins after a deviation
                                out of range
0x00C  B_OLD       RW     0     counter of dropped B records
0x010  X_AG_LO     R      0     x_AG bits 31:0
0x014  X_AG_HI     R      0     bits 63:32
0x018  X_AB_LO     R      0     x_AB bits 31:0
0x01C  X_AB_HI     R      0     bits 63:32
0x020  X_BG_LO     R      0     x_BG bits 31:0
0x024  X_BG_HI     R      0     bits 63:32
0x028  E_T_LO      R      0     e_T bits 31:0
0x02C  E_T_HI      R      0     bits 63:32
====== =========== ====== ===== ==============================================

Load/store words (0x080 to 0x0BF)
---------------------------------

All words are read-only, and unlisted words read 0.

====== =========== ==========================================================
word   name        content
====== =========== ==========================================================
0x080  VALID       5:0 published flags, 15:8 published set count
0x081  X_AG        x_AG
0x082  X_AB        x_AB
0x083  X_BG        x_BG
0x084  E_T         e_T
0x088  counters    AB_STEP, AG_RESTART, B_OLD at 0x088 to 0x08A
====== =========== ==========================================================
