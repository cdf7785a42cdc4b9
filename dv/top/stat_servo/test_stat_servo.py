import os
import sys

import cocotb

sys.path.append(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "stat_common"))

from board_bench import DacSlave  # noqa: E402
from change_plant import ChangePlant, run_change_model  # noqa: E402
from servo import HOLDOVER, Servo, ServoConfig  # noqa: E402
from servo_plant import Plant, rms, run_model, schedule  # noqa: E402
from stat_harness import SRV, StatHarness, phase_words, signed  # noqa: E402

INTERVAL_US = 1_000_000
SRV_CTRL = 0x00
SRV_LOOP = 0x04
CYCLES_PER_EPOCH = 1600
FRAME_CYCLES = 240                   # 49 half periods of 4 cycles and margin
CHANGE_EPOCH = 400                   # 16 epochs into the seventh fit block
NEXT_INTERVAL_WORD = 0xFFF           # interval_next_us stand-in, 0 follows interval_us


async def configure(harness, config):
    await harness.write(SRV, SRV_LOOP, config.fit_log2 << 8 | config.tc_log2)
    await harness.write(SRV, SRV_CTRL, 1)


def interval_ns(plant, epoch):
    if isinstance(plant, ChangePlant):
        return plant.interval_ns(epoch)
    return plant.interval


def interval_next_ns(plant, epoch):
    if isinstance(plant, ChangePlant):
        return plant.interval_next_ns(epoch)
    return plant.interval


async def run_design(dut, plant, modes, config):
    """Closed loop of the design on the plant. Each epoch compares the run
    with a float64 servo fed the same inputs. Returns the mismatches."""
    harness = StatHarness(dut, watchdog=(len(modes) + 4) * CYCLES_PER_EPOCH * 4,
                          interval_us=int(interval_ns(plant, 0) / 1000),
                          start_delay=FRAME_CYCLES + 40)
    await harness.start()
    dac = DacSlave(dut, harness.cycles).start()
    await configure(harness, config)

    shadow = Servo(config)
    stand_in = 0
    mismatches = []
    rates = []
    expected_results = []
    for epoch, mode in enumerate(modes):
        interval = interval_ns(plant, epoch)
        changed = epoch and interval != interval_ns(plant, epoch - 1)
        interval_next = interval_next_ns(plant, epoch)
        harness.interval_us = int(interval / 1000)
        await harness.tick(interval_changed=changed)
        if epoch:
            # The frame of this tick carries the code of the last run.
            await harness.cycles.wait(FRAME_CYCLES)
            if len(dac.frames) < epoch + 1:
                mismatches.append(f"epoch {epoch}: no DAC frame after its tick")
                break
            code = dac.frames[epoch][2]
            last = expected_results[-1]
            if code != last.dac:
                if abs(code - last.dac) == 1 and shadow.near_boundary(last):
                    # Either floor is within the program's accuracy. Follow
                    # the design's code and check its rate against it.
                    shadow.dac_prev = code
                    if abs(rates[-1] - shadow.rate(last, code)) > 2:
                        mismatches.append(f"epoch {epoch - 1}: rate {rates[-1]} with DAC {code}, "
                                          f"model {shadow.rate(last, code)}")
                else:
                    mismatches.append(f"epoch {epoch - 1}: DAC {code}, model {last.dac}")
            elif abs(rates[-1] - last.rate) > 2:
                mismatches.append(f"epoch {epoch - 1}: rate {rates[-1]}, model {last.rate}")
            plant.advance(code, rates[-1])
        valid = mode != HOLDOVER
        error = plant.measured(epoch)
        if changed:
            # The case itself must meet a part-full block and a fitted slope.
            block = 1 << config.fit_log2
            dut._log.info(f"change at epoch {epoch}: {shadow.fit_count} epochs into the "
                          f"block, model slope {shadow.slope:.4e} per us")
            if not 0 < shadow.fit_count < block or shadow.slope == 0.0:
                mismatches.append(f"epoch {epoch}: the change met {shadow.fit_count} epochs "
                                  f"of the block and slope {shadow.slope}")
        words = phase_words(0, 0, 0, 0, e_t=error, e_t_valid=valid, mode=mode,
                            pulse=valid, residual=error)
        if epoch + 1 < len(modes):
            # The announcement for the next tick goes in ahead of it.
            upcoming = interval_next_ns(plant, epoch + 1)
            announced = 0 if upcoming == interval_ns(plant, epoch + 1) else int(upcoming / 1000)
            if announced != stand_in:
                words[NEXT_INTERVAL_WORD] = announced
                stand_in = announced
        await harness.run(words)
        rate = signed(int(dut.loop_rate.value), 32)
        rates.append(rate)
        expected_results.append(shadow.epoch(mode, error, valid, error, False, False,
                                             interval, interval_next_ns=interval_next))
        if not int(dut.loop_rate_enable.value):
            mismatches.append(f"epoch {epoch}: loop_rate_enable low")
    if dac.errors:
        mismatches += dac.errors
    if harness.steps or harness.slews:
        mismatches.append(f"acquisition requests outside acquisition: {harness.steps} "
                          f"{harness.slews}")
    return mismatches


RUNS = {}


async def scenario(dut, name, tracking, holdover, seed, intervals_us=None):
    """Design and model runs of one case, kept for the tests that read
    them, so that a case is simulated once per run of the suite."""
    if name not in RUNS:
        config = ServoConfig(tc_log2=4, fit_log2=6)
        modes = schedule(tracking, holdover)
        if intervals_us is None:
            model, _ = run_model(Plant(len(modes), config=config, seed=seed), modes, config)
            plant = Plant(len(modes), config=config, seed=seed)
        else:
            model, _ = run_change_model(ChangePlant(intervals_us, config=config, seed=seed),
                                        modes, config)
            plant = ChangePlant(intervals_us, config=config, seed=seed)
        mismatches = await run_design(dut, plant, modes, config)
        RUNS[name] = (plant, model, mismatches)
    return RUNS[name]


@cocotb.test()
async def test_steady_state(dut):
    # tau = 16 epochs, 2 ns white GNSS noise, 5% EFC gain error, 400 epochs
    # at 1 s. The rms time error over epochs 100 to 399 is compared, and
    # every run's DAC code and rate with the model fed the same inputs.
    plant, model, mismatches = await scenario(dut, "steady", 400, 0, 11)
    design_rms = rms(plant.x[100:400])
    model_rms = rms(model.x[100:400])
    dut._log.info(f"steady-state rms time error: design {design_rms:.4f} ns, "
                  f"model {model_rms:.4f} ns")
    assert not mismatches, "\n".join(mismatches[:20])
    assert abs(design_rms / model_rms - 1.0) <= 0.10, \
        f"rms time error {design_rms:.4f} ns, model {model_rms:.4f} ns"


def check_holdover_error(dut, plant, model, case):
    """The time error at the end of holdover within 1.2 times the model's."""
    design_error = abs(plant.x[-1])
    model_error = abs(model.x[-1])
    dut._log.info(f"time error after 500 holdover epochs{case}: design "
                  f"{plant.x[-1]:.3f} ns, model {model.x[-1]:.3f} ns")
    assert design_error <= 1.2 * model_error, \
        f"holdover error {design_error:.3f} ns, model {model_error:.3f} ns"


@cocotb.test()
async def test_holdover(dut):
    # 400 tracking epochs with 4e-14 aging per epoch, so the fit of 64
    # epochs has a slope, then 500 epochs of holdover. The time error at
    # the end must be within 1.2 times the model's.
    plant, model, _ = await scenario(dut, "holdover", 400, 500, 12)
    check_holdover_error(dut, plant, model, "")


@cocotb.test()
async def test_holdover_runs(dut):
    # The holdover case run by run: DAC code and rate of every run against
    # the model fed the same inputs.
    _, _, mismatches = await scenario(dut, "holdover", 400, 500, 12)
    assert not mismatches, "\n".join(mismatches[:20])


def change_intervals():
    return [1_000_000] * CHANGE_EPOCH + [100_000] * 560


@cocotb.test()
async def test_holdover_across_change(dut):
    # 400 tracking epochs at 1 s with 4e-14 aging per second, a change to
    # 100 ms at a tick 16 epochs into a fit block, 60 more tracking epochs
    # (a block that spanned the change would end after 48 of them), then 500
    # epochs of holdover. The time error at the end must be within 1.2
    # times the model's.
    plant, model, _ = await scenario(dut, "change", 460, 500, 15, change_intervals())
    check_holdover_error(dut, plant, model, " across a change")


@cocotb.test()
async def test_change_runs(dut):
    # The case across a change run by run: DAC code and rate of every run
    # against the model fed the same inputs, the interval of its tick and
    # the interval that the next tick puts in force.
    _, _, mismatches = await scenario(dut, "change", 460, 500, 15, change_intervals())
    assert not mismatches, "\n".join(mismatches[:20])
