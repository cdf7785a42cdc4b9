Skiddaw-GNSSDO interface specification
======================================

This document fixes what is seen at the ports and registers of ``skd_gnssdo``.
Unit behaviour that the host or a testbench can observe is specified in the
unit sections included at the end, and register fields in the register
sections of each window.

Clock and reset
---------------

Everything runs on ``clk``. ``rst`` is synchronous and active high. Let e_0
be the last rising edge of ``clk`` at which ``rst`` is sampled high, and e_1,
e_2 and so on the edges after it. While ``rst`` is high, and in the cycle
between e_0 and e_1 (the cycle in which ``rst`` falls), no port accepts a
transfer: ``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are low,
``s_axil_bvalid``, ``s_axil_rvalid`` and ``m_axis_tvalid`` are low, no pulse
leaves on ``pps_pulse`` or ``lbk_pulse``, ``fe_cal_sel`` and ``lbk_sel`` are
zero and the DAC interface is idle (``dac_cs_n`` high, ``dac_sclk`` low). So no
handshake completes at e_1 or earlier. The ports work normally from the cycle
between e_1 and e_2, and a request held valid across the release of reset is
taken at e_2 at the earliest. Interpolator strobes sampled at e_3 or earlier
(coarse counts 0 to 2), whose sampling edges lie before e_0, are ignored.
These rules hold from the first edge that samples ``rst`` high,
because a synchronous reset takes effect only at an edge. Every register
returns to its reset value, and the time of day restarts at zero.

Ports
-----

================== ====== =================== ==========================================
port               dir    width               function
================== ====== =================== ==========================================
clk                in     1                   480 MHz clock
rst                in     1                   synchronous reset, active high
tdc_valid          in     N_CH                interpolator strobe per channel
tdc_code           in     8 x N_CH            raw tap code, channel ch at [8ch+7:8ch]
fe_cal_sel         out    N_CH                routes B's edges into that channel's front end
lbk_pulse          out    1                   loopback pulse (one cycle)
lbk_fine           out    8                   fine-delay code of the loopback pulse
lbk_sel            out    N_CH                one-hot front end that receives the loopback pulse
pps_pulse          out    N_OUT               pulse outputs
pps_fine           out    8 x N_OUT           fine-delay code per output
dac_sclk           out    1                   EFC DAC SPI clock
dac_mosi           out    1                   EFC DAC SPI data
dac_cs_n           out    1                   EFC DAC SPI chip select, active low
s_axil_*           in/out AXI4-Lite           host registers, 16-bit byte address, 32-bit data
m_axis_tdata       out    128                 timestamp record
m_axis_tvalid      out    1                   AXI4-Stream valid
m_axis_tready      in     1                   AXI4-Stream ready
m_axis_tlast       out    1                   always high, one record per transfer
irq                out    1                   level interrupt
fib_mark_pulse     out    N_FIB               link mark per fiber port
fib_mark_fine      out    8 x N_FIB           fine-delay code per link mark
m_fib_tx_valid     out    N_FIB               transmit byte valid per port
m_fib_tx_ready     in     N_FIB               transmit byte ready per port
m_fib_tx_data      out    8 x N_FIB           transmit byte, port p at [8p+7:8p]
m_fib_tx_last      out    N_FIB               last byte of a frame
s_fib_rx_valid     in     N_FIB               receive byte valid per port
s_fib_rx_data      in     8 x N_FIB           receive byte, port p at [8p+7:8p]
s_fib_rx_first     in     N_FIB               first byte of a frame
s_fib_rx_last      in     N_FIB               last byte of a frame
s_fib_rx_error     in     N_FIB               PHY error on this byte
================== ====== =================== ==========================================

N_CH = N_IN + 2 + N_FIB. Channel N_IN is the GNSS receiver's pulse, channel
N_IN+1 is oscillator B and channel N_IN+2+p is the receive timing mark of
fiber port p. The large build has N_FIB = 4 (22 channels) and the small build
N_FIB = 2 (8 channels).

Interpolators and timing reference
----------------------------------

Let e_n be the n-th rising edge of ``clk`` after the last edge that samples
``rst`` high. The coarse count of e_n is n mod 2^32. An event on channel ch at
a time between e_(C-1) (exclusive) and e_C (inclusive) is sampled at e_C. Its
interpolator drives ``tdc_valid[ch]`` high for one cycle with the code in the
cycle that e_(C+3) starts. The code encodes the delay from the event to e_C,
which lies in [0, P).

While ``fe_cal_sel[ch]`` is high in the cycle in which an edge of oscillator B
reaches the pin, that edge goes to the interpolator of channel ch, and the
channel's live input is blocked. The loopback pulse is ORed into the live
input of the front end that ``lbk_sel`` selects, so the live input is not
blocked, and a live event and a return that reach one front end within its
dead time give one strobe, the earlier of the two. The dead time is the
board's. The block takes every strobe as one record, whether the two give
one strobe or two.

A fine-delayed output (``pps_pulse`` or ``lbk_pulse``) that is high in the
cycle that e_C starts, with code f, leaves the delay line at
t(e_C) + f x P / 256.

Timestamp records
-----------------

=========== ======= ==================================================
bits        field   meaning
=========== ======= ==================================================
15:0        frac    fraction of a nanosecond, 2^-16 ns
45:16       ns      nanoseconds, 0 to 999,999,999
93:46       sec     seconds
95:94       --      zero
100:96      channel input channel
103:101     --      zero
104         UNCAL   the channel had no calibration table
105         COLLIDE the record met a loopback injection in its gate
106         LOSS    one or more records were dropped before this one
107         LAT     the channel's latency estimate is outside its span
111:108     --      zero
127:112     seq     sequence number, one per record offered to the stream
=========== ======= ==================================================

Records leave in non-decreasing order of their time field, and every event
that was captured leaves exactly once, unless it was dropped at a full capture
FIFO or at a full stream FIFO (each counted).

Register map
------------

The byte address space is split into windows of 1 KiB. Reads and writes are
32 bits wide. An access outside a mapped register returns SLVERR.

=========== ========== =========================================
base        unit       content
=========== ========== =========================================
0x0000      csr        identity, control, interrupts, stream
0x0400      tod        time, interval, rate, steps, slews, outputs
0x0800      tsc        channel enables, capture counters, reorder status
0x0C00      dnl        calibration control, table access
0x1000      lbk        loopback control, latency estimates
0x1400      gref       GNSS reference, sawtooth FIFO, status
0x1800      pm         phase measurements
0x1C00      alu        sequencer status and counters
0x2000      avar       Allan results
0x2400      ens        ensemble configuration and state
0x2800      srv        servo configuration, DAC and holdover
0x2C00      twt        fiber ports, 0x100 per port
=========== ========== =========================================

Change of the reference interval
--------------------------------

The host can change the reference interval at run time. The new interval
takes effect at the first tick on a whole second whose preceding tick came
after the write (time-of-day notes, "Epoch grid"). That preceding tick
announces the change, and the block then behaves as follows:

- The time of day never goes backward and is not stepped by the change.
- The Allan estimator restarts every level, and until MIN_PAIRS pairs are in
  at the new interval the ensemble weighs its members on DEFAULT_AVAR.
- The ensemble keeps its members, their drop counts, its phase and its
  frequencies. The frequencies are fractions, so none is rescaled, and the
  ensemble time does not step. The program closes the epoch that ends at
  the changing tick with the old interval and starts the next with the new
  one (ensemble notes, "Interval change").
- The servo stays in its mode and keeps its integrator, DAC code and aging
  slope, which is held per microsecond. From the announcing tick on it
  forms its terms with the new interval, because the rate and DAC code it
  writes in that epoch apply over the first epoch of the new interval. Its
  aging fit restarts at the changing tick (servo notes, "Change of the
  interval").

Fiber ports
-----------

Each fiber port runs a two-way time exchange with one end station in every
epoch (time-transfer notes). This section gives what the board and the
station see, so that a station can be built from it.

Link marks and byte streams
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``fib_mark_pulse[p]`` and ``fib_mark_fine[p]`` behave like a pulse output
(see "Interpolators and timing reference"). The mark of port p leaves once
per epoch, at the grid time plus PHASE_p nanoseconds. The station's timing
mark comes back through the port's own front end and interpolator, on
channel N_IN+2+p.

The transmit stream carries one byte per cycle in which ``m_fib_tx_valid``
and ``m_fib_tx_ready`` are both high. ``m_fib_tx_last`` marks the last byte
of a frame. Once valid is high, the byte and last hold until the transfer.
The receive stream has no back-pressure. ``s_fib_rx_first`` and
``s_fib_rx_last`` go with the first and last byte of a frame, and
``s_fib_rx_error`` with any byte that the PHY received in error. Bytes of one
frame may have gaps between them. The time of day of the cycle that carries
a first byte is the frame's start time T_sof.

Frames
~~~~~~

Multi-byte fields are sent most significant byte first, except the CRC. A
time field is 12 bytes: seconds (6 bytes), nanoseconds (4 bytes, below
10^9) and the fraction of a nanosecond in 2^-16 ns (2 bytes). A signed field
is two's complement. The CRC is the CRC-32 of IEEE 802.3 (reflected
polynomial 0xEDB88320, initial value and final XOR 0xFFFFFFFF) over every
byte before it, sent least significant byte first.

Master frame, from the block to the station, 40 bytes:

====== ====== ==============================================================
bytes  field  content
====== ====== ==============================================================
0      type   0x4D
1      status [0] GNSS tracking, [1] GNSS holdover, [2] calibrated,
              [3] link up, others zero
2-3    tag    tag n of this exchange
4-15   t1     our time of the mark, corrected for our transmit delay
16     gen    our generation at the mark
17-18  rtag   tag of the last result
19     rflags flags of the last result ([0] valid, [1] saturated,
              [2] calibrated)
20-27  theta  station offset from our time, signed, fine units
28-35  delay  one-way delay from us to the station, signed, fine units
36-39  crc    CRC-32
====== ====== ==============================================================

Reply frame, from the station to the block, 45 bytes:

====== ======= =============================================================
bytes  field   content
====== ======= =============================================================
0      type    0x52
1      status  [0] GNSS usable (tracking, not in acquisition or holdover),
               [1] stepped: the station's time moved between t2 and t3
2-3    tag     tag n of the master frame answered
4-15   t2      station time of our mark, corrected for its receive delay
16-27  t3      station time of its mark, corrected for its transmit delay
28     gen     station generation for t2 and t3
29-30  rtag    epoch tag of the reading
31     rflags  [0] reading valid
32     rgen    station generation of the reading
33-40  gs      reading: station time minus GNSS at the pulse of that epoch,
               signed, fine units
41-44  crc     CRC-32
====== ======= =============================================================

Station rules
~~~~~~~~~~~~~

- The station keeps an epoch count of its own with our grid, so that the
  epoch tag of its reading is the tag we give the same epoch.
- It answers each master frame at most once, with the tag of that frame.
  It sends its mark after it has received our mark, and starts the reply so
  that its first byte reaches our port no earlier than WIN_AFTER_p before
  its mark is timed on our side and no later than WIN_BEFORE_p after it.
  Both windows are set by the host (0 to 65,535 ns). A reply whose first
  byte reaches us 0 to 1 us after the mark meets the reset values.
- Its generation counts every step and slew of its time. A step or slew
  between t2 and t3 sets the stepped flag. Its reading carries the
  generation in force at that reading's pulse.
- It sends its latest reading in every reply, with the valid flag clear
  when it has none.
- Its round trip plus its turnaround stays below 15 reference intervals, so
  that the reply finds its tag in our table.

Unit behaviour
--------------

The sections below specify each unit as the host and a testbench see it.

.. include:: units/csr.rst
.. include:: units/tod.rst
.. include:: units/tsc.rst
.. include:: units/dnl.rst
.. include:: units/lbk.rst
.. include:: units/gref.rst
.. include:: units/pm.rst
.. include:: units/alu.rst
.. include:: units/avar.rst
.. include:: units/ens.rst
.. include:: units/srv.rst
.. include:: units/twt.rst

Registers
---------

.. include:: regs/csr.rst
.. include:: regs/tod.rst
.. include:: regs/tsc.rst
.. include:: regs/dnl.rst
.. include:: regs/lbk.rst
.. include:: regs/gref.rst
.. include:: regs/pm.rst
.. include:: regs/alu.rst
.. include:: regs/avar.rst
.. include:: regs/ens.rst
.. include:: regs/srv.rst
.. include:: regs/twt.rst
