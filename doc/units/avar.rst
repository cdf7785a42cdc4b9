skd_avar Allan estimator
========================

``skd_avar`` estimates the decimated overlapping Allan variance of the three
phase series of ``skd_pm`` at octave taus, and splits it with a
three-cornered hat into the variance of each source. The unit holds the state
and enforces the bookkeeping rules in hardware. The arithmetic runs in the
sequencer, in the program section ``avar_epoch`` (``ucode/avar.s``). Both
parts are specified here, because only together do they give the results
that the host reads.

Series, levels and samples
--------------------------

We keep three series, each a phase in the phase format of the sequencer
(2^-16 ns, signed 64 bits):

========= ========================= =====
series    phase                     index
========= ========================= =====
x_AG      oscillator A against GNSS 0
x_BG      oscillator B against GNSS 1
x_AB      A against B               2
========= ========================= =====

There are ``N_TAU`` levels (17 in the large build, 11 in the small one).
Level k has tau_k = 2^k tau_0, where tau_0 is the epoch interval I. It takes
a sample every s_k = max(1, 2^(k-3)) epochs and forms second differences at
a lag of m_k = min(2^k, 8) samples:

  d = x[n] - 2 x[n - m_k] + x[n - 2 m_k]

so that m_k s_k = 2^k epochs in every level. Each level keeps the last 16
samples of each series in a ring, which is exactly deep enough for the lag
2 m_k = 16 of the upper levels because the new sample is written after both
older ones have been read.

Scheduling
----------

The unit counts epochs from the last restart (E = 0 at the restart tick,
then one more at every ``epoch_tick``). Level k is due in epoch E when k <= 3,
or when E is a multiple of 2^(k-3). The due levels therefore always form a
prefix 0 to K of the levels, and the program reads K rather than searching.
The due mask, K and the level in rotation are set at the tick and hold until
the next one.

Validity and pairs
------------------

Every sample carries a validity bit, set when all three series were valid in
its epoch. The program writes the epoch's validity word (bits 0 to 2 for
x_AG, x_BG and x_AB, as in r35) once per epoch, and a sample is valid only
when all three bits are set. A pair counts only when the samples n, n - m_k
and n - 2 m_k are all valid, so an invalid epoch (a missing GNSS pulse, say)
removes every pair that would use its sample, in every level that sampled
it. Because all three series use the same pairs, the hat below works on sums
over an identical set of pairs.

Each tick ends an epoch, and INVALID_EPOCHS counts the ticks at which that
epoch's validity word lacks any of the three bits. The word is cleared by
reset and at every tick, so the first tick after reset counts, and so does
the tick that ends an epoch the program did not reach. An epoch is counted
at the tick that ends it, never before.

The program writes the ring of every due level in every epoch, valid or not.
A level still open at the next tick, because the program skipped the epoch
or did not reach it, is closed by the unit with an invalid sample, so the
ring keeps its spacing. MISSED_EPOCHS counts the ticks at which any due level
was still open. A restart tick counts as well, although the restart clears
the ring instead of closing the level. The first tick after reset finds no
level due and does not count.

Sums of squares
---------------

Per level and series the unit holds a 128-bit sum S of d^2 (in units of
2^-32 ns^2), kept as two 64-bit words, and per level one 64-bit pair count
N. The program adds into them (below). A write to a sum or count word lands
only while its level is due, not yet committed and its current pair counts.
Otherwise the unit drops it, so the program runs the same code on every pair.
A sum or count word reads as zero until it has been written since the last
restart.

The update, per due level and series, is:

#. abs(d) is clamped to 2^32 - 1 (65.5 us), so that d^2 fits 64 bits. The
   clamp never acts on data that the specification covers.
#. S += d^2, as a 128-bit sum.
#. N += 1, once per level.

S can therefore not overflow in 2^64 pairs.

Finalize
--------

In every epoch the program finalizes level 0 and the level in rotation,
which runs 1, 2, ..., N_TAU - 1, 1, ... The rotation is 1 after reset and
steps once at every tick, so the first tick brings it to 2. A restart does
not move it. A finalize reads the three sums and N and writes the six
results and N to the result words of its level. With tau in ns and S_s the
sum of series s in ns^2 (S x 2^-32):

  sigma^2_s(tau_k) = S_s / (2 N tau_k^2)

for the pair variances AG, BG and AB, and the three-cornered hat

  sigma^2_A = (S_AG + S_AB - S_BG) / (4 N tau_k^2)

  sigma^2_B = (S_BG + S_AB - S_AG) / (4 N tau_k^2)

  sigma^2_G = (S_AG + S_BG - S_AB) / (4 N tau_k^2)

The hat is taken on the exact integer sums. A hat result at or below the
floor, including a negative one, is replaced by the floor (host register
FLOOR, applied at the tick). With N = 0 all six results are zero, and the
floor is not applied.

Result format
-------------

Each result is an IEEE 754 binary32 word, which covers Allan variances from
1e-7 down to 1e-26 with a relative step of 2^-23. The program computes
S / N / tau^2 with a Newton-Raphson reciprocal of N and of I^2 and 32-bit
mantissas, and truncates to binary32, so every result lies within 1e-6 of
the float64 value of the formulas above. A value below the smallest normal
binary32 gives zero, and one above the largest finite value gives that value.
Results are read by the host in the result registers (doc/regs/avar.rst).
Before the first finalize of a level after reset or restart they read zero.

Restart
-------

``interval_changed``, a host restart (applied at the next tick) and the
first tick after reset restart every level at that tick: E becomes 0, every
level is due, all validity bits, sums, counts and results are cleared, and
the ring pointers return to slot 0. A level k then has its first pair
2 m_k s_k epochs after the restart. The level in rotation and the counters
INVALID_EPOCHS and MISSED_EPOCHS are kept, so the finalize order runs on
across a restart.

Load/store map
--------------

Word addresses, 64-bit words. Reads of unlisted words return zero and writes
to them are ignored.

=============== ======== ==================================================
word            access   content
=============== ======== ==================================================
0x300 DUE       R        due mask of this epoch, bit k for level k
0x301 STATE     R        bits 4:0 level in rotation, bits 12:8 last due
                         level K, bit 16 this epoch's tick restarted
0x302 VALID     R/W      bits 2:0 validity of this epoch, cleared at the tick
0x303 FLOOR     R        floor in force (binary32)
0x304 INTERVAL  R        interval I in us, as ``interval_us``
0x305 to 0x307  R/W      program scratch, zero after reset (the program
                         keeps I and its 1/I^2 there)
0x308 to 0x30B  R        copies of the four result words of level 0
0x400 + 32 k    R/W      block of level k, below
=============== ======== ==================================================

============ ======== ======================================================
block word   access   content
============ ======== ======================================================
0 to 5       R/W      S_AG low, S_AG high, S_BG low, S_BG high, S_AB low,
                      S_AB high (writes gated as above)
6            R/W      N, the pair count (gated)
7            R        1 while the level is open and its pair counts
7            W        commit: stores the epoch's validity with the new
                      sample and closes the level for this epoch
8 to 10      R        sample m_k before the next slot, series 0 to 2, or
                      zero when that sample is invalid
11 to 13     R        sample 2 m_k before the next slot, likewise
16 to 18     W        new sample of series 0 to 2, while the level is open
24 to 27     W        result words: AG in bits 31:0 and BG in bits 63:32,
                      then AB and A, then B and G, then N
============ ======== ======================================================

The new-sample write replaces the sample 16 back, which is the 2 m_k sample
of the upper levels, so the program reads the lags of a level before it
writes its samples. A write in the cycle of ``epoch_tick`` belongs to the
epoch that ends there.

Program section
---------------

``avar_epoch`` is called by the main program after r32 to r35 are loaded,
and returns with r1 to r31 and r48 to r63 clobbered. It writes VALID, updates
the due levels 0 to K in order, and finalizes level 0 and the level in
rotation. It keeps I and 1/I^2 in the scratch words and recomputes them only
when ``interval_us`` changes.

The update of a level takes 60 cycles (1,020 for all 17 levels), and the
two finalizes with their hats take about 580 cycles together, so the section
runs at most about 1,630 cycles, in the epochs where all 17 levels are due.
This exceeds the 1,320 cycles that the architecture plan's epoch budget
gives the Allan work (see Limits).
The figures come from the sequencer's instruction-level model, and ``make
unit-avar`` logs the worst run of every RTL test.

Hazards and collisions
----------------------

- A host read of a result word in the cycle that the program writes it waits
  one cycle, so it returns either the old or the new word, never a mix.
- A commit and the tick in one cycle: the commit closes the level for the
  old epoch, and the tick then opens the new epoch.
- Reset clears every flag, so no RAM contents are used after reset.

Limits
------

- abs(d) is clamped at 2^32 - 1 in units of 2^-16 ns (65.5 us).
- N is a 64-bit count, and the sums cannot overflow below 2^64 pairs.
- The estimate is cumulative since the last restart.
- The section needs about 310 cycles more than its share of the epoch
  budget. With the ensemble and the servo the whole program stays below
  3,000 cycles: 2,760 cycles in the epoch where all 17 levels are due, B
  steps and the tick announces a change of the interval, so that the servo
  takes a new reciprocal (``make unit-avar``, budget run).

Statistical target
------------------

Each estimate is itself a random variable. The statistical target asks
every estimate of the synthetic white-FM and random-walk-FM runs to lie
inside its own 95% confidence interval, taken at its equivalent degrees of
freedom. A correct estimator misses about one estimate in twenty, so with
three pair variances at several levels a run misses at least one estimate at
most seeds. The target is therefore checked at the fixed seed of each run,
and a miss fails it. A miss at which the result agrees with the float64
model of these notes to the accuracy of the result format is a chance miss
of the statistic, not a fault of the estimator, and is listed as a known
miss of that seed. The estimator itself is checked against the model.

Test coverage of the taus
-------------------------

Level k has its 32nd pair after 48 x 2^(k-3) epochs (k >= 3), so the runs
cover different levels:

- ``make unit-avar`` (CI) checks the pair count of every finalize of
  levels 0 to 4 against the float64 model, and the results from 32 pairs
  up, at 10 us with 2 ns of white PM and at 1 s with aging (150
  epochs each), the invalid epoch, the theory case and the budget run. A
  short run of restarts on the interval in force and of unreached epochs
  checks every level's results and both counters against the model after
  every tick.
- ``make unit-avar VARIANTS=long`` (by hand) runs each case twelve times
  longer and checks levels 0 to 8. Its last run passed, with every result
  within 1.2e-7 of the model and every theory estimate inside its interval.
- Levels 9 to 16 need 3,072 to 393,216 epochs, which no RTL run reaches.
  ``dv/unit/avar/avar_long_taus.py`` runs the same program section on the
  sequencer's instruction-level model, with the unit's load/store model,
  against the float64 model at every level. Its last run (393,278 epochs)
  kept every level within 1.2e-7 of the model, level 16 with 33 pairs. This
  covers the program at the long taus, not the RTL.
