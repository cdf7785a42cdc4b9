Loopback calibration and latency correction (skd_lbk)
=====================================================

Each channel's front end adds a latency L_ch between its input pin and the
interpolator, so the fine time of a record is the true event time plus L_ch.
``skd_lbk`` measures L_ch by sending a pulse from its loopback output through
a fixed board path into one front end at a time, tracks each channel's latency
and drift with an alpha-beta filter, and subtracts the estimate from every
record at stage 5 of the record pipeline. It also tags the return of the open
injection, so that the reorder buffer in ``skd_tsc`` can take the decision
once the gate has closed.

The unit serves N_CH = N_IN + 2 + N_FIB channels (22 in the large build, 8
in the small): the user inputs, the GNSS pulse, oscillator B and the receive
marks of the fiber ports.

We count time in fine units (2^-16 ns). A time of day ``{sec, ns, frac}`` is
read as the fine count (sec x 10^9 + ns) x 2^16 + frac, and every sum and
difference of times below is taken on that count. P_f = 136533 and the span of
permitted latencies is 16 P_f = 2184528. Cycle numbers refer to the cycle in
which a signal is high or a register holds a value.

Record path
-----------

A record on ``s_fine_*`` in cycle i leaves on ``m_corr_*`` in cycle i+6. The
path never stalls and takes one record per cycle.

======================= ===================================================
field                   value
======================= ===================================================
``m_corr_latency``      L_use of the record's channel in cycle i (0 for a
                        channel number of N_CH or more)
``m_corr_time``         ``s_fine_time`` - ``m_corr_latency``, with the borrow
                        through nanoseconds and seconds (seconds wrap
                        modulo 2^48)
``m_corr_lat_range``    the range flag of the channel in cycle i
``m_corr_gate``         the loopback tag (see Gate)
other fields            passed through unchanged
======================= ===================================================

L_use is the latency in use of a channel. It is always within 0 to 16 P_f,
and its range flag is set when the tracker or a load produced a value outside
that span, which was then clamped (see Tracker).

``lat_max`` is the largest announced latency over all channels, not only the
enabled ones, because every channel's records are corrected. A channel's
announced latency is the last value written to its latency (see Latency
rises). In cycle c ``lat_max`` is at least the announced latency of every
channel in cycle c-6 and L_use of every channel in every cycle from c-6 to
c-2. A record leaving in cycle c therefore never carries more than
``lat_max``. After a latency falls, ``lat_max`` follows within 18 cycles.

Latency rises
-------------

A write of a channel's latency (a host load of INIT or a tracker result) is
announced in the cycle after it, and it is put in use either in that same
cycle or later, so that the reorder buffer in ``skd_tsc`` never receives a
record below its watermark. We write R = 4 N_CH + 50 (138 cycles in the large
build, 82 in the small) and S = 4 P_f = 546132.

- The unit counts rounds of R cycles from reset. For every channel it keeps
  two floors, each the smallest announced latency of a round plus S: the
  recent floor covers the round under way, the older floor the round before
  it.
- A write of value v is taken at once when v is at most both floors and the
  channel had no write in the cycle before. A load is tested with its value
  before the clamp. Otherwise v waits as the channel's pending latency,
  and L_use keeps its value.
- A pending latency is put in use in the first cycle in which it is at most
  both floors and the channel had no write in the cycle before, with its
  range flag. A later write replaces it. A rise therefore comes into use
  R + 2 to 2 R + 1 cycles after it is announced.
- A fall lies below both floors, so it is taken at once unless the channel
  was written in the cycle before. It then follows in the next cycle.

The rule keeps L_use of every channel within S above the announced latencies
of the last R cycles, and R covers every watermark bound that a record can
meet without the record's latency:

- A bound formed in cycle c pairs the floor of that cycle, which lies at or
  before T(c-4), with ``lat_max`` of cycle c, which covers the announced
  latencies of cycle c-6.
- A record that enters this unit in cycle i has its strobe at most
  4 N_CH + 28 cycles earlier: 4 N_CH + 5 in the merge, one to the stamp bus,
  and up to 22 in ``skd_dnl``, because the flight limit of ``skd_tsc`` keeps
  the stamp to corrected latency at or below 28 cycles and this unit takes
  six of them. Its sampling edge C is three cycles before the strobe, so
  C >= i - 4 N_CH - 31.
- A bound formed in cycle c <= i - R + 5 has its floor at or before
  T(i - R + 1), at least 18 cycles before C. The time of day advances by
  more than 2 ns a cycle, so T(C) lies more than 16 P_f past that floor
  (17 cycles suffice, and R keeps one spare), and the record is after the
  bound whatever its latency.
- A bound formed in a later cycle, up to the compare of the record, used a
  ``lat_max`` that covers the announced latencies from i - R to i, which the
  floors cover. The record's latency is at most S above them, and S is the
  loopback gate term of the watermark margin (doc/units/tsc.rst, Watermark).

The bound checker asserts the rule at the output: a record leaving in cycle o
carries at most S above the smallest ``lat_max`` of cycles o - R + 1 to
o - 2. Test ``rise_hold`` of ``make unit-lbk`` drives a record every cycle
through rises within and beyond S, a fall that replaces a waiting rise and a
rise back within S, and checks the cycle in which each value is first used.

Injection schedule
------------------

An accepted ``epoch_tick`` in cycle t0 starts an epoch, and the epoch cycle
of cycle c is k = c - t0. At the tick:

- every enabled channel of the previous epoch that has not yet had its pulse
  is skipped, including one that is being prepared or is waiting for its slot.
  Each skip adds one to SKIPPED and coasts the channel's tracker, and
  ``lbk_fault`` pulses in t0+1.
- the pending set is loaded with the ENABLE register as written, and every
  shadowed register takes its written value, in force from t0+1.

One injection is open at a time. In a cycle c without a tick, with no
injection open and no channel chosen, the lowest pending channel leaves the
pending set. If its ``cal_active`` bit is high in cycle c it gets no
injection this epoch and its tracker coasts, without a count or a fault, and
the next channel can be taken in c+1. Otherwise the channel is chosen and its
pulse is prepared:

- the fine code is bitreverse8(n), where n is the number of earlier pulses
  of that channel since reset, modulo 256. The codes of a channel therefore run
  0, 128, 64, 192, 32 and so on, which spreads the interpolator's table error
  over the period so that it averages out in the tracker.
- the code's delay is O = floor((code x 136533 + 128) / 256) fine units, and
  K = O + D_path, with D_path the channel's PATH register in force.

For a user, GNSS or fiber channel the pulse is placed in the first cycle p >= c+7
that meets both conditions below. A tick before that cycle skips the channel
instead.

- Live window. k(p) is outside [START, START + LENGTH) of the channel.
- Guard. No live record of the channel left on ``m_corr`` in the cycles from
  p-1-G to p-2, where G is the GUARD register in force when that record left.
  A live record is one with ``m_corr_gate`` and ``m_corr_cal`` low. A record
  in cycle p-1 does not move the pulse, because the decision is registered.

A fiber channel receives the station's timing mark once per epoch, at an
epoch cycle that the host knows from the port's link phase, the fiber's
round trip and the station's turnaround. The host sets the channel's live
window around that cycle, with room for the round trip to drift, so that the
injection never lands on the mark. The guard then covers a mark that comes
outside the window.

Oscillator B's channel (N_IN+1) gets no guard, because B's records arrive
every 48 cycles. Its pulse is placed midway between B edges, from the epoch
record of B that ``skd_tsc`` sends on ``s_bedge_*`` (coarse C_b, fine f_b).
Only a record accepted in the current epoch counts, and one in the tick cycle
belongs to the new epoch. Let r be the cycle of that record and
w = max(c+6, r+1). The pulse is the first cycle p >= w+19 whose epoch cycle is
outside B's live window and for which

  (coarse_count(p) - C_b) mod 48 = (24 - k_off) mod 48, with
  k_off = floor((K + f_b + L_use,B + 68266) / 136533)

where L_use,B is B's latency in use in cycle w+2. The return then reaches B's
interpolator within half a cycle of the midpoint between two B edges. The
phase count needs B's record to be younger than 4096 cycles, and it is usable
from cycle r + max(1, ceil(A / 47)), where A = ``coarse_count`` -
``s_bedge_coarse`` in cycle r. A channel that does not find its slot before
the next tick is skipped at that tick.

Every enabled channel must get its pulse within the shortest epoch (10 us,
4,800 cycles). One injection takes 7 cycles from the choice to the earliest
pulse, the time until the reorder buffer decides, and one cycle after the
decision. The buffer decides once its watermark has passed the gate end,
about 11 + (K + H + ``lat_max``) / P_f cycles after the pulse plus a few
cycles of release and routing. At the largest gate (H = 2 P_f), a board path
of 16 P_f and ``lat_max`` at the top of its span, that is under 60 cycles,
and 22 injections take under 1,400 cycles. B's wait for its slot adds at most
about 70 cycles. The rest of the epoch is left for live windows and guards.
Test ``injection_budget`` of ``make unit-lbk`` enables every channel of each
build at a 4,800-cycle epoch with a decision 60 cycles after each pulse, and
checks that every channel gets its pulse in every epoch within the first
half of it. Test ``fiber_windows`` checks the live windows of the fiber
channels around their marks.

In cycle p ``lbk_pulse`` is high for one cycle with ``lbk_sel`` one-hot on the
channel and ``lbk_fine`` equal to the code. Both are zero in every other
cycle. The injection is open from p until its decision. We take
C_inj = ``coarse_count`` and T_inj = ``tod_time`` of cycle p.

Gate
----

The gate of an injection spans G_low = T_inj + K - H to
G_high = T_inj + K + H in corrected time, where H is GATE_HALF in force when
the channel was chosen (at most 2 P_f, so the whole gate is at most four
coarse periods, narrower than B's edge spacing). The expected corrected return
is T_inj + K, because the return's fine time is T_inj + D_path + L_ch and the
record path subtracts L_use, which is the current estimate of L_ch.

``gate_active`` is high from p+4 until the cycle of the decision, and low from
the cycle after it. While it is high, ``gate_end_time`` = G_high and does not
change. The reorder buffer compares this value with its watermark on the same
corrected time base.

A record that enters in cycle i is tagged (``m_corr_gate`` high in i+6) when,
in cycle i+4, ``gate_active`` is high, the record's channel is the open
channel, its ``cal`` bit is low and G_low <= corrected time <= G_high. Every
tagged record therefore has a corrected time of at most ``gate_end_time``.
Both compares are taken modulo the 2^48 s wrap of the seconds and hold for
corrected times within 2^46 s of G_low, so a gate that contains the wrap tags
its return as any other gate does.

Decision
--------

A pulse on ``s_decision_valid`` in cycle d is taken only while an injection is
open (otherwise it is ignored). It closes the injection, and the next channel
can be chosen from d+1. ``s_decision_channel`` and ``s_decision_time`` are not
used, because the open channel is known and the measurement is made on coarse
counts.

============ ===============================================================
kind         action
============ ===============================================================
SAMPLE       SAMPLES + 1, tracker update with L_meas (below)
COLLIDE      COLLISIONS + 1, ``lbk_fault`` in d+1, tracker coasts
MISSING      MISSING + 1, ``lbk_fault`` in d+1, tracker coasts
code 3       handled as MISSING
============ ===============================================================

The measurement is the raw fine time of the returned record less the injection
time and the board path:

  L_meas = dC x 136533 - fine - K, with dC = (decision coarse - C_inj) mod 2^32

With the ToD at its nominal rate this equals (corrected time + latency used) -
T_inject - D_path. We take coarse counts so that a ToD step or slew between
injection and return does not enter the measurement. A SAMPLE with dC of 512
or more is counted but coasts the tracker instead.

Tracker
-------

Each channel holds an estimate E and a drift V, both signed 32-bit. V carries
kb fraction bits, so the drift per epoch is V / 2^kb fine units. With
rnd(x, s) = floor((x + 2^(s-1)) / 2^s) for s > 0 and rnd(x, 0) = x, and sat
the saturation to the signed 32-bit range, one step is:

  pred = sat(E + rnd(V, kb))

  update with L_meas: r = sat(L_meas - pred), E' = sat(pred + rnd(r, ka)),
  V' = sat(V + r)

  coast: E' = pred, V' = V

  live = E' + rnd(V', kb + 1) (not saturated)

  L_use = min(max(live, 0), 16 P_f), and the range flag is set when
  live != L_use.

This is an alpha-beta filter with alpha = 2^-ka and beta = 2^-kb, because
V / 2^kb grows by r / 2^kb. The latency in use runs half an epoch of drift
ahead of the estimate at the sample, so live records see the latency of the
middle of the epoch. The gains ka and kb come from the GAIN register in force
when the step starts. We document ka = 2 to 3 with kb = 2 ka + 1 as the gains
that meet the specification's target of 4 ps rms residual latency error.

Steps run one at a time. A SAMPLE waits in a one-entry buffer and goes first,
then the coasts in order of channel number. A request raised in cycle y (the
SAMPLE in d+5, a coast from a tick in t0+1, from a decision in d+1, from a
passed-over calibrating channel in c+1) can start from y+1. A step that starts
in cycle x writes its result at the end of cycle x+12, so its latency is
announced, and if taken at once in use, for records entering from x+13 (see
Latency rises). The next step can start in x+13.

A write of INIT for a channel, with its request in cycle q, sets E to the
written value, V to 0 and the announced latency and its flag as above, from
q+2. If it is taken at once, L_use takes them in q+2 as well. A tracker
result due in the same cycle waits one cycle. A step of the same channel that
is running in cycle q+1, or starts in it, is discarded. Channels outside the
enable mask get no steps, so their latency stays at the loaded value.

Measured tracking
-----------------

``make unit-lbk`` runs the tracker inside the whole unit with the testbench as
front end and reorder buffer, at a 120-cycle epoch for 500 epochs. The path
latency drifts 2 ps per epoch, each return has 3 ps rms of Gaussian jitter,
and the interpolator's bins vary by +/-50% around 8.14 ps with an ideal
code-density table, so the quantization error follows the dithered code. The
residual is L_use less the true latency, sampled eight times per epoch, from
the first epoch on, with the estimate loaded with the true starting latency.
That load is made two rounds before the loop starts, because it lies more
than 4 P_f above the latency after reset (see Latency rises).

=========== ================= ================== ========================
gains       residual, large   residual, small    target
=========== ================= ================== ========================
ka 2, kb 5  2.29 ps rms       2.29 ps rms        4 ps rms
ka 3, kb 7  3.03 ps rms       3.03 ps rms        4 ps rms
=========== ================= ================== ========================

Reset
-----

``rst`` clears every register of the unit, including the estimates and
counters. While ``rst`` is high, and in the first cycle after it falls, the
unit takes no record, decision, B record, tick or register request, and
``m_corr_valid``, ``s_reg_ack`` and ``lbk_fault`` are low. An injection open at
reset is dropped without a count.

``lbk_pulse``, ``lbk_sel`` and ``lbk_fine`` come straight from registers, so
that the board sees no gate on them. They are low from the first edge that
samples ``rst`` high to the first cycle after it falls. A pulse driven in
the cycle in which ``rst`` rises, before that edge, is still driven, and its
return is not measured.

Limitations
-----------

- A live event that merges with the loopback pulse inside the front end gives
  one record, which cannot be told apart from the return. The live window and
  the guard keep expected events away from the slot.
- A host load of INIT on the channel of an open injection changes the
  corrected time of its return, which can then miss the gate (MISSING).
- A ToD step between a pulse and its return moves the return against the gate
  and usually gives MISSING.
- The guard runs from the cycle in which a live record leaves this unit, which
  is a variable time after its event because of the merge queue in
  ``skd_tsc``. GUARD should include that margin.
- The epoch cycle count saturates at 2^32 - 1 cycles, far beyond the longest
  interval of one second.
- A pending rise waits while the channel's announced latency keeps moving by
  more than S within two rounds, for example under host loads of alternating
  values. A channel's tracker results come about once an epoch, and the
  shortest interval (10 us) spans at least 39 rounds.
