import os
import sys

import cocotb
import numpy as np

sys.path.append(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "stat_common"))

import theory  # noqa: E402
from allan import (HAT, SERIES, AllanEstimator, binary32_value, level_lag,  # noqa: E402
                   level_spacing)
from stat_harness import AVAR, StatHarness, phase_words  # noqa: E402

N_TAU = int(os.environ.get("STAT_N_TAU", "11"))
# make test runs 200 epochs, which bring levels 0 to 5 to 32 pairs (0 to 4
# with the missing pulses). The long variants run 3,200 and reach level 9.
EPOCHS = int(os.environ.get("STAT_EPOCHS", "200"))
FINE = 65536.0
MIN_PAIRS = 32
TOLERANCE = 1e-3
FLOOR = binary32_value(0x0D800000)
CYCLES_PER_EPOCH = 3200

AVAR_INVALID = 0x010
AVAR_MISSED = 0x014
WORDS = SERIES + HAT
NOISE = {"white_fm": theory.white_fm_phase, "random_walk_fm": theory.random_walk_fm_phase}

# Rounding a phase to the fine unit adds white phase noise of one twelfth of
# a unit squared. x_BG carries the rounding of both x_AG and x_AB.
ROUNDING_NS = 1.0 / FINE / np.sqrt(12.0)
ROUNDINGS = {"AG": 1, "BG": 2, "AB": 1}


def result_offset(level, word):
    return 0x100 + 32 * level + 4 * word


def fine(values_ns):
    return np.round(np.asarray(values_ns) * FINE).astype(np.int64)


async def read_level(harness, level):
    values = {}
    for word, name in enumerate(WORDS):
        values[name] = binary32_value(await harness.read(AVAR, result_offset(level, word)))
    values["N"] = await harness.read64(AVAR, result_offset(level, 6))
    return values


def compare_level(level, seen, expected, failures):
    if seen["N"] != expected["N"]:
        failures.append(f"level {level}: pairs {seen['N']}, model {expected['N']}")
        return 0.0
    worst = 0.0
    for name in WORDS:
        model = expected[name]
        if model == 0.0:
            error = abs(seen[name])
        else:
            error = abs(seen[name] / model - 1.0)
        worst = max(worst, error)
        if error > TOLERANCE:
            failures.append(f"level {level} {name}: {seen[name]:.6e}, model {model:.6e}")
    return worst


async def run_series(dut, interval_us, x_ag, x_ab, valid):
    """Drives the epochs and checks every level with at least MIN_PAIRS
    pairs against the model at the end and level 0 every epoch."""
    epochs = len(x_ag)
    x_bg = x_ag - x_ab
    harness = StatHarness(dut, watchdog=(epochs + 8) * CYCLES_PER_EPOCH, interval_us=interval_us,
                          start_delay=40)
    await harness.start()
    model = AllanEstimator(N_TAU, interval_us, floor=FLOOR)
    failures = []
    worst = 0.0
    for epoch in range(epochs):
        flags = int(valid[epoch])
        model.epoch(int(x_ag[epoch]), int(x_bg[epoch]), int(x_ab[epoch]), flags)
        words = phase_words(int(x_ag[epoch]), int(x_bg[epoch]), int(x_ab[epoch]), flags)
        await harness.epoch(words)
        if epoch % 16 == 15 or epoch == epochs - 1:
            seen = await read_level(harness, 0)
            worst = max(worst, compare_level(0, seen, model.results[0], failures))
        if len(failures) > 20:
            break

    checked = []
    design = []
    for level in range(N_TAU):
        expected = model.results[level]
        seen = await read_level(harness, level)
        design.append(seen)
        if expected["N"] >= MIN_PAIRS:
            checked.append(level)
            worst = max(worst, compare_level(level, seen, expected, failures))
        elif seen["N"] != expected["N"]:
            failures.append(f"level {level}: pairs {seen['N']}, model {expected['N']}")
    invalid = await harness.read(AVAR, AVAR_INVALID)
    if invalid != model.invalid:
        failures.append(f"INVALID_EPOCHS {invalid}, model {model.invalid}")
    missed = await harness.read(AVAR, AVAR_MISSED)
    if missed:
        failures.append(f"MISSED_EPOCHS {missed} with every run complete")
    dut._log.info(f"levels checked {checked}, worst relative error {worst:.2e}")
    return design, failures, checked


def pair_series(sources_ns):
    """x_AG and x_AB in fine units from the phases of A, B and GNSS."""
    a, b, g = sources_ns
    return fine(a - g), fine(a - b)


@cocotb.test()
async def test_white_phase_10us(dut):
    # 2 ns white phase noise on the GNSS pulse at a 10 us interval, with
    # missing pulses at a few epochs, which remove every pair that uses them.
    rng = np.random.default_rng(101)
    epochs = EPOCHS
    a = theory.white_fm_phase(epochs, 1e-8, 1e4, rng)
    b = theory.white_fm_phase(epochs, 2e-8, 1e4, rng)
    g = theory.white_pm_phase(epochs, 2.0, rng)
    x_ag, x_ab = pair_series((a, b, g))
    valid = np.full(epochs, 7)
    for epoch in (37, 38, 150, 151, 152, 299):
        if epoch < epochs:
            valid[epoch] = 4
    _, failures, checked = await run_series(dut, 10, x_ag, x_ab, valid)
    assert checked, "no level reached 32 pairs"
    assert not failures, "\n".join(failures[:20])


@cocotb.test()
async def test_aging_1s(dut):
    # 1 s interval, A with 1e-12 per epoch of aging against a quiet GNSS,
    # which dominates the upper levels.
    rng = np.random.default_rng(102)
    epochs = EPOCHS
    index = np.arange(epochs, dtype=np.float64)
    a = 0.5e-12 * 1e9 * index ** 2 + theory.white_fm_phase(epochs, 1e-11, 1e9, rng)
    b = theory.white_fm_phase(epochs, 3e-11, 1e9, rng)
    g = theory.white_pm_phase(epochs, 1.0, rng)
    x_ag, x_ab = pair_series((a, b, g))
    _, failures, checked = await run_series(dut, 1_000_000, x_ag, x_ab, np.full(epochs, 7))
    assert checked, "no level reached 32 pairs"
    assert not failures, "\n".join(failures[:20])


async def theory_case(dut, kind, seed, sigmas):
    """Every pair variance of a level with at least 32 pairs lies in the
    95% interval of the theoretical variance at its equivalent degrees of
    freedom, and the design matches the model.

    The variance and the edf are those of the generator itself, a discrete
    series at tau0 = I, taken exactly from the autocovariance of the second
    differences (theory.level_avar_edf). For random-walk FM with step
    deviation q this gives q^2 (2 m^2 + 1) / (6 m) at m epochs, not the
    continuous m q^2 / 3, and an edf that differs from the Howe
    approximation by up to 8% at the lower levels. The interval is taken
    at the pair count of each level, so it holds for a run of any length."""
    rng = np.random.default_rng(seed)
    epochs = EPOCHS
    make = NOISE[kind]
    tau0_ns = 1e4
    a, b, g = (make(epochs, sigma, tau0_ns, rng) for sigma in sigmas)
    x_ag, x_ab = pair_series((a, b, g))
    design, failures, checked = await run_series(dut, 10, x_ag, x_ab, np.full(epochs, 7))
    pairs_of = {"AG": (0, 2), "BG": (1, 2), "AB": (0, 1)}
    for level in checked:
        result = design[level]
        spacing = level_spacing(level)
        span = level_lag(level) * spacing
        for name, (first, second) in pairs_of.items():
            components = [(kind, sigmas[first], tau0_ns), (kind, sigmas[second], tau0_ns)]
            components += [("white_pm", ROUNDING_NS, tau0_ns)] * ROUNDINGS[name]
            truth, edf = theory.level_avar_edf(components, span, spacing, result["N"], tau0_ns)
            low, high = theory.confidence_interval(truth, edf)
            dut._log.info(f"{kind} level {level} {name}: {result[name]:.4e} in "
                          f"[{low:.4e}, {high:.4e}], edf {edf:.1f}")
            if not low <= result[name] <= high:
                failures.append(f"{kind} level {level} {name}: {result[name]:.4e} outside "
                                f"[{low:.4e}, {high:.4e}] (edf {edf:.1f}, spacing {spacing})")
    assert checked, "no level reached 32 pairs"
    assert not failures, "\n".join(failures[:20])


@cocotb.test()
async def test_theory_white_fm(dut):
    await theory_case(dut, "white_fm", 103, (1e-7, 2e-7, 0.5e-7))


@cocotb.test()
async def test_theory_random_walk_fm(dut):
    await theory_case(dut, "random_walk_fm", 104, (3e-8, 6e-8, 1.5e-8))
