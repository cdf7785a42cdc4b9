Skiddaw-GNSSDO architecture
===========================

Skiddaw-GNSSDO is one synchronous block on ``clk`` (480 MHz, from the board
PLL locked to oscillator A), so the coarse period P is 25/12 ns. There is one
active-high synchronous reset ``rst``. Every board signal we see is synchronous
to ``clk``, so the block has no clock crossing.

Builds
------

One parameterized top, ``skd_gnssdo``, serves both builds.

===== ======= ======= ======== ======= ==================================
build N_IN    N_FIB   N_CH     N_OUT   N_TAU
===== ======= ======= ======== ======= ==================================
large 16      4       22       8       17 (tau = 2^0 to 2^16 epochs)
small 4       2       8        2       11 (tau = 2^0 to 2^10 epochs)
===== ======= ======= ======== ======= ==================================

Channels 0 to N_IN-1 are user inputs, channel N_IN is the GNSS receiver's
reference pulse, channel N_IN+1 is oscillator B and channel N_IN+2+p is the
receive mark of fiber port p (N_CH = N_IN + 2 + N_FIB).

Time bases
----------

Coarse count C
  A free-running 32-bit count of ``clk`` cycles, owned by ``skd_tod``. It is
  oscillator A's raw time and wraps every 8.9 s. Let edge e0 be the last rising
  edge at which ``rst`` is sampled high, and e_n the n-th edge after it. The
  coarse count of edge e_n is n mod 2^32, and ``coarse_count`` holds that value
  during the cycle that e_n starts.

Time of day T
  48-bit seconds, 30-bit nanoseconds and 16-bit fraction (2^-16 ns) at every
  port and in records (94 bits, ``{sec, ns, frac}``). ``tod_time`` holds
  T(e_n) during the cycle that e_n starts. Inside ``skd_tod`` the fraction is
  carried to 2^-48 ns with a mod-12 digit below it, so P is exactly 25 x 2^48
  units of 2^-48/12 ns and one rate step (2^-48) is exactly 25 units.

Fine units
  2^-16 ns, for interpolator tables, latencies and offsets. One coarse period
  is P_f = 136533 fine units.

Record pipeline
---------------

Every event becomes a record that moves through one in-order pipeline at up to
one record per cycle. Nothing after the merge stalls, so the record buses carry
``valid`` without ``ready``. Every consumer accepts a record in any cycle.

#. Capture (``skd_tsc``). An interpolator presents ``tdc_valid[ch]`` and its code
   in the cycle whose coarse count is C + 3, where C is the coarse count of the
   sampling edge (the first edge at or after the event). The code measures the
   time from the event to that edge.
#. Merge (``skd_tsc``). Group FIFO of ``{C, hit vector}`` entries, priority
   encoder on the head group, one record per cycle.
#. Stamp (``skd_tsc``). T(C) is read from the ToD history RAM in ``skd_tod``.
#. Fine time (``skd_dnl``). ``fine = table[bank[ch]][ch][code]`` and
   ``T_event = T(C) - fine``.
#. Latency (``skd_lbk``). ``T_corr = T_event - latency[ch]`` and the loopback
   gate tag.
#. Reorder (``skd_tsc``). Systolic insertion buffer on T_corr with watermark
   release. The cells hold the sort key, the loopback flags and a slot
   number, and the rest of the record waits in a payload RAM with a free-slot
   list. The loopback decision is taken here.
#. Routing (``skd_tsc``). To the stream, ``skd_gref``, ``skd_pm``, the loopback
   tracker, the histogram and the fiber ports.

Reorder across steps and latency changes
-----------------------------------------

The reorder buffer compares short keys of the corrected time, so two events
stay comparable only while they lie within the buffer's span. Two rules keep
the order across events that move the time of day or a latency:

- The watermark never moves back. It keeps its largest value when
  ``lat_max`` rises. ``skd_lbk`` announces every latency write to ``lat_max``
  at once, and it puts a rise of more than 4 P_f over the channel's recent
  latencies in use only once no watermark bound formed without it can still
  meet a record that it corrects. No record then arrives below the
  watermark. One that does (a fault upstream) is released at once in
  arrival order and counted as LATE.
- A forward step of the time of day is applied at a tick, and every record
  whose coarse count is at or after the step's cycle carries the next step
  generation. A record of a newer generation is ordered after every record
  of the older one, and the watermark carries the generation of the records
  it was formed from. The time-of-day unit applies steps at least 1,024
  cycles apart, far more than the buffer's span, so at most two generations
  meet in the buffer.

Unit interfaces
---------------

The top ``skd_gnssdo`` connects every unit by name, and its wires fix the port
names and widths (``rtl/top/skd_gnssdo.v``, widths from ``skd_defines.vh``).
The rules below hold on every internal bus.

Time base outputs of ``skd_tod``
  ``coarse_count`` and ``tod_time`` as defined above. ``epoch_tick`` is a
  one-cycle pulse in the first cycle whose ``tod_time`` is at or past the next
  grid time. ``grid_time`` is that grid time, valid from the tick until the
  next one. ``epoch_tag`` is the low 8 bits of the epoch number of
  ``grid_time`` (whole seconds times epochs per second plus the index of the
  epoch within the second). ``interval_us`` is the interval in force, and
  ``interval_changed`` pulses with the tick at which a new interval took
  effect. ``interval_next_us`` is the interval that the next tick puts in
  force, announced one tick ahead of a change. ``tod_slewing`` is high while a slew runs.

ToD history read port
  ``hist_rd_en`` and ``hist_rd_addr`` (C mod 128) in cycle n, and
  ``hist_rd_data`` = T(C) in cycle n+1. The history holds T for the last 128
  coarse counts. An entry is readable once its cycle has passed, so a read of
  address C is legal while ``coarse_count - C`` is 1 to 120 (mod 2^32).

Stamp bus ``stamp_*`` (tsc to dnl)
  ``channel``, ``code``, ``cal`` (the channel was calibrating when the hit was
  captured), ``coarse`` (C, 32 bits) and ``time`` = T(C).

Fine bus ``fine_*`` (dnl to lbk)
  The stamp fields, plus ``fine`` (table value, 0 to P_f), ``time`` replaced by
  T(C) - fine and ``uncal`` (the channel has never been calibrated and used
  the linear table). Latency from stamp to fine is fixed.

Corrected bus ``corr_*`` (lbk to tsc)
  The fine fields, plus ``latency`` (the estimate subtracted, fine units,
  unsigned), ``time`` replaced by T(C) - fine - latency, ``gate`` (the record
  lies in the gate of the open loopback injection of its channel) and
  ``lat_range`` (the channel's estimate is outside the permitted span). Latency
  from fine to corrected is fixed.

Watermark inputs of the reorder buffer
  ``lat_max`` is the largest latency announced on any channel, at least the
  largest in use (doc/units/lbk.rst, Latency rises). ``gate_active`` is
  high while an injection is open, with ``gate_end_time`` the corrected time at
  which its gate closes. ``skd_lbk`` keeps ``gate_end_time`` stable until the
  decision for it arrives, and opens no new injection before that.

Loopback decision ``decision_*`` (tsc to lbk)
  One pulse per injection, once the watermark has passed ``gate_end_time``:
  ``SAMPLE`` with the record's ``channel``, ``coarse``, ``fine`` and corrected
  ``time``; ``COLLIDE`` (two or more records in the gate, all of which were
  sent to the stream as live records with the COLLIDE flag); or ``MISSING``
  (no record in the gate). A SAMPLE record is not sent anywhere else.

Routed outputs of ``skd_tsc``
  ``hit_*`` (channel and code of every CAL record, and of B's epoch record when
  B calibrates) to the histogram. ``bedge_*`` (B's epoch record: the first
  non-loopback record of channel N_IN+1 with corrected time at or after the
  latest ``grid_time``) to ``skd_pm`` and ``skd_lbk``. ``gnss_*`` (every live
  record of channel N_IN) to ``skd_gref``. ``rec_*`` (live user records, and GNSS
  records when the host enables it) to the stream in ``skd_csr``, in
  non-decreasing corrected time. ``rec_flags`` carries UNCAL, COLLIDE and
  LAT_RANGE; ``skd_csr`` adds LOSS and the sequence number.

Accepted reference ``ref_*`` (gref to pm)
  One pulse per epoch with an accepted and corrected GNSS pulse: ``coarse`` (C
  of the pulse record), ``offset`` (signed, fine units, so that A's raw time of
  the corrected pulse is C x P_f - offset) and ``time`` (its corrected time of
  day, sawtooth correction included).

Loop actuation (srv to tod)
  ``loop_rate`` (signed, 2^-48) is applied at the next tick while
  ``loop_rate_enable`` is high, otherwise the host's rate register in
  ``skd_tod`` is. ``loop_step_valid`` pulses with a forward ``loop_step_amount``
  (94-bit time format), applied at the next tick. ``loop_slew_valid`` pulses
  with ``loop_slew_negative``, ``loop_slew_count`` (n whole cycles at the
  programmed bound) and ``loop_slew_rem`` (a remainder below the bound, in
  2^-48/12 ns units).

Host register windows (csr to units)
  ``skd_csr`` decodes AXI byte address bits 15:10 into windows of 1 KiB and
  forwards window w (1 to 11) to its unit as ``reg_req[w-1]``, a one-cycle
  request with the shared ``reg_write``, ``reg_addr`` (byte address in the
  window) and ``reg_wdata``. The unit answers with exactly one ``reg_ack``
  pulse 1 to 16 cycles later, with ``reg_rdata`` and ``reg_err`` (unmapped
  address, SLVERR) valid in the ack cycle. A write takes effect at the latest
  in the ack cycle. ``skd_csr`` keeps at most one request open at a time.

Microprogram load/store (alu to units)
  ``ls_rd`` or ``ls_wr`` with ``ls_addr`` (64-bit word address) and
  ``ls_wdata``. Every unit decodes its own range. A write takes effect at the
  clock edge that samples it. A read returns ``ls_rdata`` exactly two cycles
  after ``ls_rd``, and a unit drives zero on ``s_ls_rdata`` in every other
  cycle, so the top ORs the units' read data.

=========== =================
unit        ls word range
=========== =================
skd_tod     0x000 to 0x03F
skd_gref    0x040 to 0x07F
skd_pm      0x080 to 0x0BF
skd_srv     0x100 to 0x1FF
skd_ens     0x200 to 0x2FF
skd_avar    0x300 to 0x7FF
=========== =================

Interrupt events
  Each unit drives one-cycle event pulses into ``irq_events``, whose bit
  numbers are the interrupt status bits in ``skd_defines.vh``.

Link marks ``mark_*`` (tod to twt)
  One ``mark_valid[p]`` pulse per issued link mark of port p, at most 8
  cycles after the cycle in which its pulse is high, with ``mark_tag`` (low
  16 bits of the epoch number of its tick), ``mark_generation``,
  ``mark_slewing`` and ``mark_time`` (the realized time, rounded down to a
  fine unit). ``link_enable`` and ``link_phase`` come back from ``skd_twt``
  and are sampled at the tick. ``tod_generation`` counts steps and slew
  starts and ends, and ``tick_tag`` is the tag of ``grid_time``.

Receive marks ``fib_*`` and the delivery bound (tsc to twt)
  Every live record of a fiber channel that is not CAL and not a loopback
  sample leaves the routing stage on ``fib_*`` with its port, corrected time
  and step generation. ``delivery_bound`` is {step generation, sort key}
  below which every record has left the routing stage, and
  ``step_generation`` is the step generation of ``tod_time``.

Readings ``reading_*`` (pm to twt) and ``gnss_mode`` (gref)
  One reading of e_T per epoch in which it is valid, handed over at the
  program start, with the epoch's tag, its generation and a usable flag
  (tracking, and no generation change from the tick to the hand-over).
  ``gnss_mode`` is the mode of ``skd_gref`` (0 tracking, 1 acquisition, 2
  holdover).

Fiber ports
-----------

Release 1.1 adds N_FIB two-way fiber time-transfer ports in ``skd_twt``
(doc/units/twt.rst). Each port has a link mark output driven like a pulse
output, a byte stream in each direction and the station's mark on a channel
of its own. The changes around the new unit are these:

- ``skd_tsc``, ``skd_dnl`` and ``skd_lbk`` take N_IN and N_FIB and carry N_CH
  channels. The merge carries 22 events in 32 cycles, the histogram takes at
  most 22 hits in 48 cycles against its 24, and the loopback scheduler places
  22 injections well inside the 10 us epoch (doc/units/dnl.rst, Histogram and
  hit queue, and doc/units/lbk.rst, Injection schedule).
- A fiber channel is calibrated by code density and gets loopback
  injections like a user channel. The host sets its live window around the
  station's expected mark.
- ``skd_tsc`` routes the receive marks to ``skd_twt`` and exports the
  delivery bound, so that a reply is paired only after every mark that can
  pair with it has been delivered.
- ``skd_tod`` issues the link marks and counts a generation of steps and
  slews, ``skd_pm`` hands over its reading of each epoch and ``skd_gref``
  exports its mode.
- ``skd_csr`` forwards window 11 (0x2C00) and sets interrupt bit 16 (fiber)
  from ``fiber_event``. The build register carries N_FIB in bits 27:24, and
  the version reads 1.1.

Departures from the plan
------------------------

The design follows the architecture plan except where a later finding or a
rule of the project required otherwise. Each departure is listed with its
reason.

- Oscillator B's channel is armed continuously, not once per epoch, and its
  epoch edge is chosen at routing. An edge window per epoch would drop the
  loopback returns on B's channel and starve the phase unit while B's channel
  calibrates (design review R7).
- A reset returns every channel to the linear table with the UNCAL flag. The
  plan kept the old table active across a reset, but RAM contents are not
  trusted after reset and the bank and calibrated bits are reset flops. A host
  that wants to keep a calibration across a reset reads the table out and
  loads and swaps it back.
- A time step carries whole seconds, whole intervals and a remainder below
  the interval, so that a time of day that is a whole number of intervals off
  UTC can be corrected (second review S2).
- The acquisition window ends a programmed margin before the program start,
  so that a pulse just before the start is still seen (second review S4).
- The rounded fine code of a pulse output is clamped to 255, because a forward
  slew or a positive rate can advance the time by more than one period in a
  cycle (second review S5).
- The reorder buffer holds the hold span plus the largest merge backlog
  (second review S3).
- The reorder cells carry only what the sort and the loopback decision need,
  and the 184-bit payload sits in a 1R1W RAM of DEPTH + 3 slots.
  Keeping the whole record in every cell made the sorter a quarter of the
  block's flip-flops.
- The A-B phase uses a modulo-48 count kept beside the coarse count (second
  review S1), and Allan pairs need all three series valid at all three sample
  times (second review S6).
- The servo's error is the measured ToD-GNSS offset of the epoch, which by
  definition equals the ensemble's offset from GNSS plus the steering already
  applied. This saves recomputing the ensemble time in the program.
