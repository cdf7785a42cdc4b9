Code-density calibration and fine time (skd_dnl)
================================================

``skd_dnl`` turns each stamped record into a fine-timed record, and it builds
the code-to-time tables that it uses for this from histograms of oscillator
B's edges. It has ``N_CH = N_IN + 2 + N_FIB`` channels (22 in the large
build, 8 in the small one), each with 256 interpolator codes. The receive
marks of the fiber ports (channels N_IN + 2 and up) are calibrated like the
user channels.

We assume that B's edges fall at phases that are uniform over the coarse
period P = 25/12 ns. Code c then collects hits in proportion to its bin
width, and the running sum of hits maps the code to time. The testbench's B
model gives uniform phases. In the field, B drifts against the clock only at
the A-B frequency offset, so the prescaler M is raised to spread the hits
over a longer time.

Fine time
---------

A record presented on ``s_stamp_*`` in cycle n leaves on ``m_fine_*`` in
cycle n + 6, for every record and with no stall. The channel, code, CAL flag,
coarse count pass unchanged. The unit adds:

- ``fine = table[bank[ch]][ch][code]``, 18 bits in units of 2^-16 ns, from 0
  to P_f = 136533.
- ``time = T(C) - fine``, with the borrow taken through the fraction, the
  nanoseconds (which wrap at 10^9) and the seconds.
- ``uncal``, set when the channel has no table. Such a channel uses the
  linear table ``fine = floor(code * P_f / 256)``.

The bank bit and the UNCAL flag are read once for a record, in cycle n + 1,
so each record uses exactly one whole table. A table that comes into force in
cycle m (see below) is used by every record presented in cycle m - 1 or later.
Records presented while ``rst`` is high, or in the first cycle after it falls,
are dropped.

Calibration sequence
--------------------

The host writes K (hit count 2^K, K = 16 to 20) and M (take every M-th hit,
M = 1 to 256) into CAL_CONFIG and then a channel mask into CAL_START. For
each channel of the mask:

#. ``cal_active[ch]`` rises at once and stays high until the channel is idle
   again. The tsc unit tags the channel's records CAL while it is high and
   routes them back as hits on ``s_hit_*``.
#. The channel's 256 bins are cleared (one sweep of the histogram, about 520
   cycles when no hits compete).
#. ``fe_cal_sel[ch]`` rises and the channel counts. A hit presented in
   cycle h is taken when ``fe_cal_sel[ch]`` is high in cycle h + 1. The
   prescaler counts every hit taken, and the M-th, 2M-th and later ones go
   to the histogram. HIT_COUNT counts the hits that entered it.
#. The hit that brings HIT_COUNT to 2^K is the last one. ``fe_cal_sel[ch]``
   falls two cycles after it is presented, and later hits of the channel are
   ignored.
#. Once the channel's queued hits have been counted, the table is built as
   soon as no other sweep is running. Only one sweep (clear or build) runs at
   a time. Clears go first, then builds, each to the lowest channel number.
#. The build writes the bank that is not in force, checks the sum and then
   sets the channel's bank bit to the bank it wrote. The new table is in
   force from the cycle in which ``cal_done`` pulses, and UNCAL is cleared.

Hits of channels that are not counting are ignored and not reported. Note
that live events in flight when ``fe_cal_sel`` rises are tagged CAL and are
counted like B's edges. This is a handful of hits out of 2^16.

Histogram and hit queue
-----------------------

Counted hits enter a 16-entry queue. The histogram RAM takes one operation
every two cycles (a read at issue and the write two cycles later), and a
sweep uses the cycles that the queue leaves free. A hit that finds the queue
full is dropped. It is not counted toward 2^K and it sets the HIT_DROP error
bit and DROP_COUNT. With hits at one every two cycles or slower nothing is
dropped.

The worst load comes with every channel calibrating at once. Each channel
then sees at most one of B's edges per 48 cycles, so the queue takes at most
22 hits in 48 cycles in the large build, against the 24 operations that the
RAM can do in that time. When the 22 hits come on consecutive cycles, 11 of
them wait in the queue at the end of the burst, and a sweep operation
already issued can hold off the first hit by two cycles more, which leaves
at least four entries free. The queue is empty again before the next burst
of B's edges. Test ``hit_budget`` of ``make unit-dnl`` drives bursts of 22
hits every 48 cycles while a clear sweep competes, and checks that no hit is
dropped.

Table build
-----------

For code c, with S_c the hits in codes below c and h_c the hits in code c,
the entry is the time of the bin centre:

  t_c = min(P_f, floor((2 S_c + h_c) * P_f / 2^(K+1)))

Every t_c lies in [0, P_f], and t_c never decreases with c. The build checks
that the 256 bins add up to exactly 2^K. When they do not, the table written
is never used, ``cal_error`` pulses, the CHECK error bit is set, FAIL_COUNT
counts, and the old table (or the linear one) stays in force. Otherwise
``cal_done`` pulses, CALIBRATED is set and DONE_COUNT counts. The build also
clears the bins as it reads them. With the bins of a channel-only run, a build
takes about 530 cycles when no records or hits compete.

Host table access
-----------------

TABLE_CHANNEL and TABLE_CODE address one entry. TABLE_CODE steps by one
(modulo 256) after each TABLE_DATA access that completes.

- A read of TABLE_DATA returns the entry of the table in force. For an UNCAL
  channel that is the linear value.
- A write of TABLE_DATA loads the entry into the bank that is not in force.
- A write of TABLE_SWAP puts that bank in force and clears UNCAL. The swap
  is in force from the cycle of its acknowledge.

Both table banks are single-port RAMs, and a record lookup always wins its
bank. A host access that finds no free cycle on its bank within 12 cycles is
not done. Its acknowledge then comes without effect, with bit 31 of the read
data clear, and the TABLE_BUSY error bit is set. A completed read has bit 31
set. Note that only a stream of records on every cycle into the same bank
can hold an access off this long.

Refusals and special cases
--------------------------

==============================================  =====================================================
Case                                            Outcome
==============================================  =====================================================
CAL_START with a channel that is not idle       whole write refused, START_REFUSED error bit
CAL_CONFIG with K or M out of range             write refused, CONFIG_REFUSED error bit
TABLE_DATA write while the channel is busy      refused, LOAD_REFUSED error bit
TABLE_SWAP while the channel is busy            refused, SWAP_REFUSED error bit
TABLE_CHANNEL write of a value >= N_CH          SLVERR, value kept
CAL_ABORT of a waiting or counting channel      channel idle at once, old table stays
CAL_ABORT while the channel is swept            sweep runs to its end, then idle, old table stays
CAL_ABORT in the cycle a build ends             build discarded, no ``cal_done``
CAL_ABORT of an idle channel                    no effect
any request in the first cycle after reset      acknowledged with SLVERR, no effect
==============================================  =====================================================

A channel is busy from its start until it is idle again (CALIBRATING or
BUILDING set). A restart after an abort clears the bins again, once the hits
of the aborted run that were still queued have been counted. Aborted and
refused operations raise no interrupt.

Reset
-----

Reset returns every channel to idle and to the linear table (UNCAL set, bank
0), because the table RAMs are not trusted after reset. Interrupted
calibrations are lost, and the next start clears the bins. A host that must
keep a table over a reset reads it out and loads and swaps it back.

Interrupts
----------

``cal_done`` and ``cal_error`` are one-cycle pulses on the interrupt status
bits CAL_DONE and CAL_ERROR, one per build. They never pulse together.

Accuracy
--------

A table built from 2^K hits carries the counting error of those hits, so
its error against true event time differs from one calibration to the
next. With B's phases uniform and independent, the bin edges are placed
with an error of about P / sqrt(6 * 2^K) rms over the period (3.3 ps at K =
16). The position of an event within its bin adds about 2.6 ps rms for bins
varying by +/-50% around 8.14 ps. Every channel counts the same edges of B,
so the channels calibrated together share their counting error.

The specification's targets are 5 ps rms and a maximum of 1.5 times the
widest bin, after 2^16 hits with bins varying by +/-50% around 8.14 ps. At
K = 16 most calibrations meet them, but not every one. ``make unit-dnl``
measures the error over 32 calibrations of the unit, each table equal to
the model's, and logs the model's spread over 400 calibrations at each K from 16 to 20.
The miss and its figures are listed in the known issues. From K = 18 on
none of the model's 400 calibrations missed either target, so a host that
needs them from every calibration sets K to 18 or more.

Formal checks
-------------

``make formal`` runs the proofs below on the unit at 2 channels and 4 codes
with K free from 16 to 20. In the builder proofs the bins come from a
histogram port that returns any count two cycles after the issue.

- Table swap (formal/dnl/dnl_swap.sby, unbounded). Every table record
  carries the entry of the one bank that was sampled for it.
- Written tables (formal/dnl/dnl_mono.sby, task ``range``, bounded to 24
  cycles from reset). Every entry the builder writes lies in [0, P_f],
  tables are written only by build sweeps, and a build that passes its
  check has written every code once and in order. The ``cover`` task shows
  a passing build at cycle 18, so the bound holds at least one whole build.

A single property that compared the written entries of a build directly was
not decided by the solver within 20 minutes, because it had to compare two
products of the bin sums by P_f across cycles. We prove monotonicity as a
chain of smaller lemmas instead. The builder forms x = 2 S_c + h_c at its
multiplier input (M1) and, four stages later (M5), the split product

  2x + x_hi P_lo + floor(x_lo P_lo / 2^16)

with P_lo = P_f - 2^17 and x_hi, x_lo the bits of x above and below bit 16.

=========================================  ==============  ==============================================
Task                                       Bound           Claim
=========================================  ==============  ==============================================
dnl_mono ``order``                         24 cycles       the inputs x of a build at M1 never decrease,
                                                           unless the bin sum wrapped
dnl_mono ``multiply``                      unbounded       each product at M5 equals the split product of
                                                           the x that M1 took four cycles before
dnl_scale ``fraction``                     unbounded       floor(r P_lo / 2^16) never decreases with r
                                                           and stays below P_lo
dnl_scale ``scale_same``, ``scale_carry``  unbounded       the split product never decreases with x, for
                                                           equal and for different x_hi, given only the
                                                           two facts of ``fraction``
dnl_mono ``written``                       24 cycles       every entry written is at least the one before
                                                           it unless the bin sum wrapped, and a build that
                                                           passes its check wrote a monotonic table
dnl_scale ``exact_halves``, ``exact_sum``  unbounded       the split product equals
                                                           floor(x (2^17 + P_lo) / 2^16), which is
                                                           floor(x P_f / 2^16)
=========================================  ==============  ==============================================

The ``multiply`` task is a k-induction proof, and the ``dnl_scale`` tasks
have no state, so they hold for every input.

In ``written`` the M5 product register is cut to a free value, so the task
holds no multiply. It is assumed only to keep the order of the M1 inputs
(a later product of the build is at least an earlier one when its input
is), which ``multiply``, ``fraction`` and the two ``scale`` tasks together
prove for the real multiplier. The solver derives the order of the M1
inputs again from the sums in this task, and ``order`` states it on its own.
The shift by K + 1, the clamp and the write queue are checked as they are.
``written`` asserts both properties of the written table at the same
bound.

Note that ``exact_halves`` and ``exact_sum`` are not needed for the order.
They show that the multiplier is exact for every 24-bit input. The solver did
not decide the product against one 24-bit multiply by P_f within three
minutes, so the lemmas stop at x (2^17 + P_lo), which is the same number.
The exactness of the shift and the clamp is not proved formally. It is
checked against the reference model by ``make unit-dnl``.
