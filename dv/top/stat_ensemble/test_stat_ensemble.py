import math
import os
import sys

import cocotb
import numpy as np

sys.path.append(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "stat_common"))

import theory  # noqa: E402
from allan import AllanEstimator, binary32_bits, binary32_value  # noqa: E402
from ensemble import ONE, Ensemble, EnsembleConfig  # noqa: E402
from stat_harness import ENS, SRV, StatHarness, phase_words, signed  # noqa: E402

N_TAU = int(os.environ.get("STAT_N_TAU", "11"))
FINE = 65536.0
PHASE_LSB_NS = 2.0 ** -32
TIME_TOLERANCE_NS = 1e-3
CYCLES_PER_EPOCH = 3200
INTERVAL_US = 10
ACQUISITION = 1
TIME_EPOCHS = int(os.environ.get("STAT_ENSEMBLE_EPOCHS", "2000"))

# ENSEMBLE REGISTERS
CAP = 0x000
KSIGMA2 = 0x004
GAINS = 0x008
DROP_EPOCHS = 0x00C
MIN_PAIRS = 0x010
STATUS = 0x018
WEIGHT_ERRORS = 0x01C
PHASE = 0x024
DROPS = 0x060
DEFAULT_AVAR = 0x040


def weight_tolerance(weights):
    # An Allan result may differ from its float64 value by 1e-6, which
    # moves a pair of weights by up to 2e-6 w_A w_B, plus the program's
    # 2 LSB on each raw weight.
    return 4 + math.ceil(2e-6 * weights[0] * weights[1] / ONE)


def member(j, offset):
    return 0x100 + 32 * j + offset


async def configure(harness, config):
    await harness.write(ENS, CAP, config.cap)
    await harness.write(ENS, KSIGMA2, config.ksigma2)
    await harness.write(ENS, GAINS, config.kr << 8 | config.kf)
    await harness.write(ENS, DROP_EPOCHS, config.drop_epochs)
    await harness.write(ENS, MIN_PAIRS, config.min_pairs)
    for j, value in enumerate(config.default_avar):
        await harness.write(ENS, DEFAULT_AVAR + 4 * j, binary32_bits(value))
    # The servo runs in acquisition without a residual, so it holds the DAC
    # at D_base and the ensemble sees no feed-forward.
    await harness.write(SRV, 0x00, 1)


def sources(epochs, sigmas, seed, b_step=None):
    """Phases of A, B and GNSS in ns as white FM, with an optional
    frequency step of B (epoch, fractional step)."""
    rng = np.random.default_rng(seed)
    a, b, g = (theory.white_fm_phase(epochs, sigma, INTERVAL_US * 1e3, rng) for sigma in sigmas)
    if b_step is not None:
        at, size = b_step
        ramp = np.maximum(0, np.arange(epochs) - at) * size * INTERVAL_US * 1e3
        b = b + ramp
    x_ag = np.round((a - g) * FINE).astype(np.int64)
    x_ab = np.round((a - b) * FINE).astype(np.int64)
    return x_ag, x_ag - x_ab, x_ab


async def run_ensemble(dut, config, series, check_epoch=None):
    """Drives the epochs, runs the Allan and ensemble models on the same
    words, and compares x0, the weights and the drops at every epoch."""
    x_ag, x_bg, x_ab = series
    epochs = len(x_ag)
    harness = StatHarness(dut, watchdog=(epochs + 8) * CYCLES_PER_EPOCH, interval_us=INTERVAL_US,
                          start_delay=40)
    await harness.start()
    await configure(harness, config)
    config.default_avar = [binary32_value(binary32_bits(value)) for value in config.default_avar]
    allan = AllanEstimator(N_TAU, INTERVAL_US, floor=binary32_value(0x0D800000))
    model = Ensemble(config, INTERVAL_US)
    failures = []
    worst = 0.0
    history = []
    for epoch in range(epochs):
        allan.epoch(int(x_ag[epoch]), int(x_bg[epoch]), int(x_ab[epoch]), 7)
        level0 = allan.results[0]
        model.epoch(x_ag[epoch] / FINE, x_bg[epoch] / FINE, x_ab[epoch] / FINE, 7,
                    level0["A"], level0["B"], level0["N"], config.dac_base)
        words = phase_words(int(x_ag[epoch]), int(x_bg[epoch]), int(x_ab[epoch]), 7,
                            mode=ACQUISITION)
        await harness.epoch(words)

        x0 = signed(await harness.read64(ENS, PHASE), 64) * PHASE_LSB_NS
        weights = [await harness.read(ENS, member(j, 0)) & 0x7FFFFFFF for j in range(2)]
        status = await harness.read(ENS, STATUS)
        error = x0 - model.x0
        worst = max(worst, abs(error))
        history.append((epoch, x0, model.x0, weights, list(model.w), status & 0xFF))
        if abs(error) > TIME_TOLERANCE_NS:
            failures.append(f"epoch {epoch}: x0 {x0:.6f} ns, model {model.x0:.6f} ns")
        total = sum(weights)
        if total != (0 if model.status["coast"] else ONE):
            failures.append(f"epoch {epoch}: weight sum {total}, weights {weights}")
        if any(abs(seen - expected) > weight_tolerance(model.w)
               for seen, expected in zip(weights, model.w)):
            failures.append(f"epoch {epoch}: weights {weights}, model {model.w}")
        dropped = [j for j in range(2) if model.drop[j]]
        seen_dropped = [j for j in range(2) if (status >> j) & 1]
        if seen_dropped != dropped:
            failures.append(f"epoch {epoch}: dropped members {seen_dropped}, model {dropped}")
        if check_epoch is not None:
            check_epoch(epoch, weights, model, failures)
        if len(failures) > 20:
            break

    drops = [await harness.read(ENS, DROPS + 4 * j) for j in range(2)]
    if drops != model.drops:
        failures.append(f"DROPS {drops}, model {model.drops}")
    if harness.drops != sum(model.drops):
        failures.append(f"member_drop pulsed {harness.drops} times, model {sum(model.drops)}")
    errors = await harness.read(ENS, WEIGHT_ERRORS)
    if errors:
        failures.append(f"WEIGHT_ERRORS {errors}")
    dut._log.info(f"{epochs} epochs, worst x0 difference {worst * 1e3:.4f} ps, "
                  f"drops {drops}, model {model.drops}")
    return failures, history


@cocotb.test()
async def test_ensemble_time(dut):
    # White FM on A, B and GNSS at 10 us, cap 2^30. The
    # default variances are near the true ones, so the first prediction of
    # B does not look like a step.
    config = EnsembleConfig(default_avar=(4e-16, 9e-16))
    series = sources(TIME_EPOCHS, (2e-8, 3e-8, 1e-8), 201)
    failures, _ = await run_ensemble(dut, config, series)
    assert not failures, "\n".join(failures[:20])


@cocotb.test()
async def test_cap_b_step(dut):
    # A is three times quieter than B, so its raw weight of 0.9 is held at a
    # cap of 0.7. B steps by 1e-4 at epoch 200. GNSS must pin the step on B,
    # A alone then carries 2^30 until B returns after DROP_EPOCHS.
    # The noise levels lie a hundred times above those of the first case so
    # that both variances at 10 us (about 100 and 900 ps^2) stand well above
    # the step test's variance floor of 5.5 ps^2. Below it both members weigh
    # the same and the cap never acts.
    cap = int(0.7 * ONE)
    config = EnsembleConfig(cap=cap, default_avar=(1e-12, 9e-12))
    series = sources(400, (1e-6, 3e-6, 1e-6), 202, b_step=(200, 1e-4))
    state = {"capped": 0, "alone": 0}

    def check(epoch, weights, model, failures):
        if model.drop[1] and weights == [ONE, 0]:
            state["alone"] += 1
        if model.status["active"] == [True, True] and weights[0] == cap:
            state["capped"] += 1

    failures, _ = await run_ensemble(dut, config, series, check)
    if not state["capped"]:
        failures.append("the cap never held A's weight")
    if not state["alone"]:
        failures.append("A never carried 2^30 while B was dropped")
    assert not failures, "\n".join(failures[:20])
