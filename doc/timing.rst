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
false paths or multicycle paths.

Synthesis
---------

``make synth`` synthesizes the large build (16 inputs, 8 outputs, taus to
2^16) with the RAM macros, against the ASAP7 RVT cells at the slow corner
(SS, 0.63 V, 100 C). The synthesis tool and its version are listed in
``tools/README.rst``. The setup report takes the clock as ideal and
estimates wires from fan-out. The synthesis tool also gives its own
estimate of the layout, with placed wires and the clock tree, and we quote
both.

=================================  ==========================
Figure (``make synth``, large)     Value
=================================  ==========================
Cells                              364,314
Registers                          89,272
Cell area                          88,673 um^2
Setup WNS, report                  -230 ps
Setup TNS, report                  -63,313 ps
Failing endpoints, report          1,593
Setup slack, layout estimate       -12 ps
=================================  ==========================

Known misses
------------

The clock is missed at the slow corner. The worst paths by unit are below,
from the setup report of ``make synth``. Most are 32-bit and wider adds
that the synthesis tool built as ripple chains, because its own layout
estimate puts them within a few picoseconds of the clock.

==================  =======  ==================================================
Unit                Slack    Path
==================  =======  ==================================================
skd_lbk (track)     -230 ps  step decode and rounding bias into a 34-bit add
skd_alu (mul)       -215 ps  operand half select and 17x17 product in E1
skd_tod (counter)   -179 ps  30-bit nanosecond increment with wrap select
skd_alu (mul)       -177 ps  32-bit high add of E3
skd_alu (regfile)   -147 ps  E2 high add, overflow, min/max select, write
skd_gref (decide)   -145 ps  32-bit high add of the innovation
skd_lbk (sched)     -134 ps  variable-shift divisor, compare and subtract
skd_pm              -109 ps  16-bit deviation times a constant in one stage
skd_pm (adders)     -103 ps  32-bit high adds of the two-stage adders
skd_gref (window)    -89 ps  operand select into the 32-bit low add
==================  =======  ==================================================

The group FIFO of ``skd_tsc`` capture holds 6,400 bits in flip-flops,
because the FIFO does not use the RAM wrappers. Arrays over 4,096 bits are
meant to be macros.
