Phase measurement (skd_pm)
==========================

The unit measures oscillator A, oscillator B and the output time against
GNSS once per epoch and hands the set to the microprogram. Every result is a
signed 64-bit value in fine units (2^-16 ns). P is the coarse period, exactly
409600/3 fine units.

Signs
-----

=========== ================================================= =====================
result      meaning                                           grows when
=========== ================================================= =====================
x_AG        A's raw reading of the GNSS pulse minus its grid  A runs fast
x_AB        A's raw reading of B's epoch edge modulo 100 ns   A runs fast against B
x_BG        x_AG - x_AB                                       B runs fast
e_T         corrected pulse time of day minus grid time       the ToD leads GNSS
=========== ================================================= =====================

x_AG
----

A reference (``s_ref_*``) gives the sampling count C and an offset such that
A's raw time of the corrected pulse is C x P - offset. Let N be the sum of
480 x ``interval_us`` over the ticks since the previous reference. The
deviation is d = (C - C_prev - N) modulo 2^32, read as a signed number, so it
stays exact across any number of count wraps.

The unit keeps the phase Phi exactly, as whole fine units and a count of
thirds. At an origin Phi = offset. At every later reference Phi grows by
d x P. The result is x_AG = round(Phi) - offset, rounded to the nearest
fine unit, so x_AG is 0 at an origin and no rounding accumulates.

An origin is taken at the first reference after reset, after a change of
``interval_us``, and when abs(d) > 32767 (counted as AG_RESTART). The
restart flag is set in that epoch.

x_AB
----

B's epoch record gives C_b, fine and latency. Its count residue is m = Cu_b
mod 48, where Cu_b is the cycle count since reset. It is formed from a
modulo-48 counter beside the count and the record's age (``coarse_count`` -
C_b), because 2^32 is not a multiple of 48. The raw phase is

  u = (m x 136533 + round(m / 3) - fine - latency) mod 6553600

in [0, 100 ns). The change from the previous sample is wrapped into
[-50 ns, 50 ns). A change of exactly -50 ns after wrapping (a true move of
50 ns modulo 100 ns) makes the sample invalid. It is counted as AB_STEP,
x_AB keeps its value and the new u becomes the reference. Otherwise x_AB
grows by the change. The first sample after reset sets x_AB = u with the
restart flag. A move above 50 ns per sample cannot be told from a smaller one
in the other direction, so the unwrap holds only while B moves less than
50 ns between samples. Only the first B record after each tick is used, and
one older than 4095 cycles is dropped and counted as B_OLD.

e_T
---

e_T = ``s_ref_time`` - ``grid_time`` at the reference. It is invalid when
the two differ by more than one second.

Epoch set
---------

Validity flags are cleared at every tick. A result becomes valid when its
input arrives and is processed (16 cycles at most). At ``program_start`` the
unit copies the results and flags into the published set, which the load
and store window and the registers read. An invalid result reads 0. The
reference and B's edge must therefore arrive at least 16 cycles before the
program start. The GNSS reference hands its pulse over at least 40 cycles
before.

=== =========================================
bit published flag
=== =========================================
0   x_AG valid
1   x_AB valid
2   x_BG valid (both of the above)
3   e_T valid
4   x_AG origin in this epoch
5   x_AB origin in this epoch
=== =========================================

Reading for the fiber unit
--------------------------

The fiber unit calibrates each link's asymmetry against our time minus
GNSS, so the unit hands it e_T once per epoch as our reading. At each tick
we take ``tick_tag`` and ``tod_generation`` of the tick cycle as the tag and
generation of the epoch. In every epoch in which e_T is valid at
``program_start``, ``m_reading_valid`` is high for one cycle, the cycle after
``program_start``, together with the published set. An epoch without a
valid e_T gives no reading.

The reading is usable when ``gnss_mode`` is 0 (tracking) and
``tod_generation`` equals the generation of the epoch in every cycle from
the tick to the program start, both included. A step or a slew edge in that
span, or any mode other than tracking, clears it. A change after the program
start does not touch the reading of that epoch, and a change before the tick
only sets the generation that the tick takes.

======================== === ===== ============================================
signal                   dir width meaning
======================== === ===== ============================================
tick_tag                 in  16    tag of the epoch of ``grid_time``
tod_generation           in  8     generation of steps and slews of the time
gnss_mode                in  2     mode of the GNSS reference
m_reading_valid          out 1     reading of one epoch
m_reading_tag            out 16    ``tick_tag`` at the epoch's tick
m_reading_value          out 64    e_T, signed fine units
m_reading_generation     out 8     ``tod_generation`` at the epoch's tick
m_reading_usable         out 1     tracking and no generation change, as above
======================== === ===== ============================================

Ports
-----

The unit needs ``program_start`` from the GNSS reference, in addition to the
ports of the top's instance.
