Fiber port registers (0x2C00)
=============================

Port p has the block of registers below at 0x2C00 + 0x100 x p. Every access
is acknowledged within 4 cycles of its request. An offset not listed, or a
port at or above N_FIB, returns SLVERR. Counters are 32 bits, saturate at
2^32 - 1 and are cleared by any write. Registers marked S are shadowed: a
write is held and takes effect at the next epoch tick, and a read returns
the value in force.

====== ============ ====== ========== =============================================
offset name         access reset      fields
====== ============ ====== ========== =============================================
0x000  CONTROL      RW     0          0 ENABLE, 1 CAL, 12:8 K (0 to 16; larger
                                      values read as 16)
0x004  STATUS       R      0          0 link up, 1 calibrated, 2 sum phase,
                                      15:8 samples in the sum phase (low bits),
                                      31:16 tag of the last mark
0x008  IRQ_STATUS   RW1C   0          0 LINK_UP, 1 LINK_DOWN, 2 CAL_DONE,
                                      3 CAL_RESTART
0x00C  IRQ_ENABLE   RW     0          bits as IRQ_STATUS
0x010  PHASE        RW S   0          29:0 phase of the link mark in ns, below I
0x014  TX_DELAY     RW S   0          signed fine units
0x018  R            RW S   0          signed, 2^-40 per LSB
0x01C  GNSS_BIAS    RW S   0          signed fine units
0x020  A0_LO        RW S   0          A0 bits 31:0; the write of A0_HI loads both
0x024  A0_HI        RW S   0          A0 bits 63:32
0x028  WIN_BEFORE   RW     2000       15:0 ns
0x02C  WIN_AFTER    RW     500        15:0 ns
0x030  RTT_GATE     RW     65536      fine units
0x034  CAL_GATE     RW     6553600    fine units
0x038  LINK_TIMEOUT RW     4          7:0 epochs, 0 reads as 1
0x040  RESULT_TAG   R      0          15:0 tag, 18:16 flags; a read copies the
                                      whole last result into the read copy
0x044  THETA_LO     R      0          read copy of theta bits 31:0
0x048  THETA_HI     R      0          bits 63:32
0x04C  D_MS_LO      R      0          read copy of d_ms bits 31:0
0x050  D_MS_HI      R      0          bits 63:32
0x054  RTT_LO       R      0          read copy of RTT bits 31:0
0x058  RTT_HI       R      0          bits 63:32
0x05C  A_LO         R      0          read copy of A bits 31:0
0x060  A_HI         R      0          bits 63:32
0x080  TX_FRAMES    RW     0          master frames sent
0x084  TX_SKIP      RW     0          exchanges skipped, frame not sent in time
0x088  RX_FRAMES    RW     0          replies that passed the frame checks
0x08C  RX_CRC       RW     0          CRC mismatches
0x090  RX_LENGTH    RW     0          wrong frame lengths
0x094  RX_TYPE      RW     0          unknown frame types
0x098  RX_PHY       RW     0          frames with a PHY error
0x09C  RX_RESTART   RW     0          frames cut by a new first byte
0x0A0  QUEUE_FULL   RW     0          replies dropped at a full reply queue
0x0A4  STALE        RW     0          replies whose tag is not in the table
0x0A8  DUPLICATE    RW     0          second replies to one tag
0x0AC  NO_MARK      RW     0          replies with no receive mark in the window
0x0B0  MULTI_MARK   RW     0          replies with several receive marks
0x0B4  MARK_UNPAIR  RW     0          receive marks that paired with no reply
0x0B8  STEPPED      RW     0          replies dropped for a step or slew
0x0BC  OUTLIER      RW     0          exchanges outside the RTT gate
0x0C0  ACCEPTED     RW     0          accepted exchanges
0x0C4  SAMPLES      RW     0          calibration samples formed
0x0C8  CAL_REJECT   RW     0          samples rejected by range or gate
====== ============ ====== ========== =============================================

RESULT_TAG must be read first. The other result words return the copy that
its last read took, so the host reads one result set even when a new result
is published between its reads.

Every access is acknowledged two cycles after its request, and an error
response has read data zero. A write to a read-only register is ignored
without an error. CONTROL stores K clamped to 16 and LINK_TIMEOUT stores a
written 0 as 1, so both read back as they are used. A write of A0_LO is
held without effect until a write of A0_HI, which marks both halves for the
next tick. A0_LO and A0_HI read A0 in force, with every calibration update.

A counter cleared in the cycle of one of its events reads as that event
alone. MARK_UNPAIR can count up to three marks in one cycle. The counters of
a port keep counting while the port is disabled, but its front end then
reports no events.

An interrupt event sets its IRQ_STATUS bit whether or not the bit is
enabled. An event in the cycle in which the host clears its bit leaves the
bit set. ``fiber_event`` is high for one cycle in the cycle after an event
of any port whose IRQ_ENABLE bit is set, so the host sees the ``fiber`` bit
of the interrupt status for each such event and reads IRQ_STATUS of every
port to find its source. An event of a port is LINK_UP, LINK_DOWN,
CAL_DONE or CAL_RESTART, each raised in the cycle in which its change takes
effect.

STATUS bit 2 is high during a sum phase, and bits 15:8 then give the low
bits of the number of samples summed so far. Bits 31:16 give the tag of the
port's last issued link mark.

The read of RESULT_TAG takes its copy in the cycle of the request. A
result published in the same cycle is not in the copy, and a later read of
RESULT_TAG takes it.
