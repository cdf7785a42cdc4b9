import cocotb

from epoch_bench import AG_VALID, AB_VALID, BG_VALID, EpochRun
from gnss_bench import EPOCHS_PER_S, FINE_PER_S, INTERVAL_CYCLES, INTERVAL_FINE
from gref import ACQUISITION, TRACKING
from records import check_stream
from stamp_bench import StampBench
from timebase import FINE_PER_NS, NS_PER_S, TIME_WRAP, fine_difference
from top_bench import TOD, TopBench

UTC_FRACTION_PS = 0.3e12 + 1234.5
LEAD_PS = 40_000.0
MAX_STEP_SECONDS = (1 << 47) - 1     # largest value of the signed seconds field

# TOD REGISTERS
CONTROL = TOD + 0x000
EVENTS = TOD + 0x008
STEP_SEC_LO = TOD + 0x050
STEP_SEC_HI = TOD + 0x054
STEP_INTERVALS = TOD + 0x058
STEP_DONE = 1 << 2
STEP_ERRORS = 0x3                    # config error, step refused


def count_before_wrap(cycle):
    # Coarse count to deposit so that the count wraps to zero in `cycle`.
    return (1 << 32) - cycle


async def snapshot(bench):
    await bench.write(TOD + 0x000, 1)
    coarse = await bench.read(TOD + 0x010)
    sec = await bench.read(TOD + 0x014) | (await bench.read(TOD + 0x018) & 0xFFFF) << 32
    ns = await bench.read(TOD + 0x01C) & 0x3FFFFFFF
    frac = await bench.read(TOD + 0x020) & 0xFFFF
    return coarse, (sec * NS_PER_S + ns) * FINE_PER_NS + frac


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
    coarse, time = await snapshot(run.bench)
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


async def host_step(bench, tod, seconds, intervals):
    # Written just after a tick, so the step applies at the next one.
    # intervals may be a function of the time that the step first shows in.
    tick = (bench.cycles.now() // INTERVAL_CYCLES + 1) * INTERVAL_CYCLES
    await bench.cycles.fall(tick + 100)
    applied = tick + INTERVAL_CYCLES
    if callable(intervals):
        intervals = intervals(tod.fine(applied + 7))
    await bench.write(STEP_SEC_LO, seconds & 0xFFFFFFFF)
    await bench.write(STEP_SEC_HI, (seconds >> 32) & 0xFFFF)
    await bench.write(STEP_INTERVALS, intervals)
    await bench.write(CONTROL, 2)
    assert bench.cycles.now() + 35 < applied, "step request too late in its epoch"
    tod.step(applied, seconds, intervals, 0)
    return applied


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
        snapshots.append(await snapshot(bench))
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
