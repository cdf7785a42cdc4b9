skd_alu registers
=================

Window 0x1C00. Every register acts at once. Counters saturate at 2^32 - 1 and
are cleared by a write of any value. When an event comes in the cycle of that
write, the event is counted and the write is lost. Unmapped offsets answer
with an error.

====== ================= ====== ====== ==========================================
offset name              access reset  fields
====== ================= ====== ====== ==========================================
0x00   STATUS            R/W1C  0x0    0 RUNNING, 1 OVERRUN (a start was dropped
                                       since the last clear), 2 TIMEOUT (a run
                                       was stopped at 65,535 cycles). A one
                                       written to bit 1 or 2 clears it
0x04   SAT_FLAGS         R/W1C  0x0    0 ADD, 1 SUB, 2 MUL, 3 SHIFT, 4 RECIP;
                                       sticky, write one to clear
0x08   OVERRUN_COUNT     RC     0x0    starts dropped because a run was active
0x0C   RUN_COUNT         RC     0x0    runs ended (by ``end`` or timeout)
0x10   LAST_CYCLES       R      0x0    15:0 cycle count of the last run
0x14   WORST_CYCLES      RC     0x0    15:0 largest cycle count since the last
                                       write
0x18   TIMEOUT_COUNT     RC     0x0    runs stopped at the cycle limit
====== ================= ====== ====== ==========================================

Writes to LAST_CYCLES are ignored without error. The cycle count of a run is
defined in doc/units/alu.rst (Run control).
