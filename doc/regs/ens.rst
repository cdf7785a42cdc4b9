Ensemble registers (window 0x2400)
==================================

Offsets are bytes within the window. The configuration registers (0x000 to
0x010 and DEFAULT_AVAR) are shadowed: they read back what the host wrote, and
the program sees the value at the next ``epoch_tick``. Every other register
acts at once. Writes to read-only registers and any access to an offset not
listed answer with SLVERR and have no effect. The acknowledge comes two
cycles after the request.

======  ================  ======  ===========  ===========================================================
Offset  Name              Access  Reset        Fields
======  ================  ======  ===========  ===========================================================
0x000   CAP               RW      0x4000_0000  weight cap, 2^-30, shadowed
0x004   KSIGMA2           RW      6400         k^2 of the step test in 2^-8 (k = 5), shadowed
0x008   GAINS             RW      0x0000_0206  [4:0] KF, [12:8] KR, frequency filter shifts, shadowed
0x00C   DROP_EPOCHS       RW      64           [15:0] epochs a stepped member stays dropped, shadowed
0x010   MIN_PAIRS         RW      32           pairs at tau_0 before the measured variances are used,
                                               shadowed
0x018   STATUS            R       0            [7:0] dropped members (bit j while the drop count of
                                               member j is nonzero after the epoch's update),
                                               [15:8] unavailable members, [16] weight-sum error
                                               (sticky), [31:24] program status
0x01C   WEIGHT_ERRORS     RW      0            failed weight-sum checks, a write clears it and [16]
0x020   CHECK_SUM         R       0x4000_0000  weight sum of the last check
0x024   PHASE_LO          R       0            x0 (A against the ensemble), 2^-32 ns, bits 31:0
0x028   PHASE_HI          R       0            bits 63:32
0x040   DEFAULT_AVAR[j]   RW      0x2B8C_BCCC  Allan variance used for member j until MIN_PAIRS, binary32
                                               (1e-12), at 0x040 + 4 j, shadowed
0x060   DROPS[j]          RW      0            drops of member j, at 0x060 + 4 j
0x100   MEMBER[j]         R       see below    state of member j at 0x100 + 32 j
======  ================  ======  ===========  ===========================================================

Members: j = 0 is A and j = 1 is B.

The reset value of DEFAULT_AVAR suits the reset interval of 10 us. At a 1 s
interval it saturates V_j at 2^15 ns^2 and sets the sequencer's saturation
flag until MIN_PAIRS, so the host writes DEFAULT_AVAR for the interval it
uses.

=======  ==========  =====================================================
Offset   Name        Content
=======  ==========  =====================================================
+0x00    WEIGHT      [30:0] weight, 2^-30 (2^30 for A, 0 for B after reset)
+0x04    FREQ_LO     fractional frequency against the ensemble, 2^-64
+0x08    FREQ_HI     bits 63:32
+0x0C    DROP        [15:0] epochs left in the drop
+0x10    VAR_LO      variance in use, 2^-48 ns^2
+0x14    VAR_HI      bits 63:32
+0x18    FLAGS       [3:0] as the member flags of doc/units/ens.rst
=======  ==========  =====================================================

The 64-bit values are read in two accesses and can tear if the program
updates them in between. The program writes them once per epoch, so a host
that reads them after the epoch interrupt reads one update.

The counters saturate at 2^32 - 1, and a write of any value clears them. An
event in the cycle of the clearing write is lost.
