Allan estimator registers (window 0x2000)
=========================================

Offsets are bytes within the window. FLOOR is shadowed and reaches the
program at the next ``epoch_tick``. RESTART also waits for that tick. Every
other register acts at once. Writes to read-only registers and any access to
an offset not listed answer with SLVERR and have no effect. The acknowledge
comes two cycles after the request for the first seven registers and three
cycles after it for a result, one more when the program writes that result
word in the cycle of the read.

======  ===============  ======  ===========  ============================================================
Offset  Name             Access  Reset        Fields
======  ===============  ======  ===========  ============================================================
0x000   CONTROL          RW      0            [0] RESTART: writing 1 restarts every level at the next tick,
                                              reads 1 until then
0x004   STATUS           R       0x0000_0001  [4:0] level in rotation, [12:8] last level due,
                                              [16] restart pending, [17] the last tick restarted
0x008   FLOOR            RW      0x0D80_0000  floor of the hat results, binary32 (2^-100), shadowed
0x00C   BUILD            R       N_TAU        number of levels
0x010   INVALID_EPOCHS   RW      0            ticks that ended an epoch without all three series valid,
                                              the first tick after reset included
0x014   MISSED_EPOCHS    RW      0            ticks that ended an epoch with a due level left open
0x018   DUE              R       0            [N_TAU-1:0] levels due in this epoch
0x100   RESULT[k][j]     R       0            results of level k at 0x100 + 32 k + 4 j, below
======  ===============  ======  ===========  ============================================================

===  ===========  =================================================
j    Name         Content
===  ===========  =================================================
0    AVAR_AG      Allan variance of A against GNSS, binary32
1    AVAR_BG      B against GNSS
2    AVAR_AB      A against B
3    AVAR_A       A alone (three-cornered hat, at least FLOOR)
4    AVAR_B       B alone
5    AVAR_G       GNSS alone
6    PAIRS_LO     pair count at the finalize, bits 31:0
7    PAIRS_HI     bits 63:32
===  ===========  =================================================

A result reads 0 until its level has been finalized since the last reset or
restart. The six words of a level change together within one program run,
at most once per epoch for level 0 and once every N_TAU - 1 epochs for the
others, so a host that reads them after the epoch interrupt gets one
finalize.

The counters saturate at 2^32 - 1, and a write of any value clears them. An
event in the cycle of the clearing write is lost.
