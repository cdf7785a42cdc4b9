import cocotb

from board import OscillatorB
from board_bench import PulseMonitor
from epoch_bench import AG_VALID, AB_VALID, BG_VALID, IRQ_STATUS, EpochRun
from fiber_bench import LinkMarkMonitor
from gnss_bench import EPOCHS_PER_S, FINE_PER_S, INTERVAL_CYCLES, INTERVAL_FINE
from gref import ACQUISITION, TRACKING
from records import check_stream
from stamp_bench import StampBench
from timebase import TIME_WRAP, fine_difference
from top_bench import TOD, TWT, TopBench, host_step, tod_snapshot

UTC_FRACTION_PS = 0.3e12 + 1234.5
LEAD_PS = 40_000.0
MAX_STEP_SECONDS = (1 << 47) - 1     # largest value of the signed seconds field

# TOD REGISTERS
EVENTS = TOD + 0x008
STEP_DONE = 1 << 2
STEP_ERRORS = 0x3                    # config error, step refused
OUT_PERIOD = TOD + 0x100
OUT_ENABLE = TOD + 0x110

# FIBER PORT 0
LINK_CONTROL = TWT + 0x000
LINK_STATUS = TWT + 0x004
LINK_PHASE = TWT + 0x010
MARK_PHASE_NS = 1000

IRQ_OVERRUN = 1 << 8

# OSCILLATOR B
B_OFFSET = 2e-4
B_FIRST_EDGE_PS = 40_000.0
B_LEAD_CYCLES = 20                   # window before the tick for the edge of the wrap case


def count_before_wrap(cycle):
    # Coarse count to deposit so that the count wraps to zero in `cycle`.
    return (1 << 32) - cycle


def modes(run):
    return [result["mode"] for result in run.results]


def summary(run):
    return [(result["tick"], result["mode"], result.get("flags"), result.get("phases"))
            for result in run.results]


@cocotb.test()
async def test_wrap_in_tracking(dut):
    # The count wraps in the middle of an epoch after lock, with user events
    # on every input around it. Records, x_AG, x_AB and x_BG carry on across
    # the wrap as the model's unwrapped count says: no restart of x_AG and
    # no 33.3 ns step of x_AB.
    wrap = 12 * INTERVAL_CYCLES + 2345
    epochs = 16
    run = EpochRun(dut, 71, UTC_FRACTION_PS, LEAD_PS, (epochs + 8) * INTERVAL_CYCLES,
                   coarse_start=count_before_wrap(wrap), user_channels=True)
    await run.start()
    run.stamp.user_events(wrap - 3000, wrap + 3000)
    while len(run.results) < epochs:
        await run.epoch(label="wrap")
    dut._log.info(f"epoch interrupt after each tick by {run.check_ticks()} cycles")
    # The snapshot pairs the count with the time, so the count after the
    # wrap must name the cycle whose time the model gives.
    coarse, time = await tod_snapshot(run.bench)
    cycle = (coarse - run.coarse_start) % (1 << 32)
    if time != run.stamp.tod.fine(cycle) or cycle <= wrap:
        run.failures.append(f"snapshot count {coarse} time {time}, model time "
                            f"{run.stamp.tod.fine(cycle)} at cycle {cycle}")
    await run.bench.cycles.wait(400)
    run.stamp.expect_driven()
    failures, records = check_stream(run.stamp.model, run.stamp.stream.records,
                                     await run.stamp.stream_drops())
    run.failures += failures + run.stamp.stream.errors
    await run.check_counters()
    dut._log.info(f"records {records}; epochs {summary(run)}")
    after = [result for result in run.results if result["tick"] > wrap]
    if not after or any(result["mode"] != TRACKING for result in after):
        run.failures.append(f"model not in tracking after the wrap: {modes(run)}")
    both = AG_VALID | AB_VALID | BG_VALID
    if not any(result["flags"] & both == both for result in after):
        run.failures.append("no epoch after the wrap with all three phases")
    if records["delivered"] < 100:
        run.failures.append(f"{records['delivered']} records around the wrap")
    assert not run.failures, "\n".join(run.failures[:30])


@cocotb.test()
async def test_wrap_in_acquisition_window(dut):
    # The count wraps inside the acquisition window of the first epoch with
    # a pulse, between the tick and the window's end, whose compares are
    # taken modulo 2^32.
    wrap = 3 * INTERVAL_CYCLES + 500
    epochs = 11
    run = EpochRun(dut, 72, UTC_FRACTION_PS, LEAD_PS, (epochs + 8) * INTERVAL_CYCLES,
                   coarse_start=count_before_wrap(wrap))
    await run.start()
    while len(run.results) < epochs:
        await run.epoch(label="wrap")
    dut._log.info(f"epoch interrupt after each tick by {run.check_ticks()} cycles")
    await run.check_counters()
    dut._log.info(f"epochs {summary(run)}")
    if ACQUISITION not in modes(run) or modes(run)[-1] != TRACKING:
        run.failures.append(f"model modes {modes(run)}, the case was not reached")
    assert not run.failures, "\n".join(run.failures[:30])


def intervals_to_end(epochs):
    # Whole intervals that move the grid time of the applying tick to
    # `epochs` intervals before the end of its second.
    def count(time_fine):
        return EPOCHS_PER_S - epochs - (time_fine % FINE_PER_S) // INTERVAL_FINE
    return count


@cocotb.test()
async def test_seconds_wrap(dut):
    # Two steps of 2^47 - 1 s and one of 1 s and whole intervals bring the
    # time to three epochs before the end of second 2^48 - 1, and the
    # seconds then wrap to 0 at a tick. Records on two user channels run
    # across every step and the wrap, and snapshots are taken on both sides.
    bench = TopBench(dut, seed=74, watchdog=60_000)
    stamp = StampBench(bench, seed=74, ready=0.9)
    await stamp.start()
    tod = stamp.tod
    first = bench.cycles.now() + 50
    last = first + 8 * INTERVAL_CYCLES
    stamp.user_events(first, last, spacing=64, channels=[0, bench.n_in - 1])
    await host_step(bench, tod, MAX_STEP_SECONDS, 0)
    await host_step(bench, tod, MAX_STEP_SECONDS, 0)
    applied = await host_step(bench, tod, 1, intervals_to_end(3))
    wrap = tod.tick_cycles([TIME_WRAP], start=applied)[0]
    assert wrap + INTERVAL_CYCLES < last, f"wrap at cycle {wrap}, events end at {last}"

    failures = []
    snapshots = []
    for cycle in (applied + 300, wrap - 400, wrap + 200, wrap + 1500, last):
        await bench.cycles.fall(cycle)
        snapshots.append(await tod_snapshot(bench))
    await bench.cycles.wait(600)
    for coarse, time in snapshots:
        expected = tod.fine(coarse) % TIME_WRAP
        if time != expected:
            failures.append(f"snapshot at cycle {coarse}: {time}, model {expected}")
    for (_, earlier), (coarse, later) in zip(snapshots, snapshots[1:]):
        if fine_difference(later, earlier) <= 0:
            failures.append(f"snapshot at cycle {coarse} not after the one before")
    before = [coarse for coarse, _ in snapshots if coarse < wrap]
    if not before or len(before) == len(snapshots):
        failures.append(f"snapshots at {[coarse for coarse, _ in snapshots]} do not span the "
                        f"wrap at cycle {wrap}")

    stamp.expect_driven()
    check, records = check_stream(stamp.model, stamp.stream.records, await stamp.stream_drops())
    failures += check + stamp.stream.errors
    times = [record.time for record in stamp.stream.records]
    last_second = [index for index, time in enumerate(times) if time >= TIME_WRAP - FINE_PER_S]
    after = len(times) - 1 - last_second[-1] if last_second else 0
    dut._log.info(f"wrap at cycle {wrap}, records {records}, {len(last_second)} in the last "
                  f"second and {after} after it")
    if not last_second or not after:
        failures.append(f"{len(last_second)} records before the wrap and {after} after it")
    events = await bench.read(EVENTS)
    if not events & STEP_DONE or events & STEP_ERRORS:
        failures.append(f"EVENTS {events:#x} after the steps")
    assert not failures, "\n".join(failures[:30])


@cocotb.test()
async def test_epochs_across_seconds_wrap(dut):
    # Steps of 2^47 - 1 s and then of the seconds and intervals left bring
    # the grid to three intervals before the end of second 2^48 - 1, with
    # GNSS pulses and B's edges running. Each epoch on both sides of the
    # wrap is checked against the model: its decision and phase set, one
    # epoch interrupt and one published set per tick, the link mark of
    # port 0 at its grid time plus the phase with the epoch's tag, and
    # pulse output 0 at every interval from the wrap on.
    epochs_after = 3
    run = EpochRun(dut, 75, UTC_FRACTION_PS, LEAD_PS, 60_000, b_offset=B_OFFSET)

    # B is placed so that one of its edges is sampled shortly before the tick
    # at the wrap and routed after it. Its record lies before the grid time
    # and must not be taken. At 2e-4 off A neighbouring edges read codes two
    # or three apart, so x_AB tells the two records apart.
    oscillator_b = OscillatorB(offset=B_OFFSET, seed=76, start_ps=B_FIRST_EDGE_PS)
    run.stamp.oscillator_b = run.stamp.driver.oscillator_b = oscillator_b
    await run.start()
    bench, tod = run.bench, run.stamp.tod
    marks = []

    def on_mark(port, cycle, code, _):
        if port == 0:
            marks.append((cycle, code))

    LinkMarkMonitor(dut, bench.cycles, run.stamp.clock, bench.n_fib, on_mark).start()
    pulses = PulseMonitor(dut, bench.cycles, run.stamp.clock, bench.n_out).start()
    await bench.write(LINK_PHASE, MARK_PHASE_NS)
    await bench.write(LINK_CONTROL, 1)
    link_enabled = bench.cycles.now()

    # STEPS TO THE END OF SECOND 2^48 - 1
    await run.request_step(MAX_STEP_SECONDS, 0, 0)
    await run.epoch(label="step")
    grid = run.grid + INTERVAL_FINE
    seconds = TIME_WRAP // FINE_PER_S - 1 - grid // FINE_PER_S
    intervals = EPOCHS_PER_S - 3 - grid % FINE_PER_S // INTERVAL_FINE
    await run.request_step(seconds, intervals, 0)
    await run.epoch(label="step")
    assert run.grid == TIME_WRAP - 3 * INTERVAL_FINE, f"grid {run.grid} after the steps"

    # The output's first target is the next whole second, which is the wrap.
    await bench.write(OUT_PERIOD, INTERVAL_FINE // 65_536)
    await bench.write(OUT_ENABLE, 1)
    enabled = bench.cycles.now()

    tags = []
    while run.grid < TIME_WRAP + epochs_after * INTERVAL_FINE:
        result = await run.epoch(label="wrap")
        tags.append((result["tick"], await bench.read(LINK_STATUS) >> 16,
                     result["grid"] // INTERVAL_FINE & 0xFFFF))
    end = bench.cycles.now()

    # EPOCH TICKS
    dut._log.info(f"epoch interrupt after each tick by {run.check_ticks()} cycles")
    overrun = await bench.read(IRQ_STATUS) & IRQ_OVERRUN
    if overrun:
        run.failures.append("epoch program overrun across the wrap")
    for tick, seen, expected in tags:
        if seen != expected:
            run.failures.append(f"tag of the link mark after tick {tick}: {seen}, model {expected}")

    # LINK MARKS AND PULSE OUTPUT
    staging = min(result["tick"] for result in run.results if result["tick"] > link_enabled)
    expected_marks = [tod.pulse(result["grid"] + MARK_PHASE_NS * 65_536, result["tick"] + 8)
                      for result in run.results if result["tick"] > staging]
    if marks != expected_marks:
        run.failures.append(f"link marks (cycle, code) {marks}, model {expected_marks}")
    expected_pulses = []
    target, first = TIME_WRAP, enabled + 12
    while True:
        cycle, code = tod.pulse(target, first)
        if cycle >= end - 8:
            break
        expected_pulses.append((cycle, code))
        target, first = target + INTERVAL_FINE, cycle + 6
    seen_pulses = [(cycle, code) for cycle, code, _ in pulses.pulses[0]]
    if seen_pulses != expected_pulses or len(expected_pulses) != epochs_after + 1:
        run.failures.append(f"output 0 (cycle, code) {seen_pulses}, model {expected_pulses}")

    await run.check_counters()
    dut._log.info(f"epochs {summary(run)}")
    wrap_epoch = [result for result in run.results if result["grid"] == TIME_WRAP]
    if not wrap_epoch or not wrap_epoch[0]["model_flags"] & AB_VALID:
        run.failures.append("the model has no A-B reading in the epoch of the wrap")
    else:
        edges = [strobe for strobe in run.stamp.driver.driven if strobe.kind == "bedge"]
        before = [strobe for strobe in edges if run.gnss.record_time(strobe) < TIME_WRAP][-1]
        after = next(strobe for strobe in edges if run.gnss.record_time(strobe) >= TIME_WRAP)
        tick = wrap_epoch[0]["tick"]
        if not tick - B_LEAD_CYCLES <= before.coarse < tick or before.code == after.code:
            run.failures.append(f"B edge before the wrap at cycle {before.coarse} code "
                                f"{before.code}, after it {after.code}, tick {tick}: "
                                f"the case was not reached")
    assert not run.failures, "\n".join(run.failures[:30])
