skd_srv servo
=============

The servo steers the output time of day (ToD) so that the ensemble time plus
the steering follows GNSS. We split it in two. The hardware in ``skd_srv``
holds the configuration, the program state, the actuation words towards
``skd_tod`` and the SPI master of the EFC DAC. The loop itself is part of the
epoch program (``ucode/srv.s``), which runs on ``skd_alu`` once per epoch.

Loop
----

The loop is type II. Its error is the measured output error e_T (ToD minus
GNSS, from ``skd_pm``). This is the ensemble's offset from GNSS plus the
steering already applied, and we take it as measured rather than rebuilding
it from the steering history, so no phase sum drifts in fixed point. The
proportional-integral filter is set by the time constant tau = 2^m epochs
(m = 4 to 12, so tau = 16 to 4,096). The integral part is carried by the EFC
DAC in whole LSBs. The rate register ``loop_rate`` carries the rest: the
proportional term, the part of the integral below one LSB and the frequency of
A against the ensemble.

Quantities and units:

========= =============================================== =====================
symbol    meaning                                         unit
========= =============================================== =====================
e_T       output time error of this epoch                 2^-16 ns (fine)
e         acquisition residual, ToD minus GNSS, within    2^-16 ns
          half the interval in force
I         interval of the next epoch in ns                ns
          (``interval_next_us`` x 1,000)
F         integrator (frequency)                          2^-64 (fraction)
g         EFC gain per DAC LSB (``EFC_GAIN``)             2^-64 per LSB
f_A       A's frequency against the ensemble (r42)        2^-64
D         DAC code written this epoch, D_prev the last    LSB
a         aging slope of F                                2^-96 per us
========= =============================================== =====================

Fractions are shown below as real numbers (a value V in 2^-64 units is
V / 2^64). Each epoch the program first sets the proposed integrator F' and
the proportional term P by mode:

- Tracking, e_T valid and no slew seen: u = e_T clamped to
  [-2^31, 2^31 - 1] fine units, v = u / (2^16 I), P = v / 2^(m-1) and
  F' = F + v / 2^(2m).
- Holdover: P = 0 and F' = F + a x I_us, with I_us = I / 1,000 (see Aging
  fit and holdover).
- Otherwise (acquisition, a slew seen, no valid e_T): P = 0 and F' = F. This
  includes tracking with no valid e_T, such as a missing pulse before the
  reference enters holdover.

An epoch has seen a slew when ``tod_slewing`` was high in any cycle from
the tick of the previous epoch up to the program's read of STATUS, both
ticks included. The window is this wide for two reasons. The pulse that e_T
measures lies near the tick on either side of it, and ``tod_slewing`` falls
16 cycles before the slew's last whole step (see Slews in the ToD notes). A
slew that ends between the tick and the program run therefore still holds
the loop for that epoch, and for the next one as well.

Then, in every mode:

#. n = floor(-F' / g) and D = clamp(D_base + n, DAC_MIN, DAC_MAX). The
   program writes D_base + n, which the unit clamps, so ``dac_limit`` pulses
   and DAC_LIMIT_COUNT counts in every epoch whose code is clamped.
#. If D was clamped, the integrator is held (F' = F). Otherwise F = F'.
#. y = -P - F is the steering frequency, and the frequency of A against the
   ensemble over the interval in which the new rate applies is
   f = f_A + g (D - D_prev).
#. ``loop_rate`` = clamp(round((y - f) 2^48), -2^31, 2^31 - 1), in 2^-48.
   Halves round up.

A run updates the integrator from e_T when it takes the tracking case above
and its code is not clamped. Every run with ENABLE set reports this in
LOOP_STATE, which ``skd_srv`` shows in STATUS. Bit 4 (integrator held) is
clear after a run that updated the integrator from e_T and set after any
other run (acquisition, holdover, no valid e_T, a slew seen or a clamped
code). Bit 3 is set after a run in holdover.

The DAC code and the rate are written in the same run. ``skd_tod`` applies
the rate at the next tick, and ``skd_srv`` sends the code at the next tick,
so both take effect together and apply over the next epoch. This is why I is
the interval of the next epoch and not the one in force (see Change of the
interval).

In the fixed-point program, v is formed as u times the reciprocal of I and
the DAC quotient as -F' times the reciprocal of g (both from the ``recip``
routine, relative error below 2^-30), and the divisions by powers of two
round toward minus infinity. The program's F may therefore differ from the
float64 value of the equations above by up to 5 fs of time per interval,
that is 5e-6 / I as a fraction. Where -F'/g lies that close to an integer,
within 5e-6 / (I g), either DAC code conforms, and ``loop_rate`` must then
follow the code taken. Otherwise the DAC code is the float64 one. In both
cases ``loop_rate`` lies within 2 LSB (2^-47) of the float64 value for the
code sent.

While the ensemble is A alone (the program's fallback), f_A = g (D_prev -
D_base), so f = g (D - D_base) and the rate carries only P and the part of F
below one LSB.

Aging fit and holdover
----------------------

We keep the aging slope per microsecond of elapsed time, so that it holds
its value when the interval changes. During tracking, every epoch that
updates the integrator adds f = floor(F / 2^8) to a block of N = 2^h epochs
(h = ``FIT_LOG2``, 4 to 10). With A0 the sum of f over the block and T the
sum of its running sums, a completed block gives

  a = 2^40 x 6 ((N + 1) A0 - 2 T) / ((N^3 - N) x ``interval_us``)

in 2^-96 per us, saturated to 64 bits. As real numbers this is the
least-squares slope of F per epoch over the block divided by the interval in
microseconds. A block always lies within one interval (see Change of the
interval below), so ``interval_us`` is the interval of all of its epochs.

The block restarts, with A0, T and its epoch count cleared:

- after an epoch that does not update the integrator (no valid e_T,
  slewing, acquisition, holdover or a clamped DAC),
- at the start of an epoch whose tick changed the interval in force (STATUS
  bit 1), before that epoch adds its own f, and
- in an epoch whose h differs from the h of the block in progress, before
  that epoch adds its own f. The h of an epoch is the ``FIT_LOG2`` in force
  (LOOP bits 11:8 as the program reads them), and an empty block takes the
  h of the first epoch that adds to it. The comparison is made in the next
  epoch that adds, whatever epochs lay between. While ENABLE is clear the
  block is held, so a change made then restarts it at the first epoch that
  adds after ENABLE is set again.

A fit therefore always spans N consecutive tracking epochs of one interval
and one h. Until the first block completes after reset, a = 0. A restart
leaves a as it is.

In holdover the integrator advances by a times the interval of the next
epoch:

  F' = F + a x I_us

which in the program's units is F' = F + floor(a x I_us / 2^32), exact to
the LSB of F.

The program forms a with the reciprocal of (N^3 - N) x ``interval_us`` from
the ``recip`` routine and rounds toward minus infinity, so its a lies within
a relative 2^-29 and 2 LSB of the value above. A float64 model may fit the
slope to F itself instead of to floor(F / 2^8), because that floor moves the
slope by less than 2^-56 per epoch.

Change of the interval
----------------------

The interval in force changes at a tick on a whole second, and the epoch
grid announces the change one tick ahead (see the epoch grid in the ToD
notes). We call the epoch whose tick made the change the changeover epoch,
and the epoch before it the announcing epoch. The program reads two
intervals in every run: INTERVAL, the interval in force since its tick, and
INTERVAL_NEXT, the interval I_next that the next tick puts in force.

The rate and DAC code written in a run take effect at the next tick and
apply over one interval of I_next. Every servo term of an epoch is
therefore formed with I = I_next:

- Tracking: v = u / (2^16 I_next), and P and the integrator step follow
  from v. Over the next epoch the proportional term moves the time by
  P x I_next = e_T / 2^(m-1), whatever the interval.
- Holdover: F' = F + a x I_next (in us).
- The feed-forward f = f_A + g (D - D_prev) takes f_A as the ensemble
  section hands it over in that run. It does not depend on the interval.

Outside the announcing epoch I_next equals INTERVAL. In the announcing
epoch I_next is the new interval I_new while INTERVAL is still the old one
I_old, and e_T was measured over an epoch of I_old. In the changeover epoch
both are I_new (unless a further change is announced at its tick), STATUS
bit 1 is set, and the program first restarts the fit block and then runs
the epoch as any other.

The aging fit is the only part that uses the interval in force. A block
lies within one interval in force, and a completed block divides its slope
by INTERVAL. No other term needs the old interval, because e_T (or e) is a
time and F, f_A, g, the rate and a are fractions or rates per unit of time.
The servo keeps F, D_prev, a, the acquisition skip count
and its mode across the change, and it makes no step or slew on account of
it. The loop time constant stays tau = 2^m epochs, so in seconds it follows
the interval.

The float64 model must do the same: it forms the servo terms of each epoch
(v, P, the integrator step and the holdover step) with the interval that
is in force after that epoch's next tick, and the fit slope with the
interval in force at the epoch's own tick.

Acquisition
-----------

In acquisition the integrator holds and the program corrects the time
offset, once per request:

- A request is considered only when the residual e is valid, no slew was
  seen (as defined under Loop), no request was made in the last two epochs and abs(e) is above
  ``ACQ_THRESHOLD``. The two skipped epochs are needed because the pulse of
  the first epoch after a request was measured before the correction took
  effect. They are counted in epochs of any mode, so a request in the last
  epoch of acquisition also blocks a return to acquisition in the next two
  epochs. Epochs with ``CTRL.ENABLE`` clear are not counted.
- e < 0 (ToD lags): ``loop_step_valid`` pulses with ``loop_step_amount`` =
  -e. The amount is below one second, so its nanosecond field is -e / 2^16
  and its fraction field is the low 16 bits of -e.
- e > 0 (ToD leads): the slew R = min(e, 2^27) x 12 x 2^32 in units of
  2^-48/12 ns is split over the slew bound b (``SLEW_BOUND``) into n =
  floor(R / b) and rem = R - n b, and ``loop_slew_valid`` pulses with
  ``loop_slew_negative`` = 1, ``loop_slew_count`` = n and ``loop_slew_rem`` =
  rem. If R / 2^32 >= b, the count does not fit and the request is n = 2^32 - 1
  with rem = 0. A lead above 2^27 fine units (2.048 us) takes several requests.

A ToD is never stepped backward, and a lead is never stepped by I - e.

Hardware
--------

Configuration registers are written into shadow copies and take effect at
the next ``epoch_tick``, so the program always sees one consistent set. The
``interval_us`` input is sampled at the same tick. Host reads return the
shadow copies. Status and counters act at once.

The ``interval_next_us`` input is sampled at the tick as well and read as
INTERVAL_NEXT.

At each tick the unit also compares ``interval_us`` with the value sampled
at the previous tick and holds the result in STATUS bit 1 until the next
tick. The sampled value is 0 after reset, so the first tick sets the bit,
which restarts a block that is empty anyway. A host write of the interval
already in force pulses ``interval_changed`` without changing
``interval_us``. It sets no bit, and the fit block runs on, because the
spacing of its epochs has not changed.

Actuation words (load/store, see below):

- A write of RATE sets ``loop_rate`` in the cycle after the write, and
  ``skd_tod`` applies it at its next tick. ``loop_rate_enable`` is the
  ``CTRL.ENABLE`` bit in force.
- A write of DAC takes a signed 64-bit code, clamps it to [DAC_MIN, DAC_MAX]
  and stores it as the request. A code outside the range pulses ``dac_limit``
  for one cycle in the cycle after the write and counts in
  ``DAC_LIMIT_COUNT``. At each ``epoch_tick`` with a request pending and the
  SPI master idle, a frame with the request starts in that cycle. At most one
  frame is sent per epoch, and the last request of an epoch wins. After
  reset a request of D_base (``DAC_BASE`` reset value 0x80000) is pending, so
  the first tick sends it.
- A write of STEP pulses ``loop_step_valid`` in the cycle after the write,
  with the amount formed as above from bits 45:0 of the word.
- A write of SLEW_COUNT sets ``loop_slew_count``. A write of SLEW_GO sets
  ``loop_slew_rem`` from bits 47:0 and ``loop_slew_negative`` from bit 63 and
  pulses ``loop_slew_valid`` in the cycle after the write.

EFC DAC frame
~~~~~~~~~~~~~

``dac_cs_n`` falls, then 24 bits follow MSB first: the command 0001 and the
20-bit code. ``dac_mosi`` changes while ``dac_sclk`` is low and is sampled by
the DAC on the rising edge. Each half period of ``dac_sclk`` lasts ``SPI_DIV``
cycles (0 counts as 1), and ``dac_cs_n`` rises one half period after the last
falling edge. ``dac_cs_n`` falls in the cycle after the tick and stays low
for 49 half periods. A frame uses the ``SPI_DIV`` in force before the tick
that starts it. All three pins come from flops and are held idle
while ``rst`` is high. Between frames ``dac_cs_n`` is high and ``dac_sclk``
and ``dac_mosi`` are low.

A frame takes 49 x ``SPI_DIV`` cycles and must end before the next tick, so
the host must keep 49 x ``SPI_DIV`` below the interval in cycles
(``SPI_DIV`` at most 97 at the 10 us interval of 4,800 cycles). A tick that
finds the SPI master busy starts no frame. The old code then stays in force
over that epoch while D_prev (0x141) already holds the new request, and f =
f_A + g (D - D_prev) is off by g times the difference of the two codes.

Load/store words
~~~~~~~~~~~~~~~~

======== ============ ===== ====================================================
word     name         acc.  content
======== ============ ===== ====================================================
0x100    LOOP         R     3:0 m, 11:8 h, 16 enable, 20 state ready
0x101    EFC_GAIN     R     g
0x102    DAC_MIN      R     lowest code
0x103    DAC_MAX      R     highest code
0x104    DAC_BASE     R     D_base
0x105    SLEW_BOUND   R     b, 2^-48/12 ns per cycle
0x106    ACQ_THRESH   R     acquisition threshold, fine units
0x107    INTERVAL     R     ``interval_us`` in force
0x108    STATUS       R     0 slew seen since the previous tick, 1 the
                            interval in force changed at this epoch's tick
0x109    DAC_CODE     R     the latest clamped request
0x10A    RATE_READ    R     ``loop_rate``, sign-extended
0x10B    INTERVAL\_   R     ``interval_next_us``, the interval that the next
         NEXT               tick puts in force
0x110    RATE         W     bits 31:0 to ``loop_rate``
0x111    DAC          W     requested code, signed
0x112    STEP         W     step amount, fine units
0x113    SLEW_COUNT   W     n
0x114    SLEW_GO      W     rem and direction, starts the slew
0x115    READY        W     any value sets LOOP bit 20
0x116    LOOP_STATE   W     0 holdover, 1 integrator held (shown in STATUS)
0x140    state        R/W   64 words of program state (0x140 to 0x17F)
======== ============ ===== ====================================================

Reads of other words and of the write-only words return zero. The state
words are RAM and hold no defined value after reset. LOOP bit 20 is cleared
by reset, and the program then clears its state before it reads any input.
Every state word is set to zero except D_prev (0x141), which is set to
D_base, the code of the first frame after reset.

Program state words used by the program:

======== ===================================================
word     content
======== ===================================================
0x140    epoch count (r39)
0x141    D_prev
0x142    F
0x143    fit sum A0
0x144    fit running sum T
0x145    epochs in the current block
0x146    slope a, 2^-96 per us
0x147    epochs left to skip after a request
0x148    cached reciprocals, each with the value it was
to 0x155 taken of (I_next, g, (N^3 - N) x ``interval_us``, b)
0x150    fallback ensemble Q
0x151    fallback ensemble phase of the interval opened at the
         last run's tick, f_A times that interval
0x156    h of the fit block in progress
======== ===================================================

Epoch inputs
------------

The main program reads these words of ``skd_pm`` and ``skd_gref``, as their
register tables define them.

======== ======================================================
word     content
======== ======================================================
0x040    gref status: 1:0 mode (0 tracking, 1 acquisition,
         2 holdover), 2 the epoch's pulse is valid
0x041    gref offset of the accepted pulse, fine units
0x042    gref residual e, fine units
0x043    predicted offset for the next gate, written by the
         program as this epoch's offset when the pulse is valid
0x080    pm validity: 0 x_AG, 1 x_AB, 2 x_BG, 3 e_T
0x081    x_AG, 0x082 x_AB, 0x083 x_BG, 0x084 e_T, fine units
======== ======================================================

Reset
-----

``rst`` returns every register to its reset value (doc/regs/srv.rst), drops
any frame in progress with ``dac_cs_n`` high, and clears LOOP bit 20. During
reset and in the first cycle after it no pulse leaves, no register request
is acknowledged and no load/store access is taken.

Servo disabled and slew bound
-----------------------------

With ``CTRL.ENABLE`` clear the servo section of the program makes no DAC,
rate, step or slew request and leaves its state as it is, except that a
change of the interval still restarts the fit block. The rest of the
program still runs every epoch: the inputs, the gate centre ``PREDICTED``
of the GNSS reference (written in every epoch with a valid offset), the Allan
estimator and the ensemble.

The program splits a slew with the bound in ``SLEW_BOUND_LOW`` and
``SLEW_BOUND_HIGH`` of this window, and the time-of-day unit applies it with
the bound in its own window. The host must write the same value to both. A
loop slew whose remainder is not below the time-of-day bound is refused by
that unit.

Measured results
----------------

``make unit-srv`` runs the servo with the single-member ensemble against the
float64 model of these notes, on a plant with A at I = 1 s and a 5% error in
the EFC gain. Its aging is 4e-14 per second. The last run gave:

=================================== ================= ================
case                                design            model
=================================== ================= ================
40 ns offset, tau = 16, 120 epochs  -0.11 ns          -0.11 ns
40 ns offset, tau = 4,096, 60       38.86 ns          38.86 ns
epochs
steady-state rms time error, tau =  0.564 ns          0.564 ns
16, 2 ns GNSS noise, 400 epochs
time error after 500 epochs of      16.73 ns          16.73 ns
holdover, 4e-14 aging per epoch
time error after 500 epochs of      -2.59 ns          -2.59 ns
holdover at 500 ms, same aging,
after an announced change from
1 s in mid-block
worst program run (single member)   708 cycles        bound 3,000
=================================== ================= ================

The same suite runs the servo across four changes of the interval (1 s,
500 ms, 1 s, 200 ms and 10 us, tracking and then holdover on a fitted
slope) and compares the rate and the DAC code of every epoch with the model
formed with the interval of the next epoch. In each announcing epoch the
case also checks that the model formed with the interval in force would
have given a different steering.

It also reads STATUS after every run at the reset interval of 10 us and
compares bit 4 with the model's decision, in tracking at m = 4 to 12 and in
every kind of run that holds the integrator.

A further case changes ``FIT_LOG2`` in mid-block, to below the block's
epoch count, above it and with ENABLE clear, and compares the epoch count
of the block and the slope a in the program state with the model after
every epoch.
