Layout
======

The large build is laid out unit by unit. Every unit of ``skd_gnssdo`` is
synthesized as its own top, with the parameters of its instance in
``rtl/top/skd_gnssdo.v`` at N_IN=16, N_OUT=8 and N_TAU=17, and is then
placed, routed and signed off with the same settings (``syn/config.mk``) and
the same constraints (``syn/skd_gnssdo.sdc``). The tools that run each step
are listed in ``tools/README.rst``.

Paths between units are timed only against the port budgets of the
constraints, at each end. A path that leaves one unit through logic after
its last flop and enters another through logic before its first flop is
therefore not timed as a whole.

Flow
----

``make pnr`` runs these steps for each unit and then prints one table of
the results, which also goes to ``build/pnr/summary.txt``:

- synthesis against the RVT cells at the slow corner and the RAM macros, as
  ``make synth`` does for the whole block
- floorplan, macro placement, power grid, placement, clock tree, timing
  repair, global and detailed routing and fill, by the stock OpenROAD flow
  scripts for ASAP7
- extraction and timing at both corners, with a sign-off report
  (``syn/layout_report.tcl``)
- an equivalence proof of the routed netlist against the unit's RTL, with
  the macros compared at their pins, for every state that one cycle of
  reset leads to. An x of the RTL (a read past the end of an array, for
  one) may take any value in the netlist, as it may in synthesis.

The units run three at a time on two cores each, smallest first. A unit's
files are in ``build/pnr/UNIT``, and ``make pnr-UNIT`` runs one unit alone.

Settings
--------

=========================  ====================================================
Setting                    Value
=========================  ====================================================
Platform                   ASAP7, RVT cells
Corners                    WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C)
Core utilization           40%
Placement density          0.60
Macro halo                 2 um on each side
Macros                     fakeram and fakeregfile macros that the RAM
                           wrappers can pick, LEF and Liberty, no GDS
Clock                      ideal until the clock tree, propagated after it
Hold repair                after the clock tree and after global routing, no
                           extra margin
=========================  ====================================================

The macros have one Liberty view each, which both corners read. Paths into
and out of a macro are therefore timed at BC with the macro's slow-corner
delays.

The reset reaches nearly every flop of a unit on one net, which synthesis
leaves unbuffered. Until placement has buffered it, its delay is that of a
single cell driving thousands of pins, and timing repair at the floorplan
would spend its effort on it. So the reset port is a false path in the
floorplan and global placement steps only (``syn/reset_untimed.tcl`` and
``syn/reset_timed.tcl``). From the resizer on, and at sign-off, it is timed
as the data input that the constraints make it.

Sign-off
--------

A unit passes when all of these hold:

- setup and hold WNS are zero or positive at WC and at BC
- every signal net with two or more pins has a wire
- the detailed router reports no violation
- the equivalence checker proves the routed netlist equal to the RTL

The table gives, per unit, the cells (fill, decap and tap cells left out,
macros counted), their area with the macros, the utilization of the core,
setup and hold WNS and TNS at both corners, unrouted nets, router
violations, the result of the proof and the wall time of the three steps.
The summary script fails on any miss, and on a missing report, section or
line it cannot read.

Gate level
----------

``make gate`` runs the suites of ``dv/gate`` on the netlist of ``make
synth`` (``build/synth/large``), with the cell models of the ASAP7 platform
and the macro models of ``rtl/macros``. Every flop and macro word starts at
X, and the cell models run without timing checks.

=================  ==========================================================
Suite              What it checks
=================  ==========================================================
``gate-reset``     From the first edge that samples ``rst`` high, and in the
                   cycle in which it falls, every port of the reset rules of
                   the interface specification is known and at its reset
                   value. For 63 cycles after that they stay known.
``gate-stamp``     The stamp suite's rated-load case: events on every channel
                   at rated load with random backpressure, and every record
                   checked against the reference model at the stream.
=================  ==========================================================
