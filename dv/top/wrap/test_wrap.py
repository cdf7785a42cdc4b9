import cocotb

from epoch_bench import AG_VALID, AB_VALID, BG_VALID, EpochRun
from gnss_bench import INTERVAL_CYCLES
from gref import ACQUISITION, TRACKING
from records import check_stream
from timebase import FINE_PER_NS, NS_PER_S
from top_bench import TOD

UTC_FRACTION_PS = 0.3e12 + 1234.5
LEAD_PS = 40_000.0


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
