Known issues
============

Each line names a failing or missing check, a missed target or a feature that
is not complete, with its reason. Tests listed here as known failures run in
every ``make test`` and are reported, but do not fail it.

Timing
------

- The large build does not yet meet 480 MHz at the slow corner in synthesis
  (``make synth``, first run: setup WNS -230 ps against the bare period,
  1,593 failing endpoints). The worst paths are in the loopback tracker, the
  sequencer's multiplier and register-file write, the time-of-day nanosecond
  segment and a few 32-bit adds built as ripple chains. Fixes are in progress
  and ``doc/timing.rst`` has the current figures.
- The layout flow (``make pnr``), the equivalence check of a routed netlist
  and the gate-level run from X have not been run.

Verification
------------

- The 3,000-cycle bound of the epoch program is asserted on every run in
  simulation, but the epoch in which every Allan level is due comes only
  every 8,192 epochs and has not been simulated.
