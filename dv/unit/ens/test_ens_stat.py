import math
import os
import sys

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "avar"))
from avar_math import FINE_PER_NS, aging, f32_bits, to_fine, white_fm, white_pm  # noqa: E402
from ensemble import ONE, Ensemble, EnsembleConfig  # noqa: E402
from stat_bench import WINDOW_AVAR, WINDOW_ENS, StatBench  # noqa: E402
from testbench import start_watchdog  # noqa: E402

# CI runs short; make unit-ens VARIANTS=long runs the specification's 2,000
# epochs.
EPOCHS = int(os.environ.get("ENS_EPOCHS", "160"))
LIMIT_NS = 1e-3  # ensemble time against the model
GAIN = int(1e-12 * 2**64)  # EFC gain per DAC LSB
DAC_BASE = 500000
ORIGIN = 0x20  # r35: x_AG took an origin
BIN_NS = 1 / 122.88  # interpolator bin


def signed64(value):
    return value - (1 << 64) if value >> 63 else value


async def ensemble_state(bench):
    low = await bench.reg(WINDOW_ENS, 0x024)
    high = await bench.reg(WINDOW_ENS, 0x028)
    weights = [await bench.reg(WINDOW_ENS, 0x100 + 32 * j) for j in range(2)]
    drops = [await bench.reg(WINDOW_ENS, 0x10C + 32 * j) for j in range(2)]
    return signed64(low | high << 32) / 2**32, weights, drops


async def count_pulses(clk, signal, counts):
    # Two drops in consecutive cycles give two pulses back to back, so the
    # cycles with the signal high are counted, not its rising edges.
    while True:
        await RisingEdge(signal)
        while True:
            await FallingEdge(clk)
            if not int(signal.value):
                break
            counts.append(1)


async def run(dut, interval_us, cap, sources, floor=None, min_pairs=32, validity=None,
              intervals=None, bin_ns=None, drop_epochs=64):
    """intervals: the interval in force from each epoch's tick, in us. The
    change is signalled at the first tick of a new interval, and x_AG takes
    its origin at the tick after it, as in the phase measurement. bin_ns
    puts every x_AB reading on the interpolator's bins."""
    intervals = intervals or [interval_us] * len(sources[0])
    bench = StatBench(dut, interval_us)
    bench.hats = []  # AVAR_A and AVAR_B words of every epoch
    await bench.start(gain=GAIN, dac_base=DAC_BASE)
    await bench.reg(WINDOW_ENS, 0x000, cap)
    await bench.reg(WINDOW_ENS, 0x010, min_pairs)
    await bench.reg(WINDOW_ENS, 0x00C, drop_epochs)
    if floor is not None:
        await bench.reg(WINDOW_AVAR, 0x008, f32_bits(floor))
    config = EnsembleConfig(cap=cap, min_pairs=min_pairs, drop_epochs=drop_epochs,
                            efc_gain=GAIN * 2.0**-64, dac_base=DAC_BASE)
    reference = Ensemble(config, interval_us)
    rng = np.random.default_rng(77)
    x_ag, x_bg, x_ab = sources
    dac = DAC_BASE
    drops = []
    worst = 0.0
    pulses = []
    cocotb.start_soon(count_pulses(dut.clk, dut.member_drop, pulses))
    steer = 0.0  # phase that the DAC steering has added to A, ns
    origin = 0.0  # x_AG and x_BG restart from zero at an origin
    for epoch in range(len(x_ag)):
        if epoch % 37 == 20:
            dac += int(rng.integers(-400, 400))
        changed = epoch > 0 and intervals[epoch] != intervals[epoch - 1]
        origin_now = epoch > 1 and intervals[epoch - 1] != intervals[epoch - 2]
        if origin_now:
            origin = x_ag[epoch] + steer
        reading_ab = x_ab[epoch] + steer
        if bin_ns:
            reading_ab = math.floor(reading_ab / bin_ns) * bin_ns
        fine = to_fine([x_ag[epoch] + steer - origin, x_bg[epoch] - origin, reading_ab])
        valid = (validity[epoch] if validity else 7) | (ORIGIN if origin_now else 0)
        dut.interval_us.value = intervals[epoch]
        await bench.epoch(fine, valid, dac_prev=dac, interval_changed=changed)
        words = [await bench.reg(WINDOW_AVAR, 0x100 + 4 * j) for j in (3, 4, 6)]
        sigma2 = [np.frombuffer(np.uint32(w).tobytes(), np.float32)[0] for w in words[:2]]
        bench.hats.append(words[:2])
        reference.epoch(*[f / FINE_PER_NS for f in fine], valid, float(sigma2[0]),
                        float(sigma2[1]), words[2], dac, intervals[epoch])
        phase, weights, drop = await ensemble_state(bench)
        error = abs(phase - reference.x0)
        worst = max(worst, error)
        assert error < LIMIT_NS, f"epoch {epoch}: ensemble {phase:.6f} ns, model {reference.x0:.6f}"
        expected_sum = 0 if reference.status["coast"] else ONE
        assert sum(weights) == expected_sum, f"epoch {epoch}: weights {weights}"
        assert await bench.reg(WINDOW_ENS, 0x018) >> 16 & 1 == 0, "weight-sum error flagged"
        assert drop == reference.drop, f"epoch {epoch}: drops {drop}, model {reference.drop}"
        counts = [await bench.reg(WINDOW_ENS, 0x060 + 4 * j) for j in range(2)]
        assert counts == reference.drops, f"epoch {epoch}: DROPS {counts}, model {reference.drops}"
        assert len(pulses) == sum(reference.drops), \
            f"epoch {epoch}: {len(pulses)} member_drop pulses, model {sum(reference.drops)} drops"
        for got, want in zip(weights, reference.w):
            assert abs(got - want) <= 4, f"epoch {epoch}: weights {weights}, model {reference.w}"
        drops.append((weights, drop))
        # The code in force from this tick steers A over the coming interval.
        steer += (dac - DAC_BASE) * GAIN * 2.0**-64 * intervals[epoch] * 1000.0
    dut._log.info("%d epochs: worst ensemble time error %.3g ps, worst program %d cycles",
                  len(x_ag), worst * 1e3, max(bench.cycles))
    return bench, drops, len(pulses)


@cocotb.test()
async def ensemble_at_10us(dut):
    """Ensemble time against the model at 10 us, with DAC steering fed forward."""
    start_watchdog(dut.clk, EPOCHS * 4000 + 10000)
    rng = np.random.default_rng(11)
    tau0 = 1e4
    gnss = white_pm(rng, EPOCHS, 2.0)
    a = white_fm(rng, EPOCHS, tau0, 1e-9)
    b = white_fm(rng, EPOCHS, tau0, 2e-9) + aging(EPOCHS, tau0, 0.0, 3e-9)
    await run(dut, 10, ONE, (a - gnss, b - gnss, a - b))


@cocotb.test()
async def step_in_b_with_cap(dut):
    """Cap 0.7: B steps in frequency, only B is dropped and A then holds 2^30."""
    start_watchdog(dut.clk, EPOCHS * 4000 + 10000)
    rng = np.random.default_rng(12)
    tau0 = 1e9
    step_at = EPOCHS // 2
    n = np.arange(EPOCHS)
    gnss = white_pm(rng, EPOCHS, 0.05)
    a = white_fm(rng, EPOCHS, tau0, 5e-11)
    b = white_fm(rng, EPOCHS, tau0, 2e-10)
    b = b + np.where(n > step_at, (n - step_at) * 1e-8 * tau0, 0.0)
    cap = int(0.7 * ONE)
    # The floor sits near A's own variance, so A's hat estimate rarely
    # clamps (noise_at_reset_floor runs at the reset floor).
    bench, history, pulses = await run(dut, 1000000, cap, (a - gnss, b - gnss, a - b),
                                       floor=1e-21, min_pairs=64)
    # capped before the step, B alone dropped after it, A then exactly 2^30
    weights, drop = history[step_at - 1]
    assert weights[0] == cap and drop == [0, 0], f"before the step: {weights} {drop}"
    weights, drop = history[step_at + 2]
    assert weights == [ONE, 0] and drop[0] == 0 and drop[1] > 0, f"after: {weights} {drop}"
    assert pulses == 1, f"{pulses} member_drop pulses"
    assert await bench.reg(WINDOW_ENS, 0x060) == 0
    assert await bench.reg(WINDOW_ENS, 0x064) == 1


@cocotb.test()
async def reset_values_at_10us(dut):
    """Every register at its reset value, 10 us epochs, 30 ps of GNSS noise
    and one interpolator bin of quantization on every reading: no member is
    dropped, in the default period or after it."""
    start_watchdog(dut.clk, EPOCHS * 4000 + 10000)
    rng = np.random.default_rng(15)
    tau0 = 1e4
    n = np.arange(EPOCHS)
    half_bin = 8.14e-3 / 2
    gnss = white_pm(rng, EPOCHS, 0.03) + rng.uniform(-half_bin, half_bin, EPOCHS)
    a = 1e-9 * tau0 * n
    b = -5e-10 * tau0 * n + rng.uniform(-half_bin, half_bin, EPOCHS)
    bench, history, pulses = await run(dut, 10, ONE, (a - gnss, b - gnss, a - b))
    floor = await bench.reg(WINDOW_AVAR, 0x008)
    clamped = sum(1 for hat_a, hat_b in bench.hats if floor in (hat_a, hat_b))
    assert clamped, "no hat estimate reached the floor"
    assert all(drop == [0, 0] for _, drop in history), "a member was dropped on noise"
    assert pulses == 0, f"{pulses} member_drop pulses"
    dut._log.info("a hat estimate at the floor in %d epochs", clamped)


@cocotb.test()
async def noise_at_reset_floor(dut):
    """Cap 0.7 and FLOOR, MIN_PAIRS and k at their reset values: the hat
    estimate of A often clamps to the floor, and ordinary noise drops no
    member."""
    start_watchdog(dut.clk, EPOCHS * 4000 + 10000)
    rng = np.random.default_rng(14)
    tau0 = 1e9
    gnss = white_pm(rng, EPOCHS, 0.05)
    a = white_fm(rng, EPOCHS, tau0, 5e-11)
    b = white_fm(rng, EPOCHS, tau0, 1e-10)
    cap = int(0.7 * ONE)
    bench, history, pulses = await run(dut, 1000000, cap, (a - gnss, b - gnss, a - b))
    floor = await bench.reg(WINDOW_AVAR, 0x008)
    assert floor == 0x0D80_0000, f"FLOOR {floor:#x}"
    clamped = sum(1 for hat_a, _ in bench.hats if hat_a == floor)
    assert clamped >= 10, f"the hat of A reached the floor in only {clamped} epochs"
    assert all(drop == [0, 0] for _, drop in history), "a member was dropped on noise"
    assert pulses == 0, f"{pulses} member_drop pulses"
    assert [await bench.reg(WINDOW_ENS, 0x060 + 4 * j) for j in range(2)] == [0, 0]
    dut._log.info("hat of A at the floor in %d epochs", clamped)


@cocotb.test()
async def step_in_b_at_reset_floor(dut):
    """The step of step_in_b_with_cap with FLOOR at its reset value: B alone
    is dropped, in the epochs right after the step."""
    start_watchdog(dut.clk, EPOCHS * 4000 + 10000)
    rng = np.random.default_rng(12)
    tau0 = 1e9
    step_at = EPOCHS // 2
    n = np.arange(EPOCHS)
    gnss = white_pm(rng, EPOCHS, 0.05)
    a = white_fm(rng, EPOCHS, tau0, 5e-11)
    b = white_fm(rng, EPOCHS, tau0, 2e-10)
    b = b + np.where(n > step_at, (n - step_at) * 1e-8 * tau0, 0.0)
    cap = int(0.7 * ONE)
    bench, history, pulses = await run(dut, 1000000, cap, (a - gnss, b - gnss, a - b),
                                       min_pairs=64)
    assert all(drop == [0, 0] for _, drop in history[:step_at + 1]), "a drop before the step"
    weights, drop = history[step_at + 2]
    assert weights == [ONE, 0] and drop[0] == 0 and drop[1] > 0, f"after: {weights} {drop}"
    assert pulses == 1, f"{pulses} member_drop pulses"
    assert [await bench.reg(WINDOW_ENS, 0x060 + 4 * j) for j in range(2)] == [0, 1]


@cocotb.test()
async def coast_without_gnss(dut):
    """No GNSS and a step in B: both members are dropped and the ensemble coasts."""
    epochs = min(EPOCHS, 120)
    start_watchdog(dut.clk, epochs * 4000 + 10000)
    rng = np.random.default_rng(13)
    tau0 = 1e9
    step_at = epochs - 30
    n = np.arange(epochs)
    gnss = white_pm(rng, epochs, 0.05)
    a = white_fm(rng, epochs, tau0, 5e-11)
    b = white_fm(rng, epochs, tau0, 2e-10)
    b = b + np.where(n > step_at, (n - step_at) * 1e-8 * tau0, 0.0)
    validity = [7 if epoch < step_at - 5 else 4 for epoch in range(epochs)]
    _, history, pulses = await run(dut, 1000000, ONE, (a - gnss, b - gnss, a - b),
                                   floor=1e-21, min_pairs=64, validity=validity)
    weights, drop = history[step_at + 1]
    assert weights == [0, 0] and drop[0] > 0 and drop[1] > 0, f"no coast: {weights} {drop}"
    assert pulses == 2, f"{pulses} member_drop pulses"


def stepped_b(epochs, step_at, seed):
    """A free of noise, B stepping by 1e-4 after step_at, 20 ps on GNSS."""
    rng = np.random.default_rng(seed)
    n = np.arange(epochs)
    gnss = white_pm(rng, epochs, 0.02)
    a = np.zeros(epochs)
    b = np.where(n > step_at, (n - step_at) * 1e-4 * 1e4, 0.0)
    return a - gnss, b - gnss, a - b


@cocotb.test()
async def redrop_as_drop_ends(dut):
    """DROP_EPOCHS 6 and a step of 1e-4 in B at 10 us: GNSS drops B, and in
    the run whose countdown ends that drop B fails the step test again and
    is dropped over a stored count of 1. Each drop counts in DROPS[1] and
    pulses member_drop."""
    epochs = 26
    start_watchdog(dut.clk, epochs * 4000 + 10000)
    bench, history, pulses = await run(dut, 10, ONE, stepped_b(epochs, 10, 41), drop_epochs=6)
    counts = [drop[1] for _, drop in history]
    redrops = [epoch for epoch in range(1, epochs) if counts[epoch] == 6 and counts[epoch - 1] == 1]
    assert redrops, f"no drop over a stored count of 1: {counts}"
    assert pulses == 2, f"{pulses} member_drop pulses"
    assert [await bench.reg(WINDOW_ENS, 0x060 + 4 * j) for j in range(2)] == [0, 2]


@cocotb.test()
async def redrop_at_drop_epochs_1(dut):
    """DROP_EPOCHS 1 and the same step: B is dropped in every run until its
    re-estimated frequency passes, each time over a stored count of 1."""
    epochs = 22
    start_watchdog(dut.clk, epochs * 4000 + 10000)
    bench, history, pulses = await run(dut, 10, ONE, stepped_b(epochs, 10, 41), drop_epochs=1)
    counts = [drop[1] for _, drop in history]
    assert counts.count(1) >= 3, f"B dropped in fewer than three runs: {counts}"
    assert pulses == counts.count(1), f"{pulses} member_drop pulses for {counts}"


def spans(intervals):
    """Length of the epoch that each tick closes, in ns. The first tick
    closes nothing, and its reading is the origin of the series."""
    return np.array([0.0] + [1000.0 * interval for interval in intervals[:-1]])


def change_sources(rng, intervals, offset_b):
    """White FM on A and B with B offset_b off A, white PM on GNSS."""
    tau = spans(intervals)
    epochs = len(intervals)
    a = np.cumsum(rng.normal(0.0, 1e-11, epochs) * tau)
    b = np.cumsum((rng.normal(0.0, 2e-11, epochs) + offset_b) * tau)
    gnss = white_pm(rng, epochs, 0.05)
    return a - gnss, b - gnss, a - b


@cocotb.test()
async def interval_change_10us_to_1ms(dut):
    """10 us to 1 ms with B 1e-7 off A: the epoch of the change is closed
    with 10 us, both members stay in, and the ensemble time follows the
    model across the change."""
    before, after = 120, 80
    start_watchdog(dut.clk, (before + after) * 4000 + 10000)
    intervals = [10] * before + [1000] * after
    sources = change_sources(np.random.default_rng(31), intervals, 1e-7)
    bench, history, pulses = await run(dut, 10, ONE, sources, intervals=intervals)
    assert all(drop == [0, 0] for _, drop in history), "a member was dropped"
    assert pulses == 0, f"{pulses} member_drop pulses"


@cocotb.test()
async def interval_change_10us_to_1s(dut):
    """10 us to 1 s with B 1e-7 off A: the ensemble time stays within 1 ps
    of the model after the change (2,000 epochs in the long variant)."""
    before = 120
    after = EPOCHS if EPOCHS > 160 else 100
    start_watchdog(dut.clk, (before + after) * 4000 + 10000)
    intervals = [10] * before + [1000000] * after
    sources = change_sources(np.random.default_rng(32), intervals, 1e-7)
    await run(dut, 10, ONE, sources, intervals=intervals)


@cocotb.test()
async def quiet_pair_at_reset_values(dut):
    """Every register at its reset value, A and B free of noise of their
    own, B 1.5e-9 off A and every x_AB reading on the interpolator's bins,
    so x_AB holds one bin for hundreds of epochs and both hats sit at FLOOR.
    GNSS carries 30 ps. No member may be dropped."""
    start_watchdog(dut.clk, EPOCHS * 4000 + 10000)
    rng = np.random.default_rng(16)
    tau0 = 1e4
    n = np.arange(EPOCHS)
    gnss = white_pm(rng, EPOCHS, 0.03)
    a = np.zeros(EPOCHS)
    b = 1.5e-9 * tau0 * n + 0.3 * BIN_NS
    bench, history, pulses = await run(dut, 10, ONE, (a - gnss, b - gnss, a - b),
                                       bin_ns=BIN_NS)
    floor = await bench.reg(WINDOW_AVAR, 0x008)
    both = sum(1 for hat_a, hat_b in bench.hats if hat_a == floor and hat_b == floor)
    assert both >= 10, f"both hats at the floor in only {both} epochs"
    assert all(drop == [0, 0] for _, drop in history), "a member was dropped on a quiet pair"
    assert pulses == 0, f"{pulses} member_drop pulses"
    dut._log.info("both hats at the floor in %d epochs", both)
