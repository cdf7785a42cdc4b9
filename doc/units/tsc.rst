Timestamp capture and reorder (skd_tsc)
=======================================

``skd_tsc`` turns interpolator strobes into records, stamps them with the
time of day of their sampling edge, takes them back after fine-time and
latency correction, sorts them on corrected time and routes them. It moves at
most one record per cycle through every stage and never stalls a record
after the merge.

The unit takes the parameters N_IN and N_FIB and serves N_CH = N_IN + 2 +
N_FIB channels: the user inputs 0 to N_IN-1, the GNSS pulse on N_IN,
oscillator B on N_IN+1 and the receive mark of fiber port p on N_IN+2+p.
The large build has 22 channels (N_IN = 16, N_FIB = 4) and the small build
8 (N_IN = 4, N_FIB = 2). Every channel vector (``tdc_valid``, ``tdc_code``,
``cal_active``, ``CHANNEL_ENABLE``) is N_CH wide.

Capture
-------

A strobe on channel ch in the cycle whose coarse count is n belongs to the
sampling edge C = n - 3 (mod 2^32). The channel is armed in that cycle when
its bit in ``CHANNEL_ENABLE`` is set or ``cal_active[ch]`` is high. The hit is
tagged CAL when ``cal_active[ch]`` is high in that same cycle.

- Strobes in the first three cycles after reset (coarse counts 0, 1 and 2)
  are ignored, because their sampling edges lie before reset.
- Each channel keeps the codes of its accepted hits in a FIFO of 4 entries.
- A code is held in the FIFO from the cycle after its strobe up to and
  including the cycle e in which its record leaves the merge (see below).
  The strobe of cycle s is accepted when fewer than 4 accepted hits of its
  channel have a strobe cycle of at most s-1 and an e of at least s+1.
- A refused strobe is dropped. It increments the channel's 16-bit saturating
  ``DROP`` counter, and ``capture_drop`` pulses once in cycle s+2 for every
  cycle s that had one or more drops.
- Every cycle with accepted hits adds one group {C, hit vector} to the group
  FIFO of 4 x N_CH entries (88 in the large build). Every group in it holds
  at least one code that has not yet left the merge, and at most 4 x N_CH
  codes are held, so the FIFO never refuses a group.
- The group FIFO is one shared FIFO (``skd_fifo``) of exactly 4 x N_CH
  entries, which wraps its pointers at that depth. It refuses a group past
  4 x N_CH, so that the GROUP status bit still marks a broken bound.

Merge and stamp
---------------

The merge takes the head group and sends its lowest remaining channel each
cycle, so records leave in strictly increasing (C, channel) order. With e_r
the cycle in which record r leaves the merge and s_r its strobe cycle,

    e_r = max(s_r + 5, e_(r-1) + 1)

where r-1 is the record before it in merge order. At most 4 x N_CH records
are buffered, so a record leaves the merge at most 4 x N_CH + 5 cycles after
its strobe.

The merge hands out one record a cycle. The rated input is one event per
channel every 32 cycles, 22 records in 32 cycles in the large build, so the
merge keeps up with every channel at its rate. In the worst phase, with every
channel hit in the same cycle, the last record of the group leaves N_CH - 1
cycles after the first and each channel holds one code at a time, so nothing
is dropped.

For every group the stamp stage reads T(C) from the ToD history once
(``hist_rd_en`` with ``hist_rd_addr`` = C mod 128, data one cycle later).
The read is issued when the group moves into the stamp stage, and its age
``coarse_count`` - C stays between 1 and 120 (checked by assertion). The
record appears on the stamp bus in cycle e_r + 1:

=============== ===============================================
field           value
=============== ===============================================
channel         ch
code            raw tap code of the strobe
cal             CAL tag of the hit
coarse          C
time            T(C), the 94-bit time of day of the edge
=============== ===============================================

Sort key
--------

Records are sorted on a 32-bit key of their corrected time, the continuous
time modulo 2^16 ns in units of 2^-16 ns:

    key = ((ns + 512 x ((sec x 101) mod 128)) mod 2^16) x 2^16 + frac

Since 10^9 mod 2^16 = 101 x 512, the key runs on without a jump across a
second boundary. Within one step generation (see below) two keys a and b
compare as "a at or before b" when (b - a) mod 2^32 is below 2^31. This is
exact while every key held and the watermark lie within 32.768 us of each
other. In operation they lie within a few hundred nanoseconds (the hold span
plus the age of a backlog). The checker asserts that every key placed in the
buffer of the watermark's generation lies less than 2^30 units (16.4 us)
past the watermark.

Step generations
----------------

A forward step of the time of day moves the key by the step modulo 2^16 ns,
which can put the records after it ahead of earlier ones. Every record
therefore carries a 2-bit step generation, and order is taken on the pair
{generation, key}:

- ``time_step`` pulses in the cycle C of a step (``step_done`` of
  ``skd_tod``). The generation counter (0 after reset) then counts up by
  one. A record whose coarse count is at or after C + 7 belongs to the new
  generation, an earlier one to the previous generation. T(C+7) is the first
  stepped time.
- A record of a generation one ahead (modulo 4) is ordered after every record
  of the older one. Within a generation the key compare above holds.
- The coarse count is compared with C + 7 for 1,024 cycles after the pulse.
  After that every record is of the current generation. Steps must therefore
  come at least 1,024 cycles apart, which the time-of-day unit ensures (Time
  of day, "Steps"), and at most two generations meet in the unit.
- The loopback gate end belongs to the generation in force when
  ``gate_active`` rose.

Watermark
---------

The reorder buffer releases a record once no record still to come can be
earlier. Records reach the buffer in merge order and T never runs backward,
so T(C) of the oldest record that can still arrive bounds every later one.
We call this bound the floor and take it, each cycle, from the first of:

#. the oldest record that has left the merge and not yet arrived on
   ``s_corr`` (an in-flight FIFO of its key, 32 entries),
#. the record now leaving the merge,
#. the previous floor, while a strobe, group or record is still inside
   capture or merge,
#. T(n - 3) from ``tod_time`` three cycles back, when nothing is pending
   (a strobe in cycle n can have C = n - 3 at the lowest).

The floor carries the generation of the record or time it was taken from.
A corrected time is at least T(C) - P_f - latency, so the bound is

    B = floor - P_f - 4 P_f - lat_max

where the 4 P_f term is the largest loopback gate, in the floor's
generation. The bound itself needs only the P_f term, because a record in a
gate is bounded like any other. ``skd_lbk`` uses the 4 P_f term as slack: it
puts a latency in use only while it lies at most 4 P_f above the latencies
it announced to ``lat_max`` over the bounds that the record can meet
(doc/units/lbk.rst, Latency rises), so no record arrives before W. The
watermark W takes B when B lies at or after W, and keeps its value
otherwise, so it never moves back. A rise of ``lat_max`` therefore holds W
until the bound catches up. W lags the floor by three cycles (one
subtraction or compare per stage), which only holds records longer. In the
first eight cycles after reset W takes B unconditionally while the pipeline
fills.

Reorder buffer
--------------

A corrected record is first compared with W. A record at or after W keeps
its {generation, key}. A record before W is LATE and takes W as its key, so
it leaves at once, behind every record already due and in arrival order with
other late records. It may leave ahead of an earlier record that is still
held.

The buffer is a row of cells sorted on {generation, key}. A cell holds the
order pair, the loopback tag, the SAMPLE and COLLIDE flags, a valid bit and
the number of the slot that holds the rest of the record (see below). The
record is placed in the cycle after the compare and enters the cells one
cycle later. It is placed behind every record at or before it, so records
of equal key keep their arrival order.

We decide the insert position a cycle ahead. The placed record waits one
cycle in an input stage of the buffer. In that cycle its key is compared
with every cell and with the record then entering the cells. Each cell
takes its next word from the cell above, the cell below, itself or the
entering record, and the compare of the placed key follows the cell word
through the same select. The result is registered, so in the insert cycle
the thermometer of "at or before the incoming key" comes from a register
and the selects of the cell words start from flip-flops. The checker
asserts that this registered thermometer equals a fresh compare of the
entering record with the cells.

The buffer delays W, ``gate_active`` and the gate end by one cycle, the
same cycle as the input stage. It therefore releases against the watermark
that each record was placed against. With the undelayed W, a record made
LATE and given W of its compare cycle could enter the cells after a head
with a key between that W and the next one had been judged due against
the next W and left. The late record would then leave after a later key.

The head leaves when it was at or before the delayed W of the previous
cycle and it is not an undecided loopback candidate, one cycle later than
a compare with the current delayed W would allow. One record enters and one
leaves per cycle at most.

- Depth is HOLD_CYCLES + 4 x N_CH with HOLD_CYCLES = 40, which gives 128
  cells in the large build and 72 in the small. The two terms are derived
  below.
- Hold span. A record is due once the watermark reaches its key. Its
  corrected time lies at or below T(C), and the watermark lies 5 P_f +
  ``lat_max`` (at most 21 P_f) below the floor, so with the floor moving one
  period a cycle the record waits at most 21 cycles once the floor has
  reached T(C). The watermark trails ``tod_time`` by 7 cycles (W(n) is
  T(n-7) less the margin when nothing is pending), the buffer's copy of it
  by one more, and the pop is decided a cycle ahead, which adds 9 cycles. An undecided loopback
  candidate at the head holds the records behind it until the watermark
  passes the gate end, at most 4 P_f or 4 cycles past the candidate. That
  is 34 cycles, and the place and input stages take 2 more, within the 40
  of HOLD_CYCLES. At most one record arrives a cycle, so the hold span
  accounts for at most 40 cells.
- Merge backlog. While up to 4 x N_CH records (every code FIFO full, 88 in
  the large build) drain from the merge, the floor stands at the oldest of
  them and the watermark stands still while they all arrive. Once it moves
  on, they leave one per cycle while at most one record a cycle arrives,
  so the level does not grow past the sum of the two terms.
- In the backlog case of ``make unit-tsc`` (test ``backlog``, 15 channels
  hit at counts 0 and 8 with a latency of 16 periods on B) the high-water
  mark was 34 cells in the large build, and test ``rated_every_channel``
  reached 22.
- If a record ever arrives at a full buffer, the head leaves at once and
  the sticky ``OVERFLOW`` bit sets. Nothing is lost, but order may break.
  This must never happen, and the checker asserts it.
- A late record sets the sticky ``LATE`` bit. It comes only from a
  corrected bus that breaks the arrival contract (a fault upstream).
  Nothing is lost.
- Corrected records are compared with W one cycle after ``s_corr_valid``,
  placed in the buffer one cycle later and enter the cells one cycle after
  that. The unit ignores them in reset and in the cycle after it.

Payload slots
-------------

The fields that only routing needs (channel, code, CAL, coarse, time, fine,
latency, UNCAL, LAT_RANGE and the record's step generation, 186 bits) are
written to a payload RAM (``skd_ram_1r1w``) when the record is placed, and
read back after it is released. The RAM has DEPTH + 3 slots, 131 in the
large build with 8-bit slot numbers and 75 in the small with 7-bit ones.
With the RAM macros the wrapper builds the large payload from nine 64 x 64
register files (three rows of three) and the small one from six.

- A record placed in cycle p takes a free slot in cycle p. The input stage
  holds the slot number in cycle p+1, and the record's cell after that. The head that leaves in cycle t appears with its
  slot in cycle t+1, when the RAM is read and the slot goes back to the free
  list. The payload arrives in cycle t+2, and the key, flags and COLLIDE and
  MISSING decisions are delayed by one cycle to stay beside it.
- A freed slot can be taken again from cycle t+2, so a slot is never read
  and written in the same cycle. At most DEPTH slots sit in cells, one in
  the input stage and one in the read, so one slot is always free, also for
  a record that meets a full buffer in a cycle with a natural or forced
  pop.
- Slots come first from a counter of fresh slots, from 0 up to DEPTH + 2,
  and then from a FIFO of freed slots (``skd_fifo``, DEPTH + 3 entries, 131
  in the large build). Reset clears the counter, the FIFO and the cells
  together, so the first record placed after reset (three cycles after it
  at the earliest) has a free slot and no slot is listed twice.

The checker keeps a bitmap of the slots in use and asserts that a slot
handed out is free, that a slot given back is in use, and that the slots in
use equal the cells plus the input stage and the read in flight.

Loopback decision
-----------------

``gate_active`` and ``gate_end_time`` are registered together with the
corrected records. A record that arrives with ``s_corr_gate`` while the gate
is open and not yet decided is a candidate. A candidate at the head waits
for the decision.

The decision is taken in the first cycle in which the gate is open, not yet
decided, and W lies strictly past key(``gate_end_time``). Every record that
can fall in the gate has then arrived. With k the number of candidates held:

===== ============== =========================================================
k     kind           records
===== ============== =========================================================
0     MISSING        none
1     SAMPLE         the candidate goes only to ``m_decision_*``
2+    COLLIDE        every candidate goes on as a live record flagged COLLIDE
===== ============== =========================================================

MISSING and COLLIDE pulse ``m_decision_valid`` four cycles after the
decision, with channel, coarse, fine and time at zero. A SAMPLE pulses when
its record leaves the buffer, with that record's channel, coarse, fine and
corrected time, so it can come some cycles after the decision. After a
decision no other is taken until ``gate_active`` has been low for at least
one cycle, so ``skd_lbk`` must drop ``gate_active`` between injections.
A record tagged ``s_corr_gate`` when no undecided gate is open is a live
record, and it sets the sticky ``STRAY`` bit.

Routing
-------

Released records are routed in release order, four cycles after release.

=================================== ==============================================
record                              destination
=================================== ==============================================
SAMPLE                              ``m_decision_*`` only
CAL, any channel but N_IN+1         ``m_hit_*`` only
channel N_IN+1 (B), epoch record    ``m_bedge_*``, and ``m_hit_*`` if CAL
channel N_IN+1 (B), other           ``m_hit_*`` if CAL, else discarded
channel N_IN (GNSS), live           ``m_gnss_*``, and ``m_rec_*`` if GNSS_STREAM
channel N_IN+2+p (fiber), live      ``m_fib_*``, and ``m_rec_*`` if bit p of
                                    FIBER_STREAM is set
channel below N_IN, live            ``m_rec_*``
=================================== ==============================================

A live record is one that is not a SAMPLE, so a COLLIDE record of a fiber
channel goes to ``m_fib_*`` like any other. The fiber output is valid for
one cycle per record and has no backpressure:

======================= ===== ===============================================
signal                  width value
======================= ===== ===============================================
``m_fib_valid``         1     a receive mark in this cycle
``m_fib_port``          2     p, the channel less N_IN+2
``m_fib_time``          94    the corrected time
``m_fib_generation``    2     the record's step generation, that of its
                              coarse count (a LATE record keeps its own,
                              although its key is the watermark's)
======================= ===== ===============================================

- B's epoch record is the first record of channel N_IN+1 released after an
  ``epoch_tick`` whose corrected time is at or after ``grid_time``, and
  which is not a loopback candidate (SAMPLE or COLLIDE). It is taken whether
  or not B is calibrating. No epoch record is taken between reset and the
  first tick, and at most one per tick. The compare with ``grid_time`` is
  taken modulo the 2^48 s wrap of the seconds and holds for corrected times
  within 2^46 s of ``grid_time``.
- A record whose routing decision falls in the cycle of an ``epoch_tick`` is
  not an epoch record. Every record in the pipeline then predates the new
  grid time.
- ``m_rec_flags`` carries UNCAL (``s_corr_uncal``), COLLIDE and LAT_RANGE
  (``s_corr_lat_range``). ``m_rec_time`` is the corrected time.
- Records on ``m_rec_*`` leave in non-decreasing corrected time. Every
  accepted hit leaves exactly once on one of the paths above. A record sent
  to two outputs (B's CAL epoch record, a GNSS record with GNSS_STREAM, a
  fiber record with its stream bit) still leaves once, on both in the same
  cycle.

Delivery bound
--------------

A record leaves the buffer some cycles after the watermark has passed it.
It waits behind earlier due records, which leave one per cycle, and behind
an undecided loopback candidate at the head, and it then takes four cycles
through the read and routing stages. With a full merge backlog in the large
build, records reached the routing output up to 80 cycles after the
watermark had passed their keys (``make unit-tsc``, test
``delivery_bound_backlog``). A consumer that must know that every record up
to a time has been delivered, as the pairing of ``skd_twt`` must, therefore
uses the delivery bound D on ``delivery_bound[33:0]`` = {step generation,
key}, in the order of the reorder buffer.

- In cycle t the buffer takes the lower of the head's {generation, key}
  (when the head cell is valid) and the watermark of cycle t-2, the one that
  the record now entering the cells was compared with. Every record that has
  not yet left the cells lies at or after this value. Those in the cells lie
  at or after the head, and those in the input and place stages or still to
  come at or after the watermark of their compare (a LATE record takes it as
  its key), which never moves back.
- The value shows on ``delivery_bound`` in cycle t+4. A record that left the
  cells before cycle t has reached the routing output by cycle t+3.
- Hence, in every cycle, every record keyed strictly below D has appeared at
  the routing output in an earlier cycle. A record keyed exactly D can still
  appear. A time T has been passed when D's generation is later than T's,
  or when they are equal and key(D) - key(T), read as a signed 32-bit
  number, is above zero.
- D never moves back and never lies past the watermark.
- With nothing held, D in cycle n is the watermark of cycle n-6, which is
  key(T(n-13)) - 5 P_f - ``lat_max`` of cycle n-9, in the generation of
  T(n-13).
- D is 0 after reset and follows the rules above from the 16th cycle after
  reset on, once the watermark has filled.

``step_generation[1:0]`` is the step generation of ``tod_time`` in the same
cycle. It is 0 after reset and counts up by one in cycle C+7 for a
``time_step`` pulse in cycle C, the cycle of the first stepped time. It is a
register, and the checker asserts that it equals the generation that the
unit takes from the coarse count.

Registers and counters
----------------------

The window is listed in doc/regs/tsc.rst. Register requests are answered in
the next cycle. A request in reset or in the first cycle after reset is
ignored and gets no acknowledge. When a counter is written in the cycle it
counts, the write wins.

Limitations
-----------

- The in-flight FIFO holds 32 records from the merge until the record is
  placed in the buffer. It takes no record in a cycle in which it is full,
  even while one leaves, so with a record every cycle the stamp to corrected
  latency of ``skd_dnl`` and ``skd_lbk`` together must be at most 28 cycles
  (checked by assertion and by the ``FLIGHT`` status bit). Test
  ``latency_rise`` runs at 28 cycles. A run of it at 29 cycles overflowed
  the FIFO in the large build.

Verification
------------

``make unit-tsc`` runs the cocotb suite in three builds. The small
(N_IN = 4, N_FIB = 2) and large (N_IN = 16, N_FIB = 4) builds run the same
tests, and a third
build breaks the arrival contract on purpose (late records, stray gate tags,
an overfilled buffer) with the checker's arrival assertions off. The
testbench drives the stamp bus back into the corrected bus through linear
tables and fixed latencies, and a Python model written from this page
predicts merge order and timing, drops, stream contents, routing, decisions
and B's epoch records. The stream is checked for non-decreasing time.
Test ``step_in_flight`` applies two steps of whole seconds and a remainder
(each moving the key back by more than 2^15 ns) with records of every
channel in flight. Test ``latency_rise`` loads 16 periods on a live channel
in nine rounds. The testbench's ``lbk`` announces the load in the cycle
after the write and puts it in use 4 N_CH + 50 cycles later, two cycles
before the earliest cycle that doc/units/lbk.rst (Latency rises) allows. The stamp to
corrected latency is 28 cycles, the largest that the in-flight FIFO takes.
Every user channel takes four hits in four cycles, so the loaded channel's
records wait behind a full merge backlog, and the burst moves from round to
round across the first lookup that uses the load. The test checks time
order, the exact stream and a clear LATE bit. As a control, the same rounds
with the load in use at once must set LATE. Test ``hold_end_late`` drives
late records while W moves at the end of a latency hold, first as the bound
catches up and then as the load is removed and W jumps forward by 16
periods. In each of ten rounds one late record arrives at a different cycle
around the jump, and it must leave either ahead of all eight held records
inside the jump or behind all of them. The rounds must reach both cases.

Three tests of the error build aim at the payload slots, with the slot
checker on. ``full_arrival_at_pop`` fills the buffer and then brings one
record a cycle, so that records meet the full buffer both at natural and at
forced pops (each case is counted at the input stage, where the record
meets the cells, and must occur). ``reset_then_full``
resets the unit with the buffer full and records in flight, then fills it
past full again. ``first_arrival_after_reset`` drives a corrected record in
every cycle from the end of reset and checks that the first one is placed
three cycles after reset (the watermark is still filling then, which is why
the test runs in the error build). Each checks that every record leaves
exactly once.
Test ``group_backlog`` builds a backlog in the group FIFO (42 of its 88
groups in the large build) and checks merge order and timing.

In every test the testbench also checks, each cycle, that no record at the
routing output (stream, GNSS, B epoch, fiber and SAMPLE outputs) is keyed
below the delivery bound of its cycle, that the bound never moves back and
that ``step_generation`` is the generation of the cycle's coarse count under
the steps it applied. Records forced straight onto the corrected bus are left
out of the first check, because a LATE one is keyed at the watermark. The
checker asserts the same rule on every released record with the key that it
carried in the buffer.

- ``rated_every_channel`` fires every channel, the fiber channels included,
  once every 32 cycles, first all in one cycle and then each at a phase of
  its own, with every fiber stream bit set. It checks that nothing is
  dropped, the merge timing, the exact outputs and the stream order.
- ``delivery_bound_backlog`` puts a loopback candidate first in a full merge
  backlog (four hits on every channel but B in four cycles). A rising
  latency on B holds the watermark between the candidate and the gate end,
  so that due records wait behind the undecided head (21 cycles in the
  large build), and then falls so that the records leave one per cycle. The
  test requires that records reach the routing output after the watermark
  has passed them, that none is keyed below the bound of its cycle, and that
  the bound passes every record in the end. Before the backlog it checks the
  bound's latency with nothing held.
- ``fiber_routing`` sends receive marks on every fiber channel across a
  step with stream bits on alternate ports, CAL hits on one fiber channel
  and a SAMPLE and a COLLIDE injection on two others. It checks port, time
  and generation on ``m_fib_*``, both generations, the stream only for ports
  with their bit, and the CAL hits on the histogram.

The formal harnesses in ``formal/tsc`` check capture and merge at 3
channels, the reorder buffer at 4 cells with 6-bit keys in a single
generation, and the payload slots at 4 cells and 7 slots with reset in any
cycle. Their properties, assumptions and results are listed in
formal/tsc/README.rst. No proof covers the delivery bound or the fiber
routing, which are checked by assertion and test only.
