Release notes 1.0
=================

Skiddaw-GNSSDO is the GNSS-disciplined timing master of the observatory. It
stamps events against a steered time of day, calibrates its own interpolators
and front-end latencies, measures two oscillators against the GNSS receiver,
keeps an Allan-weighted ensemble of them and steers oscillator A through its
EFC DAC. The block is written in Verilog-2005 and runs on one 480 MHz clock.
These notes cover release 1.0, which the interface specification
(``doc/interface.rst``) and the unit notes it includes describe.

Units
-----

=========== =================================================================
unit        function
=========== =================================================================
skd_csr     AXI4-Lite registers (16-bit byte address, 32-bit data), sticky
            interrupts on ``irq`` and the 128-bit AXI4-Stream of records with
            sequence numbers, loss marking and backpressure
skd_tod     time of day in 48-bit seconds, 30-bit nanoseconds and 16-bit
            fraction, 2^-48 rate steering, forward steps, bounded slews, the
            epoch grid and the fine-delayed pulse outputs
skd_tsc     capture of the interpolator strobes, stamping, and the reorder
            buffer that releases records in non-decreasing corrected time,
            each exactly once, and routes them
skd_dnl     code-density calibration from oscillator B's edges into a
            monotonic code-to-time table per channel, swapped in between
            records
skd_lbk     loopback calibration of each channel's front-end latency with an
            alpha-beta tracker and bit-reversed fine-delay dither
skd_gref    GNSS reference with a sequence-tagged sawtooth FIFO, outlier
            gating, acquisition, tracking and holdover
skd_pm      phases of oscillators A and B and of the output time against
            GNSS, once per epoch
skd_alu     microcoded 64-bit fixed-point sequencer that runs the epoch
            program
skd_avar    decimated overlapping Allan variance at octave taus and the
            three-cornered hat
skd_ens     AT1 ensemble of oscillators A and B with step detection
skd_srv     type-II servo with holdover and aging fit, and the SPI master of
            the EFC DAC
=========== =================================================================

Builds
------

One parameterized top, ``skd_gnssdo``, gives two builds. Both run on one
480 MHz clock and are synthesized and laid out on the ASAP7 PDK.

======== ====== ===== ===== ============ ===========================
build    N_IN   N_OUT N_TAU channels     Allan taus
======== ====== ===== ===== ============ ===========================
large    16     8     17    18           2^0 to 2^16 epochs
small    4      2     11    6            2^0 to 2^10 epochs
======== ====== ===== ===== ============ ===========================

The two extra channels carry the GNSS receiver's pulse and oscillator B.

Identification
--------------

Software tells the release and the build from three registers of window
0x0000. The identifier and the version are also defined in the C register
header ``include/skd_gnssdo_regs.h`` (``SKD_ID_VALUE`` and
``SKD_VERSION_VALUE``).

====== ======= ============ ================================================
offset name    value        fields
====== ======= ============ ================================================
0x000  id      0x534B4430   block identifier
0x004  version 0x00010000   [31:16] major (1), [15:0] minor (0)
0x008  build   0x00110810   [7:0] N_IN, [15:8] N_OUT, [23:16] N_TAU in the
                            large build (0x000B0204 in the small build)
====== ======= ============ ================================================

Measured results
----------------

Each figure was measured by the make target named with it, against the
target of the specification. The same table is kept in ``README.rst``.

.. list-table::
   :header-rows: 1
   :widths: 34 26 20 20

   * - quantity
     - measured
     - target
     - make target
   * - calibrated timestamp error after 2^16 hits, bins +/-50% around 8.14 ps
     - 3.29 ps rms, maximum 0.71 x widest bin, from one calibration on one seed; some calibrations miss the target (known issues)
     - 5 ps rms, 1.5 x widest bin
     - ``make unit-dnl``
   * - the same through the whole block, one calibration of channel 0 on one seed
     - 2.69 ps rms, maximum 0.58 x widest bin (run on the tree before the latency-rise hold)
     - 5 ps rms, 1.5 x widest bin
     - ``make long-cal``
   * - loopback residual latency error, 2 ps per epoch drift, 3 ps rms jitter, 500 epochs
     - 2.29 ps rms (ka = 2), 3.03 ps rms (ka = 3); 1.92 ps rms at the top over 500 epochs, with 99,864 live events driven beside it and each delivered once (the top-level run on the tree before the latency-rise hold)
     - 4 ps rms
     - ``make unit-lbk``; ``make long-lbk``
   * - Allan estimates against the float64 model, taus with 32 pairs or more
     - largest relative difference 1.2e-7
     - 0.1%
     - ``make top-stat_allan``
   * - ensemble time against the model over 2,000 epochs
     - within 0.0001 ps, weight sum 2^30 in every epoch; 0.599 ps over 2,000 epochs at 1 s after a change from 10 us (``make unit-ens VARIANTS=long``); both runs before this release's fixes
     - 1 ps
     - ``make top-stat_ensemble VARIANTS=long``
   * - servo steady-state rms time error against the model
     - 0.5565 ns and 0.5565 ns
     - within 10%
     - ``make top-stat_servo``
   * - error after 500 epochs of holdover against the model
     - 0.221 ns and 0.221 ns
     - within 1.2 x
     - ``make top-stat_servo``
   * - the same after an interval change from 1 s to 100 ms in mid-block
     - -2.295 ns and -2.295 ns
     - within 1.2 x
     - ``make top-stat_servo``
   * - output-pulse time error at the top, closed loop, against the model
     - steady state 2.697 ps rms against 2.521 ps; after a 100-epoch GNSS outage 0.18 ps against 0.27 ps (run before this release's fixes)
     - within 10%; within 1.2 x
     - ``make top-loop VARIANTS=long``
   * - the same after 500 epochs of holdover at 10 us, which follow a change from 20 us in mid-block
     - 3.605 ps against 3.605 ps (run before this release's fixes)
     - within 1.2 x
     - ``make top-loop VARIANTS=long``
   * - worst epoch program, every Allan level due and a change announced
     - 2,761 cycles
     - 3,000 cycles
     - ``make unit-avar``
   * - formal proofs
     - 23 tasks, all PASS
     - all PASS
     - ``make formal``
   * - mutants, 30 one-line RTL faults
     - 26 killed, 2 proved equivalent (one unbounded, one to depth 12), 2 waived as equivalent
     - every mutant killed or proved equivalent, at most two waived
     - ``make mutants``
   * - line and branch coverage of rtl/, by source line
     - 97.5% of lines, 97.2% of branches (80.1% and 94.3% counted per instance), from random start, top-level suites on the large build
     - 90% each
     - ``make coverage``
   * - setup slack, slow corner, 2,083 ps with 100 ps margin
     - large build met (WNS 0.0 ps, worst path +43.9 ps, reorder buffer +269.0 ps); small build met (WNS 0.0 ps, worst path +43.4 ps)
     - no negative slack
     - ``make synth``; ``make synth-small``
   * - layout of each unit of the large build, 480 MHz, WC and BC corners
     - 11 of 11 units clean: no router violation, no unrouted net, no negative setup or hold slack
     - every unit clean
     - ``make pnr``
   * - routed unit netlists proved equal to their RTL
     - 11 of 11 (skd_alu with a wall budget of 3,000 s), each on the RTL of this release
     - every unit
     - ``make pnr``
   * - the small build laid out whole, WC and BC corners
     - 220,444 cells, clean at both corners (setup WNS 238.9 / 491.9 ps, hold WNS 26.0 / 10.4 ps); flat proof undecided in two runs; laid out from an earlier tree, not from this release
     - clean and proved
     - ``make pnr-top-small``
   * - the large build laid out whole
     - 281,064 cells, clean at both corners (setup WNS 203.1 / 468.7 ps, hold WNS 26.9 / 14.3 ps); flat proof not finished; laid out from the tree before this release's fixes
     - clean and proved
     - ``make pnr-top-large``
   * - synthesized large build at gate level from X
     - every port of the reset table known and at its level from the first edge of reset (release netlist); 7,200 of 7,200 records delivered at rated load, with no sequence gap (netlist of a tree before this release's fixes)
     - pass
     - ``make gate``

Runs of this release
--------------------

The release tree was checked by the runs below, each from a clean clone
with an empty HOME. The machine ran several of them at once with a load of
two to four times its cores, so the wall times are not those of an idle
machine. Runs that took an earlier tree are marked in the table above.

=========================================  ================================================
target                                     run
=========================================  ================================================
``.ci/run``                                see the closing line of the CI run of this tree
``make synth``, ``make synth-small``       release tree, both met (table above)
``make pnr``                               every unit on the RTL of this release, each in
                                           the run after its last change
``make pnr-top-small``, ``pnr-top-large``  not run again, for machine time (known issues)
``make gate``                              ``gate-reset`` passed on the release netlist;
                                           ``gate-stamp`` was still running when the
                                           release was closed
``make long-cal``, ``make long-lbk``       passed on the tree before the latency-rise hold
``make long-interval``                     the locked, servo and B-offset cases passed and
                                           the loop case failed as listed, on the tree of
                                           the servo change; the slow-B case was stopped
                                           for machine time
``make top-loop VARIANTS=long``            not run again, for machine time
``make top-stat_allan VARIANTS=long``      white phase and aging passed and white FM
                                           failed as listed, on the tree before the fixes;
                                           random walk stopped; ``long-large`` not run
=========================================  ================================================

Behaviour to note
-----------------

These rules of 1.0 are the ones a host most easily gets wrong:

- A written reference interval takes effect at the first tick on a whole
  second whose preceding tick came after the write. The tick before it
  announces the change, so the servo forms the rate and DAC code of that
  epoch for the new interval (servo notes, "Change of the interval").
- The time of day applies a step no sooner than 1,024 cycles after the
  previous one, so records keep their order across any sequence of steps.
  ``step_done`` marks when a step took effect.
- A latency load (INIT) or tracker result more than 4 P_f above the
  channel's recent latencies is announced to the reorder buffer at once and
  put in use one to two rounds of the hold later (loopback notes, "Latency
  rises"), so a load on a live channel keeps the records in order.
- The outputs take their reset levels at the first edge that samples
  ``rst`` high.

Known issues
------------

The known issues are listed in full, each with its reason, in
``doc/known_issues.rst``. In short, the host meets these limitations:

- An output's first pulse comes at the next whole second plus its phase.
- A step requested just after a remainder step can take effect one tick
  later than its preparation alone would allow.
- A pulse output's target more than 2^15 s behind the time waits for the
  seconds to come round.
- DEFAULT_AVAR must be written for an interval other than 10 us.
- At an interval change or a step of whole intervals one epoch can go
  without a GNSS correction.
- The step test does not drop a member for a step below the variance
  floor, and under heavy GNSS noise may drop the wrong member.
- After a change from a short to a long interval a member can be dropped
  once and re-estimated.
- The aging fit is of use only at long intervals.
- Some calibrations of 2^16 hits miss the calibration accuracy target,
  because of the counting error of the hits. A host that needs the target
  from every calibration sets K to 18 or more.
- A pending latency rise keeps waiting while the channel's latency is
  loaded with values more than 4 P_f apart more often than once in two
  rounds of the hold.

These tests fail for known reasons, with the design agreeing with the model:

- ``top-stat_allan`` ``test_theory_random_walk_fm`` and
  ``test_theory_white_fm`` in the long runs outside CI: chance misses of
  the 95% confidence intervals.
- ``top-interval`` ``test_interval_20us_round_trip_loop`` (large build) and
  ``long-interval`` ``test_interval_1ms_round_trip_loop``: B is dropped
  before the change, as the model does, so the case misses its own
  precondition.

Verification and layout leave these open:

- The whole builds are laid out clean but not proved against the whole
  RTL, and they were not laid out again from the RTL of this release. The
  per-unit proofs of ``make pnr`` are the proofs of record.
- ``.ci/run`` takes about 53 minutes by projection on an 8-core machine,
  above the 30 minutes aimed for.
- Some checks were not run: an interval change to 1 s at the top, a wrap
  of the coarse count reached by counting, and an unbounded proof of one
  mutant.
