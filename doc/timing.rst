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
Cells                              370,172        259,934       204,648
Registers                          89,883         66,173        54,464
Cell area                          89,449 um^2    74,170 um^2   45,208 um^2
Setup WNS, report                  -95.8 ps       0.0 ps        -42.6 ps
Setup TNS, report                  -1,891.6 ps    0.0 ps        -1,383.6 ps
Failing endpoints, report          53             0             75
Worst slack, report                -95.8 ps       +43.2 ps      -42.6 ps
Worst path into reorder buffer     (not taken)    +296.3 ps     +375.4 ps
Worst path out of reorder buffer   (not taken)    +426.6 ps     +503.4 ps
Setup slack, layout estimate       +47 ps         +69 ps        +38 ps
=================================  =============  ============  ============

The large build is measured by ``make synth SYNTH_FOCUS='u_tsc.u_buffer.*'``
and the small one by ``make synth-small SYNTH_FOCUS='u_tsc.u_buffer.*'``.
The focus setting adds the worst path into and out of the cells of the
reorder buffer (``skd_tsc_buffer``), which includes the paths from the
placement registers and the ports. In both builds the worst path into the
buffer runs from ``rst`` into the level of the free-slot list. The worst
path out of it runs from the row register of the payload RAM into the
output route in the large build, and from the level of the reorder cells
into a cell word in the small build.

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
macros). The ``now`` column is from the run above, and the insert
decided a cycle ahead adds 224 of their registers: the registered
thermometer (one bit a cell), the input stage, and the delayed watermark
and gate. The pulse outputs keep the seconds of their targets modulo 2^16.
The capture unit grew because its group FIFO is now built from two FIFOs of
the shared block.

Known misses
------------

The large build meets the clock in the run above. Its worst path, with
43.2 ps to spare, runs from an operand register of the sequencer's adder
into the hold of register file port A. The paths of the grid's interval
decode, which missed by up to 22.6 ps in the run before, are no longer
among the 30 worst, the last of which has 76.5 ps to spare.

The small build (``make synth-small`` on the same tree) misses by 42.6 ps
at 75 endpoints, all of them from ``rst`` into the storage of the tail FIFO
of the capture unit's group FIFO. That path runs through the reset term of
the FIFO's ready, which gates its write. The RTL of ``skd_tsc`` and of the
shared FIFO is the same as in the run in which the small build met the
clock with 67.1 ps to spare. Two small-build runs with the trial changes
below missed on the same path by 109.9 ps and 153.1 ps, and a third missed
by 27.9 ps in ``skd_pm_bedge`` instead. The figure follows how synthesis
buffers the reset net, and we expect the fix in the reset gating of the
FIFO's ready.

Two further changes were tried in ``make synth`` and taken out again.
Adding the sequencer's high word in E1 for both carries cleared the port A
hold path but left a miss of 29.3 ps on the carry flag into the low add of
E1. With the low half also taken by select, and the reference edge age of
``skd_pm_bedge`` subtracted in 16-bit halves, the run missed by 88.3 ps at
49 endpoints, in that age, in the branch compare from the E1 operand into
the run counter (-76.0 ps) and in E1.

The reorder insert path, compared a cycle ahead and registered, no longer
limits the clock. The layout of ``skd_tsc`` (``make pnr``) met setup at the
slow corner with 191.9 ps to spare before that change and has not been run
again.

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
                    as split halves compared around zero, interval decode
                    as a parallel compare with every valid interval
skd_avar (host)     written flag of a result word by AND-OR, not by a
                    compare chain in priority order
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
