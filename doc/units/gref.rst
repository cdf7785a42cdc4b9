GNSS reference (skd_gref)
=========================

The unit pairs the GNSS receiver's pulse with its sawtooth correction once per
epoch, decides whether the epoch is valid, runs the lock and holdover state
and starts the microprogram. All offsets are signed fine units (2^-16 ns).

Epoch timing
------------

The offset of a cycle is its distance in cycles from the last ``epoch_tick``
(the tick cycle has offset 0). From the configuration in force we derive:

============ ==========================================================
quantity     value
============ ==========================================================
W_c          (WINDOW >> 17) + 4, the tracking window in whole cycles
E (close)    max(DEADLINE, W_c + LATENCY)
S (start)    E + 96
end offset   E - LATENCY
============ ==========================================================

``program_start`` is high in the cycle of offset S. The epoch closes at offset
E. The decision takes at most 96 cycles, so ``m_ref_*``, the load/store
results and the counters are final before ``program_start`` and stay frozen
until the next close. Nothing fires before the first tick after reset.

A configuration write (WINDOW to COUNTS) goes to shadow registers. It is
applied in the cycle after the first tick that comes at least 8 cycles after
the write, and it governs the epoch of that tick. It is refused when
S + 3200 > 480 x ``interval_us`` (the interval in force at that tick). A
refusal sets STATUS.CONFIG_ERROR and keeps the configuration in force. The
registers read back the written values and START shows S in force.

Records and epochs
------------------

Each GNSS record gives the measured pulse time T (``s_gnss_time``) and its
sampling count C. A record belongs to epoch k when it arrives after the close
of epoch k-1 and at or before the close of epoch k. Its measured offset is
o = T - G_k, where G_k is the grid time of epoch k (before tick k the unit
uses the previous grid time plus the interval). A record whose seconds differ
from those of G_k by more than one is counted as early.

The window depends on the mode in force when the record is classified, that
is the mode left by the decision of epoch k-1.

Tracking and holdover
  The record is in the window when abs(o) <= WINDOW + X, where X is the
  holdover widening (0 outside holdover). It has nearest-grid index n = 0.

Acquisition
  The window is one interval of sampling counts, [end_(k-1), end_k), with
  end_k = C_tick_k + E - LATENCY and C_tick_k the ``coarse_count`` of tick k
  (compares are signed, modulo 2^32). A record that arrives before tick k + 2
  only needs C >= end_(k-1). A later record with C >= end_k belongs to window
  k+1 and is held for it. There its offset becomes o - I and its index n - 1.
  The index is n = -1 when o <= -I/2, n = +1 when o > I/2 and 0 otherwise,
  where I is the interval in fine units (``interval_us`` x 65,536,000).

The first record in a window is the candidate. A further record in the same
window is a duplicate. A record outside every window is counted as early
(this includes records after the window in tracking).

Sawtooth corrections
--------------------

The host tags a correction with the low 8 bits of the UTC epoch number
(whole seconds times epochs per second plus the index of the epoch in its
second) of the grid time that the pulse marks. This equals ``epoch_tag`` of
that epoch while the time of day is within I/2 of UTC.

The host writes a word to CORRECTION: bits 31:24 the tag, bits 23:0 the
signed correction c, which is added to the measured time. The FIFO holds 16
words. A write to a full FIFO is dropped, counted as FULL and sets
STATUS.FULL_ERROR.

The tag of the candidate is t = ``epoch_tag`` of epoch k + n. At the close,
words at the head whose tag is at or before t - 1 (signed 8-bit distance) are
dropped as stale. The head is then taken if its tag is t and it was written
at or before the deadline (offset DEADLINE of tick k). After the decision
the closed tag is tag_k - 1 in acquisition and tag_k otherwise, and from
then on every head at or before the closed tag is dropped and counted as
STALE, including words written later. A word that matches but missed the
deadline stays in the FIFO and is later dropped as stale. The match is made
even when the epoch has no pulse, so the correction of a missing pulse is
consumed without a count.

Decision
--------

With c = 0 when no correction was taken and P_pred the predicted phase
(load/store word PREDICTED, written by the program before the close):

========================== ===========================================
result                     value
========================== ===========================================
corrected offset oc        o + c
residual e                 oc - n x I
innovation                 oc - P_pred
gate_ok                    abs(innovation) <= GATE + X
lock_ok                    abs(e) <= WINDOW
valid                      pulse and correction and (acquisition or gate_ok)
========================== ===========================================

Note that n comes from the uncorrected offset, so e can lie outside
(-I/2, I/2] by at most abs(c). At most one epoch counter moves per epoch:
MISSING (no pulse), else NO_CORRECTION, else OUTLIER (tracking or holdover
only).

A valid epoch sends one ``m_ref_valid`` pulse with ``m_ref_coarse`` = C,
``m_ref_offset`` = fine + latency - c and ``m_ref_time`` = T + c.

Modes
-----

Mode codes are 0 tracking, 1 acquisition and 2 holdover. Reset enters
acquisition. H and G are COUNTS.HOLD and COUNTS.LOCK (0 acts as 1).

=========== ================================= ==================================
mode        epoch                             next state
=========== ================================= ==================================
acquisition valid and lock_ok                 good + 1; at G tracking, lock_event
acquisition otherwise                         good = 0
tracking    valid                             bad = 0
tracking    invalid                           bad + 1; at H holdover, X = GROWTH,
                                              holdover epochs = 0,
                                              ``holdover_event``
holdover    any                               X += GROWTH (held once X >= 2^46),
                                              holdover epochs + 1, up to 0xFFFF
holdover    valid                             good + 1; at G acquisition, X = 0
holdover    invalid                           good = 0
=========== ================================= ==================================

Entering a mode clears good and bad. CTRL.ACQUIRE forces acquisition at the
next decision (good, bad and X cleared, no event). There is no direct path
from acquisition to holdover.

The output ``gnss_mode`` carries the code of the mode in force. It changes
only with a decision, between the close of an epoch and its
``program_start``, and the fiber unit reads it from there.

Queue and counter timing
------------------------

Records wait in an input queue of 8 entries, one of which is kept for the
close marker. A record presented while the queue is empty and no decision is
pending is classified 7 cycles later, and EARLY or DUPLICATE moves at the end
of that cycle. From the close until its decision, which comes within 48
cycles of the close, no record leaves the queue. A record that finds 7
entries waiting is dropped and counted as LOST.

The specification's rate on the GNSS channel is one event every 32 cycles,
so at most two records can arrive while a decision holds the queue, and LOST
counts only overload beyond that rate. The bound checker asserts that a
decision holds the queue for at most 40 cycles and that records at least 8
cycles apart are never lost.

A host write that clears a counter in the cycle in which the counter's event
is counted leaves the counter at 1, because the clear is applied first.
CTRL.ACQUIRE acts at the first decision after the write, so a write between
a close and its decision already acts at that decision.

Limits
------

- The effective window is also bounded by the arrival span of the epoch. A
  record that arrives after the close is seen in the next epoch.
- A correction that matches but is written after DEADLINE is not taken, even
  while the window is still open (DEADLINE below the close). It stays in the
  FIFO and is dropped as stale after the decision.
- Steps of whole seconds or intervals in tracking change the grid. Such a
  step moves the tags. A word written before it whose tag then lies ahead
  of the closed tag (signed 8-bit distance) waits at the head, and each
  epoch counts NO_CORRECTION until the closed tag reaches it, so the host
  writes no correction across such a step.
