Known issues
============

Each line names a failing or missing check, a missed target or a limitation,
with its reason. Tests listed here as known failures run in every
``make test`` and are reported, but do not fail it.

Failing tests
-------------

- ``top-stat_allan`` ``test_theory_random_walk_fm``: at the suite's fixed
  seed, in both builds, the level-1 B-GNSS estimate lies 1.9% above its 95%
  confidence interval (3.518e-15 against [2.339e-15, 3.452e-15], edf
  203.9). The variance and the edf are taken exactly from the test's
  discrete generator and the rounding to fine units. The float64 model
  gives the same estimate, so this is a chance miss of a target that asks
  every estimate to lie in its own 95% interval. In the long runs the same
  case misses at levels 4 and 5 B-GNSS instead (level 5 5.632e-14 against
  [2.984e-14, 5.350e-14], edf 91.1).
- ``top-stat_allan`` ``test_theory_white_fm`` in the long and long-large
  runs (outside CI): the level-0 A-GNSS and A-B and the level-4 B-GNSS
  estimates lie just outside their 95% intervals (level 0 A-GNSS 1.1530e-14
  against [1.1761e-14, 1.3261e-14], edf 2132.2), with every result within
  1.13e-7 of the float64 model. These are chance misses of the
  per-estimate target.
- ``top-ens_reset`` ``test_reset_values_quiet_pair``: with A and B free of
  noise of their own, x_AB reads the same bin for hundreds of epochs and
  both level-0 hats sit at FLOOR, so V_A + V_B is two LSB and the pair
  threshold is about 0.42 fs per epoch. The frequency estimates of A and B
  differ by several fs per epoch (the feed-forward of the steering, which
  the static reading does not show), and a member is dropped in the first
  epoch on measured variances (epoch 36). The model drops the same member
  in the same epoch, so the design follows the step test as written, and a
  block at its reset values does not meet the rule that it drops no member
  on noise when the A-B reading carries no noise. With white FM on A and B
  (``test_reset_values_noise``) no member is dropped.

Timing and layout
-----------------

- The large build misses 480 MHz at the slow corner in synthesis by a
  small margin (``make synth``: WNS -22.6 ps, TNS -93.0 ps, 10 failing
  endpoints). Seven lie in the grid of ``skd_tod`` (register write data
  into the interval decode, worst -22.6 ps) and three in the register file
  of ``skd_alu`` (operand register into the port A hold, worst -5.0 ps).
  Their RTL is unchanged from a run in which they had at least 16.3 ps to
  spare, so the miss follows the sizing of synthesis. The small build meets the clock (``make synth-small``), and the paths
  into and out of the reorder buffer meet it with at least 287.3 ps to
  spare in the large build (``make synth SYNTH_FOCUS='u_tsc.u_buffer.*'``).
- Figures of both builds move by tens of picoseconds, at times more than
  100 ps, between closely related RTL forms, because synthesis sizes adders
  and buffers to its own layout estimate.
- ``make pnr``: the proof of ``skd_alu`` can end without an answer at the
  default wall budget of 1800 s on a loaded machine (5,344 compare points
  undecided in one run, at a load of three to four times the cores). A
  second run with a budget of 2100 s proved it in 1063 s.
- ``make pnr-top-small``: the flat proof of the whole small build against
  the whole RTL was stopped undecided after 1200 s of its 1800 s budget,
  for the time of the run. The whole small build is therefore not proved,
  though it routes clean and meets setup and hold at both corners.
- ``make pnr-top-large`` did not finish in the time of the run. It
  ran on one core of a loaded machine and was stopped in global routing,
  after synthesis (259,958 cells, 28 macros), placement and the clock tree
  (setup WNS +6.9 ps at WC after the clock tree's repair). Its sign-off,
  router violations and proof are not taken, and the large build is signed
  off only unit by unit.
- The whole small build was laid out from the RTL before the reorder
  buffer's insert-cycle change (one more payload slot and registered
  watermark and gate in ``skd_tsc``). Every unit of ``make pnr`` and the
  large build's run took the RTL with that change.
- In ``make pnr`` a path between two units is timed at each end against
  the port budget (30% of the period), never as a whole. The whole small
  build times these paths and meets them.
- The macros have one Liberty view, so paths through them are timed at BC
  with slow-corner macro delays.
- The equivalence proofs of ``make pnr`` start from one cycle of reset and
  let an x of the RTL take any value in the netlist.

Verification
------------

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
- ``formal`` task ``tod/tod_inc prove`` was stopped at its 540 s limit in
  one ``make formal`` run under a load average of about 25 from other work,
  and ``dnl/dnl_mono written`` took 434 s in that run. Both pass in 114 to
  150 s otherwise.
- ``make coverage`` starts its runs from zero instead of a random state.
  Under the coverage simulator the clock's first rise at time 0 counts as
  an edge before reset has cleared the flops, and the reset assertions of
  the ``skd_gref`` and ``skd_pm`` checkers fired on it. Those outputs are
  now held low in reset, but the random start has not been tried again
  under the coverage simulator. The random start is run by ``make test``.
- The coarse count has no preset, so its wrap is tested at the top on a
  count that the testbench deposits in the counter and in its modulo-48
  count in cycle 1 (``make top-wrap``). The deposit also clears the flag of
  the time-of-day checker that arms its continuity assertion. A wrap reached
  by counting, 8.9 s after reset, is not simulated.
- The change from 10 us to 1 ms and back with the reference locked runs
  outside CI (``make long-interval``). CI runs the same case with 20 us
  (``make top-interval``). Both reach the whole second through a host step
  of whole intervals. The servo is compared across the changes only with
  the DAC pinned to D_base and without B. The ensemble across an interval
  change is not tested, because its notes do not say what becomes of its
  per-epoch frequencies there.
- Registered acknowledges and valids of ``skd_alu``, ``skd_avar``,
  ``skd_dnl``, ``skd_ens``, ``skd_tod`` and ``skd_tsc`` (``s_reg_ack``,
  ``m_fine_valid`` and the ``m_*_valid`` outputs of ``skd_tsc``) can hold a
  drawn value in the first cycle of reset. Their checkers assert quiet only
  from the second reset cycle, and only units in the same reset see them.
  The outputs of ``skd_gref``, ``skd_pm``, ``skd_srv`` (but its DAC pins)
  and the AXI ports of ``skd_csr`` are held low from the first cycle, and
  ``make top-smoke top-axil`` pass at seeds 1 to 5.
- The DAC pins of the servo come straight from flops and can hold a drawn
  value in the first cycle of reset. The servo checker exempts that cycle.
- The loop model counts a slew as seen from the slew left at the tick (16
  bound cycles or more), not cycle by cycle, so a slew that ends within a
  cycle of that boundary may be counted differently by the model and the
  design.

Limitations
-----------

- An output's first pulse after enable is at the next whole second plus its
  phase, so an output with a short period waits up to a second.
- A pulse output compares the seconds of its targets modulo 2^16, so a
  target that falls more than 2^15 s behind the time of day waits for the
  seconds to come round instead of being skipped. Only tens of thousands of
  remainder steps of nearly a second during one catch-up reach it.
- Steps of the time of day must come at least 1,024 cycles apart, so that at
  most two step generations meet in the reorder buffer.
- A corrected record in the first eight cycles after reset meets a
  watermark that is still filling, and the checker's arrival-span assertion
  fires. No record can reach the corrected bus that early through capture,
  merge, dnl and lbk, so ``unit-tsc`` first_arrival_after_reset runs in the
  error build.
- DEFAULT_AVAR's reset value (1e-12) suits the reset interval of 10 us. At
  a 1 s interval it saturates V_j at 2^15 ns^2 and sets the sequencer's
  saturation flag until MIN_PAIRS pairs are in, so the host writes
  DEFAULT_AVAR for the interval it uses.
- At an interval change the epoch number jumps to seconds times the new E,
  and at a step of whole intervals it jumps by the intervals stepped. When
  the new tag lies at or before the last closed tag, the epoch's correction
  is dropped as stale and the epoch counts NO_CORRECTION, whatever the host
  writes.
- When GNSS noise swamps a frequency step (for example 2 ns at 10 us), the
  innovations cannot tell which member stepped.
- The event counters of the stream FIFO (stream drops) and of the pulse
  outputs (OUT_SKIPPED, SKIP_TOTAL) are still written out in their units
  instead of using the shared counter block.
