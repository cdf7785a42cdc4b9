Design review
=============

The plan was reviewed before any design work by reviewers who had no part in
it and who worked concrete cases through it. A second review of the plan
added the cases S1 to S6, and the move of the reorder payload into a RAM was
reviewed the same way (P1 to P3), as were the reorder insert decided a cycle
ahead, the change of the reference interval and the whole-block layout (T1
to T5), and the fiber time-transfer ports of release 1.1 (F1 to F5). Each row gives the failing case, its
severity, the fix that the design carries, and the test or run that covers
it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - Two channels fire in one coarse period with fine times 0.1 ns and
       2.0 ns. A merge that emits them by (C, channel) makes the stream step
       back 1.9 ns, and unequal latencies spread the disorder over
       neighbouring periods.
     - high
     - A systolic insertion buffer after latency correction sorts on
       corrected time and releases on a watermark. Channel latencies may
       spread over at most 16 coarse periods.
     - ``unit-tsc`` same_and_adjacent_periods; ``top-stamp``
       test_same_and_adjacent_periods_unequal_latency; proofs
       ``formal/tsc/reorder.sby`` and ``formal/tsc/reorder_generation.sby``
   * - R2
     - After reset the host steps the time by about 1.8e9 s to reach UTC and
       the grid is left behind, so a tick fires every cycle. An interval
       change from 10 us to 1 s moves the grid 40 us off the receiver's
       whole seconds.
     - high
     - The grid is anchored to whole seconds. Whole seconds (and whole
       intervals) of a step move the time, the grid and the pulse targets
       together. Intervals divide one second and change at a whole-second
       tick. The correction tag comes from the grid time.
     - ``top-time`` test_utc_step_after_reset, test_interval_change_short;
       ``unit-tod`` steps, interval_change
   * - R3
     - A live event just before the loopback return is taken as the sample,
       and the return goes to the user as an event. A live event in the
       window but outside the gate makes the return a second record.
     - high
     - The decision waits in the reorder buffer until the gate has closed.
       One record in the gate is the sample, two or more go to the stream
       with COLLIDE, records outside the gate are plain live records.
     - ``unit-tsc`` loopback_decisions; ``unit-lbk`` collisions; ``top-lbk``
       test_collision_live_event_before_inside_after_gate
   * - R4
     - A calibration aborted at 30,000 hits leaves the bins full, so the next
       2^16-hit run builds a table that spans 1.46 periods. A host swap
       during a build is undone by the builder's toggle.
     - high
     - Bins are cleared at start, the total is checked against 2^K, t_c is
       clamped to P_f and a failed check keeps the old table. Load and swap
       are refused while calibrating or building. The builder sets the bank
       bit instead of toggling it.
     - ``unit-dnl`` abort_then_full_run, reset_mid_calibration_then_accuracy,
       host_load_and_swap, check_failure_and_build_order; proofs
       ``formal/dnl``
   * - R5
     - After a long outage the offset exceeds the tracking window and gate,
       so holdover never ends. Stepping by the offset modulo the interval
       puts a ToD that leads by 300 ns a whole interval ahead.
     - high
     - The residual is signed in (-I/2, I/2]. A lag is stepped forward and a
       lead is slewed back. Window and gate widen per holdover epoch, and
       holdover ends after G consistent pulses through acquisition.
     - ``unit-gref`` tracking_cases, acquisition_phases; ``unit-srv``
       test_acquisition; ``top-ref`` test_holdover_and_return; ``top-loop``
       test_lock_after_lag, test_lock_after_lead
   * - R6
     - With a cap of 0.7 x 2^30 and two members, B steps and is dropped. A's
       excess can only go to B, so B keeps 30% or the weights sum to
       0.7 x 2^30. With sigma_A >= sigma_B the step is pinned on A.
     - high
     - The cap is max(cap, ceil(2^30 / active)) over active members, dropped
       members weigh 0 and the remainder goes to the largest weight below
       its cap. While GNSS is valid the A-GNSS and B-GNSS innovations decide
       which member stepped.
     - ``unit-ens`` step_in_b_with_cap, step_in_b_at_reset_floor,
       noise_at_reset_floor; ``top-stat_ensemble`` test_cap_b_step;
       ``top-loop`` test_b_step_with_cap
   * - R7
     - B's channel armed only from the tick to its first edge drops
       loopback returns or takes them as B's edge. While B's channel
       calibrates every record is CAL and no B edge reaches the phase unit.
     - high
     - B's channel is armed continuously, and routing picks the first
       non-loopback B record at or after each tick, also while B
       calibrates. B's loopback slot lies midway between B edges.
     - ``unit-tsc`` b_epoch_record; ``top-cal``
       test_b_calibration_keeps_epoch_edge_then_abort; ``top-lbk``
       test_loopback_b_channel_tracking
   * - R8
     - At a 10 us interval the whole-interval acquisition window closes after
       the program must start, so some pulse phases are never seen.
     - high
     - The program starts at a fixed offset S after the tick, and a
       configuration with S + 3,200 above the interval in cycles is refused.
       The acquisition window ends before S (see S4).
     - ``unit-gref`` acquisition_phases, config_check; ``top-ref``
       test_acquisition_residual_over_phases
   * - R9
     - With 2 ns receiver jitter at 10 us a 64-bit sum of squares saturates
       in about 15 minutes, and separately scaled hat terms lose 0.5%.
     - high
     - 128-bit sums added in pieces, pairs counted only when all three
       series are valid, one reciprocal per level, results as mantissa and
       exponent.
     - ``unit-avar`` white_pm_at_10us, aging_at_1s,
       theory_white_and_random_walk_fm; ``top-stat_allan``
   * - R10
     - The slew loop needs min(R, b) and R - b every cycle (about 2.6 ns at
       the slow corner), and a bound up to INC/2 puts 0.7 ns of error into
       fine times and pulse codes during a slew.
     - high
     - The program splits R into n x b plus a remainder, hardware counts n
       down and picks INC from three registered values, and b is capped at
       2^-12 of P.
     - ``unit-tod`` slews; proofs ``formal/tod``; ``make synth``
   * - R11
     - Coarse dither does not change the code, a sequential fine sweep turns
       table error into a slow disturbance, and a floored drift estimate
       biases the latency, for about 4.3 ps rms against 4 ps.
     - medium
     - Bit-reversed fine codes, no coarse dither, drift with kb fraction
       bits and rounding, live records advanced by half an epoch of drift,
       gains ka = 2 to 3 with kb = 2 ka + 1.
     - ``unit-lbk`` tracking_target_ka2, tracking_target_ka3; ``top-lbk``
       test_loopback_residual_500_epochs
   * - R12
     - P x 2^48 is not an integer, so one rate step changes the increment by
       2 or 3 LSB instead of exactly 2^-48.
     - low
     - A mod-12 digit below 2^-48 ns makes P exactly 25 x 2^48 units and a
       rate step exactly 25 units.
     - ``unit-tod`` rate_accumulation
   * - R13
     - A pulse target in the last 4 ps of a period rounds to code 256 and
       saturates, for up to 8 ps of error.
     - low
     - The cycle is chosen with T(C) <= target + P/512 < T(C+1), so the code
       is 0 to 255 at nominal rate (see S5 for slews).
     - ``unit-tod`` pulse_positions

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - A-B taken as C mod 48 jumps 33.3 ns at every wrap of the 32-bit
       count, because 2^32 mod 48 = 16, and the jump is under the 50 ns
       unwrap limit.
     - high
     - The residue comes from a modulo-48 counter kept beside C.
     - ``unit-pm`` exact_phase_across_wrap (the top cannot reach the wrap in
       simulation)
   * - S2
     - With I = 10 us and T = 0 when UTC is 0.3 s past a second, acquisition
       sees a residual of zero and locks 30,000 intervals off UTC, and no
       step of whole seconds plus a remainder below I can fix it.
     - high
     - A step carries whole seconds, whole intervals and a remainder. Whole
       seconds and intervals move the time, the grid and the pulse targets
       together.
     - ``unit-tod`` steps; ``top-time``
       test_step_whole_intervals_utc_past_second
   * - S3
     - With a 16-period latency on one channel and 15 channels each taking
       hits at counts 0 and 8, the merge delivers 30 records while the
       watermark stands still, and a buffer as deep as the hold span loses
       nine of them.
     - high
     - The reorder buffer is as deep as the hold span plus the largest merge
       backlog (4 x N_CH records), with an assertion that it never
       overflows.
     - ``unit-tsc`` backlog, with the overflow assertion of the bound checker
   * - S4
     - A GNSS pulse that arrives just before the program start S reaches the
       reference unit after the program has started, and counts as early
       in the next window, so the block never acquires from about 1.25% of
       starting phases.
     - high
     - The acquisition window is [tick + S - D - I, tick + S - D), where D
       covers the pipeline latency and the correction's delay.
     - ``unit-gref`` acquisition_phases
   * - S5
     - During a forward slew at the bound T advances by P(1 + 2^-12) in a
       cycle, so the rounded output code can reach 256 and wrap to 0, and
       the pulse leaves a period early.
     - medium
     - The rounded code is clamped to 255, an error of at most 0.57 code
       steps.
     - ``unit-tod`` pulse_clamp_in_slew
   * - S6
     - A pair is counted when the current epoch is valid, but its second
       difference also uses two older samples. A missing GNSS pulse at
       epoch 100 puts a 10 to 20 ns second difference into the sums at
       epoch 101.
     - high
     - Each sample carries a validity bit, the ring is written at every due
       epoch, and a pair counts only when all three series are valid at all
       three sample times.
     - ``unit-avar`` invalid_sample_blocks_three_pairs,
       invalid_epoch_excluded

Reorder payload in RAM
----------------------

The cells of the reorder buffer keep only the sort key, the gate flags and a
slot number, and the records wait in a RAM. A review of this change by
reading found the cases below.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - P1
     - A record arrives at a full buffer in a natural or forced pop cycle and
       needs the slot that is released in that cycle. Passing it straight
       over reads and writes one address on one edge, which gives X from the
       wrapper and the macro model. Without it the arrival takes a live
       slot, so one record leaves twice and another is lost.
     - high
     - The payload RAM and the free list hold DEPTH + 3 slots. A released
       slot is read in the cycle after its pop and is free one cycle later,
       so cells, input stage and read stage never hold every slot.
     - ``unit-tsc`` full_arrival_at_pop; slot checker; proof
       ``formal/tsc/slots.sby``
   * - P2
     - The first record is placed three cycles after reset, long before a
       list of every slot could be loaded. A reset that clears only the
       list's pointers over its old contents hands out slots twice.
     - high
     - A counter hands out fresh slots from reset until each has been used
       once, and the FIFO holds only freed slots. Reset clears counter, FIFO
       and cells together.
     - ``unit-tsc`` first_arrival_after_reset, reset_then_full,
       reset_in_traffic; proof ``formal/tsc/slots.sby`` (reset in any
       cycle)
   * - P3
     - The shared FIFO wraps its pointers and raises full at 2^ADDR_W, so a
       free list of 114 slots leaks a slot and reads X about 200 cycles into
       traffic at full load.
     - high
     - The shared FIFO steps its pointers back to 0 after DEPTH - 1, so it
       works at any depth from 2 up. The list holds one entry for every
       slot, and the group FIFO 4 x N_CH entries.
     - ``unit-fifo`` at depths 72 and 3; FIFO checker; slot checker;
       ``unit-tsc`` group_backlog; proof ``formal/tsc/slots.sby``

Reorder insert a cycle ahead
----------------------------

The insert position of a record is compared a cycle ahead and registered,
so the record waits one more cycle between the watermark compare of the
place stage and its insert. A review of this change by reading found the
case below.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T1
     - A late record R is clamped to W(a) and waits while a head H with a
       key in (W(a), W(a+1)] is judged due against W(a+1) and leaves before
       R is inserted. R then leaves after a later key, and the checker's
       arrival assertion fires whenever W moved during the wait, as at the
       end of a latency hold.
     - high
     - The buffer delays the watermark and the loopback gate by the cycle
       of its input stage, so it releases against the watermark that each
       record was placed against.
     - ``unit-tsc`` hold_end_late; reorder checker (arrival at or after
       the watermark)

Change of the reference interval
--------------------------------

The interval changes at run time, while the ensemble and the servo keep
terms per epoch. A review of the servo and the ensemble by reading found
the cases below.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T2
     - The run on the tick with ``interval_changed`` closes an epoch of the
       old interval while the interval word already gives the new one, so
       its predictions, variances, step test and frequency updates use the
       wrong length.
     - high
     - The program keeps the interval of its last run (E_old) and closes
       the epoch with it, then takes the new interval and applies the terms
       of the new epoch, the DAC feed-forward among them. x_AG's origin
       after the change keeps the GNSS frequencies and the GNSS decision
       out of that epoch.
     - ``unit-ens`` interval_change_10us_to_1ms; ``top-interval``
   * - T3
     - Frequencies held per epoch must be rescaled by E_new / E_old at a
       change, which multiplies their rounding (12 fs per epoch after 10 us
       to 1 s, tens of picoseconds over 2,000 epochs).
     - high
     - Frequencies are fractions in 2^-64 and are multiplied by the length
       of the epoch for each prediction, so no state is rescaled. The
       predictions round to nearest, and the innovations of A and B come
       from one product, so the rounding of the phases cannot move the
       common frequency of the members.
     - ``unit-ens`` interval_change_10us_to_1s (100 epochs after the change
       in CI, 2,000 with ``VARIANTS=long``); ``ens_program.py`` (2,000
       epochs on the instruction-level model)
   * - T4
     - A servo aging-fit block that spans a change fits one slope over
       epochs of two lengths and overwrites the slope in use. The slope is
       kept per epoch, so holdover after 1 s to 500 ms applies twice the
       aging and the time error grows quadratically.
     - medium
     - The slope is kept per microsecond of elapsed time and holdover
       multiplies it by the interval in force. The servo unit flags a tick
       that changed the interval, and the program restarts the fit block
       there.
     - ``unit-srv`` test_interval_change_holdover; ``top-stat_servo``
       (1 s to 100 ms, 500 epochs of holdover); ``top-loop`` with
       ``VARIANTS=long`` test_holdover_across_change

Whole-block layout
------------------

The block is also laid out whole, from the same settings and constraints
as the units. The same review found the case below.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T5
     - A flat layout has no unit to prove. Flat synthesis and layout remove
       unit ports, propagate constants across units and share flops, and
       the resizer buffers nets that belong to no unit, so the per-unit
       proofs do not apply to it.
     - medium
     - One equivalence job proves the whole routed netlist against the
       whole RTL, in the same target as the layout.
     - ``make pnr-top-small``, ``make pnr-top-large`` (neither proof has
       finished yet, see the known issues)

Fiber time-transfer ports
-------------------------

The fiber ports of release 1.1 were reviewed against the plan and the
landed notes of the units they touch, with exchanges, faults and budgets
worked through by hand. The merge, history age, histogram, loopback and
latency budgets at 22 channels were recomputed and found sound.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - F1
     - The first calibration sample loads A0 and each later one moves it by
       1/2^K, so the first sample keeps a weight of about 1/e after 2^K
       samples. At 1 ns rms per end and K = 12, A0 ends about 1 ns rms
       off, and no K meets the 150 ps target after 2^12 samples.
     - high
     - The sum phase adds exactly 2^K samples and loads their mean, and
       the 1/2^K updates follow.
     - ``unit-twt`` f1_sum_then_updates; ``unit-twt_cal``
       sum_phase_and_updates; ``unit-twt_stat``
       test_asymmetry_calibration
   * - F2
     - On a fiber of a few km at 10 us, the reply to exchange n carries the
       station's reading of epoch n+1, whose exchange is not done yet. A
       reading that is not kept loses every sample once the phase, the
       one-way delay and the turnaround reach one interval.
     - high
     - Our readings, the station's readings and the exchanges are kept by
       tag for 16 epochs, and a sample forms when the last of the three
       parts of an epoch arrives.
     - ``unit-twt`` f2_reading_ahead; ``top-fiber`` test_exchanges_4km
   * - F3
     - In acquisition our reading of epoch k is taken before a 1 us step at
       tick k, and mark k and t4 come after it. The exchange passes the
       t1-to-t4 check, and the sample is 2 us off. As a first sample it
       locks A0 wrong, and the gate then rejects every correct sample.
     - high
     - Each end counts a generation of steps and slews and carries it with
       every reading and exchange. A sample forms only at equal
       generations at both ends, with the link up and neither end in
       acquisition or holdover. Sixteen gate rejections in a row restart
       the calibration.
     - ``unit-twt`` f3_steps_and_restart; ``unit-twt_cal``
       gate_and_restart; ``top-fiber`` test_step_of_our_time
   * - F4
     - While the link is down, reply n one interval late falls in the
       window of mark n+1 and finds t1(n) unanswered. Its RTT is one
       interval long, theta is 5 us off at 10 us, and a first sample
       loads A0 10 us off.
     - medium
     - The link comes up only on two accepted exchanges in a row whose
       RTTs agree within RTT_GATE. Results while down are flagged invalid
       and form no sample, and a mark pairs with at most one frame.
     - ``unit-twt`` f4_late_reply; ``unit-twt_link``
       late_reply_while_down, late_reply_while_up
   * - F5
     - A record leaves the reorder buffer some cycles after the watermark
       passes it, up to about 95 cycles with a full backlog. A frame that
       starts 20 ns after its mark with WIN_AFTER = 0 finds no mark, and
       the exchange and then the mark are dropped with no fault injected.
     - medium
     - The capture unit exports a delivery bound, the lower of the
       watermark and the head's key in the same generation, delayed to the
       routing output. A reply is decided once the bound has passed
       T_sof + WIN_AFTER.
     - ``unit-tsc`` delivery_bound_backlog; ``unit-twt_port``
       decision_waits_for_bound; ``top-fiber``
       test_user_burst_before_station_mark

Two low points of the same review are designed in as well. The reorder
buffer grows to 128 cells and 131 payload slots in the large build (tsc
notes), and ports with equal phases and fibers decide in the same cycles,
so the engine takes exchanges ahead of calibration samples (``unit-twt``
same_cycle, ``unit-twt_engine`` every_port_at_once).
