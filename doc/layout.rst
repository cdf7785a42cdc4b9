Layout
======

The block is laid out in two ways from one configuration
(``syn/config.mk``) and one set of constraints (``syn/skd_gnssdo.sdc``).
``make pnr`` lays out every unit of the large build on its own, and ``make
pnr-top-small`` and ``make pnr-top-large`` lay out a whole build flat. The
tools that run each step are listed in ``tools/README.rst``.

In the per-unit layout every unit of ``skd_gnssdo`` is synthesized as its
own top, with the parameters of its instance in ``rtl/top/skd_gnssdo.v`` at
N_IN=16, N_OUT=8 and N_TAU=17. Paths between units are timed only against
the port budgets of the constraints, at each end. A path that leaves one
unit through logic after its last flop and enters another through logic
before its first flop is therefore not timed as a whole there. The
whole-build layout times these paths, and it is proved against the whole
RTL in one equivalence job, because flat synthesis removes the unit ports,
propagates constants across units and may share flops between them.

Flow
----

``make pnr`` runs these steps for each unit and then prints one table of
the results, which also goes to ``build/pnr/summary.txt``. ``make
pnr-top-small`` and ``make pnr-top-large`` run the same steps on the top at
the build's parameters and write ``build/pnr/top-BUILD/summary.txt``:

- synthesis against the RVT cells at the slow corner and the RAM macros, as
  ``make synth`` does for the whole block
- floorplan, macro placement, power grid, placement, clock tree, timing
  repair, global and detailed routing and fill, by the stock OpenROAD flow
  scripts for ASAP7
- extraction and timing at both corners, with a sign-off report
  (``syn/layout_report.tcl``)
- an equivalence proof of the routed netlist against the unit's RTL (the
  whole RTL for a whole build, in one job), with
  the macros compared at their pins, for every state that one cycle of
  reset leads to. An x of the RTL (a read past the end of an array, for
  one) may take any value in the netlist, as it may in synthesis.

The units run three at a time on two cores each, smallest first. A unit's
files are in ``build/pnr/UNIT``, and ``make pnr-UNIT`` runs one unit alone.
A whole build runs on six cores in ``build/pnr/top-BUILD``. Neither
whole-build target is part of ``make pnr`` or of CI.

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

The RAM wrappers do not pick the ``fakeregfile_128x64``. Its own M4 supply
stripes start 0.024 um from its signal pins, and the router left 266
violations in ``skd_tod`` and 261 in ``skd_tsc`` at that edge, which a 5 um
halo made worse in another unit. The ``fakeregfile_64x64`` stripes start
0.072 um from its pins, so the two-port wrapper now tiles with the 64x64 and
32x46 register files. This costs more macros (28 in the large build against
22).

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

Results
-------

Slacks are in ps and wall times in seconds. The unit wall times were taken
on an 8-core machine shared with other runs, one to three units at a time.
The whole-build wall times are of their own runs, described below.

Per unit, large build (``make pnr``):

========  ======  ========  ======  ============  ============  ===========  ===========  ============  ============  ===========  ===========  ========  ===  ===========  ======
unit      cells   area um2  util %  setup WC WNS  setup WC TNS  hold WC WNS  hold WC TNS  setup BC WNS  setup BC TNS  hold BC WNS  hold BC TNS  unrouted  DRC  equivalence  wall s
========  ======  ========  ======  ============  ============  ===========  ===========  ============  ============  ===========  ===========  ========  ===  ===========  ======
skd_csr   5277    1138      44.0    521.8         0.0           17.3         0.0          618.4         0.0           32.7         0.0          0         0    proved       56
skd_ens   7692    1095      42.8    537.9         0.0           29.2         0.0          625.1         0.0           6.7          0.0          0         0    proved       61
skd_avar  8827    5111      41.3    597.7         0.0           38.5         0.0          681.9         0.0           33.2         0.0          0         0    proved       70
skd_pm    12664   1928      43.6    253.6         0.0           21.8         0.0          593.5         0.0           19.0         0.0          0         0    proved       77
skd_dnl   17685   32821     40.4    330.1         0.0           46.7         0.0          531.1         0.0           16.1         0.0          0         0    proved       121
skd_srv   20301   2882      42.9    352.1         0.0           13.3         0.0          572.2         0.0           31.0         0.0          0         0    proved       100
skd_gref  27849   4126      42.8    82.4          0.0           14.6         0.0          606.3         0.0           15.7         0.0          0         0    proved       117
skd_alu   33080   4612      42.4    648.0         0.0           57.8         0.0          689.8         0.0           22.8         0.0          0         0    proved       617
skd_lbk   56601   7928      43.2    332.0         0.0           47.8         0.0          527.7         0.0           19.0         0.0          0         0    proved       236
skd_tod   67903   10797     42.9    239.8         0.0           47.6         0.0          478.2         0.0           17.5         0.0          0         0    proved       254
skd_tsc   83425   13658     43.0    156.8         0.0           48.1         0.0          462.7         0.0           2.2          0.0          0         0    proved       289
skd_twt   299364  42915     43.4    201.7         0.0           34.9         0.0          496.4         0.0           13.4         0.0          0         0    proved       465
========  ======  ========  ======  ============  ============  ===========  ===========  ============  ============  ===========  ===========  ========  ===  ===========  ======

Every unit meets setup and hold at both corners, routes with no violation
and no unrouted net, and is proved equal to its RTL. The table is from
three runs of ``make pnr`` on the RTL of this tree, with
``PNR_EQ_WALL=3000``. Ten units ran three at a time on two cores each.
``skd_alu`` (its ROM) and ``skd_twt`` (its calibration part queue) changed
after that run, and each was then laid out alone on four cores (``make pnr
PNR_UNITS=skd_alu``, likewise ``skd_twt``). Other runs shared the machine
throughout.

Whole builds (``make pnr-top-small``, ``make pnr-top-large``):

=========  ======  ========  ======  ============  ============  ===========  ===========  ============  ============  ===========  ===========  ========  ===  ===========  ======
build      cells   area um2  util %  setup WC WNS  setup WC TNS  hold WC WNS  hold WC TNS  setup BC WNS  setup BC TNS  hold BC WNS  hold BC TNS  unrouted  DRC  equivalence  wall s
=========  ======  ========  ======  ============  ============  ===========  ===========  ============  ============  ===========  ===========  ========  ===  ===========  ======
small      220444  47945     41.4    238.9         0.0           26.0         0.0          491.9         0.0           10.4         0.0          0         0    stopped      4916
large      281064  77685     41.2    203.1         0.0           26.9         0.0          468.7         0.0           14.3         0.0          0         0    not run      4328
=========  ======  ========  ======  ============  ============  ===========  ===========  ============  ============  ===========  ===========  ========  ===  ===========  ======

Both whole builds route clean and meet setup and hold at both corners.
The small build was laid out from the RTL before the reorder insert was
decided a cycle ahead, and the large build from the tree before this
release's fixes (second run of ``make pnr-top-large``, on four cores beside
a CI run, wall time of synthesis and layout without the GDS merge). The
first large run, on one core of a loaded machine, was stopped in global
routing. Neither build was laid out again from the RTL of this release,
because a whole build takes over an hour on six cores and the machine time
of the release went to the unit layouts, synthesis and CI.

Neither flat proof has finished. The small build's proof against the whole
RTL ran out its wall budget without an answer twice, after 1200 s and
after 3600 s (``make pnr-eq-top-small PNR_EQ_WALL=3600``, at a low
priority beside a CI run). The large build's run was stopped in its GDS merge, after the sign-off
report and before its proof, because the proof could not finish in the
time of the run. The whole builds are therefore not proved,
and the proofs of record are those of the units.

Synthesis of the whole builds in the same targets, at the slow corner and
the period of the constraints:

===========  =======  =========  ======  ========  ========  =============
build        cells    registers  macros  WNS ps    TNS ps    failing ends
===========  =======  =========  ======  ========  ========  =============
small        204,777  54,287     19      0.0       0.0       0
large        258,870  65,694     28      0.0       0.0       0
===========  =======  =========  ======  ========  ========  =============

The small build's row is from the run before the reorder insert change,
and the large build's from the second run above.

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
                   cycle in which it falls, every port of the reset table
                   ``dv/lib/reset_levels.py`` (the reset rules of the
                   interface specification, ``m_axis_tlast``, ``pps_fine``,
                   ``lbk_fine`` and ``irq``) is known and at its reset
                   value. For 63 cycles after that they stay known.
``gate-stamp``     The stamp suite's rated-load case: events on every channel
                   at rated load with random backpressure, and every record
                   checked against the reference model at the stream.
=================  ==========================================================
