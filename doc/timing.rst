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

Figures
~~~~~~~

Both builds meet the clock:

=================================  ============  ============
Figure                             large         small
=================================  ============  ============
Cells                              560,039       361,207
Registers                          147,911       98,742
Cell area                          121,238 um^2  70,410 um^2
Setup WNS, report                  0.0 ps        0.0 ps
Setup TNS, report                  0.0 ps        0.0 ps
Failing endpoints, report          0             0
Worst slack, report                +0.8 ps       +15.1 ps
Setup slack, layout estimate       +1 ps         +5 ps
=================================  ============  ============

The large build is measured by ``make synth`` and the small one by ``make
synth-small``. The worst paths of the large build run from the loopback
scheduler's lead count into the injection counts of its channels
(``u_lbk.u_sched``, +0.8 ps at channel 11, and below +60 ps at 16
other channels). That path holds the two 32-bit compares of the lead count
with the window in one stage ahead of the counts' enables. The rules below
would compare a cycle ahead, and until that is done it is the path most
likely to pass the period after a change elsewhere. The worst paths of the
small build run from ``rst`` into the ensemble's weight sum
(``u_ens.u_check``, +15.1 ps).

Margin
~~~~~~

Synthesis trades every picosecond that its own layout estimate calls
spare for area, so its estimate always ends within a few picoseconds of the
period. It builds an add as a ripple of full adders wherever that estimate
allows, and it does not buffer a start point of wide fan-out further than
the estimate needs. The setup report estimates wires from fan-out and can
then find such a path over 100 ps short, and which path that is moves with
changes far from it. A path therefore has margin only where even the
smallest form that synthesis can choose meets the clock. We keep these
rules on every path near the period:

- An add of more than about 12 bits is a carry-select add of 8-bit blocks
  (``rtl/include/skd_select_add.vh``), or it is split across two stages.
- A wide operand select is registered a cycle ahead, so that no select of
  wide fan-out stands in front of an adder.
- A test of a difference for zero, or for a small range, is made without a
  carry chain.
- ``rst`` and reset-derived flags select after an adder, never ahead of it,
  and they stay off the write enables of storage arrays.

The paths that limited the clock were changed as listed below.

==================  ==========================================================
Unit                Change
==================  ==========================================================
skd_alu (exec)      low half added with its carry in and high half without
                    and with one in E1, each by carry select, E2 picks by the
                    low carry; bit counts as a byte tree in E2
skd_alu             zero test of a branch operand registered in D
skd_alu (mul)       four radix-4 Booth products as carry-save pairs in E1,
                    compression of the rows to two in E2, 64-bit carry-select
                    add in E3, saturation test on a mask in E4
skd_twt (cal)       adder operands registered a cycle before the part adds
skd_twt (parts)     head of the part queue held in a register loaded at the
                    next read pointer, which leaves ``rst`` out
skd_lbk (track)     load decoded and registered with the host request, floor
                    tests per channel with the source selected after them
skd_lbk (sched)     gate edges added at the offset's width, record distance
                    and B record age as 16-bit halves
skd_tod             grid accumulation in carry-save form and 15-bit halves,
                    counter fraction and link-mark sums by carry select,
                    increment former and step preparation in 16-bit
                    segments, pulse differences as split halves compared
                    around zero, interval decode as a parallel compare with
                    every valid interval
skd_gref            window end by carry select, the residual's interval and
                    sign registered after the candidate
skd_pm (bedge)      age of B's edge as a 12-bit add and a carry-free test of
                    the high bits
skd_pm (ref)        nominal count and span since the last reference by carry
                    select, tick and restart selected after the add
skd_tsc (capture)   group room taken from the code FIFO levels, so that
                    ``rst`` does not reach the group FIFO's write enables
skd_tsc (step)      step boundary by carry select
skd_tsc (reorder)   cell update as one-hot AND-OR selects, insert position
                    compared a cycle ahead and registered
skd_avar (host)     written flag of a result word by AND-OR, not by a
                    compare chain in priority order
skd_ens (check)     weight sum by carry select
shared counter      saturating increment in 8-bit blocks, each incremented
                    and tested for all ones beside the low add
==================  ==========================================================

Layout
------

``make pnr`` lays out each unit of the large build on its own, under the
constraints above, at WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), with
the clock propagated after the clock tree. The flow and its settings are
described in ``doc/layout.rst``, and the figures per unit are in the
README.
