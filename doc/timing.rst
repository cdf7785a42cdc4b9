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

With the fiber ports
~~~~~~~~~~~~~~~~~~~~

The fiber ports roughly double the block. On the present tree both builds
miss the clock:

=================================  ============  ============
Figure                             large         small
=================================  ============  ============
Cells                              543,090       355,935
Registers                          147,564       98,588
Cell area                          120,601 um^2  70,155 um^2
Setup WNS, report                  -128.6 ps     -47.8 ps
Setup TNS, report                  -5,957.8 ps   -57.6 ps
Failing endpoints, report          129           3
Worst slack, report                -128.6 ps     -47.8 ps
Setup slack, layout estimate       +1 ps         0 ps
=================================  ============  ============

Both were measured by ``make synth`` and ``make synth-small``. The large
build's worst paths run from the operand select of a fiber port's
calibration adder into its first part sum (``u_twt.g_port[*].u_cal``, down
to -128.6 ps), from the link-mark stages of ``skd_tod`` (-86.7 ps) and in
the sequencer's register file (-59.6 ps). The small build fails only from
the upper half of the sequencer's 64-bit add into the hold stage of its
register file (-47.8 ps). These paths move by up to 150 ps between closely
related trees: the small build met the clock with +34.1 ps on the tree
before the latest defect fixes, none of which touches these paths. The
fiber unit alone, synthesized as its own top by ``make pnr-synth-skd_twt``,
meets the clock with +92.6 ps. Most failing paths of the large build start
at ``rst`` or at the select of a wide mux, whose buffer trees grew with the
block. The miss is listed in the known issues.

Release 1.0
~~~~~~~~~~~

The figures below are from release 1.0, with the figures of the same
report before the closure work on area and timing beside them.

=================================  =============  ============  ============
Figure                             large, before  large         small
=================================  =============  ============  ============
Cells                              370,172        266,478       206,291
Registers                          89,883         67,163        54,314
Cell area                          89,449 um^2    76,101 um^2   46,237 um^2
Setup WNS, report                  -95.8 ps       0.0 ps        0.0 ps
Setup TNS, report                  -1,891.6 ps    0.0 ps        0.0 ps
Failing endpoints, report          53             0             0
Worst slack, report                -95.8 ps       +43.9 ps      +43.4 ps
Worst path into reorder buffer     (not taken)    +269.0 ps     +299.4 ps
Worst path out of reorder buffer   (not taken)    +359.9 ps     +299.4 ps
Setup slack, layout estimate       +47 ps         +62 ps        +2 ps
=================================  =============  ============  ============

The large build is measured by ``make synth SYNTH_FOCUS='u_tsc.u_buffer.*'``
and the small one by ``make synth-small SYNTH_FOCUS='u_tsc.u_buffer.*'``,
both on the tree of this release. The focus setting adds the worst path
into and out of the cells of the reorder buffer (``skd_tsc_buffer``), which
includes the paths from the placement registers and the ports. In the large
build the worst path into the buffer runs from ``rst`` into the level of
the free list, and the worst path out of it from the row register of the
payload RAM into the output route. In the small build both run from the
input stage's valid bit into a cell's valid flag.

The registers of the large build were cut mainly in two places, counted by
instance in the netlist:

=====================================  ========  =======
Part (``make synth``, large)           before    now
=====================================  ========  =======
``skd_tsc`` reorder buffer             24,846    6,322
``skd_tsc`` capture                    4,645     4,647
``skd_tod`` pulse outputs, all eight   10,781    4,853
``skd_tsc`` whole unit                 32,868    14,350
``skd_tod`` whole unit                 17,721    11,925
=====================================  ========  =======

The reorder cells keep only the sort key, the gate flags and a slot number,
and the records wait in a payload RAM of six ``fakeregfile_64x64`` macros.
The ``now`` column was counted in the netlist of ``make synth`` before the
fixes of this release (258,870 cells). ``skd_tsc`` has not changed since. The insert
decided a cycle ahead adds the registered thermometer (one bit a cell), the
input stage, and the delayed watermark and gate. The pulse outputs keep the
seconds of their targets modulo 2^16. The capture unit's group FIFO is one
FIFO of the shared block.

Known misses
------------

Both builds meet the clock in the runs above. The worst path of the large
build, with 43.9 ps to spare, runs through the time-of-day counter's
fraction add, and that of the small build has 43.4 ps. The figures move by
tens of picoseconds between closely related netlists, because synthesis
sizes fan-out to its own estimate of the layout.

The fixes of this release moved the large build's worst path three times
before it met the clock again. After the latency-rise hold of ``skd_lbk``
and the code-density table's reset gating, the sequencer's path from an
operand register into the hold of register file port A missed by 12.0 ps.
With the signed compare taken from the operand signs or the sum's sign
(the same function, one gate less), a path from ``rst`` into the weight
snapshot of the ensemble's sum check missed by 31.4 ps. With that snapshot
taken without reset, the check of a pulse period written by the host
missed by 6.1 ps, and it is now a parallel compare with every divisor of
a second, as the interval decode is. Each run was ``make synth`` on the
tree of its change.

Two misses of the run before were fixed in the RTL. The grid's interval
decode (up to -22.6 ps) is now a parallel compare with every valid
interval. The small build's paths from ``rst`` into the storage of the
capture unit's group FIFO (-42.6 ps at 75 endpoints) ran through the reset
term of the FIFO's ready, which also gated the write of every word. The
shared FIFO now writes a word on valid and not full alone, so ``rst`` no
longer reaches the write enables.

Two further changes were tried on the sequencer's path from an operand
register into the hold of register file port A (-5.0 ps in one run) and
taken out again. Adding the sequencer's high word in E1 for both carries
cleared that path but left a miss of 29.3 ps on the carry flag into the
low add of E1. With the low half also taken by select, and the reference
edge age of ``skd_pm_bedge`` subtracted in 16-bit halves, the run missed by
88.3 ps at 49 endpoints. The path meets the clock in the runs above
without either change.

The reorder insert path, compared a cycle ahead and registered, no longer
limits the clock.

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
