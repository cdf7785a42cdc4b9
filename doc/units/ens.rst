skd_ens ensemble
================

``skd_ens`` keeps an AT1 ensemble time of the oscillators A and B. The unit
holds the member state and the configuration, pulses ``member_drop`` and
checks the weight sum in hardware. The update itself runs in the sequencer,
in the program section ``ens_epoch`` (``ucode/ens.s``), once per epoch after
``avar_epoch``. The unit is written for ``N_MEMBERS`` members (2 here), so a
third member adds a member block and a term in the program.

We measure everything against A, the clock of the block. The state is the
phase x0 of A against the ensemble time E (x0 = A - E) and, per member, a
fractional frequency f_j against E. The phase of member j against E is then
x_j = X_j + x0, where X_j is its measured phase against A (X_A = 0,
X_B = -x_AB), so all member phases agree with the measurements at every
epoch, as in AT1.

Frequencies are held as fractions and are multiplied by the length of the
epoch for each prediction, so no state depends on the interval and nothing
is rescaled when the interval changes.

Formats
-------

========= ===================================== =========================
quantity  unit of one LSB                       note
========= ===================================== =========================
x0        2^-32 ns, signed 64 bits              range +/-2.1 s
f_j       2^-64 (fraction), signed 64 bits      range +/-0.5
f_jG      2^-64 (fraction), signed 64 bits      against GNSS
X_j       2^-32 ns, signed 64 bits              last reading of B
p_j       2^-32 ns, signed 64 bits              prediction, not stored
V_j       2^-48 ns^2, unsigned 64 bits          at least V_FLOOR
w_j       2^-30, unsigned 31 bits               sum exactly 2^30
E_old     ns, unsigned 64 bits                  interval of the last run
========= ===================================== =========================

The float64 model below uses ns and plain fractions.

Epoch update
------------

Inputs per epoch: x_AG, x_BG and x_AB (ns) with their validity bits, the
flag that x_AG took an origin in this epoch (``skd_pm`` flag 4), the Allan
variances of A and B at the epoch interval (level 0 of ``skd_avar``) with
the pair count N_0 of that level, the DAC code D in force from this epoch's
tick, the interval E_new in force from this tick (``interval_us`` x 1,000,
in ns) and the configuration. D is the servo's D_prev, which the servo
program sets to D_base when it clears its state after reset, so the first
epoch has D = D_base.

The tick that starts the run ends an epoch, and the readings of this run
close that epoch. Its length is E_old, the interval that the program read in
its last run. E_old differs from E_new only in the run on the tick with
``interval_changed``. In the first run after reset E_old = E_new.

The run first closes the old epoch with tau = E_old, then moves to the new
interval, then applies the terms of the new epoch. The steps run in this
order.

Close the old epoch (tau = E_old):

1. Drop countdown. Every nonzero drop count falls by one.
2. Predictions. p_A = f_A tau and p_B = f_B tau, the phase that each member
   gained against E over the epoch.
3. Measurements. B is available when x_AB is valid and B's last reading
   X_B,last is known. Then dX_B = X_B - X_B,last with X_B = -x_AB. The
   prediction terms are g_A = p_A and g_B = p_B - dX_B.
4. Variances. When N_0 >= max(MIN_PAIRS, 1), sigma^2_j is the level-0 result
   of member j. Otherwise it is DEFAULT_AVAR_j. V_j = sigma^2_j tau^2,
   truncated to its LSB of 2^-48 ns^2, raised to V_FLOOR when it is smaller,
   and saturated at 2^63 - 1 LSB (just below 2^15 ns^2).
5. Active members. Member j is active when it is available and its drop
   count is zero. A is always available.
6. Weights, from the active set (below).
7. Step test, only with both members active. With mu = sum_j w_j g_j / 2^30,
   the prediction error of member j is e_j = g_j - mu (k^2 = KSIGMA2 / 256).
   The pair has stepped when (g_A - g_B)^2 > k^2 (V_A + V_B), and then
   member j is a candidate when e_j^2 > k^2 V_j. If there is a candidate:

   - While GNSS decides (x_AG and x_BG valid now, both GNSS readings of the
     last epoch valid, and no x_AG origin in this epoch), the innovations are
     eta_j = (x_jG - x_jG,last) - f_jG tau, and only the member with the
     larger abs(eta_j) is dropped (A on a tie), whether it was a candidate
     or not. With two members both e_j come from the one difference
     g_A - g_B, so the test tells only that a member stepped, and GNSS
     tells which.
   - Otherwise every candidate is dropped.

   A dropped member gets the drop count DROP_EPOCHS and is inactive from
   this epoch on, and the weights are formed again.
8. Ensemble phase. With at least one active member, dx0 = sum_j w_j g_j /
   2^30. With none, the ensemble coasts on A's prediction, dx0 = p_A. Then
   x0 += dx0.
9. Frequencies. Member j uses the shift K = KR while its drop count is
   nonzero (re-estimation) and KF otherwise, for f_j and f_jG alike. The
   innovations are divided by the length of the closed epoch.

   - f_A += (dx0 - p_A) / (tau 2^K)
   - f_B += (dX_B + dx0 - p_B) / (tau 2^K), when B is available
   - f_jG += ((x_jG - x_jG,last) - f_jG tau) / (tau 2^K), when x_jG is
     valid now, was valid in the last epoch, and x_AG took no origin in this
     epoch

10. Readings. X_B,last becomes X_B when x_AB is valid, and otherwise advances
    by its prediction p_B - dx0 (p_B from step 2) once it is known.
    x_jG,last becomes x_jG, marked valid or not.

Move to the new interval:

11. E_old becomes E_new.

Terms of the new epoch:

12. Feed-forward. f_A and f_AG gain g (D - D_last), where g is the EFC gain
    per DAC LSB (fraction) and D_last is the code of the last run. Then
    D_last becomes D. In the first run after reset D_last is D_base, the
    code at which A runs free of steering, so the ensemble starts on A's own
    time. The code D takes effect at this run's tick, so it belongs to the
    new epoch and never to the prediction of the closed one.
13. Outputs for the servo: x_EG = x_AG - x0 (ns), and f_A after step 12.
    f_A is handed over in its own format, A's fractional frequency against
    the ensemble over the new epoch in 2^-64, with the steering of the code
    in force from this tick included. It does not depend on the interval.

The equations hold in float64 in the model. The program rounds in these
places, and the model does not follow them:

- p_j = round(F_j tau / 2^32) in 2^-32 ns, halves up, where F_j is the
  word of f_j and tau is in ns. A floor would bias every frequency by half
  an LSB of phase per epoch, which is 1.2e-14 at 10 us and becomes 12 fs
  per epoch once the interval grows to 1 s.
- Each weighted product w_j g_j / 2^30 is rounded to the nearest 2^-32 ns,
  halves up.
- The innovations of A and B in step 9 are formed from d = g_A - g_B as
  -w_B d / 2^30 and d - w_B d / 2^30, rounded to 2^-48 ns. These equal
  dx0 - p_A and dX_B + dx0 - p_B exactly in real arithmetic, and their
  weighted sum stays zero to 2^-48 ns. Formed one by one from rounded
  phases, they would let the common frequency of the members walk by
  about 1e-16 per 10 us epoch, which shows as picoseconds after a change
  to 1 s.
- A frequency step is round(U y 2^(16 - s - K)) in 2^-64, halves up, where U
  is the innovation in 2^-48 ns and 1/tau = y 2^-s is the sequencer's
  reciprocal (relative error below 2^-30). The GNSS innovations are in
  2^-32 ns and are scaled to match.
- The weights (below) lie within 2 LSB of the float64 formula, never above.
- The feed-forward product g (D - D_last) is exact.

V_j is formed from the binary32 results with truncation, and the model
follows that truncation. The tests bound what the other roundings do to
the ensemble time (see Tests).

Interval change
---------------

Across a change of the interval the ensemble keeps its members, their drop
counts, its phase x0, the frequencies f_j and f_jG, the readings X_B,last
and x_jG,last, and D_last. Because the frequencies are fractions, they are
valid in the new interval as they stand, and the phase of the ensemble does
not step. The Allan estimator restarts at the same tick, so N_0 falls to 0
and the variances come from DEFAULT_AVAR until N_0 reaches MIN_PAIRS again.
The weights follow, as after any restart of the estimator. The variances of
the closing run use tau = E_old, and every later run uses the new interval.

``skd_pm`` takes an origin of x_AG at the first reference after the change,
and x_AG and x_BG jump there. An x_AG origin therefore makes the last GNSS
readings count as invalid for that run, so f_AG and f_BG are not updated
and GNSS does not decide a step in that epoch. x_EG follows x_AG and jumps
with it. The same holds for an origin after AG_RESTART.

Step thresholds
---------------

Every prediction error is a share of the same difference, e_A = w_B (g_A -
g_B) / 2^30 and e_B = -w_A (g_A - g_B) / 2^30, and g_A - g_B holds no GNSS
noise at all. Its variance is that of one epoch's change of x_AB, which is
at most sigma^2_AB tau^2 for white PM and white FM. The hat estimates of
level 0 sum to sigma^2_AB (to the rounding of the results), and the floors
can only raise them, so V_A + V_B is not below the pair's own variance. The
pair test therefore bounds the false steps at the rate of a k-sigma
excursion, whatever the hat does.

We need this because the hat is often clamped. At the reset interval of 10
us with 30 ps of GNSS noise and a bin of 8.14 ps in every reading, g_A - g_B
has a variance of about 11 ps^2, while the level-0 hat of an oscillator
without noise of its own scatters by about 2e-12 / sqrt(N) around zero. One
of the two hats then sits at FLOOR in most epochs. Without the pair test
such a member is a candidate whenever its partner holds any weight (under a
cap, for example), and GNSS then picks one of the two members almost at
random.

With inverse-variance weights and no cap, e_j^2 > k^2 V_j already implies
the pair test, so the pair test changes no decision made on consistent
variances, and a step is found as soon as before.

Variance floor
--------------

The step test cannot resolve a change of g_A - g_B below what the readings
and the fixed-point state resolve, so V_j never falls below

  V_FLOOR = q^2 / 12 = 1,553,445,925 x 2^-48 ns^2 (5.519 ps^2)

where q = 1 / (480 MHz x 256) = 8.138 ps is the nominal bin of the
interpolator, the quantum of a reading of B. The value is
floor(2^48 q^2 / 12) with q in ns, and the model uses the same integer.

The derivation is as follows. g_A - g_B = p_A - p_B + X_B - X_B,last
carries two readings of B. With its error spread evenly over one bin, each
reading has a variance of q^2 / 12, and the difference q^2 / 6. The pair
test compares (g_A - g_B)^2 with k^2 (V_A + V_B), so a floor of q^2 / 12 on
each member keeps the pair at q^2 / 6 or more. A quiet pair, whose reading
stays in one bin for many epochs, shows changes of g_A - g_B of one bin at
most, with the unseen part of the steering in between, and k^2 q^2 / 6 >=
q^2 holds for every k^2 >= 6 (KSIGMA2 >= 1,536). At k = 5 the pair
threshold is 16.6 ps per epoch. The fixed-point state adds less than one
LSB of V: a prediction is rounded to 2^-32 ns, and the 2^-64 step of a
frequency moves it by at most 5.4e-11 ns per epoch at 1 s, so the floor is
that of the readings alone.

The floor acts on V_j wherever V_j is used, so two members at the floor
weigh the same. It lies far above the level-0 hat of an oscillator
without noise of its own (FLOOR tau^2 is 8e-23 ns^2 at 10 us and the reset
value of FLOOR), so a block at its reset values drops no member on a quiet
pair. A frequency step of 1e-8 moves g_A - g_B by 10 ns per epoch at 1 s,
far above the threshold.

Until N_0 reaches MIN_PAIRS the test runs on DEFAULT_AVAR. Its reset value
of 1e-12 gives V_j = 100 ps^2 at 10 us, so the pair threshold of 71 ps per
epoch lies far above the quantization noise. At other intervals the host
sets DEFAULT_AVAR near the variance that level 0 will measure.

Weights
-------

With n active members and their variances V_j:

#. Raw weights w_j = floor(2^30 (1/V_j) / sum_i (1/V_i)) over the active
   members, and 0 for the others. The program computes them to within 2 LSB,
   and never above this sum.
#. Cap c = max(CAP, ceil(2^30 / n)). The weights above c are set to c in
   member order, and each excess is shared among the active members not yet
   capped, member i getting floor(excess w_i / W), where W is the sum of
   their weights (floor(excess / count) each when W is 0). This repeats
   until no weight is above c. With two members the other one takes
   2^30 - c.
#. Remainder R = 2^30 - sum w_j. The largest weight still below c (the
   lowest index on a tie) gets min(R, c - w_j), and so on until R = 0.

A sole active member therefore has exactly 2^30. With no active member every
weight is 0 (the coast).

Weight-sum check
----------------

The program writes the weights to the member blocks and then writes CHECK.
The unit copies the weights and drop states at that write, adds the weights
one member per cycle, and compares the sum in the following cycle with 2^30,
or with 0 when every member is inactive (dropped or unavailable). The result
is there N_MEMBERS + 2 cycles after the write. A member that is inactive but holds a weight also fails. A
failure sets the sticky error bit in STATUS and increments WEIGHT_ERRORS,
and a bound checker asserts that the check never fails.

Drops
-----

The program writes the drop-event word of a member (block word 9) for every
drop that it decides in step 7. ``member_drop`` pulses for one cycle, one
cycle after that write, and the member's counter in DROPS increments. A drop
is counted this way also when the stored count does not change, as in the
run whose countdown ends an earlier drop or with DROP_EPOCHS at 1, because
the program counts down in its registers and stores only the count that the
run ends with. A write of the drop count raises no event. The counters
saturate, and a host write clears them.

Load/store map
--------------

Word addresses, 64-bit words, zero after reset unless stated. Reads of
unlisted words return zero and writes to them are ignored.

=============== ======== ==================================================
word            access   content
=============== ======== ==================================================
0x200 PHASE     R/W      x0
0x201 DAC_LAST  R/W      D_last, the DAC code of the last update
0x202 GAINS     R        bits 4:0 KF, bits 12:8 KR (configuration in force)
0x203 CAP       R        CAP
0x204 KSIGMA2   R        k^2 in 2^-8
0x205 DROPN     R        DROP_EPOCHS
0x206 MINPAIRS  R        MIN_PAIRS
0x208 CHECK     W        starts the weight-sum check
0x208 CHECK     R        sum of the last check (2^30 after reset)
0x209 STATUS    R/W      program status: bit 0 coast, bit 1 default
                         variances, bit 2 GNSS decided a step, bit 3 a step
                         was detected (this epoch)
0x20A           R/W      E_old in ns, 0 until the first run
0x20B           R/W      1/E_old as y (bits 31:0) and s (bits 63:32)
0x210 + 16 j    R/W      block of member j, below
=============== ======== ==================================================

======== ======== ============================================================
block    access   content
======== ======== ============================================================
0        R/W      weight w_j (2^30 for A and 0 for B after reset)
1        R/W      f_j, 2^-64
2        R/W      f_jG, frequency against GNSS, 2^-64
3        R/W      X_j,last (B only)
4        R/W      x_jG,last (phase units)
5        R/W      V_j in use
6        R/W      drop count, 16 bits
7        R/W      flags: bit 0 last reading known, bit 1 last GNSS reading
                  valid, bit 2 unavailable this epoch, bit 3 stepped this epoch
8        R        DEFAULT_AVAR_j in force
9        W        drop event, a write of any value counts one drop of member j
======== ======== ============================================================

Program section
---------------

``ens_epoch`` runs after ``avar_epoch`` with r32 to r35 loaded. The main
program sets bit 5 of r35 when x_AG took an origin in this epoch. The
section reads level 0 of ``skd_avar`` (result words 0x309 and 0x30A, pair
count 0x406, and the interval 0x304, which is E_new) and the servo words g
(0x101), D_base (0x104) and D in force (0x141). It leaves x_EG in r40
(phase units, rounded), its validity (x_AG valid) in r41, and f_A (2^-64)
in r42. It clobbers r1 to r31 and r48 to r63. It keeps E_old and its
reciprocal in the scratch words and forms the reciprocal again only when
the interval has changed. With the Allan and servo sections the whole
program took at most 2,760 cycles, in the epoch where every Allan level is
due, B steps and a change of the interval is announced (``make unit-avar``,
budget run).

Configuration registers are shadowed and reach the program at the next tick
(doc/regs/ens.rst).

Tests
-----

``make unit-ens`` runs the unit with the program on the sequencer, drives
the Allan unit with it, and compares every epoch's x0, weights, drop
counts, DROPS and ``member_drop`` pulses with the float64 model
(``dv/model/ensemble.py``). x0 must stay within 1 ps of the model. The cases
that concern the interval, the floor and the drops are these:

- ``interval_change_10us_to_1ms``, 120 epochs at 10 us and 80 at 1 ms with
  B 1e-7 off A. No member is dropped.
- ``interval_change_10us_to_1s``, 120 epochs at 10 us and then 100 at 1 s
  in CI. ``VARIANTS=long`` runs 2,000 epochs at 1 s.
- ``quiet_pair_at_reset_values``, every register at reset, A and B free of
  noise, B 1.5e-9 off A and x_AB on the interpolator's bins, so that both
  hats sit at FLOOR. No member is dropped. A trial run with V_FLOOR set to
  one LSB in the program (not committed) failed in epoch 33, where the
  weights left the model's.
- ``step_in_b_with_cap`` and ``step_in_b_at_reset_floor``, where a
  frequency step of 1e-8 in B must drop B alone, in the epoch of the model.
- ``redrop_as_drop_ends`` (DROP_EPOCHS 6) and ``redrop_at_drop_epochs_1``,
  where B steps by 1e-4 at 10 us and is dropped again in the run whose
  countdown ends its drop.

In the last CI run the worst error of x0 was 0.0145 ps in
``interval_change_10us_to_1s`` and below 1e-5 ps in every other case. The
last run of ``make unit-ens VARIANTS=long TESTCASE=interval_change_10us_to_1s``
(2,000 epochs at 1 s) stayed within 0.599 ps. The other cases of the long
variant were not run after this change.
``ens_program.py`` runs the Allan and ensemble sections on the sequencer's
instruction-level model against the same model. Its last run (400 epochs at
10 us, then 2,000 at 1 s) stayed within 0.030 ps, dropped no member and
matched every drop count. This covers the program for 2,000 epochs, not
the RTL.

Limits
------

- x0 holds +/-2.1 s, so A may run unsteered against the ensemble for
  about 6 years at 1e-8.
- Three saturating steps can set the sequencer's saturation flags: X_B =
  -x_AB in 2^-32 ns (SHIFT, once abs(x_AB) reaches 2.1 s), V from a variance
  above about 3e-14 at a 1 s interval or 3e-4 at 10 us (SHIFT, V reaches
  2^15 ns^2), and k^2 V in the step test once the member's deviation per
  epoch exceeds about 37 ns at k = 5 (MUL). The value saturates and the
  test still works.
- The program handles two members. The unit and the check handle
  N_MEMBERS.
- The step test is inactive with a single active member, because the
  member's prediction error against itself is zero.
- The section needs about twice the 300 cycles that the architecture plan's epoch budget
  gives it.
- The step test cannot tell which member stepped while GNSS noise swamps
  the step (2 ns of GNSS jitter at 10 us against a step of 10 ps per
  epoch, for example), so it then blames a member at random.
- Each member starts with f_j = 0. A member whose true frequency against the
  ensemble differs by more than the pair threshold per epoch fails the step
  test in its first epochs and is dropped and re-estimated once, which is
  the intended recovery.
- The program assumes that it runs in every epoch. An epoch that it misses
  is closed in the next run as if it were one epoch long.
- The program forms w_B d with d = g_A - g_B shifted left by 19 bits, which
  saturates (SHIFT) once abs(d) reaches 4,096 ns per epoch. The innovations
  of the frequency updates are shifted left by up to 4 bits at 10 us (and
  more for KR below 2), so a GNSS innovation above about 2 us per 10 us
  epoch saturates too.
- A frequency estimated on short epochs carries the noise of those epochs.
  After a change from 10 us to 1 s it can miss by more than the pair
  threshold at 1 s once MIN_PAIRS pairs at the new interval bring the
  measured variances in, and a member is then dropped once and
  re-estimated, as in ``ens_program.py`` (A at 10 us for 100 epochs, B
  1e-7 off A, white FM of 1e-11 and 2e-11).
