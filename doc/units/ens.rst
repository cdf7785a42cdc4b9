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
frequency f_j against E. The phase of member j against E is then
x_j = X_j + x0, where X_j is its measured phase against A (X_A = 0,
X_B = -x_AB), so all member phases agree with the measurements at every
epoch, as in AT1.

Formats
-------

========= ===================================== =========================
quantity  unit of one LSB                       note
========= ===================================== =========================
x0        2^-32 ns, signed 64 bits              range +/-2.1 s
f_j       2^-32 ns per epoch, signed 64 bits    the sequencer's frequency
X_j       2^-32 ns, signed 64 bits              last reading of B
V_j       2^-48 ns^2, unsigned 64 bits          at least 1
w_j       2^-30, unsigned 31 bits               sum exactly 2^30
========= ===================================== =========================

The float64 model below uses ns and ns per epoch. The fixed-point update
rounds each frequency step and each weighted product to its LSB, so the
ensemble time of the program follows the model to far better than 1 ps over
2,000 epochs: 0.0082 ps at a 10 us interval and 0.0005 ps in the frequency
step case at 1 s, in ``make unit-ens VARIANTS=long``, which runs the RTL for
2,000 epochs by hand. CI runs 160.

Epoch update
------------

Inputs per epoch: x_AG, x_BG and x_AB (ns) with their validity bits, the
Allan variances of A and B at the epoch interval (level 0 of
``skd_avar``) with the pair count N_0 of that level, the DAC code D in force
from this epoch's tick, and the configuration. D is the servo's D_prev, which
the servo program sets to D_base when it clears its state after reset, so
the first epoch has D = D_base. tau_0 is the interval in ns. The steps run in
this order.

#. Feed-forward. f_A and f_AG gain g (D - D_last) tau_0, where g is the EFC
   gain per DAC LSB (fractional frequency) and D_last is the code of the
   previous epoch. In the first epoch after reset D_last is D_base, the code
   at which A runs free of steering, so the ensemble starts on A's own time.
#. Drop countdown. Every nonzero drop count falls by one.
#. Measurements. B is available when x_AB is valid and B's last reading
   X_B,last is known. Then dX_B = X_B - X_B,last with X_B = -x_AB. The
   prediction terms are g_A = f_A and g_B = f_B - dX_B.
#. Variances. When N_0 >= max(MIN_PAIRS, 1), sigma^2_j is the level-0 result
   of member j. Otherwise it is DEFAULT_AVAR_j. V_j = sigma^2_j tau_0^2,
   truncated to its LSB of 2^-48 ns^2, raised to one LSB when the product is
   smaller, and saturated at 2^15 ns^2.
#. Active members. Member j is active when it is available and its drop
   count is zero. A is always available.
#. Weights, from the active set (below).
#. Step test, only with both members active. With mu = sum_j w_j g_j / 2^30,
   the prediction error of member j is e_j = g_j - mu (k^2 = KSIGMA2 / 256).
   The pair has stepped when (g_A - g_B)^2 > k^2 (V_A + V_B), and then
   member j is a candidate when e_j^2 > k^2 V_j. If there is a candidate:

   - While GNSS decides (x_AG and x_BG valid now, and both GNSS readings
     of the last epoch valid), the innovations are
     eta_j = (x_jG - x_jG,last) - f_jG, and only the member with the larger
     abs(eta_j) is dropped (A on a tie), whether it was a candidate or not.
     With two members both e_j come from the one difference g_A - g_B, so
     the test tells only that a member stepped, and GNSS tells which.
   - Otherwise every candidate is dropped.

   A dropped member gets the drop count DROP_EPOCHS and is inactive from
   this epoch on, and the weights are formed again.
#. Ensemble phase. With at least one active member, dx0 = sum_j w_j g_j /
   2^30. With none, the ensemble coasts on A's prediction, dx0 = f_A. Then
   x0 += dx0.
#. Frequencies. Member j uses the shift K = KR while its drop count is
   nonzero (re-estimation) and KF otherwise, for f_j and f_jG alike.

   - f_A += (dx0 - f_A) / 2^K
   - f_B += (dX_B + dx0 - f_B) / 2^K, when B is available
   - f_jG += ((x_jG - x_jG,last) - f_jG) / 2^K, when x_jG is valid now and
     was valid in the last epoch

#. Readings. X_B,last becomes X_B when x_AB is valid, and otherwise advances
   by its prediction f_B - dx0 (with f_B before step 9) once it is known.
   x_jG,last becomes x_jG, marked valid or not.
#. Outputs for the servo: x_EG = x_AG - x0, and f_A (after step 9) as a
   fractional frequency f_A / tau_0.

Step thresholds
---------------

Every prediction error is a share of the same difference, e_A = w_B (g_A -
g_B) / 2^30 and e_B = -w_A (g_A - g_B) / 2^30, and g_A - g_B holds no GNSS
noise at all. Its variance is that of one epoch's change of x_AB, which is
at most sigma^2_AB tau_0^2 for white PM and white FM. The hat estimates of
level 0 sum to sigma^2_AB (to the rounding of the results), and the floor
can only raise them, so V_A + V_B is not below the pair's own variance. The pair test therefore bounds
the false steps at the rate of a k-sigma excursion, whatever the hat does.

We need this because the hat is often clamped. At the reset interval of 10
us with 30 ps of GNSS noise and a bin of 8.14 ps in every reading, g_A - g_B
has a variance of about 11 ps^2, while the level-0 hat of an oscillator
without noise of its own scatters by about 2e-12 / sqrt(N) around zero. One
of the two hats then sits at FLOOR in most epochs (158 of 160 in the
reset-value case of ``make unit-ens``), and its V_j falls to one LSB.
Without the pair test such a member is a candidate whenever its partner
holds any weight (under a cap, for example), and GNSS then picks one of the
two members almost at random.

With inverse-variance weights and no cap, e_j^2 > k^2 V_j already implies
the pair test, so the pair test changes no decision made on consistent
variances, and a step is found as soon as before. ``make unit-ens`` checks
both sides at a 1 s interval under a cap of 0.7 and FLOOR at its reset
value: noise drops no member, and a frequency step of 1e-8 in B drops B
alone within two epochs.

Until N_0 reaches MIN_PAIRS the test runs on DEFAULT_AVAR. Its reset value
of 1e-12 gives V_j = 100 ps^2 at 10 us, so the pair threshold of 71 ps per
epoch lies far above the quantization noise, and a block at its reset
values drops no member on noise. At other intervals the host sets
DEFAULT_AVAR near the variance that level 0 will measure.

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

``member_drop`` pulses for one cycle, one cycle after the program writes a
nonzero drop count to a member whose count was zero, and that member's drop
counter increments. Counters saturate and clear on any write.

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
0x20A, 0x20B    R/W      program scratch (the program keeps I and 1/I)
0x210 + 16 j    R/W      block of member j, below
=============== ======== ==================================================

======== ======== ============================================================
block    access   content
======== ======== ============================================================
0        R/W      weight w_j (2^30 for A and 0 for B after reset)
1        R/W      f_j
2        R/W      f_jG, frequency against GNSS
3        R/W      X_j,last (B only)
4        R/W      x_jG,last (phase units)
5        R/W      V_j in use
6        R/W      drop count, 16 bits
7        R/W      flags: bit 0 last reading known, bit 1 last GNSS reading
                  valid, bit 2 unavailable this epoch, bit 3 stepped this epoch
8        R        DEFAULT_AVAR_j in force
======== ======== ============================================================

Program section
---------------

``ens_epoch`` runs after ``avar_epoch`` with r32 to r35 loaded. It reads
level 0 of ``skd_avar`` (result words 0x309 and 0x30A, pair count 0x406, and
the interval 0x304) and the servo words g (0x101), D_base (0x104) and D in
force (0x141). It leaves x_EG in r40 (phase units, rounded), its validity
(x_AG valid) in r41, and f_A as a fraction (2^-64) in r42. It clobbers r1
to r31 and r48 to r63. It ran at most about 620 cycles (typically 360) on
the sequencer's instruction-level model before the pair test was added. The
pair test adds 32 issue cycles in every epoch with both members active.

Configuration registers are shadowed and reach the program at the next tick
(doc/regs/ens.rst).

Limits
------

- x0 holds +/-2.1 s, so A may run unsteered against the ensemble for
  about 6 years at 1e-8.
- f_A in the 2^-32 ns per epoch format has a step of 2.3e-14 at a 10 us
  interval, which is also the resolution of r42 there.
- Three saturating steps can set the sequencer's saturation flags: X_B =
  -x_AB in 2^-32 ns (SHIFT, once abs(x_AB) reaches 2.1 s), V from a variance
  above about 3e-14 at a 1 s interval or 3e-4 at 10 us (SHIFT, V reaches
  2^15 ns^2), and k^2 V in the step test once
  the member's deviation per epoch exceeds about 37 ns at k = 5 (MUL). The
  value saturates and the test still works.
- The program handles two members. The unit and the check handle
  N_MEMBERS.
- The step test is inactive with a single active member, because the
  member's prediction error against itself is zero.
- The section needs about twice the 300 cycles that the plan gives it.
- The step test cannot tell which member stepped while GNSS noise swamps
  the step (2 ns of GNSS jitter at 10 us against a step of 10 ps per
  epoch, for example), so it then blames a member at random.
- Each member starts with f_j = 0. A member whose true frequency against the
  ensemble differs by more than the pair threshold per epoch fails the step
  test in its first epochs and is dropped and re-estimated once, which is
  the intended recovery.
