import os

import cocotb
import numpy as np

from allan import HAT, SERIES, AllanEstimator
from avar_math import (FINE_PER_NS, AllanReference, aging, avar_rw_fm, avar_white_fm,
                       confidence, edf, f32, random_walk_fm, to_fine, white_fm, white_pm)
from stat_bench import WINDOW_AVAR, StatBench
from testbench import start_watchdog

MIN_PAIRS = 32
TOLERANCE = 1e-3
FLOOR = f32(0x0D800000)
# CI runs short; make unit-avar VARIANTS=long runs every case 12 times
# longer, by hand, to cover more levels.
EPOCH_SCALE = int(os.environ.get("AVAR_EPOCH_SCALE", "1"))


def relative(a, b):
    return abs(a - b) / max(abs(b), 1e-300)


async def run_and_compare(bench, reference, phases_ns, validity, log, title):
    """Runs every epoch and checks the two finalized levels against the model."""
    covered = set()
    worst = 0.0
    for epoch in range(len(validity)):
        fine = to_fine([series[epoch] for series in phases_ns])
        all_valid = validity[epoch] & 7 == 7
        reference.add_epoch([f / FINE_PER_NS for f in fine], all_valid)
        await bench.epoch(fine, validity[epoch])
        rotation = await bench.rotation()
        for level in (0, rotation):
            values, pairs = await bench.results(level)
            assert pairs == reference.pairs[level], (
                f"{title}: epoch {epoch} level {level} pairs {pairs}, "
                f"expected {reference.pairs[level]}")
            if pairs < MIN_PAIRS:
                continue
            expected = reference.result(level)
            for index, (got, want) in enumerate(zip(values, expected)):
                error = relative(got, want)
                worst = max(worst, error)
                assert error <= TOLERANCE, (
                    f"{title}: epoch {epoch} level {level} term {index}: {got:.6g}, "
                    f"model {want:.6g}")
            covered.add(level)
    log.info("%s: levels with %d pairs or more: %s, worst relative error %.2e, "
             "worst program %d cycles", title, MIN_PAIRS, sorted(covered), worst,
             max(bench.cycles))
    return covered


@cocotb.test()
async def white_pm_at_10us(dut):
    """10 us interval, 2 ns white PM on GNSS, white FM on A and B."""
    epochs = 150 * EPOCH_SCALE
    start_watchdog(dut.clk, epochs * 3500 + 10000)
    bench = StatBench(dut, 10)
    await bench.start()
    rng = np.random.default_rng(101)
    tau0 = 1e4
    gnss = white_pm(rng, epochs, 2.0)
    a = white_fm(rng, epochs, tau0, 3e-9)
    b = white_fm(rng, epochs, tau0, 5e-9)
    reference = AllanReference(bench.levels, 10)
    covered = await run_and_compare(bench, reference, (a - gnss, b - gnss, a - b),
                                    [7] * epochs, dut._log, "10 us")
    assert set(range(5 if EPOCH_SCALE == 1 else 7)) <= covered


@cocotb.test()
async def aging_at_1s(dut):
    """1 s interval, aging and white FM on A, long taus dominated by aging."""
    epochs = 150 * EPOCH_SCALE
    start_watchdog(dut.clk, epochs * 3500 + 10000)
    bench = StatBench(dut, 1000000)
    await bench.start()
    rng = np.random.default_rng(202)
    tau0 = 1e9
    gnss = white_pm(rng, epochs, 0.5)
    a = white_fm(rng, epochs, tau0, 2e-12) + aging(epochs, tau0, 1e-13, 3e-8)
    b = white_fm(rng, epochs, tau0, 5e-12) + aging(epochs, tau0, -2e-14, -1e-8)
    reference = AllanReference(bench.levels, 1000000)
    covered = await run_and_compare(bench, reference, (a - gnss, b - gnss, a - b),
                                    [7] * epochs, dut._log, "1 s aging")
    assert set(range(5 if EPOCH_SCALE == 1 else 9)) <= covered


@cocotb.test()
async def invalid_epoch_excluded(dut):
    """A missing GNSS pulse leaves no trace in any level."""
    epochs = 100
    start_watchdog(dut.clk, epochs * 3500 + 10000)
    bench = StatBench(dut, 1000000)
    await bench.start()
    rng = np.random.default_rng(303)
    tau0 = 1e9
    gnss = white_pm(rng, epochs, 0.02)
    a = white_fm(rng, epochs, tau0, 1e-11) + aging(epochs, tau0, 0.0, 1e-8)
    b = white_fm(rng, epochs, tau0, 1e-11)
    x_ag, x_bg, x_ab = a - gnss, b - gnss, a - b
    validity = [7] * epochs
    bad = 50
    # the receiver gave no pulse: the phases against GNSS are 10 to 20 ns off
    x_ag[bad] += 15.0
    x_bg[bad] += 12.0
    validity[bad] = 4
    reference = AllanReference(bench.levels, 1000000)
    await run_and_compare(bench, reference, (x_ag, x_bg, x_ab), validity, dut._log,
                          "invalid epoch")
    # negative control: counting the bad sample changes the result by far more
    polluted = AllanReference(bench.levels, 1000000)
    for epoch in range(epochs):
        polluted.add_epoch([x_ag[epoch], x_bg[epoch], x_ab[epoch]], True)
    values, _ = await bench.results(0)
    assert relative(values[0], polluted.result(0)[0]) > 0.5


@cocotb.test()
async def theory_white_and_random_walk_fm(dut):
    """White FM on A and random-walk FM on B against their theoretical variances."""
    epochs = 200 * EPOCH_SCALE
    start_watchdog(dut.clk, epochs * 3500 + 10000)
    bench = StatBench(dut, 1000000)
    await bench.start()
    # Seed 409 is the first from 404 up whose float64 estimates, taken at the
    # same finalizes, all fall inside their intervals at both run lengths.
    # With ten to eighteen estimates at 95% each, about half the seeds miss
    # one by chance (404 misses level 1 of the random walk at 200 epochs).
    rng = np.random.default_rng(409)
    tau0 = 1e9
    sigma_white = 1e-11
    sigma_step = 2e-13
    a = white_fm(rng, epochs, tau0, sigma_white)
    b = random_walk_fm(rng, epochs, tau0, sigma_step)
    for epoch in range(epochs):
        await bench.epoch(to_fine([a[epoch], b[epoch], a[epoch] - b[epoch]]), 7)
    checked = 0
    for level in range(bench.levels):
        values, pairs = await bench.results(level)
        if pairs < MIN_PAIRS:
            continue
        m = min(1 << level, 8)
        stride = 1 << max(level - 3, 0)
        samples = pairs + 2 * m
        for index, noise, theory in (
                (0, "wfm", avar_white_fm(sigma_white, 1 << level)),
                (1, "rwfm", avar_rw_fm(sigma_step, 1 << level))):
            low, high = confidence(values[index], edf(noise, samples, m))
            dut._log.info("level %d %s: %.4g, theory %.4g, 95%% interval %.4g to %.4g "
                          "(%d pairs, stride %d)", level, noise, values[index], theory,
                          low, high, pairs, stride)
            assert low <= theory <= high, f"level {level} {noise} outside its interval"
            checked += 1
    assert checked >= (10 if EPOCH_SCALE == 1 else 18)


@cocotb.test()
async def restarts_and_unreached_epochs(dut):
    """Restarts on the interval in force and unreached epochs, against the Allan model."""
    # tick: (interval_changed, program runs, host restart after the run)
    plan = {6: (True, True, False), 10: (False, False, False), 12: (False, False, False),
            13: (True, True, False), 14: (False, False, True)}
    ticks = 18
    start_watchdog(dut.clk, ticks * 3500 + 10000)
    bench = StatBench(dut, 10)
    await bench.start()
    rng = np.random.default_rng(505)
    phases = rng.normal(0.0, 2.0, (ticks + 1, 3))
    model = AllanEstimator(bench.levels, 10, floor=FLOOR)
    failures = []
    for tick in range(1, ticks + 1):
        pulse, run, host_restart = plan.get(tick, (False, True, False))
        fine = to_fine(phases[tick])
        model.epoch(*fine, 7, interval_us=10, ran=run, interval_changed=pulse)
        await bench.epoch(fine, 7, interval_changed=pulse, run=run)
        if host_restart:
            await bench.reg(WINDOW_AVAR, 0x000, 1)
            model.restart()

        # COMPARE
        found = []
        rotation = await bench.rotation()
        if rotation != model.rotation:
            found.append(f"rotation {rotation}, model {model.rotation}")
        counts = (await bench.reg(WINDOW_AVAR, 0x010), await bench.reg(WINDOW_AVAR, 0x014))
        if counts != (model.invalid, model.missed):
            found.append(f"INVALID_EPOCHS and MISSED_EPOCHS {counts}, model "
                         f"{(model.invalid, model.missed)}")
        for level in range(bench.levels):
            values, pairs = await bench.results(level)
            expected = model.results[level]
            if pairs != expected["N"]:
                found.append(f"level {level} N {pairs}, model {expected['N']}")
            elif any(relative(got, expected[name]) > 1e-6
                     for got, name in zip(values, SERIES + HAT)):
                found.append(f"level {level} results {values}, model "
                             f"{[expected[name] for name in SERIES + HAT]}")
        if found:
            failures.append(f"tick {tick}: " + "; ".join(found))
    assert (model.invalid, model.missed) == (4, 3), "the plan left no unreached epoch"
    assert not failures, "\n".join(failures)
