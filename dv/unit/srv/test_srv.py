import copy
import os
import sys

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "stat"))
import servo  # noqa: E402
import stat_bench  # noqa: E402
from srv_model import ACQUIRE, HOLDOVER, TRACK, Plant, PlantState, ServoModel  # noqa: E402
from stat_bench import WINDOW_ALU, WINDOW_SRV, StatBench  # noqa: E402
from testbench import start_watchdog  # noqa: E402

REG_CTRL = 0x00
REG_LOOP = 0x04
REG_EFC_GAIN = 0x08
REG_DAC_MIN = 0x0C
REG_DAC_MAX = 0x10
REG_DAC_BASE = 0x14
REG_SLEW_BOUND_LOW = 0x18
REG_SLEW_BOUND_HIGH = 0x1C
REG_ACQ_THRESHOLD = 0x20
REG_SPI_DIV = 0x24
REG_STATUS = 0x30
REG_DAC_CODE = 0x34
REG_RATE = 0x38
REG_DAC_LIMIT_COUNT = 0x3C
REG_DAC_UPDATE_COUNT = 0x40
REG_STEP_COUNT = 0x44
REG_SLEW_COUNT = 0x48
REG_ALU_WORST = 0x14

STATUS_HELD = 1 << 4

PM_ALL_VALID = 0xF
NEXT_INTERVAL_WORD = 0xFFF  # stand-in for the grid's announced interval


def epoch_words(mode, valid, x_ag, e_t, pm_valid=None):
    """The load/store words of one epoch of the single-member servo: the
    reference's mode and validity, x_AG, and e_T as the error, residual and
    offset. The phase flags are all valid with a valid reading by default."""
    if pm_valid is None:
        pm_valid = PM_ALL_VALID if valid else 0
    return {
        stat_bench.LS_PM_VALID: pm_valid,
        stat_bench.LS_PM_X_AG: x_ag,
        stat_bench.LS_PM_X_AB: 0,
        stat_bench.LS_PM_X_BG: 0,
        stat_bench.LS_PM_E_T: e_t,
        stat_bench.LS_GREF_STATUS: mode | (int(valid) << 2),
        stat_bench.LS_GREF_RESIDUAL: e_t,
        stat_bench.LS_GREF_OFFSET: e_t,
    }


class ReferenceServo:
    """The project's float64 servo model behind the interface of ServoModel."""

    def __init__(self, tc_log2, fit_log2, interval_us=1_000_000):
        self.servo = servo.Servo(servo.ServoConfig(tc_log2=tc_log2, fit_log2=fit_log2))
        self.bound = self.servo.config.slew_bound
        self.interval_us = interval_us

    def set_interval(self, interval_us):
        self.interval_us = interval_us

    def epoch(self, mode, e_t=None, residual=None, slewing=False, next_interval_us=None):
        next_us = self.interval_us if next_interval_us is None else next_interval_us
        result = self.servo.epoch(mode, e_t or 0, e_t is not None, residual or 0,
                                  residual is not None, slewing, self.interval_us * 1000.0,
                                  interval_next_ns=next_us * 1000.0)
        slew = None if result.slew is None else (result.slew[1], result.slew[2])
        return result.rate, result.dac, result.step, slew


class Loop:
    """Runs the design and the float64 model side by side on one plant each."""

    def __init__(self, bench, model, plant, tod_offset=0.0):
        self.bench = bench
        self.model = model
        self.plant = plant
        self.rtl = PlantState(plant, tod_offset)
        self.ref = PlantState(plant, tod_offset)
        self.pending_rtl = (0, None, None, None)
        self.pending_ref = (0, None, None, None)
        self.epoch = 0
        self.errors_rtl = []
        self.errors_ref = []
        self.worst_cycles = 0
        # epochs for which tod_slewing stays high after a slew request
        self.slew_left_rtl = 0
        self.slew_left_ref = 0
        self.slewing_last_ref = False

    async def run(self, epochs, mode=TRACK, white_fm=None, gnss=None, interval_us=None,
                  announce=None):
        """With `announce` the last epoch of the run is the one before a change
        to that interval, and its tick announces it."""
        bench = self.bench
        if interval_us is not None:
            # in force from the next tick, over the interval that tick opens
            await bench.put({NEXT_INTERVAL_WORD: 0})
            bench.dut.interval_us.value = interval_us
            self.model.set_interval(interval_us)
            self.rtl.interval_ns = self.ref.interval_ns = interval_us * 1000.0
        fm = np.zeros(epochs) if white_fm is None else white_fm
        gn = np.zeros(epochs) if gnss is None else gnss
        for index in range(epochs):
            # tick: the outputs of the last epoch take effect
            self.rtl.apply(*self.pending_rtl, self.model.bound)
            self.ref.apply(*self.pending_ref, self.model.bound)
            if self.pending_rtl[3] is not None:
                self.slew_left_rtl = 2
            if self.pending_ref[3] is not None:
                self.slew_left_ref = 2
            slewing_rtl = self.slew_left_rtl > 0
            slewing_ref = self.slew_left_ref > 0
            self.slew_left_rtl = max(0, self.slew_left_rtl - 1)
            self.slew_left_ref = max(0, self.slew_left_ref - 1)

            next_us = None
            if announce is not None and index == epochs - 1:
                next_us = announce
                await bench.put({NEXT_INTERVAL_WORD: announce})
            valid = mode != HOLDOVER
            x_ag, e_t = self.rtl.measure(gn[index])
            words = epoch_words(mode, valid, x_ag, e_t)
            steps, slews = len(bench.steps), len(bench.slews)
            rate, cycles = await bench.epoch(words, slewing=slewing_rtl)
            self.worst_cycles = max(self.worst_cycles, cycles)
            step = bench.steps[-1] if len(bench.steps) > steps else None
            slew = bench.slews[-1][:2] if len(bench.slews) > slews else None
            dac = int(bench.dut.u_srv.request_reg.value)
            self.pending_rtl = (rate, dac, step, slew)

            _, e_t_ref = self.ref.measure(gn[index])
            # a slew seen since the previous tick counts
            self.pending_ref = self.model.epoch(
                mode, e_t_ref if valid else None, e_t_ref if valid else None,
                slewing_ref or self.slewing_last_ref, next_interval_us=next_us)
            self.slewing_last_ref = slewing_ref

            self.rtl.dac = bench.dac.code if bench.dac.code is not None else self.rtl.dac
            self.rtl.advance(fm[index])
            self.ref.advance(fm[index])
            self.errors_rtl.append(self.rtl.tod)
            self.errors_ref.append(self.ref.tod)
            self.epoch += 1


async def make_bench(dut, cycles=3_000_000):
    bench = StatBench(dut)
    start_watchdog(dut.clk, cycles)
    await bench.start()
    return bench


def rms(values):
    return float(np.sqrt(np.mean(np.square(values))))


async def configure(bench, tc_log2=4, fit_log2=5, **config):
    await bench.write(WINDOW_SRV, REG_LOOP, tc_log2 | (fit_log2 << 8))
    for name, value in config.items():
        await bench.write(WINDOW_SRV, globals()["REG_" + name.upper()], value)
    await bench.write(WINDOW_SRV, REG_CTRL, 1)


@cocotb.test()
async def test_loop_response(dut):
    """Response to a 40 ns time offset at time constants 16 and 4,096."""
    bench = await make_bench(dut)
    for tc_log2, epochs in ((4, 120), (12, 60)):
        await bench.restart()
        await configure(bench, tc_log2=tc_log2)
        model = ServoModel(tc_log2=tc_log2, fit_log2=5)
        plant = Plant(1, offset=0.0, white_fm=0.0, gnss_noise=0.0)
        loop = Loop(bench, model, plant, tod_offset=40.0)
        await loop.run(epochs)
        rtl, ref = np.array(loop.errors_rtl), np.array(loop.errors_ref)
        worst = float(np.max(np.abs(rtl - ref)))
        dut._log.info("time constant 2^%d: error %.2f ns after %d epochs, model %.2f ns, "
                      "largest difference %.3f ns", tc_log2, rtl[-1], epochs, ref[-1], worst)
        assert worst < 0.05 + 0.01 * 40.0, f"response differs from the model by {worst:.3f} ns"
        # the loop must actually pull the offset in
        assert abs(rtl[-1]) < abs(rtl[0])
    await report_cycles(bench, dut)


@cocotb.test()
async def test_steady_state(dut):
    """Steady-state rms time error within 10% of the model under identical noise."""
    bench = await make_bench(dut)
    await configure(bench, tc_log2=4)
    epochs, settle = 520, 120
    plant = Plant(2, offset=3e-10, white_fm=2e-11, gnss_noise=2.0)
    white_fm, gnss = plant.noise(epochs)
    loop = Loop(bench, ServoModel(tc_log2=4, fit_log2=5), plant)
    await loop.run(epochs, white_fm=white_fm, gnss=gnss)
    rms_rtl = rms(loop.errors_rtl[settle:])
    rms_ref = rms(loop.errors_ref[settle:])
    dut._log.info("steady state over %d epochs: rms time error %.3f ns, model %.3f ns (ratio %.3f)",
                  epochs - settle, rms_rtl, rms_ref, rms_rtl / rms_ref)
    assert abs(rms_rtl / rms_ref - 1.0) <= 0.10
    assert not bench.dac.errors, bench.dac.errors
    await report_cycles(bench, dut)


@cocotb.test()
async def test_holdover(dut):
    """500 epochs of holdover on the aging fit, error within 1.2 times the model's."""
    bench = await make_bench(dut)
    await configure(bench, tc_log2=4, fit_log2=5)
    track, hold = 160, 500
    plant = Plant(3, offset=2e-10, aging=4e-14, white_fm=1e-12, gnss_noise=0.5)
    white_fm, gnss = plant.noise(track + hold)
    loop = Loop(bench, ServoModel(tc_log2=4, fit_log2=5), plant)
    await loop.run(track, white_fm=white_fm[:track], gnss=gnss[:track])
    start_rtl, start_ref = loop.errors_rtl[-1], loop.errors_ref[-1]
    await loop.run(hold, mode=HOLDOVER, white_fm=white_fm[track:], gnss=gnss[track:])
    end_rtl, end_ref = loop.errors_rtl[-1], loop.errors_ref[-1]
    dut._log.info("holdover: time error %.3f ns after %d epochs (from %.3f), model %.3f ns "
                  "(from %.3f)", end_rtl, hold, start_rtl, end_ref, start_ref)
    assert abs(end_rtl) <= 1.2 * abs(end_ref)
    status = await bench.read(WINDOW_SRV, REG_STATUS)
    assert status & (1 << 3), "holdover not reported"
    await report_cycles(bench, dut)


@cocotb.test()
async def test_interval_change_holdover(dut):
    """A change from 1 s to 500 ms in mid-block, then 500 epochs of holdover."""
    bench = await make_bench(dut, cycles=4_000_000)
    await configure(bench, tc_log2=4, fit_log2=5)
    before, after, hold = 176, 24, 500
    plant = Plant(7, offset=2e-10, aging=4e-14, white_fm=1e-12, gnss_noise=0.5)
    white_fm, gnss = plant.noise(before + after + hold)
    reference = ReferenceServo(tc_log2=4, fit_log2=5)
    loop = Loop(bench, reference, plant)

    # five blocks of 32 at 1 s, then the change half way into the sixth
    await loop.run(before, white_fm=white_fm[:before], gnss=gnss[:before], announce=500_000)
    slope_before = reference.servo.slope
    await loop.run(after, white_fm=white_fm[before:before + after],
                   gnss=gnss[before:before + after], interval_us=500_000)
    assert reference.servo.slope == slope_before, "case must hold over on the slope fitted at 1 s"
    assert reference.servo.fit_count == after, "case must end tracking in mid-block"
    start_rtl, start_ref = loop.errors_rtl[-1], loop.errors_ref[-1]

    await loop.run(hold, mode=HOLDOVER, white_fm=white_fm[before + after:],
                   gnss=gnss[before + after:])
    end_rtl, end_ref = loop.errors_rtl[-1], loop.errors_ref[-1]
    dut._log.info("holdover at 500 ms after a change: time error %.3f ns after %d epochs "
                  "(from %.3f), model %.3f ns (from %.3f), slope %.3e per us",
                  end_rtl, hold, start_rtl, end_ref, start_ref, reference.servo.slope)
    assert abs(end_rtl) <= 1.2 * abs(end_ref)
    await report_cycles(bench, dut)


def fallback_ensemble(dut):
    """x_EG (r40) and f_A (r42) as the fallback program left them."""
    regs = dut.u_alu.u_regfile.regs_reg
    return (stat_bench.signed(int(regs[40].value), 64),
            stat_bench.signed(int(regs[42].value), 64))


@cocotb.test()
async def test_fallback_interval_change(dut):
    """Ensemble time of the fallback program across changes of the interval."""
    bench = await make_bench(dut, cycles=1_500_000)
    gain, dac_base = 2_000_003, 0x80000
    rng = np.random.default_rng(11)

    # (interval in force from the segment's first tick, epochs), with a
    # reset in between that must start the ensemble on A's time again
    runs = [
        [(1_000_000, 12), (250_000, 10), (1_000_000, 10)],
        [(1_000_000, 1), (100_000, 6)],
    ]
    worst = 0.0
    for segments in runs:
        await bench.restart()
        await configure(bench, tc_log2=4, efc_gain=gain, dac_base=dac_base)
        phase_ns = 0.0                  # A against the ensemble, from the formula
        e_t = round(6.0 * 65536)        # walks the DAC a few hundred codes an epoch
        for interval_us, epochs in segments:
            bench.dut.interval_us.value = interval_us
            for _ in range(epochs):
                x_ag = int(rng.integers(-(1 << 30), 1 << 30))
                words = epoch_words(TRACK, True, x_ag, e_t)
                frames = len(bench.dac.frames)
                await bench.epoch(words)

                # the code sent at this tick is in force over the interval it opens
                assert len(bench.dac.frames) == frames + 1, "no DAC frame after the tick"
                code = bench.dac.code
                x_eg, f_a = fallback_ensemble(dut)
                expected_f = (code - dac_base) * gain
                expected_x = x_ag - phase_ns * 65536.0
                error = x_eg - expected_x
                worst = max(worst, abs(error))
                assert f_a == expected_f, f"f_A {f_a}, expected {expected_f} for code {code:#x}"
                # Each interval's phase is floored to 2^-32 ns and Q to fine
                # units, so x_EG may sit up to one fine unit and a little above.
                assert -0.01 <= error <= 1.01, (
                    f"x_EG {x_eg} against {expected_x:.2f} at {interval_us} us, "
                    f"{error:.2f} fine units off")
                phase_ns += expected_f * 2.0**-64 * interval_us * 1000.0
        assert phase_ns != 0.0, "case must steer the DAC"
    assert not bench.dac.errors, bench.dac.errors
    dut._log.info("fallback ensemble: largest error of x_EG %.3f fine units", worst)
    await report_cycles(bench, dut)


@cocotb.test()
async def test_terms_across_change(dut):
    """Every servo term is formed with the interval of the next epoch across changes."""
    bench = await make_bench(dut)
    await configure(bench, tc_log2=4, fit_log2=4)
    model = ServoModel(tc_log2=4, fit_log2=4)
    rng = np.random.default_rng(11)

    # The last epoch of each phase announces the interval of the next one.
    phases = [
        (TRACK, 1_000_000, 20),
        (TRACK, 500_000, 4),
        (HOLDOVER, 1_000_000, 3),
        (HOLDOVER, 200_000, 3),
        (HOLDOVER, 10, 2),
    ]
    announcing = 0
    for number, (mode, interval_us, epochs) in enumerate(phases):
        following = phases[number + 1][1] if number + 1 < len(phases) else interval_us
        dut.interval_us.value = interval_us
        model.set_interval(interval_us)
        for index in range(epochs):
            next_us = following if index == epochs - 1 else interval_us
            await bench.put({NEXT_INTERVAL_WORD: next_us})
            valid = mode != HOLDOVER
            e_t = int(round((30.0 + rng.normal(0.0, 5.0)) * 65536)) if valid else None
            words = epoch_words(mode, valid, 0, e_t or 0)
            stale = copy.deepcopy(model)
            rate_stale, dac_stale, _, _ = stale.epoch(mode, e_t, e_t, False)
            rate_ref, dac_ref, _, _ = model.epoch(mode, e_t, e_t, False, next_interval_us=next_us)
            rate, _ = await bench.epoch(words)
            dac = int(dut.u_srv.request_reg.value)
            where = f"{interval_us} us epoch {index} (next {next_us} us)"
            if next_us != interval_us:
                # steering of rate and code together, in 2^-48
                apart = (rate_stale - rate_ref) + (dac_stale - dac_ref) * model.g * 2.0**48
                announcing += 1
                dut._log.info("%s, mode %d: rate %d DAC %#x, model %d %#x, with the interval "
                              "in force %d %#x", where, mode, rate, dac, rate_ref, dac_ref,
                              rate_stale, dac_stale)
                assert abs(apart) > 100, "case does not tell the two intervals apart"
            if dac != dac_ref:
                # Near an integer quotient either code conforms, and the rate follows it.
                quotient = -model.integrator / model.g
                margin = 5e-6 / (next_us * 1000.0 * model.g)
                assert abs(quotient - round(quotient)) <= margin and abs(dac - dac_ref) == 1, (
                    f"{where}: DAC {dac:#x}, model {dac_ref:#x}")
                rate_ref += round(model.g * (dac_ref - dac) * 2.0**48)
            assert abs(rate - rate_ref) <= 2, f"{where}: rate {rate}, model {rate_ref}"
    assert model.slope != 0.0, "case must hold over on a fitted slope"
    assert announcing == len(phases) - 1
    await report_cycles(bench, dut)


ST_FIT_INDEX = 0x05          # program state words, from 0x140
ST_SLOPE = 0x06


def fit_state(dut):
    """Epochs in the block and the slope a (fraction per us) as the program
    left them in its state words."""
    storage = dut.u_srv.u_state.g_flops.storage
    count = int(storage[ST_FIT_INDEX].value)
    slope = stat_bench.signed(int(storage[ST_SLOPE].value), 64) * 2.0**-96
    return count, slope


def slope_margin(slope, n, interval_us):
    """Distance allowed between the program's slope and the model's. The
    program's F lies within 5e-6 / I of the float64 one, which moves a
    least-squares slope over N epochs by up to 3N / (N^2 - 1) of that, and
    floor(F / 2^8) by less than 2^-56 an epoch. The program then forms a
    within a relative 2^-29 and 2 LSB."""
    per_epoch = 3.0 * n / (n * n - 1) * 5e-6 / (interval_us * 1000.0) + 2.0**-56
    return per_epoch / interval_us + abs(slope) * 2.0**-29 + 2 * 2.0**-96


@cocotb.test()
async def test_fit_log2_change(dut):
    """A change of FIT_LOG2 in mid-block restarts the aging fit block, also
    when it was made with ENABLE clear, and the next block completes at the
    new N."""
    bench = await make_bench(dut)
    model = ServoModel(tc_log2=4, fit_log2=6)
    reference = ReferenceServo(tc_log2=4, fit_log2=6)
    await configure(bench, tc_log2=4, fit_log2=6)

    # (FIT_LOG2, ENABLE, epochs), each written before the phase's first tick
    phases = [
        (6, 1, 40),
        (4, 1, 20),             # below the count of the block in progress
        (5, 1, 42),             # above it
        (4, 0, 2),
        (4, 1, 20),             # restarts at the first epoch that adds
        (5, 0, 1),
        (4, 0, 1),
        (4, 1, 14),             # back to the block's own h, which runs on
    ]
    wrong = []
    completed = []              # (epoch, FIT_LOG2) of each block the model completed
    slope_n = 16                # N of the block that gave the model's slope
    closest = 0.0               # largest slope difference as a share of its margin
    epoch = 0
    for h, enabled, epochs in phases:
        await bench.write(WINDOW_SRV, REG_LOOP, 4 | (h << 8))
        await bench.write(WINDOW_SRV, REG_CTRL, enabled)
        model.h = reference.servo.config.fit_log2 = h
        for _ in range(epochs):
            # a ramp, so that every block fits a slope of its own
            e_t = int(round((20.0 + 0.5 * epoch) * 65536))
            words = epoch_words(TRACK, True, e_t, e_t)
            await bench.epoch(words)
            slope_before = model.slope
            if enabled:
                model.epoch(TRACK, e_t, e_t, False)
                reference.epoch(TRACK, e_t, e_t, False)
                assert model.updated, f"epoch {epoch} does not update the integrator"
            else:
                reference.servo.idle(reference.interval_us * 1000.0)
            if model.slope != slope_before:
                completed.append((epoch, h))
                slope_n = 1 << h
            count, slope = fit_state(dut)
            count_ref = len(model.fit_values)
            margin = slope_margin(model.slope, slope_n, model.interval_us)
            closest = max(closest, abs(slope - model.slope) / margin)
            if count != count_ref or abs(slope - model.slope) > margin:
                wrong.append(f"epoch {epoch} (FIT_LOG2 {h}, ENABLE {enabled}): count {count}, "
                             f"slope {slope:.6e}, model {count_ref}, {model.slope:.6e}")

            # the project's float64 model keeps the same blocks
            servo_fit = reference.servo
            if (servo_fit.fit_count != count_ref
                    or abs(servo_fit.slope - model.slope) > margin):
                wrong.append(f"epoch {epoch}: float64 model count {servo_fit.fit_count}, "
                             f"slope {servo_fit.slope:.6e}, unit model {count_ref}, "
                             f"{model.slope:.6e}")
            epoch += 1

    dut._log.info("FIT_LOG2 changes: blocks completed in the model at epochs %s, "
                  "%d of %d epochs differ, slopes within %.1e of their margin", completed,
                  len(wrong), epoch, closest)
    for line in wrong[:6]:
        dut._log.info("%s", line)
    assert [h for _, h in completed] == [4, 5, 4, 4], f"case must complete {completed}"
    assert not wrong, f"{len(wrong)} epochs differ from the model, first {wrong[0]}"
    await report_cycles(bench, dut)


@cocotb.test()
async def test_acquisition(dut):
    """A lagging ToD is stepped forward and a leading one slewed back."""
    bench = await make_bench(dut)
    for offset in (-5000.0, 300.0):
        await bench.restart()
        await configure(bench, tc_log2=4, slew_bound_low=3 << 30, slew_bound_high=0)
        model = ServoModel(tc_log2=4, fit_log2=5, slew_bound=3 << 30)
        plant = Plant(4, offset=0.0, white_fm=0.0, gnss_noise=0.0)
        loop = Loop(bench, model, plant, tod_offset=offset)
        steps, slews = len(bench.steps), len(bench.slews)
        await loop.run(6, mode=ACQUIRE)
        dut._log.info("acquisition from %.0f ns: steps %s, slews %s, time error %.3f ns",
                      offset, bench.steps[steps:], bench.slews[slews:], loop.errors_rtl[-1])
        if offset < 0:
            assert len(bench.steps) - steps == 1 and len(bench.slews) == slews
        else:
            assert len(bench.slews) - slews == 1 and len(bench.steps) == steps
            assert bench.slews[-1][2] == 1, "slew must be negative"
        assert abs(loop.errors_rtl[-1]) < 0.01
        assert abs(loop.errors_rtl[-1] - loop.errors_ref[-1]) < 0.01


# Epoch kinds of a request plan: acquisition, tracking, holdover, and an
# acquisition epoch with ENABLE clear.
PLAN_MODES = {"a": ACQUIRE, "t": TRACK, "h": HOLDOVER, "d": ACQUIRE}


def acquisition_only_requests(plan, residuals):
    """Epochs that would request if the two skipped epochs were counted in
    acquisition alone, to show that a plan tells the two countings apart."""
    threshold = ServoModel().threshold
    requests, wait = [], 0
    for index, (kind, residual) in enumerate(zip(plan, residuals)):
        if kind != "a":
            continue
        if wait:
            wait -= 1
        elif residual is not None and abs(residual) > threshold:
            requests.append(index)
            wait = 2
    return requests


async def run_request_plan(bench, name, plan, residuals):
    """Runs a plan of epochs with the given residuals (fine units, None for no
    pulse). Returns the epochs that request in the design and in the unit
    model, and the epochs where the two differ."""
    await bench.restart()
    await configure(bench, tc_log2=4)
    model = ServoModel(tc_log2=4, fit_log2=5)
    enabled = True
    design, reference, wrong = [], [], []
    for index, (kind, residual) in enumerate(zip(plan, residuals)):
        mode = PLAN_MODES[kind]
        if enabled != (kind != "d"):
            enabled = kind != "d"
            await bench.write(WINDOW_SRV, REG_CTRL, int(enabled))
        valid = mode != HOLDOVER and residual is not None
        value = residual if valid else 0
        words = epoch_words(mode, valid, value, value)
        steps, slews = len(bench.steps), len(bench.slews)
        await bench.epoch(words)
        made = [("step", amount) for amount in bench.steps[steps:]]
        made += [("slew", count, rem, negative) for count, rem, negative in bench.slews[slews:]]

        # with ENABLE clear the model is not run, and no request is made
        expected = []
        if enabled:
            _, _, step, slew = model.epoch(mode, value if valid else None,
                                           value if valid else None, False)
            if step is not None:
                expected.append(("step", step))
            if slew is not None:
                expected.append(("slew", *slew, 1))
        if made:
            design.append(index)
        if expected:
            reference.append(index)
        if made != expected:
            wrong.append(f"{name} epoch {index} ({kind}): design "
                         f"{made or 'no request'}, model {expected or 'no request'}")
    return design, reference, wrong


@cocotb.test()
async def test_acquisition_skip(dut):
    """The two epochs skipped after an acquisition request are counted in
    enabled epochs of any mode, and not while ENABLE is clear."""
    bench = await make_bench(dut, cycles=4_000_000)
    lag = -39 * 65536

    # a request in the last acquisition epoch, then 0 to 3 epochs out of it
    plans = ["aaaaaaaa"] + [f"aaaa{kind * count}aaaa" for kind in "th" for count in (1, 2, 3)]
    # a request one epoch before leaving
    plans += [f"aa{kind * count}aaaa" for kind in "th" for count in (1, 2)]
    # disabled epochs in between
    plans += ["aaaadtaaaa", "aaaaddaaaa", "aaaatdaaaa", "aaaadhtaaa"]
    cases = [(plan, [lag] * len(plan)) for plan in plans]

    # random modes, residuals of 0.2 to 80 ns either way and missing pulses
    rng = np.random.default_rng(29)
    count = 240
    plan = "".join(rng.choice(list("athd"), size=count, p=[0.45, 0.25, 0.15, 0.15]))
    magnitude = np.exp(rng.uniform(np.log(0.2), np.log(80.0), size=count))
    sign = rng.choice([-1, 1], size=count)
    pulse = rng.random(count) >= 0.1
    cases.append((plan, [int(round(s * m * 65536)) if p else None
                         for s, m, p in zip(sign, magnitude, pulse)]))

    wrong = []
    for plan, residuals in cases:
        name = plan if len(plan) <= 16 else f"random plan of {len(plan)} epochs"
        design, reference, mismatches = await run_request_plan(bench, name, plan, residuals)
        if len(plan) <= 16:
            dut._log.info("%s: requests in epochs %s, model %s", name, design, reference)
        else:
            dut._log.info("%s: %d requests, model %d, %d epochs differ", name, len(design),
                          len(reference), len(mismatches))
        if "t" in plan or "h" in plan:
            assert reference != acquisition_only_requests(plan, residuals), (
                f"{name} does not tell counting in every mode from counting in acquisition")
        wrong += mismatches
    for line in wrong[:6]:
        dut._log.info("%s", line)
    assert not wrong, f"{len(wrong)} epochs differ from the model, first {wrong[0]}"


@cocotb.test()
async def test_slew_end_before_run(dut):
    """A slew that ends between the tick and the program run holds the loop."""
    bench = await make_bench(dut)
    await configure(bench, tc_log2=4)
    model = ServoModel(tc_log2=4, fit_log2=5)
    e_t = round(0.432 * 65536)
    words = epoch_words(TRACK, True, 0, e_t)

    # slewing level at the tick, after it, and as the model sees the epoch
    cases = [
        (0, 0, False),
        (1, 0, True),
        (0, 0, True),
        (0, 0, False),
        (0, 1, True),
        (0, 0, True),
        (0, 0, False),
    ]
    for index, (at_tick, after_tick, slewing) in enumerate(cases):
        tracking = copy.deepcopy(model)
        rate_tracking, _, _, _ = tracking.epoch(TRACK, e_t, e_t, False)
        rate_ref, dac_ref, _, _ = model.epoch(TRACK, e_t, e_t, slewing)

        dut.tod_slewing.value = at_tick
        await bench.tick()
        dut.tod_slewing.value = after_tick
        await bench.put(words)
        await bench.run_program()
        dut.tod_slewing.value = 0
        rate = stat_bench.signed(int(dut.loop_rate.value), 32)
        dac = int(dut.u_srv.request_reg.value)
        dut._log.info("epoch %d slewing %d: rate %d (model %d, tracking %d), DAC %#x (model %#x)",
                      index, slewing, rate, rate_ref, rate_tracking, dac, dac_ref)
        if slewing:
            assert abs(rate_tracking - rate_ref) > 4, "case does not tell holding from tracking"
        assert abs(rate - rate_ref) <= 2
        assert dac == dac_ref


@cocotb.test()
async def test_dac_limit(dut):
    """A code beyond the DAC range is clamped, raises dac_limit and holds the integrator."""
    bench = await make_bench(dut)
    low, high = 0x80000 - 400, 0x80000 + 400
    await configure(bench, tc_log2=4, dac_min=low, dac_max=high)
    model = ServoModel(tc_log2=4, fit_log2=5, dac_min=low, dac_max=high)
    plant = Plant(5, offset=1e-10, white_fm=0.0, gnss_noise=0.0)
    loop = Loop(bench, model, plant)
    await loop.run(80)
    limits = bench.events.get("dac_limit", 0)
    count = await bench.read(WINDOW_SRV, REG_DAC_LIMIT_COUNT)
    dut._log.info("DAC limit: %d events, code %#x, frames %d", limits, bench.dac.code,
                  len(bench.dac.frames))
    assert limits > 0 and count == limits
    assert bench.dac.code == low
    assert bench.dac.frames[0] == 0x80000
    assert not bench.dac.errors, bench.dac.errors
    rtl, ref = np.array(loop.errors_rtl), np.array(loop.errors_ref)
    assert float(np.max(np.abs(rtl - ref))) < 0.5
    assert await bench.read(WINDOW_SRV, REG_STATUS) & (1 << 2)
    await bench.write(WINDOW_SRV, REG_STATUS, 1 << 2)
    await bench.write(WINDOW_SRV, REG_DAC_LIMIT_COUNT, 0)
    assert await bench.read(WINDOW_SRV, REG_DAC_LIMIT_COUNT) == 0


@cocotb.test()
async def test_registers(dut):
    """Shadowed configuration, unmapped offsets and reset in mid-epoch."""
    bench = await make_bench(dut)
    await bench.write(WINDOW_SRV, REG_LOOP, 0x0507)
    assert await bench.read(WINDOW_SRV, REG_LOOP) == 0x0507
    for low, high in ((0x89ABCDEF, 0xFFFF), (0x00000001, 0x0000), (0xFFFFFFFF, 0x8001)):
        await bench.write(WINDOW_SRV, REG_SLEW_BOUND_LOW, low)
        await bench.write(WINDOW_SRV, REG_SLEW_BOUND_HIGH, 0xFFFF0000 | high)
        assert await bench.read(WINDOW_SRV, REG_SLEW_BOUND_LOW) == low
        assert await bench.read(WINDOW_SRV, REG_SLEW_BOUND_HIGH) == high
    await bench.write(WINDOW_SRV, REG_CTRL, 1)
    assert int(dut.loop_rate_enable.value) == 0, "enable before the tick"
    await bench.tick()
    await FallingEdge(dut.clk)
    assert int(dut.loop_rate_enable.value) == 1
    for address in (0x028, 0x04C, 0x3FC):
        _, error = await bench.access(WINDOW_SRV, address)
        assert error

    # reset while the program runs, and an access in the first cycle after it
    await FallingEdge(dut.clk)
    dut.program_start.value = 1
    await FallingEdge(dut.clk)
    dut.program_start.value = 0
    await ClockCycles(dut.clk, 40)
    await FallingEdge(dut.clk)
    dut.rst.value = 1
    await ClockCycles(dut.clk, 2)
    await FallingEdge(dut.clk)
    dut.rst.value = 0
    dut.reg_req.value = 1 << WINDOW_SRV
    dut.reg_addr.value = REG_LOOP
    await FallingEdge(dut.clk)
    dut.reg_req.value = 0
    for _ in range(4):
        assert not int(dut.reg_ack.value)
        await FallingEdge(dut.clk)
    assert await bench.read(WINDOW_SRV, REG_LOOP) == 0x0606
    assert await bench.read(WINDOW_SRV, REG_CTRL) == 0
    assert int(dut.loop_rate_enable.value) == 0
    await configure(bench, tc_log2=4)
    plant = Plant(6, offset=0.0, white_fm=0.0, gnss_noise=0.0)
    loop = Loop(bench, ServoModel(tc_log2=4, fit_log2=5), plant, tod_offset=10.0)
    await loop.run(20)
    assert abs(loop.errors_rtl[-1] - loop.errors_ref[-1]) < 0.01


class HeldCase:
    """Closes the loop through the design and runs the model on the inputs
    the design saw, so that both decide on the same e_T."""

    def __init__(self, bench, model, plant, tod_offset=0.0):
        self.bench = bench
        self.model = model
        self.plant = PlantState(plant, tod_offset)
        self.pending = (0, None, None, None)
        self.slewing_last = False
        self.runs = []

    async def epoch(self, kind, mode=TRACK, e_t_valid=True, slewing=False, gnss=0.0,
                    white_fm=0.0):
        bench = self.bench
        self.plant.apply(*self.pending, self.model.bound)
        _, e_t = self.plant.measure(gnss)
        valid = mode != HOLDOVER
        pm_valid = PM_ALL_VALID if valid else 0
        if not e_t_valid:
            pm_valid &= ~(1 << 3)
        words = epoch_words(mode, valid, e_t, e_t, pm_valid=pm_valid)
        steps, slews = len(bench.steps), len(bench.slews)
        rate, _ = await bench.epoch(words, slewing=slewing)
        status = await bench.read(WINDOW_SRV, REG_STATUS)
        step = bench.steps[-1] if len(bench.steps) > steps else None
        slew = bench.slews[-1][:2] if len(bench.slews) > slews else None
        dac = int(bench.dut.u_srv.request_reg.value)
        self.pending = (rate, dac, step, slew)

        # a slew seen since the previous tick counts
        self.model.epoch(mode, e_t if valid and e_t_valid else None, e_t if valid else None,
                         slewing or self.slewing_last)
        self.slewing_last = slewing
        self.runs.append((kind, self.model.updated, self.model.limited,
                          bool(status & STATUS_HELD)))
        self.plant.advance(white_fm)


async def held_configuration(bench, dut, loop_word, seed, tracking):
    """Acquisition, tracking and every kind of run that holds the integrator,
    at the reset interval of 10 us."""
    tc_log2, fit_log2 = loop_word & 0xF, loop_word >> 8 & 0xF
    gain = 2_000_000_000
    await bench.restart()
    dut.interval_us.value = 10
    await bench.write(WINDOW_SRV, REG_LOOP, loop_word)
    await bench.write(WINDOW_SRV, REG_EFC_GAIN, gain)
    await bench.write(WINDOW_SRV, REG_CTRL, 1)
    model = ServoModel(tc_log2=tc_log2, fit_log2=fit_log2, gain=gain, interval_us=10)
    plant = Plant(seed, interval_s=1e-5, offset=1e-9, white_fm=1e-11, gnss_noise=0.05,
                  gain_true=1.05 * gain * 2.0**-64)
    white_fm, gnss = plant.noise(tracking + 40)
    case = HeldCase(bench, model, plant, tod_offset=-300.0)
    index = 0

    async def run(kind, **options):
        nonlocal index
        await case.epoch(kind, gnss=gnss[index], white_fm=white_fm[index], **options)
        index += 1

    for _ in range(4):
        await run("acquisition", mode=ACQUIRE)
    for _ in range(tracking):
        await run("tracking")
    await run("no valid e_T", e_t_valid=False)
    await run("tracking")
    await run("slew", slewing=True)
    await run("slew at the last tick")
    await run("tracking")

    # a range that the proposed code lies below
    code = min(model.dac_prev + 1000, 0xFFFFF)
    for name, value in (("dac_min", code), ("dac_max", code)):
        await bench.write(WINDOW_SRV, globals()["REG_" + name.upper()], value)
        setattr(model, name, value)
    await run("clamped code")
    for name, value in (("dac_min", 0), ("dac_max", 0xFFFFF)):
        await bench.write(WINDOW_SRV, globals()["REG_" + name.upper()], value)
        setattr(model, name, value)
    await run("tracking")

    for _ in range(2):
        await run("holdover", mode=HOLDOVER)
    for _ in range(2):
        await run("tracking")
    return case.runs


@cocotb.test()
async def test_held_flag(dut):
    """STATUS bit 4 after every run, against the model's decision to update
    the integrator from e_T."""
    bench = await make_bench(dut, cycles=4_000_000)
    rng = np.random.default_rng(23)
    fit_log2 = 6
    loop_words = [int(tc_log2) | (fit_log2 << 8) for tc_log2 in rng.integers(4, 13, size=3)]
    configurations = [(loop_words[0], 70)] + [(word, 20) for word in loop_words[1:]]
    configurations.append((0x406, 40))

    runs = []
    for number, (loop_word, tracking) in enumerate(configurations):
        for position, (kind, updated, limited, held) in enumerate(await held_configuration(
                bench, dut, loop_word, 30 + number, tracking)):
            runs.append((loop_word, kind, updated, limited, held, position))
    wrong = [run for run in runs if run[4] == run[2]]
    dut._log.info("held flag: %d runs at LOOP %s, %d of them update the integrator, "
                  "%d differ from the model", len(runs),
                  ", ".join(f"{word:#x}" for word, _ in configurations),
                  sum(run[2] for run in runs), len(wrong))
    for loop_word, kind, updated, _, held, position in wrong[:6]:
        dut._log.info("LOOP %#x, run %d (%s): bit 4 reads %d, model updated %s",
                      loop_word, position, kind, held, updated)

    # every kind of run must be reached with the model's decision it stands for
    for kind in ("acquisition", "no valid e_T", "slew", "slew at the last tick",
                 "clamped code", "holdover"):
        assert all(not run[2] for run in runs if run[1] == kind), f"{kind} run updates"
    assert all(run[3] for run in runs if run[1] == "clamped code"), "code not clamped"
    assert all(run[2] for run in runs if run[1] == "tracking"), "a tracking run holds"
    assert not wrong, (
        f"held flag differs from the model in {len(wrong)} of {len(runs)} runs, first "
        f"LOOP {wrong[0][0]:#x} run {wrong[0][5]} ({wrong[0][1]}) reads {int(wrong[0][4])}")


async def report_cycles(bench, dut):
    worst = await bench.read(WINDOW_ALU, REG_ALU_WORST)
    dut._log.info("program: worst run %d cycles (bound 3000)", worst)
    assert worst <= 3000
