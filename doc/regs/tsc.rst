Capture and reorder registers (window 0x0800)
=============================================

Offsets are bytes within the window. Every register is 32 bits, every
control acts at once (nothing here is shadowed), and an offset not listed,
or not a multiple of 4, answers with an error. Counters saturate and clear
on a write of any value.

=========== ================ ====== ================== ==========================================
offset      name             access reset              fields
=========== ================ ====== ================== ==========================================
0x000       CHANNEL_ENABLE   RW     bit N_IN+1 set     [N_CH-1:0] arm channel ch (user, GNSS, B,
                                                       fiber)
0x004       CONTROL          RW     0                  [0] GNSS_STREAM: GNSS records also to the stream,
                                                       [N_FIB+7:8] FIBER_STREAM: bit p sends port p's
                                                       receive marks also to the stream
0x008       REORDER_LEVEL    R, W   0                  [7:0] cells in use, [23:16] high-water mark;
                                                       a write sets the mark to the current level
0x00C       STATUS           R/W1C  0                  [0] OVERFLOW, [1] LATE, [2] STRAY,
                                                       [3] FLIGHT, [4] GROUP (sticky, see below)
0x010       CONFIG           R      build constants    [7:0] N_CH, [15:8] reorder depth,
                                                       [19:16] code FIFO depth (4); a write is an error
0x020       STREAM_COUNT     R, W   0                  records sent on ``m_rec_*``
0x024       HIT_COUNT        R, W   0                  records sent on ``m_hit_*``
0x028       BEDGE_COUNT      R, W   0                  B epoch records sent
0x02C       GNSS_COUNT       R, W   0                  records sent on ``m_gnss_*``
0x030       DISCARD_COUNT    R, W   0                  B records discarded
0x034       SAMPLE_COUNT     R, W   0                  SAMPLE decisions
0x038       COLLIDE_COUNT    R, W   0                  COLLIDE decisions
0x03C       MISSING_COUNT    R, W   0                  MISSING decisions
0x100+4ch   DROP[ch]         R, W   0                  [15:0] strobes of channel ch dropped at a
                                                       full code FIFO (ch = 0 to N_CH-1)
=========== ================ ====== ================== ==========================================

The counters at 0x020 to 0x03C are 32 bits wide. ``CHANNEL_ENABLE`` resets
to B's channel alone, so the fiber channels must be armed by the host before
their receive marks are captured. A write takes effect for strobes from the
cycle after the request. A FIBER_STREAM bit acts on the records routed from
the cycle after the request. Bits of CONTROL that are not listed read as 0.

Status bits
-----------

Each bit sets on its event and clears when a 1 is written to it. An event
in the cycle of the write sets the bit again. None of them sets in correct
operation. Each marks a fault upstream or a broken arrival contract.

======== ============ =====================================================
bit      name         event
======== ============ =====================================================
0        OVERFLOW     a record arrived at a full reorder buffer
1        LATE         a corrected record arrived before the watermark
2        STRAY        a record tagged in a gate arrived with no undecided gate open
3        FLIGHT       more than 32 records were between the merge and the reorder buffer
4        GROUP        the group FIFO refused a group
======== ============ =====================================================
