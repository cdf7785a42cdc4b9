Calibration registers (window 0x0C00)
=====================================

Offsets are bytes within the window. Every register acts at once, and none
is shadowed to the epoch. Writes to read-only registers and any access to an
offset not listed answer with SLVERR and have no effect. The acknowledge
comes two cycles after the request, or up to 15 cycles for TABLE_DATA.
Channel masks and the HIT_COUNT array cover N_CH = N_IN + 2 + N_FIB
channels (22 in the large build, 8 in the small), fiber channels included.

======  ===============  ======  ===========  =========================================================
Offset  Name             Access  Reset        Fields
======  ===============  ======  ===========  =========================================================
0x000   CAL_CONFIG       RW      0x0001_0010  [4:0] K (16 to 20), [24:16] M (1 to 256)
0x004   CAL_START        W       0            [N_CH-1:0] channels to calibrate, reads 0
0x008   CAL_ABORT        W       0            [N_CH-1:0] channels to abort, reads 0
0x00C   ERROR            RW1C    0            see below
0x010   CALIBRATING      R       0            [N_CH-1:0] clearing, counting or waiting to build
0x014   BUILDING         R       0            [N_CH-1:0] table being built
0x018   CALIBRATED       R       0            [N_CH-1:0] last calibration built a good table
0x01C   UNCAL            R       all ones     [N_CH-1:0] channel uses the linear table
0x020   BANK             R       0            [N_CH-1:0] bank in force
0x024   TABLE_CHANNEL    RW      0            [4:0] channel of table access
0x028   TABLE_CODE       RW      0            [7:0] code of table access, steps after each access
0x02C   TABLE_DATA       RW      0            [17:0] entry, [31] read completed
0x030   TABLE_SWAP       W       0            any value swaps the bank of TABLE_CHANNEL, reads 0
0x040   HIT_COUNT[ch]    R       0            [20:0] hits counted, at 0x040 + 4 ch
0x0C0   DROP_COUNT       RW      0            hits dropped on a full queue
0x0C4   DONE_COUNT       RW      0            good builds
0x0C8   FAIL_COUNT       RW      0            builds that failed the check
======  ===============  ======  ===========  =========================================================

The counters saturate at 2^32 - 1, and a write of any value clears them. An
event in the cycle of the clearing write is counted after the clear.
HIT_COUNT is cleared by CAL_START.

ERROR bits are set by events and cleared by writing ones. A set and a clear
in one cycle leave the bit set.

===  ===============  ==========================================================
Bit  Name             Set by
===  ===============  ==========================================================
0    HIT_DROP         a counted hit found the queue full
1    CHECK            a build whose bins did not add up to 2^K
2    START_REFUSED    CAL_START with a busy channel
3    LOAD_REFUSED     TABLE_DATA write to a busy channel
4    SWAP_REFUSED     TABLE_SWAP on a busy channel
5    CONFIG_REFUSED   CAL_CONFIG with K or M out of range
6    TABLE_BUSY       a TABLE_DATA access found no free RAM cycle
===  ===============  ==========================================================
