Known issues
============

Each entry names a failing or missing check, a missed target or a
limitation, with its reason and what a user of the block does about it. The
failing tests come first, then the open items of the fiber ports. The next
two sections are limits of the layout runs and of the verification, and
none of them changes what the block does. The limitations that a user
of the block meets are in the last section. A test or mutant named here
still runs and is reported. The failure that a test's entry quotes does not
fail its make target, and any other failure of the test does. A formal task
fails ``make formal`` on any result but PASS, unless it ends in a time-out
and its entry names it with the word TIMEOUT.

Failing tests
-------------

In every case below the design agrees with the float64 model, and the test
misses a target of its own. None shows a fault of the design.

Each entry quotes the failure that it covers, in a sentence of the form
"It fails with ``text``". A listed test that fails in any other way fails
its make target (dv/README.rst, "Results"). Only the first line of the
failure message is compared, so a second problem that a test reports after
the listed one is not seen.

- ``top-stat_allan`` ``test_theory_random_walk_fm`` in the long and
  long-large runs (outside CI): at the suite's fixed seed the level-4 and
  level-5 B-GNSS estimates lie above their 95% confidence intervals (level 5
  5.632e-14 against [2.984e-14, 5.350e-14], edf 91.1). It fails with
  ``random_walk_fm level 4 BG:``. The variance and the edf are taken
  exactly from the test's discrete generator and the rounding to fine
  units, and the model gives the same estimates. The target asks every
  estimate to lie in its own 95% interval, so some estimates will miss it
  by chance. The 200-epoch form of ``make test`` passes at the same seed.
  The earlier 400-epoch form, no longer run, missed at level 1 B-GNSS
  (3.518e-15 against [2.339e-15, 3.452e-15], edf 203.9).
- ``top-stat_allan`` ``test_theory_white_fm`` in the long and long-large
  runs (outside CI): the level-0 A-GNSS and A-B and the level-4 B-GNSS
  estimates lie just outside their 95% intervals (level 0 A-GNSS 1.1530e-14
  against [1.1761e-14, 1.3261e-14], edf 2132.2), with every result within
  1.13e-7 of the model. It fails with ``white_fm level 0 AG:``. These are
  chance misses of the same target.
- ``top-interval`` ``test_interval_20us_round_trip_loop`` on the large
  build: B starts 3e-6 off A with its frequency estimate at zero. In the
  sixth epoch, the first on measured variances (MIN_PAIRS 2), the model
  drops B, as the ensemble notes intend for a member that starts far from
  its frequency. The design drops B in the same epoch and agrees with the
  model in every compared value (ensemble time within 0.0006 ps). B then
  holds no weight at either interval change, so the case fails its own
  precondition that B is in the ensemble across the changes. It fails
  with ``B holds no share of the model's ensemble at the change``. The case
  passes on the small build, and
  ``test_interval_20us_round_trip_loop_slow_b`` runs the same loop with B
  3e-7 off A.
- ``long-interval`` ``test_interval_1ms_round_trip_loop`` (outside CI)
  fails in the same way on the small build. The model and the design drop
  B in the seventh epoch, the first on measured variances, the ensemble
  time stays within 0.0015 ps of the model, and B holds no weight at either
  change. It fails with ``B holds no share of the model's ensemble at the
  change``. The one-way change to 1 ms with B 1e-7 off A
  (``test_interval_1ms_b_offset``) keeps B in the ensemble and passes, and
  so does the round trip with B 3e-7 off A
  (``test_interval_1ms_round_trip_loop_slow_b``, ensemble time within
  0.0000008 ps of the model).
- ``unit-dnl`` ``accuracy_over_calibrations``: the calibration target (5 ps
  rms, and a maximum of 1.5 times the widest bin, after 2^16 hits with bins
  varying by +/-50% around 8.14 ps) is missed by some calibrations. The test
  calibrates every channel four times, 32 calibrations on separate seeds,
  and every table equals the model's. The error ranges from 2.96 to 6.16 ps
  rms with a mean of 3.87 ps. Two calibrations lie above 5 ps rms (6.16 and
  5.32 ps), and no maximum lies above 1.5 times the widest bin (1.32 times
  at most). It fails with ``calibrations miss 5.0 ps rms or 1.5 x the widest
  bin``. The miss comes from counting, not from the design. A table built
  from N hits at uniform, independent phases places the bin edges with a
  counting error of about P / sqrt(6N) rms over the period P (3.3 ps at N =
  2^16), and the position of an event in its bin adds about 2.6 ps rms for
  these bins. The same test logs the model over 400 calibrations at K = 16:
  a mean of 4.06 ps rms, a 95th percentile of 6.11 ps, 14.5% of calibrations
  above 5 ps rms and 0.5% above 1.5 times the widest bin. In the block every
  channel counts the same edges of B, so the channels of one calibration
  share the counting error and tend to miss together. A host that needs the
  target from every calibration sets K to 18 or more in CAL_CONFIG. The
  largest of the model's 400 calibrations is then 4.41 ps rms at K = 18 and
  3.86 ps rms at K = 19, with none above 1.5 times the widest bin. The
  calibration takes 4 or 8 times as many of B's edges. The measured figures of this entry are from ``make
  unit-dnl``.

Fiber ports
-----------

The fiber ports are in the RTL of both builds and pass their unit and
top-level suites. The release runs of version 1.1 are not done yet, and
these items stand until they are:

- Neither whole build was laid out from the RTL with the fiber ports.
  Every unit, ``skd_twt`` included, is laid out and proved on the RTL of
  this tree (doc/layout.rst).
- The pairing of replies with table entries and marks is model-checked
  (``make model``, outside CI, formal/model/README.rst), but no SymbiYosys
  proof covers ``skd_twt`` or the delivery bound, and ``make gate`` was not
  run on a netlist with the fiber ports.
- ``skd_twt`` holds its tables in flip-flops, about 72,000 registers. Each
  table is under the RAM wrapper's 4,096-bit threshold, and the four ports
  read and write their tables in the same cycles (time-transfer notes,
  "Storage"). The plan's one shared RAM of the outstanding exchanges would
  need four reads and writes a cycle.
- The protocol model's counterexample P3 (our mark writing the table entry
  that a decision reads in the same cycle) has no test. The message model
  runs with a 2-entry table and 2-bit tags, because the 4-entry form ran
  past five minutes.
- ``top-fiber`` loads the fiber channels' code-density tables from the
  model instead of running a live calibration of 2^16 hits (about three
  million cycles), and runs loopback on port 0's channel only. Code-density
  calibration of every channel is measured by ``unit-dnl``.
- A reply queue of 2 entries holds every reply at the rated load only while
  WIN_BEFORE + WIN_AFTER stays below the interval less a reply frame and
  the delivery bound's lag (time-transfer notes, "One exchange"). With the
  full 65,535 ns windows at a 10 us interval, replies can be dropped and
  counted in QUEUE_FULL.
- An exchange still in the engine when its port is disabled is published
  if the port is enabled again within about 20 cycles.
- A calibration sample formed while CAL is set, whose range or gate result
  comes back after the host has cleared CAL with ENABLE still set, is
  dropped without a CAL_REJECT count, where the float64 model checks and
  counts it in the cycle it is formed. The time-transfer notes do not say
  which is meant, and no test clears CAL with a sample in flight (found by
  reading ``skd_twt_cal``). SAMPLES counts it in both.

Layout and timing
-----------------

These are limits of the layout flow and of its runs. The netlists that
were proved are those of the units.

- The whole builds route clean and meet setup and hold at WC and BC
  (``make pnr-top-small``, ``make pnr-top-large``), but neither has been
  proved equal to the whole RTL. The small build's flat proof ran out its
  wall budget without an answer twice (1200 s, then 3600 s in ``make
  pnr-eq-top-small PNR_EQ_WALL=3600``, both beside other runs). The large
  build's run was stopped in its GDS merge, after the sign-off report and
  before its proof, because the proof could not finish in the time of the
  run. After these two attempts the whole builds stand unproved, and the
  per-unit proofs of ``make pnr`` are the proofs of record. A proof on an
  idle machine with a longer budget, or with hard unit boundaries kept
  through synthesis and layout, is the next step.
- The whole builds were not laid out again from the RTL of this release.
  The large build was laid out from the tree before this release's fixes
  (servo terms with the next interval, step spacing, latency-rise hold,
  code-density reset gating and three timing rewrites), and the small
  build from an earlier tree, before the reorder buffer's insert-cycle
  change. A whole build takes over an hour on six cores, and the machine
  time of the release went to the unit layouts, synthesis and CI. The unit
  layouts of ``make pnr`` are of the RTL of this tree (doc/layout.rst).
- ``make pnr``: the proof of ``skd_alu`` can end without an answer at the
  default wall budget of 1800 s on a loaded machine. It did so in two
  release runs, at loads of three to five times the cores, and was proved
  with ``PNR_EQ_WALL=2100`` and ``PNR_EQ_WALL=3000``. On a loaded machine
  the budget is raised on the command line.
- In ``make pnr`` a path between two units is timed at each end against
  the port budget (30% of the period), never as a whole. The whole builds
  time these paths and meet them.
- The macros have one Liberty view, so paths through them are timed at BC
  with slow-corner macro delays.
- The equivalence proofs of ``make pnr`` start from one cycle of reset and
  let an x of the RTL take any value in the netlist.
- Figures of both builds move by tens of picoseconds, at times more than
  100 ps, between closely related RTL forms, because synthesis sizes adders
  and buffers to its own layout estimate.

Verification gaps
-----------------

These checks were run only in part, or under conditions other than those of
the product. Each entry says what is left open.

- ``unit-twt_stat`` does not run on the simulator of record. Every case
  stops when the bench first reads the transmitted frames of the fiber
  ports and finds unknown bits in them. Resetting the frame registers of
  the unit testbench did not clear it, so another unknown reaches the
  frames. The suite runs under Verilator in CI, from a random start, and
  passes there. Its five cases are the only failures of ``make record`` on
  this tree.
- Mutant M031 (reset value of ``e1_branch_reg`` in ``skd_alu``) is proved
  equivalent to the unmutated sequencer only to depth 12
  (``dv/mutants/equiv/M031.sby``), from a common all-zero start state,
  because the datapath registers are not reset. An unbounded proof of two
  copies did not fit in 16 GB.
- The two-generation proof of the reorder buffer
  (``formal/tsc/reorder_generation.sby``) does not check the order of
  releases less than 7 cycles apart, because at a generation change records
  up to 8 past the old watermark become due at once and the harness's 6-bit
  keys wrap. It checks that no record leaves while an older one is held.
  The order across two steps is checked in simulation by ``make unit-tsc``
  (``step_in_flight``).
- The coarse count has no preset, so its wrap is tested at the top on a
  count that the testbench deposits in the counter and in its modulo-48
  count in cycle 1 (``make top-wrap``). The deposit also clears the flag of
  the time-of-day checker that arms its continuity assertion. A wrap
  reached by counting, 8.9 s after reset, is not simulated.
- The interval change at the top is run from 10 us to 20 us and back in CI
  (``make top-interval``) and from 10 us to 1 ms and back outside it
  (``make long-interval``). Both reach the whole second through a host
  step of whole intervals. A change to 1 s reaches the ensemble only in
  ``make unit-ens`` and in ``dv/unit/ens/ens_program.py``. The closed-loop
  cases (DAC free, B present) compare the ensemble time, the weights,
  STATUS, the drop counters, the member frequencies, the level-0 pair
  count, the rate and every DAC frame with the model in every epoch. The
  ensemble time is held to 1 ps. The frequencies and the rate are held
  only to a bound from the program's roundings at 10 us (2,147,484 in
  2^-64 and 35 LSB of the rate), far above the 141,207 and 1 LSB seen at
  most, so a smaller error would pass. The DAC steps of these cases move
  the ensemble time by about 0.24 ps at most through the order of the
  feed-forward at a change, below the 1 ps bound, so that order is checked
  by ``make unit-ens`` only.
- Of ``make long-interval``, ``test_interval_1ms_b_offset`` and
  ``test_interval_1ms_round_trip_loop`` ran on the design with the
  interval change, before the last merges. The locked and servo 1 ms cases
  did not run after the change. The 1 ms round trip with a slow B
  (``test_interval_1ms_round_trip_loop_slow_b``) ran on the merged tree and
  passes.
- The loop model counts a slew as seen from the slew left at the tick (16
  bound cycles or more), not cycle by cycle, so a slew that ends within a
  cycle of that boundary may be counted differently by the model and the
  design.
- The servo across an interval change is compared with its model at the
  top from 10 us to 20 us (``make top-loop``, ``test_servo_across_change``)
  and from 10 us to 100 us with tau = 16, where the proportional term's
  move over the first new interval is checked against the specification
  (``make top-interval``, ``test_interval_100us_proportional``). Both run
  without B and with no completed aging fit before the change. A
  fitted slope carried across a change and 500 epochs of holdover after it
  are tested on the servo and sequencer alone (``make top-stat_servo``, 1 s
  to 100 ms), and at the top only in a case outside CI (``make top-loop
  VARIANTS=long``, ``test_holdover_across_change``). The servo model at
  the top takes f_A = g (D_prev - D_base), which holds only while A is the
  sole member of the ensemble, so B sends no edges in these cases.
- ``make top-reset_cycle`` and ``make gate-reset`` check the ports' reset
  levels (one table, ``dv/lib/reset_levels.py``) from the first edge that
  samples ``rst`` high, because the interface specification sets no level
  before it. The case with reset on a loopback pulse places reset where
  three quiet epochs placed the pulse, and fails if they disagree.
- A corrected record in the first eight cycles after reset meets a
  watermark that is still filling, and the checker's arrival-span
  assertion fires. In the block no record can reach the corrected bus that
  early through capture, merge, fine time and latency correction, so
  ``make unit-tsc`` runs ``first_arrival_after_reset`` in the error build,
  with that assertion off.

Product limitations
-------------------

Each entry says what the host sees at the ports, in the registers, in the
time or in the records, and what it does about it.

- The outputs take their reset levels only at the first rising edge of
  ``clk`` that samples ``rst`` high, because the reset is synchronous.
  Before that edge they hold whatever their flops start with (``pps_fine``,
  ``lbk_fine`` and ``lbk_sel`` in simulation from a random start, while
  their strobes ``pps_pulse`` and ``lbk_pulse`` are already low). The
  board ignores the outputs until the clock has run with ``rst`` high.
- An output's first pulse after enable is at the next whole second plus its
  phase, so an output with a short period can wait up to a second for its
  first pulse. The host enables an output at least a second before it is
  needed.
- The time of day applies a step no sooner than 1,024 cycles (2.1 us)
  after the last one, so that at most two step generations meet in the
  reorder buffer and records keep their order. A step requested just after
  a remainder step can therefore take effect one tick later than its
  37-cycle preparation alone would allow. ``step_done`` marks when it did,
  and nothing need be done.
- A pulse output compares the seconds of its targets modulo 2^16. A target
  left more than 2^15 s behind the time of day is taken as one ahead of it,
  and the output then stays silent until the seconds come round. Only tens
  of thousands of remainder steps of nearly a second during one catch-up
  reach this. The whole seconds and intervals of a step move the targets
  with the time, so a host that gives large steps in those fields never
  meets it.
- DEFAULT_AVAR's reset value (1e-12) suits the reset interval of 10 us. At
  a 1 s interval it saturates V_j at 2^15 ns^2 and sets the sequencer's
  saturation flag (interrupt ``saturation``) until MIN_PAIRS pairs are in.
  The host writes DEFAULT_AVAR for the interval it uses before it changes
  the interval.
- At an interval change the epoch number jumps to seconds times the new E,
  and at a step of whole intervals it jumps by the intervals stepped. When
  the new tag lies at or before the last closed tag, the epoch's correction
  is dropped as stale and the epoch counts NO_CORRECTION, whatever the host
  writes. The host sees one epoch without a valid reference reading, in
  which the servo does not update its integrator. Nothing need be done.
- The step test never uses a variance below V_FLOOR (5.519 ps^2, the
  quantization of one reading of B). At a 10 us interval a member whose
  frequency steps by less than about 1.7e-6 (17 ps per epoch at k = 5) is
  therefore not dropped while both variances sit at the floor, and no
  ``member_drop`` is raised. The frequency estimate follows such a step
  instead, and nothing need be done.
- When GNSS noise swamps a frequency step (for example 2 ns at 10 us), the
  step test cannot tell which member stepped and may drop the one that did
  not (``member_drop`` and its DROPS count). The dropped member is
  re-estimated and is active again after DROP_EPOCHS epochs, as after any
  drop.
- A member frequency estimated on short epochs carries their noise, so the
  host can see one ``member_drop`` soon after a change to a long interval,
  for a member that has not stepped. After a
  change from 10 us to 1 s it can miss by more than the pair threshold at
  1 s once MIN_PAIRS pairs at the new interval bring the measured
  variances in, and a member is then dropped once and re-estimated
  (``dv/unit/ens/ens_program.py`` with 100 epochs at 10 us before the
  change).
- The aging fit takes F in steps of 2^-56, so the rounding alone can move
  its slope by up to 3 x 2^-56 / (N I) per second (I in seconds). At a 10
  us interval and N = 64 this is 6.5e-14 per second. The host relies on
  the fitted slope only at long intervals.
- With DROP_EPOCHS 0 a member that the ensemble program drops is stored
  with a drop count of 0, which the unit takes as active. When both members
  are dropped in one epoch, the weight-sum check compares the sum 0 with
  2^30 and fails (STATUS bit 16, WEIGHT_ERRORS, and the checker assertion
  on the weight sum), and with one dropped STATUS bits 7:0 never show the
  drop. Seen in a probe of the unit on the simulator of record, not in a
  suite. The host writes DROP_EPOCHS of 1 or more.
- FLOOR is taken as its 32-bit pattern widened with zeros and compared with
  each hat result as a signed 64-bit word, so a FLOOR with bit 31 set (a
  negative binary32) is above every result and replaces all three. The
  Allan notes give FLOOR no range (found by reading the program). The host
  writes a positive FLOOR.
