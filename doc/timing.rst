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
Cells                              370,172        259,800       205,252
Registers                          89,883         66,173        54,464
Cell area                          89,449 um^2    74,191 um^2   45,265 um^2
Setup WNS, report                  -95.8 ps       -22.6 ps      0.0 ps
Setup TNS, report                  -1,891.6 ps    -93.0 ps      0.0 ps
Failing endpoints, report          53             10            0
Worst slack, report                -95.8 ps       -22.6 ps      +67.1 ps
Worst path into reorder buffer     (not taken)    +287.3 ps     +196.0 ps
Worst path out of reorder buffer   (not taken)    +287.3 ps     +320.4 ps
Setup slack, layout estimate       +47 ps         +72 ps        +74 ps
=================================  =============  ============  ============

The large build is measured by ``make synth SYNTH_FOCUS='u_tsc.u_buffer.*'``
and the small one by ``make synth-small SYNTH_FOCUS='u_tsc.u_buffer.*'``.
The focus setting adds the worst path into and out of the cells of the
reorder buffer (``skd_tsc_buffer``), which includes the paths from the
placement registers and the ports. In the large build both are the path
from the delayed watermark through the loopback decision into a cell word.
In the small build the worst path into the buffer runs from ``rst`` into the
level of the free-slot list, and the worst path out of it from the input
stage's valid bit through the insert selects into a cell word.

The registers of the large build were cut mainly in two places, counted by
instance in the netlist:

=====================================  ========  =======
Part (``make synth``, large)           before    now
=====================================  ========  =======
``skd_tsc`` reorder buffer             24,846    6,413
``skd_tsc`` capture                    4,645     5,066
``skd_tod`` pulse outputs, all eight   10,781    4,853
``skd_tsc`` whole unit                 32,868    14,860
``skd_tod`` whole unit                 17,721    11,922
=====================================  ========  =======

The reorder cells keep only the sort key, the gate flags and a slot number,
and the records wait in a payload RAM (three ``fakeregfile_128x64``
macros). The two ``skd_tsc`` rows are from the run above, and the insert
decided a cycle ahead adds 224 of their registers: the registered
thermometer (one bit a cell), the input stage, and the delayed watermark
and gate. The pulse outputs keep the seconds of their targets modulo 2^16.
The capture unit grew because its group FIFO is now built from two FIFOs of
the shared block.

Known misses
------------

In the run above the large build misses by 22.6 ps at ten endpoints, none
of them in ``skd_tsc``. Seven lie in the grid of ``skd_tod``, from a
register write-data bit into the interval decode (worst -22.6 ps), and
three in the register file of ``skd_alu``, from an operand register into
the hold of port A (worst -5.0 ps). The small build meets the clock. The
RTL of both units is the same as in the run before this change, which we
repeated with the same tools (``make synth`` on that tree). It gave the
earlier figures again, with the two reorder endpoints at -28.4 ps, and no
``skd_tod`` or ``skd_alu`` endpoint among its 30 worst paths, the last of
which had 16.3 ps to spare. Synthesis sizes fan-out and select nets to its
own estimate of the placed design, which meets the clock in both builds, so
the report at the ideal clock moves by tens of picoseconds between closely
related netlists.

The reorder insert path, which missed by 28.4 ps in the run before this
one, no longer limits the clock. The insert position is now compared a
cycle ahead and registered, and the paths into the reorder buffer meet the
clock with 287.3 ps to spare in the large build and 196.0 ps in the small.
The layout of ``skd_tsc`` (``make pnr``) met setup at the slow corner with
191.9 ps to spare before this change and has not been run again.

The paths that failed before this work were fixed in the RTL as listed
below.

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
skd_tsc (reorder)   cell update as one-hot AND-OR selects, insert position
                    compared a cycle ahead and registered
==================  ==========================================================

Layout
------

``make pnr`` lays out each unit of the large build on its own, under the
constraints above, at WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), with
the clock propagated after the clock tree. The flow and its settings are
described in ``doc/layout.rst``, and the figures per unit are in the
README.
