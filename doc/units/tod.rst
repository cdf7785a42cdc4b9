Time of day (skd_tod)
=====================

``skd_tod`` keeps the time of day T of the block. It counts the coarse
cycles, adds an increment to T in every cycle, lays the epoch grid over T,
applies steps and slews, keeps the last 128 values of T for the stamp stage
and drives the pulse outputs and the link marks of the fiber ports. Every
other unit takes its time from here.

We write cycle n for the cycle in which ``coarse_count`` is n, so cycle 0 is
the first cycle after reset. A time ``{sec, ns, frac}`` is read as the fine
count (sec x 10^9 + ns) x 2^16 + frac (fine units of 2^-16 ns), and every
compare, sum and difference of times below is taken on that count. P is the
coarse period, 25/12 ns, and P_f = 136533.

Counter
-------

Inside the unit T is carried to 2^-48 ns with a mod-12 digit below it, so T is
exact in units of u = 2^-48/12 ns, and P = 25 x 2^48 u. The port value of T is
its fine count rounded down. After reset T(0) = 0 and

  T(n+1) = T(n) + INC(n) + J(n+1)

where J(n) is a step that shows first in cycle n, as described under Steps
(zero in most cycles). The increment is

  INC(n) = P (1 + r 2^-48) + s(n) u

with r the signed 32-bit rate in force and s(n) the slew term (zero, +b, -b,
or the signed slew remainder). INC is always above 2 ns and below 4 ns. Rate,
bound and slews are only changed at ticks (see Changes at a tick).

=================== ==========================================================
port                value in cycle n
=================== ==========================================================
``coarse_count``    n mod 2^32
``tod_time``        T(n), truncated to 2^-16 ns, seconds modulo 2^48
``hist_rd_data``    ``tod_time`` of cycle C, one cycle after ``hist_rd_en``
                    with ``hist_rd_addr`` = C mod 128, for n - C from 1 to 120
=================== ==========================================================

Time never goes backward: ``tod_time`` rises in every cycle after reset,
taken modulo the seconds wrap.

Epoch grid
----------

The reference interval I is programmed in microseconds. It must lie in 10 to
1,000,000 and divide 10^6 (it is then 2^a 5^b with a and b up to 6). Other
values are refused with ``config_error`` and the old request is kept. The
interval after reset is 10 us, because a new interval only takes effect at a
tick on a whole second and with 1 s the first such tick would come one second
after reset.

Grid times are whole seconds of T plus multiples of I. After reset the
current grid time is 0 with epoch index 0 and the next grid time is I.
The grid time that follows the last one of second 2^48 - 1 is second 0, and
the tick takes time order modulo the seconds wrap, so the ticks stay one
interval apart across it.

- ``epoch_tick`` is high in the first cycle n with ``tod_time`` at or past
  the next grid time G. From that cycle ``grid_time`` is G, and the next grid
  time becomes G + I.
- The epoch index of a grid time is its offset into its second divided by I.
  ``epoch_tag`` is (seconds x E + index) mod 256, with E = 10^6 / I the
  number of epochs a second, so it is the low byte of the epoch number.
  ``tick_tag`` is the same number modulo 2^16. Both change with
  ``grid_time``, at each tick and when a step moves the grid.
- ``interval_us`` is the interval in force. A valid interval whose write was
  acknowledged in cycle a is pending from cycle a + 8. A tick in cycle a + 8
  or later whose next grid time is a whole second (index 0) announces the
  pending interval, and the announced interval takes effect at that next
  tick. A written interval therefore takes effect at the first tick on a
  whole second whose preceding tick came in cycle a + 8 or later.
  ``interval_changed`` pulses with that tick, ``interval_us``, E and the tag
  change with it, and the next grid time becomes that second plus the new I.
- ``interval_next_us`` is the interval that the next tick puts in force: the
  announced interval, or ``interval_us`` when none is announced. It changes
  only in the cycle of ``epoch_tick`` and holds until the next tick, so a
  program run after a tick sees the interval over which a rate written in
  that run applies.
- A write after the announcing tick does not cancel the announced change.
  It stays pending and is announced at a later tick as above. STATUS bit 3
  (interval pending) stays set, and INTERVAL returns the last value
  written, until the last written interval is in force.
- Two ticks are at least three cycles apart. Only a step remainder can bring
  them that close.

A step shifts the next grid time (see Steps). A step applied at a tick that
does not announce can move the next grid time onto a whole second, and a
pending interval then waits one second longer than the rule above gives.

Changes at a tick
-----------------

A tick in cycle C "takes" the increment settings unless an earlier tick took
them less than 20 cycles before (possible only after a step remainder). A
taking tick samples, as of cycle C - 6:

- the rate: ``loop_rate`` if ``loop_rate_enable`` is high in cycle C - 6,
  otherwise the RATE register as written by a write acknowledged in cycle
  C - 6 or earlier. RATE_ACTIVE shows the rate taken.
- a pending slew (requested with its acknowledge or ``loop_slew_valid`` in
  cycle C - 8 or earlier). The host's slew wins over the loop's, and the loop's
  is then dropped with ``config_error``.
- a pending bound (requested with its acknowledge in cycle C - 8 or earlier),
  if no slew is pending, starting or running.

The new rate, bound and slew act on INC(n) from n = C + 31 on. A tick that
does not take leaves everything pending for the next one.

Slews
-----

A slew removes a signed offset at the bound b per cycle. The caller splits it
into a count n of whole cycles at b and a remainder m below b (in u), with a
sign. A slew taken at tick C has s = +b or -b in INC(C+31) to INC(C+30+n),
then s = +m or -m in INC(C+31+n), and zero after that. A slew that is taken
while another runs replaces it.

- b is programmed in u (SLEW_BOUND) and must not exceed 2^-12 P =
  1,717,986,918,400 u (about 0.51 ps), or the write is refused with
  ``config_error``. The bound after reset is 0.
- A request whose remainder is not below the bound in force is refused with
  ``config_error``.
- ``tod_slewing`` is high from the second cycle after the request (its
  acknowledge or ``loop_slew_valid``) until cycle C + 14 + n of the tick C
  that took it, inclusive.

With b at its cap the per-cycle change of INC is below 0.51 ps, and INC stays
above 2 ns, so time keeps advancing through any slew.

Steps
-----

Steps are forward only and are applied at a tick. A step has three parts:
whole seconds S, whole intervals Q and a remainder R below I (ns and
2^-16 ns). The host gives all three, and the loop gives R alone
(``loop_step_amount`` in the 94-bit time format, whose seconds must be zero).

A request is refused with ``step_refused`` when S is negative (the seconds
field is signed), Q is not below E, R is not below I, or the loop's seconds are
not zero. A valid request applies at the first tick C at or after both cycle
a + 37 and cycle C' + 1,024, where a is the cycle of its acknowledge or of
``loop_step_valid`` and C' is the tick of the last applied step (after reset
only the first bound holds). A later request of either source restarts that
wait for both. A tick that announces or changes the interval applies no
step. When the host's and the loop's step are both pending at the tick, the
host's applies and the loop's is refused with ``step_refused``.
``step_done`` pulses in cycle C.

We space steps this way because a remainder of nearly an interval leaves T
just short of the next grid time, and a second step requested at once would
otherwise apply some 40 cycles after the first. The reorder buffer of the
timestamp unit tells only two step generations apart (Timestamp capture and
reorder, "Step generations"), and the spacing keeps a third out of it.

For a step applied at tick C:

- T(C+7) and every later T include S + Q x I + R (the J term above).
- ``grid_time``, the next grid time, the epoch index (plus Q, carrying into
  the seconds) and ``epoch_tag`` move by S + Q x I from cycle C+7 on, and so do
  all pulse targets. The whole seconds and intervals therefore move nothing
  against the grid.
- R moves T against the grid and the targets. It can cross at most one grid
  time, which then raises a tick in cycle C+7.

Pulse outputs
-------------

Each output has a period (ns, dividing 10^9 and at least 1,000), a phase
(ns below 10^9, and a 2^-16 ns fraction), a width W in cycles (1 to 65,535)
and an enable. Invalid values are refused with ``config_error``. Period and
phase are used when the output is enabled and at each later target.

Writing ENABLE with bit 0 set in a write acknowledged in cycle a starts the
output. Its first target is the next whole second after ``tod_time`` of cycle
a - 1, plus the phase. Each later target is the previous one plus the period,
and steps move targets as described above. For a target t let

  E(n) = 512 (t - T(n)) + P_f

(t and T in fine units). E(n) < 0 means that T(n) has passed t + P/512. A
target is examined in the pair of cycles (n, n+1), first from n = a + 12 and
after each decision at n = m from n = m + 6:

- If E(n) < 0, the target is skipped.
- Else, if E(n+1) < 0 and a step shows first in cycle n+1 (n+1 = C+7 of
  the tick C that applied it), the target is skipped.
- Else, if E(n+1) < 0, a pulse is issued in cycle n with code
  min(255, floor(E(n) / 273066)), which is round((t - T(n)) x 256 / P_f).
- Otherwise the next pair is examined.

A skipped or issued target is replaced by the next one. Each skip adds one to
the output's SKIPPED count and to SKIP_TOTAL. Both counts saturate at
2^32 - 1, and a host clear in the cycle of a count wins over it.
``pulse_skipped`` pulses in cycle n - 2 for a target skipped in the pair
(n, n+1), once however many outputs skip in that pair.
An issued pulse holds ``pps_pulse`` high in cycles n to n + W - 1, and
``pps_fine`` holds the code from cycle n until the next pulse (0 after reset).
A pulse that comes while one is still high restarts the width. Disabling or
restarting an output lets a pulse that is high run its width.

The code reaches 256 only when T advances by more than P in the issue cycle,
which a positive rate or a forward slew can do. It is clamped to 255, so such
a pulse leaves at most about 0.5 ps early instead of a whole period late.
After a remainder step an output skips one target every six cycles until it
has caught up. It resumes at the first target after the new time provided
that the catch-up ends before that target, which holds while the period
exceeds 6 x P times the number of skipped targets.

An output compares the seconds of its targets with those of T modulo 2^16.
A new target lies less than two seconds ahead of T, and the whole seconds and
intervals of a step move T and the targets together, so only remainder steps
leave a target behind. A target more than 2^15 s behind T would be taken as
one ahead of it and wait for the seconds to come round. That takes tens of
thousands of remainder steps of nearly a second during one catch-up.

Generation
----------

``tod_generation`` counts the events after which our time no longer
follows on from its past in phase or rate, so that a unit can tell two
times that a step or a slew separates. It is 0 after reset, counts modulo
256 and rises by one in each of these cycles:

- cycle C+7 of a step applied at tick C, the first cycle whose time
  includes the step,
- cycle C+31 of a slew taken at tick C, whose increment is the first with
  the slew term, also when the slew replaces a running one,
- the first cycle whose increment has no slew term after a slew ran, C+32+n
  for a slew of n bound cycles that runs to its end. A slew that is
  replaced does not end.

Events in the same cycle add, so the count can rise by two in one cycle.

Link marks
----------

Each fiber port p has a link mark, a pulse output whose targets come from
the epoch grid. A tick in cycle N samples ``link_enable[p]`` and
``link_phase[p]`` (whole ns) of cycle N and stages the mark of the next
tick. The mark is staged when the port is enabled and the phase is below
the interval that the next tick puts in force (``interval_next_us`` of
cycle N). Its target is then the next grid time plus the phase. Otherwise
the next tick has no mark. The marks therefore keep their phase within each
epoch, their period is the interval, and they follow an interval change at
the tick at which the grid changes.

A port examines one target at a time, by the rules of the pulse outputs
(E(n), the pair (n, n+1) and the code). After the decision on a mark in
the pair (m, m+1) the port holds no target from cycle m - 2 on. A mark
staged at tick N can be loaded from cycle N + 7, and the port loads in the
first cycle L in which it holds no target and a staged mark can be loaded.
It loads the latest mark with N + 7 <= L and drops older ones, and it
examines the loaded mark from cycle L + 9. So a mark is examined from
N + 16, or from m + 7 when the port's previous mark was still waiting. A
mark issued in cycle n holds ``fib_mark_pulse[p]`` high in cycle n only,
and ``fib_mark_fine[p]`` holds its code from cycle n until the next mark (0
after reset).

The whole seconds and intervals of a step move staged and waiting marks with
the grid. A mark is not issued when the pulse rules skip it. That is a mark
that a step jumps (E(n+1) < 0 in the cycle n+1 in which the step first
shows), or one whose time has passed when it is first examined. The latter
needs two ticks less than about 16 cycles apart after a remainder step, or
a phase that drops by nearly an interval from one tick to the next. A
skipped mark is not counted in SKIPPED or SKIP_TOTAL and does not raise
``pulse_skipped``. Those count the pulse outputs, and for the fiber unit a
mark that was not issued is an exchange that does not exist.

Seven cycles after the cycle n of a mark, ``mark_valid[p]`` is high for one
cycle with the mark's record:

=================== ===========================================================
field               value
=================== ===========================================================
``mark_tag``        low 16 bits of the epoch number of the tick the mark belongs
                    to, the tick after the one that staged it. This is
                    ``tick_tag`` of cycle n once that tick has come, and the tag
                    of the next grid time before it (a mark of phase near 0 can
                    leave one cycle before its tick).
``mark_generation`` ``tod_generation`` of cycle n
``mark_slewing``    ``tod_slewing`` of cycle n
``mark_time``       realized time M = T(n) + code x P/256, formed exactly in the
                    units u of the counter and then rounded down to a fine unit,
                    seconds modulo 2^48
=================== ===========================================================

With T(n) counted in u, M = floor((T(n) + code x 25 x 2^40) / (12 x 2^32))
fine units. No mark is staged before the first tick after reset, so the
first mark is that of the second tick.

Snapshot
--------

Writing CONTROL with bit 0 set latches ``tod_time`` and ``coarse_count`` of
the cycle before the acknowledge into the SNAP registers, which are then read
in pieces.

Microprogram window
-------------------

The unit answers load/store words 0x000 to 0x03F. A read returns its word in
``s_ls_rdata`` two cycles after ``s_ls_rd``, and zero in every other cycle.
Writes are ignored.

====== ========================================================================
word   content (64 bits, zero-extended)
====== ========================================================================
0x000  interval in force, us
0x001  interval in force, fine units (I x 1000 x 2^16)
0x002  epochs a second E
0x003  epoch number of ``grid_time`` (seconds x E + index), valid from 40
       cycles after the tick or step that set it
0x004  seconds of ``grid_time``
0x005  nanoseconds of ``grid_time``
0x006  bit 0 ``tod_slewing``, bits 63:32 whole bound cycles left
0x007  slew bound in force, u
0x008  rate in force, sign-extended
others zero
====== ========================================================================

Host registers
--------------

The register window is specified in the TOD register section. A request is
acknowledged two cycles after ``s_reg_req``, and a write takes effect at the
edge that starts the acknowledge cycle. A request in reset or in the first
cycle after reset is not taken and gets no acknowledge. Unmapped offsets
answer with ``s_reg_err``.

Reset
-----

Reset returns every register to its reset value. In cycle 0 ``tod_time`` and
``coarse_count`` are zero, the interval is 10 us, rate and bound are zero, no
step or slew is pending, every output is disabled and no link mark is
staged.

Ports
-----

The ports of the time base, the history and the pulse outputs are
described in the sections above. The link marks add these, with port p at
slice p of each vector.

=================== === ============ ===========================================
port                dir width        value
=================== === ============ ===========================================
``tod_generation``  out 8            generation of steps and slews
``tick_tag``        out 16           epoch number of ``grid_time`` mod 2^16
``link_enable``     in  N_FIB        port p stages marks, sampled at each tick
``link_phase``      in  30 x N_FIB   phase of port p's mark in ns, sampled at
                                     each tick
``fib_mark_pulse``  out N_FIB        link mark, one cycle wide
``fib_mark_fine``   out 8 x N_FIB    fine-delay code of the mark
``mark_valid``      out N_FIB        record of the mark of cycle n - 7
``mark_tag``        out 16 x N_FIB   its tag
``mark_generation`` out 8 x N_FIB    its generation
``mark_slewing``    out N_FIB        its slewing flag
``mark_time``       out 94 x N_FIB   its realized time
=================== === ============ ===========================================

Latency summary
---------------

=================================================== ================
event                                               cycle
=================================================== ================
rate, bound, slew taken at tick C (sampled)         C - 6
new rate, bound, slew act on INC(n)                 n >= C + 31
step applied at tick C visible in ``tod_time``      C + 7
step request to first possible tick                 a + 37
step applied at tick C' to next possible step       C' + 1,024
interval request announced by ticks from            a + 8
pulse output first examined after enable            a + 12
link mark staged at tick N first examined           N + 16
link mark record after its pulse                    n + 7
=================================================== ================

a is the acknowledge cycle of the host write, or the cycle of the loop strobe.
