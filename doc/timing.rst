Timing
======

The block runs on one clock, ``clk``, at 480 MHz (2.083 ns) from the board
PLL. Every port is timed against it. The constraints are in
``syn/skd_gnssdo.sdc``.

Constraints
-----------

===========================  =============================================
Item                         Value
===========================  =============================================
Clock period                 2083 ps
Input delay, maximum         625 ps (30% of the period)
Input delay, minimum         104 ps (5% of the period)
Output delay, maximum        625 ps (30% of the period)
Output delay, minimum        -104 ps (5% of the period of outside hold)
Input drive                  ``BUFx2_ASAP7_75t_R``
Output load                  2 fF
===========================  =============================================

The reset ``rst`` is synchronous and is timed as a data input. There are no
false paths or multicycle paths in the constraints. The layout flow alone
leaves ``rst`` untimed during floorplan and global placement, before the
reset net is buffered (``doc/layout.rst``).

Synthesis
---------

``make synth`` synthesizes the large build (16 inputs, 8 outputs, taus to
2^16) with the RAM macros, against the ASAP7 RVT cells at the slow corner
(SS, 0.63 V, 100 C). The synthesis tool and its version are listed in
``tools/README.rst``. The setup report takes the clock as ideal and
estimates wires from fan-out. The synthesis tool also gives its own
estimate of the layout, with placed wires and the clock tree, and we quote
both.

The figures below are from the design as it stands, with the figures of
the same report before the closure work on area and timing beside them.

=================================  =============  ============  ============
Figure                             large, before  large         small
=================================  =============  ============  ============
Cells                              370,172        259,797       204,402
Registers                          89,883         65,949        54,288
Cell area                          89,449 um^2    74,119 um^2   45,228 um^2
Setup WNS, report                  -95.8 ps       -28.4 ps      0.0 ps
Setup TNS, report                  -1,891.6 ps    -56.7 ps      0.0 ps
Failing endpoints, report          53             2             0
Setup slack, layout estimate       +47 ps         +1 ps         +70 ps
=================================  =============  ============  ============

The large build is measured by ``make synth`` and the small one by ``make
synth-small``. The registers of the large build were cut mainly in two
places, counted by instance in the netlist:

=====================================  ========  =======
Part (``make synth``, large)           before    now
=====================================  ========  =======
``skd_tsc`` reorder buffer             24,846    6,189
``skd_tsc`` capture                    4,645     5,066
``skd_tod`` pulse outputs, all eight   10,781    4,853
``skd_tsc`` whole unit                 32,868    14,636
``skd_tod`` whole unit                 17,721    11,922
=====================================  ========  =======

The reorder cells keep only the sort key, the gate flags and a slot number,
and the records wait in a payload RAM (three ``fakeregfile_128x64``
macros). The pulse outputs keep the seconds of their targets modulo 2^16.
The capture unit grew because its group FIFO is now built from two FIFOs of
the shared block.

Known misses
------------

In the run of record the large build misses by 28.4 ps at two endpoints,
both on the path from the placement key register of ``skd_tsc`` through the
key compare and the one-hot insert select into a reorder cell. The same
path met the clock with 75.8 ps to spare in the run before the last change,
which touched only the phase unit, and the small build meets the clock in
this run. Synthesis sizes the key's fan-out of about a hundred loads and
the select nets to its own estimate of the placed design, which meets the
clock, so the report at the ideal clock moves by tens of picoseconds, and
at times by more than 100 ps, between closely related netlists. The
layout of ``skd_tsc`` (``make pnr``) meets setup at the slow corner with
191.9 ps to spare.

Every other path of both builds meets the clock. The paths that failed
before this work were fixed in the RTL as listed below.

==================  ==========================================================
Unit                Change
==================  ==========================================================
skd_alu (mul)       four radix-4 Booth products as carry-save pairs in E1,
                    compression of the rows to two in E2, carry-select adds
                    of 8-bit blocks in E3
skd_tod             grid accumulation in carry-save form and 15-bit halves,
                    counter fraction by carry select, increment former and
                    step preparation in 16-bit segments, pulse differences
                    as split halves compared around zero
skd_lbk (sched)     gate edges added at the offset's width, record distance
                    and B record age as 16-bit halves
skd_pm (ref)        span since the last reference by carry select, restart
                    selected after the nominal count's add
skd_ens (check)     weight sum by carry select
skd_tsc (reorder)   cell update as one-hot AND-OR selects
==================  ==========================================================

Layout
------

``make pnr`` lays out each unit of the large build on its own, under the
constraints above, at WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), with
the clock propagated after the clock tree. The flow and its settings are
described in ``doc/layout.rst``, and the figures per unit are in the
README.
