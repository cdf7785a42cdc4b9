Two-way fiber time transfer (skd_twt)
=====================================

Each fiber port runs one two-way exchange with its end station per epoch.
The exchange measures the station's offset theta from our time of day and
the one-way delay, and the port sends the result back in its next frame so
that the station can steer. The one quantity that a two-way exchange cannot
see, the asymmetry of the fiber, is calibrated against GNSS common view, and
the calibrated value then carries the station through a GNSS outage. The
station's side of the protocol (frames, byte order, CRC and timing rules) is
given in the interface notes, "Fiber ports".

We write p for a port (0 to N_FIB - 1), I for the reference interval and
P_f = 136533 for the coarse period in fine units (2^-16 ns). A time is the
fine count of ``{sec, ns, frac}``, (sec x 10^9 + ns) x 2^16 + frac. Every
difference, sum and product below is exact on integers, and each rounding is
stated where it happens.

One exchange
------------

Exchange n of port p belongs to epoch tick n and carries the tag n, the low
16 bits of the epoch number of that tick's grid time.

1. Mark. ``skd_tod`` issues port p's link mark at grid time + PHASE_p
   nanoseconds, through the fine delay code like a pulse output. It hands the
   port the tag, our generation and the realized time M of the mark, the time
   of day of the cycle in which the mark is high plus code x P / 256, exact in
   the internal units of the time of day and then rounded down to a fine unit.
   The port forms t1 = M + TX_DELAY_p, exact across nanoseconds and seconds
   with the seconds modulo 2^48, and writes entry n mod 16 of its
   outstanding table with the tag, t1, the generation and the slewing flag,
   valid and not answered. The tag, generation, slewing flag, M and
   TX_DELAY_p are those of the cycle of ``mark_valid``. A mark that a step
   jumps is not issued, so that exchange does not exist. A mark that reaches
   a disabled port is ignored: it writes no entry and starts no frame.
2. Master frame. The framer sends the master frame of exchange n: tag n, t1,
   our generation, our status (``status``) and the last result
   (``result_*``), the status and result as they stand in the cycle of the
   mark. Its first byte is offered in the cycle after the mark, or, while an
   earlier frame is still being sent, in the cycle after the transfer of
   that frame's last byte. A frame whose first byte has been offered is
   always sent to its end. If the frame of exchange n has not transferred its
   last byte by the cycle of the next mark of the port (a transfer in that
   cycle counts as sent), exchange n is skipped: its entry is made invalid
   and TX_SKIP counts it. The new frame follows the old one, and a frame of a
   skipped exchange whose first byte has not been offered yet is dropped.
   TX_FRAMES counts every frame whose last byte is transferred, also the
   frame of a skipped exchange.
3. Station. The station receives our mark at t2, sends its own mark at t3
   and then its reply frame with the echoed tag, t2, t3 and its latest GNSS
   reading.
4. Receive mark. The station's mark is captured on channel N_IN + 2 + p and
   passes the whole timestamp path, so it gets its code-density table and
   its loopback-calibrated latency like a user channel. The routing stage
   hands its record to the port (``s_mark_*``), which keeps it in its
   receive-mark queue of 4 marks. Its corrected time is t4.
5. Pairing. The first byte of the reply arrives in a cycle whose time of day
   is T_sof. The frame takes the step generation of that cycle and the
   WIN_BEFORE_p and WIN_AFTER_p of that cycle. Once the frame has ended and
   passed checks 1 to 4 (next section), it waits in the port's reply queue
   (2 entries) for its pairing decision. The decision waits until the
   delivery bound D of ``skd_tsc`` has passed T = T_sof + WIN_AFTER_p, so
   that every receive mark that can pair with the frame has been delivered:
   the D of a cycle says that every receive mark below it has been delivered
   in that cycle or earlier. D is a step generation and a sort key of
   ``skd_tsc`` (nanoseconds modulo 2^16 and the fraction, tsc notes). D has
   passed T when its step generation is one or two ahead of that of T
   (modulo 4), or when the two are equal and D lies after T, decided exactly
   as given under "Window and bound compares". The frame pairs with the one
   receive mark whose time lies in the window [T_sof - WIN_BEFORE_p, T_sof +
   WIN_AFTER_p] and whose step generation equals that of T_sof. The frame's
   tag selects t1 from the outstanding table. WIN_BEFORE_p + WIN_AFTER_p
   must stay below I less the length of a reply frame and the lag of the
   delivery bound. Wider windows let the windows of consecutive exchanges
   overlap, so a reply can take the next exchange's receive mark, and a
   mark can be dropped at a tick before its reply is decided.

From the four times the engine forms

- fwd = t2 - t1, rev = t4 - t3,
- RTT = fwd + rev and DIFF = fwd - rev,
- PROD = R_p x RTT, rounded to a fine unit as below,
- A = A0_p + PROD, the asymmetry d_ms - d_sm,
- theta = (DIFF - A) / 2 and d_ms = (RTT + A) / 2, each rounded toward
  minus infinity (an arithmetic right shift).

Numbers
-------

============ ================================= ================================
quantity     format                            range and rounding
============ ================================= ================================
t1 to t4     94-bit time, fine units           seconds modulo 2^48
fwd, rev     signed 64-bit, fine units         saturated to +/-D_MAX
RTT, DIFF    signed 64-bit, fine units         saturated to +/-D_MAX
R_p          signed 32-bit, 2^-40 per LSB      host value
PROD         signed 64-bit, fine units         floor((R x RTT + 2^39) / 2^40)
A0_p         signed 64-bit, fine units         host value or calibration
A            signed 64-bit, fine units         saturated to +/-D_MAX
theta, d_ms  signed 64-bit, fine units         floor of the half
TX_DELAY_p   signed 32-bit, fine units         host value
GNSS_BIAS_p  signed 32-bit, fine units         host value
============ ================================= ================================

D_MAX = 2^31 x 10^9 fine units, which is 2^15 s. A time difference is formed
exactly across seconds: (sec_a - sec_b) x 10^9 x 2^16 + (ns_a - ns_b) x 2^16
+ (frac_a - frac_b), where sec_a - sec_b is read as a signed 48-bit number.
When a difference, a sum or A lies outside [-D_MAX, D_MAX] it is replaced by
the nearer limit and the result carries the SAT flag. PROD is formed only
when abs(RTT) < 2^47. Otherwise PROD is 0 and SAT is set.

Outstanding table and reply checks
----------------------------------

Each port keeps 16 entries indexed by tag mod 16. A mark overwrites its
entry. A reply is used only when it passes every check, in the order of the
table below. The first check that fails drops the reply and counts it once.

===== ================================================ ========================
order case                                             counter
===== ================================================ ========================
1     PHY error on any byte of the frame               RX_PHY
1     a first byte inside a frame (the old frame ends) RX_RESTART
1     frame length other than the reply's 45 bytes     RX_LENGTH
1     type byte other than the reply type              RX_TYPE
1     CRC mismatch                                     RX_CRC
2     the reply queue holds 2 frames already           QUEUE_FULL
3     entry invalid, or its tag differs (stale)        STALE
4     the entry was answered before (duplicate)        DUPLICATE
5     no receive mark in the window                    NO_MARK
5     more than one receive mark in the window         MULTI_MARK
6     our generation at the decision differs from the  STEPPED
      entry's, the entry or the decision saw our time
      slewing, or the station's stepped flag is set
===== ================================================ ========================

The frame checks of order 1 are made when the frame ends, in the order
listed, and a frame with several faults counts under the first. A frame
that passes them is counted in RX_FRAMES. Checks 2, 3 and 4 follow in the
same cycle. A reply that passes check 3 marks its entry answered, whatever
the later checks decide. A reply that passes check 4 enters the reply queue
with a copy of the entry's t1, generation and slewing flag, and its
decision uses that copy even when a later mark overwrites the entry. A
reply dropped at check 3 or 4 is decided at once: it never enters the reply
queue, takes no receive mark and leaves the receive-mark queue as it is, so
stale and duplicate replies never hold up a reply. Checks 5 and 6 are made
at the pairing decision.

At a decision, every receive mark older than the window start is dropped and
counted in MARK_UNPAIRED, and the marks in the window are removed: the one
that pairs, or all of them when there are several, which are then counted
in MARK_UNPAIRED as well. A mark that pairs is not counted, also when check
6 then drops the reply. At each epoch tick, a receive mark that was already
waiting at the previous tick is dropped and counted in MARK_UNPAIRED. The
receive-mark queue holds 4 marks, and a mark that finds it full is dropped
and counted in MARK_UNPAIRED. So a mark pairs with at most one frame, and
every receive mark that an enabled port takes is paired, counted in
MARK_UNPAIRED or emptied, uncounted, by a disable or a reset.

A decision leaves on ``m_decision_*`` with the reply's tag, t2, t3, station
generation, status byte and reading, also when the reply is dropped at
checks 3 to 6. ``m_decision_exchange`` is high for a reply that passed all
six checks. t1 and our generation (from the entry) and t4 (the paired mark)
are given only then, and are zero otherwise. A nanosecond field of a reply
is taken from the low 30 bits of its 4 bytes.

Window and bound compares
~~~~~~~~~~~~~~~~~~~~~~~~~

A time a lies before a time b when a - b < 0, with the difference formed
exactly as under "Numbers" (seconds read as a signed 48-bit difference).
The window limits T_sof - WIN_BEFORE_p and T_sof + WIN_AFTER_p are formed
exactly across nanoseconds and seconds, seconds modulo 2^48, and each mark
is compared with them on its whole 94-bit time, so the window is exact for
every setting from 0 to 65,535 ns. Against a reply, a receive mark whose
step generation equals that of T_sof lies in the window, before the window
start or after the window end by its time. A mark one or two generations
ahead of T_sof (modulo 4) lies after the window, and a mark one generation
behind lies before the window start.

D carries only a 32-bit key, which alone cannot tell D from T when they lie
2^31 fine units (32.768 us) or more apart, as they do while a reply waits
with WIN_AFTER_p above 32,768 ns. With equal generations, the port decides
"D lies after T" on the time of day of D's generation, R: ``tod_time`` while
``step_generation`` equals D's generation, and otherwise the ``tod_time`` of
the last cycle before ``step_generation`` last changed. D lies after T when
R lies after T, and either R - T >= 2^31 fine units or key(D) - key(T),
read as a signed 32-bit number, is above zero. This is exact when 0 <= R -
D < 2^31 fine units and D's generation equals ``step_generation`` or is one
behind it: with R - T below 2^31 both D and T lie within 2^31 of R, and
with R - T at 2^31 or more D lies after R - 2^31, so after T. ``skd_tsc``
keeps D a few hundred nanoseconds behind the time of day, and the port's
checker asserts both conditions in every cycle in which a reply waits.

Cycles of the front end
~~~~~~~~~~~~~~~~~~~~~~~

Each port takes its inputs in the cycle in which they are high, as follows.
Every count below pulses its ``event_*`` output once.

- A mark in cycle m: its entry is written at the end of cycle m + 3, so a
  check in cycle m + 4 or later sees it and a check up to m + 3 sees the
  entry before. The entry of the exchange that this mark skips is made
  invalid at the end of m + 3 as well, unless this mark writes the same
  entry. The first byte is offered from m + 1 at the earliest, TX_SKIP
  pulses in m + 1, and ``last_mark_tag`` gives the tag from m + 1. TX_FRAMES
  pulses in the cycle after the transfer of a last byte.
- A received byte is taken in its cycle. A byte that is not a first byte
  and comes outside a frame is ignored and not counted. A byte with both
  first and last is a frame of one byte. A frame cut by a first byte in
  cycle b is counted (RX_PHY or RX_RESTART) in b + 1.
- A frame whose last byte comes in cycle b is checked in cycle b + 1, at
  checks 1 to 4, against the reply queue and the outstanding table as they
  stand at the start of that cycle: a decision or a mark's write in b + 1
  takes effect after the checks, and a mark's write of the same entry wins
  over the answered mark. The frame's count (and RX_FRAMES when it passed
  check 1) pulses in b + 2. A reply dropped at check 3 or 4 is decided in
  b + 1 and leaves in b + 2. A reply that passes enters the queue at the
  end of b + 1.
- The pairing decision of a reply is taken in the first cycle d in which
  the reply has been at the head of the reply queue since cycle d - 2, the
  D of some cycle c with b + 1 <= c <= d - 3 has passed T, and no reply is
  decided at check 3 or 4 in cycle d. It uses the receive marks that were
  in the queue in cycle d - 2 and still are in cycle d, and the
  ``tod_generation`` and ``tod_slewing`` of cycle d. It leaves in cycle
  d + 1 with its count, and its marks are removed at the end of d. A mark
  delivered after cycle d - 3 lies after the D of cycle c, so it cannot be
  in the window or before it.
- A receive mark delivered in cycle a enters the queue at the end of a when
  the queue holds fewer than 4 marks in cycle a. Otherwise it is dropped.
- An epoch tick in cycle x acts after the decision of cycle x, if any. It
  drops every mark that was in the queue in the cycle of the previous tick.
  A mark delivered in the cycle of a tick was not yet waiting at it.
- ``event_mark_unpaired`` in cycle x + 1 gives the number of marks dropped
  at the end of cycle x, by a decision, a tick or a full queue.
- In a cycle in which ``enable`` is low the port takes no mark, byte or
  receive mark and makes no check or decision. At the end of that cycle its
  table is invalid, both queues and the frame being received are emptied, a
  frame that has not been offered is dropped, and no exchange before it
  counts as skipped later. The entry of a mark taken in the three cycles
  before is not written. A frame already offered is sent to its end and
  counted in TX_FRAMES, and decisions and counts of earlier cycles still
  leave.
- Reset clears the port as a disable does and also ends the frame being
  sent. No byte, decision or count leaves in a cycle in which ``rst`` is
  high, and every input is taken from the first cycle after reset.

Only replies that pass check 4 wait in the reply queue, at most one for
each mark. A reply at the head of the queue leaves 4 cycles after the first
cycle in which D has passed T, so the queue refuses none while the
station's replies start one epoch apart and WIN_AFTER_p plus the lag of D
stays below two epochs less 45 cycles.
At the shortest epoch of 4,800 cycles (10 us) that allows WIN_AFTER_p up to
19.5 us, and at the reset windows a reply waits about 0.3 us.

A reply that passes all six checks is an exchange. The engine forms its
result, and the link rules below decide its use.

Link
----

The link of a port is down after reset, after a disable and after
LINK_TIMEOUT_p ticks in a row without an accepted exchange.

- While the link is down, an exchange is accepted. It brings the link up
  when the exchange before it was also accepted, its tag is one less
  (modulo 2^16), and the two RTTs differ by at most RTT_GATE_p.
- While the link is up, an exchange whose RTT differs from the RTT of the
  last accepted exchange by more than RTT_GATE_p is an outlier: it is
  counted in OUTLIER, its result is not published and it forms no sample.
  Any other exchange is accepted.

Every change of the link raises an interrupt (LINK_UP, LINK_DOWN). The
result of each accepted exchange is published as the port's last result,
with VALID set only when the link was up before the exchange or came up
with it. A result published while the link is down forms no calibration
sample. ACCEPTED counts accepted exchanges.

The link rules are applied when the engine publishes the exchange, in the
order in which the engine finishes exchanges. The port remembers the tag
and RTT of its last accepted exchange. Both RTTs are the saturated values,
and their difference is taken exactly. The memory is cleared when the link
goes down, so the first exchange after a timeout or a disable can never
bring the link up on its own. While the link is down, the memory is also
cleared after LINK_TIMEOUT_p ticks in a row without an accepted exchange,
because tags jump with a step and wrap after 2^16 epochs, so an old
exchange whose tag happens to be one less must not count as the exchange
before.

The timeout counts epoch ticks since the last accepted exchange. An
accepted exchange sets the count to zero, also when a tick falls in the
same cycle, and every other tick adds one. The link goes down in the cycle
after the tick at which the count reaches LINK_TIMEOUT_p. A late reply of
exchange n that pairs with the receive mark of exchange n + 1 therefore
gives a long RTT. While the link is down it is published with VALID clear.
It cannot bring the link up, because reply n + 1 then finds no mark and the
next accepted exchange has tag n + 2. While the link is up it is an outlier.

The rule rejects one late reply, not two. Two replies in a row that each
start one interval late pair with the next receive marks, agree in RTT and
bring the link up with an RTT one interval long. The station rules exclude
this. An outlier is not an accepted exchange, so a link that came up on a
wrong RTT goes down after LINK_TIMEOUT_p ticks and comes up on the next two
exchanges that agree.

Last result and the master frame
--------------------------------

The last result is one set (tag, flags, theta, d_ms, RTT, A) written in
one cycle. Its flags are:

=== ========== ====================================================
bit name       meaning
=== ========== ====================================================
0   VALID      the link was up for this exchange
1   SAT        a difference, RTT, A or PROD was saturated or not formed
2   CAL        the port was calibrated at the exchange's decision
=== ========== ====================================================

The master frame of every exchange carries the last result published
before its mark, so the result of exchange n is in the frame of exchange
n + 1 when the engine finishes it within 200 cycles of its decision and the
decision comes before the next mark. Before the first result the frame
carries tag 0, flags 0 and zero values. The last result is kept through a
disable and cleared only by reset.

The status byte of the master frame is formed from ``gnss_mode`` (bit 0
when it is 0, tracking, and bit 1 when it is 2, holdover), CALIBRATED
(bit 2) and the link state (bit 3), all in the cycle of the mark.

Asymmetry calibration
---------------------

For each of the last 16 epochs, by tag mod 16, the port keeps three parts:

- our reading g_m(e), our time minus GNSS at the GNSS pulse of epoch e,
  from ``skd_pm``, with its generation and a usable flag (GNSS tracking and
  no change of generation between the tick of e and the reading);
- the station's reading g_s(e) from a reply, with its generation and the
  station's usable flag;
- exchange e, when it was accepted with the link up: X(e) = DIFF - PROD,
  our generation at its mark, and the station's generation for t2 and t3.

A part for a tag that differs from the one held in its slot clears the other
parts of the slot first. When the last of the three parts of epoch e
arrives, whichever it is, and CAL_p is set, the port forms one sample if
both readings are usable, our reading's generation equals our exchange
generation, and the station's reading generation equals its exchange
generation:

  sample = X(e) - 2 x (g_s(e) - g_m(e) - GNSS_BIAS_p)

A sample whose absolute value is 2^47 or more is rejected and counted in
CAL_REJECT. SAMPLES counts every sample formed.

Calibration runs in two phases. CAL_p set, or a restart, begins the sum
phase with K_p taken from CONTROL: the port sums exactly 2^K_p samples and
then loads A0_p with the sum shifted right by K_p (floor), sets CALIBRATED
and raises CAL_DONE. Each later sample s is first gated: when
abs(s - A0_p) > CAL_GATE_p it is rejected and counted in CAL_REJECT.
Otherwise A0_p becomes A0_p + floor((s - A0_p) / 2^K_p). Sixteen gate
rejections in a row restart the calibration and raise CAL_RESTART; A0_p
keeps its value until the next sum phase loads it, and CALIBRATED stays set.
Clearing CAL_p stops sampling and freezes A0_p. A host write of A0_p takes
effect at the next tick, as the other shadowed settings do.

The parts arrive as follows:

- our reading in the cycle of ``s_reading_valid``, to every enabled port;
- the station's reading at the pairing decision of every reply that passed
  checks 1 and 2, whether or not it became an exchange, when its reading
  flag (rflags bit 0) is set. Its usable flag is bit 0 of the reply's
  status byte, and its tag, generation and value are rtag, rgen and gs;
- the exchange part when its result is published with VALID set and SAT
  clear. An exchange published with SAT set gives no part. Its tag is the
  exchange's tag.

So the station's reading of a reply always arrives before the exchange
part of the same reply. Parts of one port that arrive in the same cycle are
taken in the order exchange, station reading, our reading. A part replaces
an earlier part of the same kind and tag. A slot closes when its third part
arrives, whether or not that forms a sample, and a later part with the same
tag is then ignored, so a slot forms at most one sample. The sample is formed exactly, so g_s - g_m and the factor 2 never
overflow, and the range check is made on the exact value.

A sample is formed only while ENABLE and CAL are both set, and it is
counted in SAMPLES when it is formed, rejected or not. The range check
applies in both phases, and a sample rejected by range takes no part in
the sum and neither breaks nor extends a run of gate rejections. The
following rules complete the two phases:

- The sum phase begins when ENABLE and CAL become both set, and at a
  restart. K is the CONTROL value of that cycle, and it holds for the sum
  phase and for every update that follows it, until the next sum phase.
- The sum is exact (it stays below 2^63). The load takes the floor of
  sum / 2^K, so at K = 0 the first sample is loaded unchanged.
- The difference s - A0_p of the gate and the update is exact. A run of
  gate rejections is ended by a sample that passes the gate.
- Clearing CAL or ENABLE ends a sum phase in progress without a load.
  CALIBRATED is cleared only by reset. A0_p is kept through a disable.
- A host-written A0_p is loaded at the tick. An update that is in progress
  at that tick finishes first, and the written value then replaces its
  result. A sum phase in progress goes on, and its load replaces the
  written value.

An exchange uses the A0_p in force at its decision, including every update
that finished before it, and its CAL flag is CALIBRATED of the same cycle.
A sample that a reply's station reading completes is formed after that
reply's decision, so it reaches the next exchange at the earliest.

Settings
--------

TX_DELAY_p, R_p, GNSS_BIAS_p, PHASE_p and a written A0_p are shadowed and
take effect at the next epoch tick. t1 uses the TX_DELAY_p in force when its
mark is issued. An exchange uses the R_p and A0_p in force at its pairing
decision, and a sample the GNSS_BIAS_p in force when its last part arrives.
WIN_BEFORE_p, WIN_AFTER_p, RTT_GATE_p, CAL_GATE_p and LINK_TIMEOUT_p take
effect at once.

A shadowed value written before the cycle of an epoch tick is in force from
the cycle after it. A write in the cycle of a tick waits for the next tick.
``link_phase`` carries the written PHASE_p at once, because ``skd_tod``
samples it at the tick, so the marks of the next tick use it. The register
reads the value in force. ``link_enable`` carries CONTROL.ENABLE in the same
way.

Disabling a port stops its marks from the next tick, lets a frame in
progress finish, invalidates its outstanding table, empties its queues and
calibration slots, and takes the link down. A disable takes effect in the
cycle after the write of CONTROL. It also ends a sum phase, and a result of
the port that the engine finishes while the port is disabled is dropped
without a count. A disabled port ignores received bytes and receive marks
without counting them. Reset clears every port, and no byte, frame or mark
leaves while ``rst`` is high.

Engine
------

One engine serves all ports. Exchanges go ahead of calibration samples, and
the result of every exchange is published within 200 cycles of its pairing
decision, also when every port decides in the same cycle.

The engine, the link's RTT compare and the calibration are pipelined for
the clock at the slow corner. Each wide sum is added in 16-bit parts in one
stage, and the carries of the parts join in the next, so that no carry chain
is longer than 18 bits. Three or more terms are first reduced to two rows of
full adders. PROD is formed as an array of 51 partial products (one for each
bit of the 48-bit RTT, two for the signs and a constant row with the
rounding half), reduced in carry-save form over two stages and added in two
more. The calibration shares one adder of 11-bit parts between its sum,
difference and update. Its operands are taken into registers in the cycle
before the parts are added, so no operand select lies in front of a carry
chain.

The engine issues at most one job per cycle. Each port has a queue of two
decided exchanges, which takes the R_p and A0_p of the decision cycle with
them. Here the cycle of a decision is the cycle in which it leaves the
front end on ``m_decision_valid``. Only replies from a front end's reply queue of two become exchanges,
and a reply takes at least 45 cycles to arrive, so the queue never
overflows. The engine issues a waiting exchange whenever there is one,
taking the ports in turn from the one after the port it
served last, and it issues two exchanges of one port at least 4 cycles
apart, so that the link rules of the first have been applied before the
second reaches them. A calibration sample is issued only in a cycle in which
no exchange can be issued, also in turn, and only when no earlier sample of
the same port is still in the engine or in its update.

An exchange is issued at the earliest in the cycle after its decision. The
link rules see an exchange issued in cycle c in cycle c + 20, and the last
result holds it from cycle c + 21. With every port deciding in the same
cycle d, the last result of the last port served holds its exchange from
cycle d + 21 + N_FIB. A sample issued in cycle c reaches its port's
calibration in cycle c + 6, and its update takes at most 8 more cycles.

The rounding and saturation of the arithmetic are those of "Numbers". Each
sum is formed from operands that are already saturated: RTT = sat(fwd + rev),
DIFF = sat(fwd - rev), A = sat(A0_p + PROD). The halves of theta and d_ms
are taken from the exact values of DIFF - A and RTT + A, which are not
saturated, and neither is X(e) = DIFF - PROD. PROD is formed from the
saturated RTT.

Ports
-----

``skd_twt`` connects to the other units as follows. Vectors carry port p
at slice p.

======================= === ============ =================================================
signal                  dir width        meaning
======================= === ============ =================================================
mark_valid              in  N_FIB        port p's link mark was issued in this cycle
mark_tag                in  16 x N_FIB   its tag
mark_generation         in  8 x N_FIB    our generation at the mark
mark_slewing            in  N_FIB        our time was slewing at the mark
mark_time               in  94 x N_FIB   realized time M of the mark
link_enable             out N_FIB        port p issues marks (``skd_tod``, at the tick)
link_phase              out 30 x N_FIB   PHASE_p in ns, in force from the next tick
tod_time                in  94           time of day
tod_generation          in  8            our generation now
tod_slewing             in  1            our time is slewing now
epoch_tick              in  1            epoch tick
s_fib_valid             in  1            a fiber-channel record at the routing output
s_fib_port              in  2            its port
s_fib_time              in  94           its corrected time t4
s_fib_generation        in  2            its step generation
delivery_bound          in  34           {step generation, key}: every record below it
                                         has been delivered
step_generation         in  2            step generation of ``tod_time``
s_reading_valid         in  1            our reading of one epoch
s_reading_tag           in  16           its epoch tag
s_reading_value         in  64           g_m, signed fine units
s_reading_generation    in  8            its generation
s_reading_usable        in  1            GNSS tracking and no generation change
gnss_mode               in  2            our GNSS reference: 0 tracking, 1 acquisition,
                                         2 holdover
fiber_event             out 1            one of the unit's interrupt status bits was set
======================= === ============ =================================================

The unit's parameter is N_FIB. Its byte streams have the names and widths of
the top-level ports (``m_fib_tx_*``, ``s_fib_rx_*``), and its register window
has the ports ``s_reg_*`` of every unit. The host window is 0x2C00, and the
unit's interrupts reach the host through ``csr`` interrupt bit 16 (fiber),
which ``fiber_event`` sets.

Structure
---------

The unit holds one ``skd_twt_port`` per port, the protocol front end, and
one shared back end (engine, calibration, link and registers) in
``skd_twt``. The front end has the ports below, one port's slice of each
vector. The back end always accepts a decision, and a port makes at most
one decision per cycle.

=============================== === ===== ===============================================
signal                          dir width meaning
=============================== === ===== ===============================================
clk, rst                        in  1     clock and reset
enable                          in  1     port enabled
win_before, win_after           in  16    pairing window in ns
tx_delay                        in  32    TX_DELAY in force, signed fine units
mark_valid                      in  1     a link mark was issued
mark_tag                        in  16    its tag
mark_generation                 in  8     our generation at the mark
mark_slewing                    in  1     our time was slewing at the mark
mark_time                       in  94    realized time M of the mark
tod_time                        in  94    time of day
tod_generation                  in  8     our generation now
tod_slewing                     in  1     our time is slewing now
epoch_tick                      in  1     epoch tick
step_generation                 in  2     step generation of ``tod_time``
delivery_bound                  in  34    delivery bound of ``skd_tsc``
s_mark_valid                    in  1     a receive mark of this port
s_mark_time                     in  94    its corrected time t4
s_mark_generation               in  2     its step generation
m_tx_valid, m_tx_data,          out       transmit byte stream
m_tx_last
m_tx_ready                      in  1     transmit ready
s_rx_valid, s_rx_data,          in        receive byte stream
s_rx_first, s_rx_last,
s_rx_error
status                          in  8     byte 1 of the master frame
result_tag                      in  16    last result, sampled at each mark
result_flags                    in  8
result_theta                    in  64
result_d_ms                     in  64
m_decision_valid                out 1     a reply reached its decision (checks 1, 2)
m_decision_exchange             out 1     it also passed checks 3 to 6
m_decision_tag                  out 16    its tag
m_decision_t1 to m_decision_t4  out 94    the four times
m_decision_generation           out 8     our generation at the mark
m_decision_station_generation   out 8     station generation for t2 and t3
m_decision_station_status       out 8     station status byte
m_decision_reading_tag          out 16    station reading: epoch tag
m_decision_reading_flags        out 8     flags
m_decision_reading_generation   out 8     generation
m_decision_reading_value        out 64    g_s
event_tx_frame to event_stepped out 1     one pulse per counted event (TX_FRAMES,
                                          TX_SKIP, RX_FRAMES, RX_CRC, RX_LENGTH,
                                          RX_TYPE, RX_PHY, RX_RESTART, QUEUE_FULL,
                                          STALE, DUPLICATE, NO_MARK, MULTI_MARK,
                                          STEPPED), named event_tx_frame,
                                          event_tx_skip, event_rx_frame, event_rx_crc,
                                          event_rx_length, event_rx_type, event_rx_phy,
                                          event_rx_restart, event_queue_full,
                                          event_stale, event_duplicate, event_no_mark,
                                          event_multi_mark, event_stepped
event_mark_unpaired             out 3     receive marks dropped unpaired in this cycle
last_mark_tag                   out 16    tag of the last mark
=============================== === ===== ===============================================

Storage
-------

Every table of the unit is held in flip-flops. We looked at each table for a
RAM behind the project's 1R1W wrapper, which builds a table from macros only
above 4,096 bits:

============================= ======== ============ ========== =================================
table                         per      entries      bits       access
============================= ======== ============ ========== =================================
outstanding table             port     16 x 117     1,872      read by a check, written by a
                                                               mark and two flag writes in the
                                                               same cycle
reply queue                   port     2 x 735      1,470      two slots, both read every cycle
receive-mark queue            port     4 x 96       384        all four compared every cycle
calibration slots             port     16 x 242     3,872      read, merged and written by each
                                                               part
calibration part queue        port     8 x 99       792        up to three writes in a cycle
sample requests               port     4 x 224      896        FIFO to the engine
exchange queue of the engine  port     2 x 505      1,010      FIFO of two decided exchanges
============================= ======== ============ ========== =================================

No table qualifies, for these reasons:

- The ports write and read their tables in the same cycles: marks of equal
  phase arrive together, and every reply is checked in the cycle after its
  last byte. One table for all ports, 4 x 16 entries, would need four writes
  and four reads in a cycle, so each port keeps its own.
- Each table of a port is smaller than 4,096 bits, so the wrapper would build
  it from flip-flops in any case. The largest is the calibration slot table
  (16 x 242 bits).
- The calibration slots are read, merged with the new part and written back,
  and two parts of one tag can follow each other in consecutive cycles. With
  the read latency of the wrapper the second part would read the slot before
  the first part's write, so a RAM would need a bypass or a stall.
- The reply checks read the outstanding table in the cycle after the last
  byte. A RAM read would move them one cycle later than the cycle counts of
  the front end above.

The tag field of the outstanding table and of the calibration slots holds
bits 15:4 only, because the entry's index is bits 3:0 of its tag.
