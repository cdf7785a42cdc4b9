Known issues
============

Each line names a failing or missing check, a missed target or a limitation,
with its reason. Tests listed here as known failures run in every
``make test`` and are reported, but do not fail it.

Failing tests
-------------

- ``top-stat_allan`` ``test_theory_random_walk_fm``: at the suite's fixed
  seed the level-1 B-GNSS estimate lies 1.7% above its 95% confidence
  interval (3.518e-15 against [2.332e-15, 3.461e-15]). The float64 model
  gives the same value, so this is a chance miss of a target that asks every
  estimate to lie in its own 95% interval. A joint interval over all
  estimates would hold at any seed.

Surviving mutants
-----------------

- Mutant M021 (reset value of ``host_q_reg`` in ``skd_tod_step``) survives.
  The register is loaded with the requested intervals whenever a host step
  is requested and is read only while that request is pending, so no test
  can see its reset value. It is equivalent by this reasoning, but no
  equivalence proof has been run and the two waivers are used.
- Mutant M031 (reset value of ``e1_branch_reg`` in ``skd_alu``) survives.
  A branch taken from the first stage after reset can only move the fetch
  address of an idle sequencer, and every program start sets the fetch
  address to zero. It is equivalent by this reasoning, with no proof run.

Timing and layout
-----------------

- The large build misses 480 MHz at the slow corner in synthesis
  (``make synth``: WNS -95.8 ps and 53 failing endpoints against 2,083 ps
  with a 100 ps setup margin). The misses are in the sequencer's multiplier
  (-95.8 ps after two rounds of rework), the time-of-day grid, counter,
  increment former and pulse outputs (up to -74.8 ps) and the loopback
  scheduler (-32.2 ps). Synthesis's own estimate of the placed design meets
  the clock with 47 ps to spare. Figures move by tens of picoseconds from
  run to run because synthesis sizes its adders to the margin it sees.
- The layout flow (``make pnr``), the equivalence check of a routed netlist
  and the gate-level run of the synthesized netlist from X have not been
  run.

Verification
------------

- ``make coverage`` starts its runs from zero instead of a random state.
  Under the coverage simulator the clock's first rise at time 0 counts as
  an edge before reset has cleared the flops, and the reset assertions of
  the ``skd_gref`` and ``skd_pm`` checkers then fire. The random start is
  run by ``make test``.
- The coarse count has no preset, so its wrap after 8.9 s is out of reach of
  a top-level simulation. The wrap cases of the phase unit are tested at
  unit level only.
- The interval change from 10 us to 1 ms and back with lock kept is not
  tested at the top, because 1 ms epochs and whole-second ticks are out of
  reach of the simulation time. Changes between 10 us and 20 us are tested.
- The readings that the statistics model takes where the Allan, ensemble and
  servo notes leave a choice are listed in ``dv/model/QUESTIONS_STAT.rst``.
  They are not yet settled in the specification.

Limitations
-----------

- An output's first pulse after enable is at the next whole second plus its
  phase, so an output with a short period waits up to a second.
- Steps of the time of day must come at least 1,024 cycles apart, so that at
  most two step generations meet in the reorder buffer.
- At the reset value of the Allan floor (2^-100) a member clamped to the
  floor gets a k-sigma threshold near zero, and ordinary noise trips the
  step test. The host sets the floor near the real variance.
- When GNSS noise swamps a frequency step (for example 2 ns at 10 us), the
  innovations cannot tell which member stepped.
