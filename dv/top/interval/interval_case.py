import math

from allan import AllanEstimator, binary32_bits, binary32_value
from ensemble import ONE, Ensemble, EnsembleConfig
from epoch_bench import AB_VALID, AG_ORIGIN, AG_VALID, BG_VALID, EpochRun
from gnss_bench import INTERVAL_CYCLES, INTERVAL_PS
from gref import TRACKING
from servo import ServoConfig
from timebase import P_PS, signed
from top_bench import ALU, AVAR, ENS

LEAD_PS = 40_000.0
SECOND_EPOCH = 14                    # the first whole second, in 10 us epochs after reset
INTERVAL_PENDING = 1 << 3            # TOD STATUS
FINE = 65_536.0
FLOOR_BITS = 0x0D80_0000             # FLOOR of the Allan window at reset
ALU_RUNNING = 1 << 0
PHASE_TOLERANCE_NS = 1e-3            # ensemble time against the model


# The servo case pins the DAC to D_base, so the integrator is held and the
# loop is proportional only. B sends no edges, so the ensemble is A alone,
# and A's frequency against it stays zero. The rate then depends on e_T and
# the interval alone, and the case covers the servo on the program's
# fallback ensemble.
SERVO = ServoConfig(tc_log2=12, dac_min=0x80000, dac_max=0x80000)

# The closed loop leaves the DAC free. The 40 ns lead moves the integrator
# by about 2,400 LSB an epoch, well inside the range, so every epoch feeds a
# DAC change forward.
LOOP_SERVO = ServoConfig(tc_log2=12)


class EnsembleEpochRun(EpochRun):
    """The interval run with B's edges and the Allan and ensemble sections
    run through their models on the phases of the model. After each program
    run the ensemble time, the weights, the frequencies, STATUS and the drop
    counters are read and compared, and the model's f_A goes to the servo
    model."""

    def __init__(self, dut, seed, utc_fraction_ps, lead_ps, watchdog, b_offset=3e-6,
                 min_pairs=2, epochs_planned=64):
        super().__init__(dut, seed, utc_fraction_ps, lead_ps, watchdog, b_offset=b_offset)
        default = binary32_value(binary32_bits(1e-12))
        self.ensemble_config = EnsembleConfig(min_pairs=min_pairs, default_avar=(default, default))
        self.allan = AllanEstimator(self.bench.n_tau, 10, floor=binary32_value(FLOOR_BITS))
        self.ensemble = Ensemble(self.ensemble_config, 10)
        self.epochs_planned = epochs_planned
        self.rate_tolerance = rate_tolerance(self.ensemble_config, epochs_planned)
        self.ensemble_records = []
        self.worst = {"phase ps": 0.0, "frequency 2^-64": 0}

    async def configure(self):
        await self.bench.write(ENS + 0x010, self.ensemble_config.min_pairs)

    async def statistics(self, result, label):
        bench = self.bench
        where = f"{label} epoch at tick {result['tick']} ({result['interval']} us)"
        while await bench.read(ALU) & ALU_RUNNING:
            pass

        # MODELS
        phases, flags = result["model_phases"], result["model_flags"]
        valid = (int(bool(flags & AG_VALID)) | int(bool(flags & BG_VALID)) << 1
                 | int(bool(flags & AB_VALID)) << 2 | int(bool(flags & AG_ORIGIN)) << 5)
        self.allan.epoch(phases["x_ag"], phases["x_bg"], phases["x_ab"], valid,
                         interval_us=result["interval"])
        level0 = self.allan.results[0]
        dac = self.servo.dac_prev if self.servo is not None else LOOP_SERVO.dac_base
        ensemble = self.ensemble
        _, freq_a = ensemble.epoch(phases["x_ag"] / FINE, phases["x_bg"] / FINE,
                                   phases["x_ab"] / FINE, valid, level0["A"], level0["B"],
                                   level0["N"], dac, interval_us=result["interval"])

        # DESIGN
        phase = signed(await bench.host.read64(ENS + 0x024), 64) * 2.0 ** -32
        weights = [await bench.read(ENS + 0x100 + 32 * j) & 0x7FFFFFFF for j in range(2)]
        frequencies = [signed(await bench.host.read64(ENS + 0x104 + 32 * j), 64)
                       for j in range(2)]
        status = await bench.read(ENS + 0x018)
        drops = [await bench.read(ENS + 0x060 + 4 * j) for j in range(2)]
        pairs = await bench.host.read64(AVAR + 0x118)

        # COMPARE
        worst = self.worst
        worst["phase ps"] = max(worst["phase ps"], abs(phase - ensemble.x0) * 1e3)
        worst["frequency 2^-64"] = max([worst["frequency 2^-64"]]
                                       + [round(abs(a - b)) for a, b in
                                          zip(frequencies, ensemble.frequency_words())])
        if abs(phase - ensemble.x0) > PHASE_TOLERANCE_NS:
            self.failures.append(f"{where}: ensemble phase {phase * 1e3:.4f} ps, model "
                                 f"{ensemble.x0 * 1e3:.4f} ps")
        tolerance = weight_tolerance(ensemble.w)
        if any(abs(a - b) > tolerance for a, b in zip(weights, ensemble.w)):
            self.failures.append(f"{where}: weights {weights}, model {ensemble.w}")
        expected = expected_status(ensemble)
        if status & 0xFF01FFFF != expected:
            self.failures.append(f"{where}: ensemble STATUS {status:#010x}, model "
                                 f"{expected:#010x}")
        if drops != ensemble.drops:
            self.failures.append(f"{where}: DROPS {drops}, model {ensemble.drops}")
        if pairs != level0["N"]:
            self.failures.append(f"{where}: level-0 pairs {pairs}, model {level0['N']}")
        model_frequencies = ensemble.frequency_words()
        limit = frequency_tolerance(self.ensemble_config, self.epochs_planned)
        if any(abs(a - b) > limit for a, b in zip(frequencies, model_frequencies)):
            self.failures.append(f"{where}: member frequencies {frequencies}, model "
                                 f"{[round(value) for value in model_frequencies]}")
        self.ensemble_records.append((result["tick"], result["interval"], round(phase * 1e3, 4),
                                      round(ensemble.x0 * 1e3, 4), weights, list(ensemble.w)))
        return freq_a


def filler_events(run, first_cycle, last_cycle, spacing=INTERVAL_CYCLES):
    """An event on user channel 0 halfway between 10 us grid points, so
    that records leave the reorder buffer at least every 10 us. The
    release-order assertion of its checker compares each released key with
    the one before, and keys compare only within 32.768 us, so without B
    an interval above that fires it on two GNSS records in a row."""
    clock = run.stamp.clock
    for cycle in range(first_cycle - first_cycle % spacing + spacing // 2, last_cycle, spacing):
        run.stamp.driver.pin_event(0, clock.edge_time(cycle) + 0.5 * P_PS)


def frequency_tolerance(config, epochs):
    """Member frequency words (2^-64) against the model. The program
    rounds each prediction and each weighted product to 2^-32 ns, so an
    innovation may be off by a few LSB of 2^-32 ns, and the filter holds
    the sum of those errors near that amount divided by the interval. The
    weighted mean of the frequencies has no such pull back, so we allow it
    one more LSB for every 2^KF epochs. The shortest interval, 10 us, gives
    the bound."""
    step = 2.0 ** 32 / 10_000.0       # 2^-32 ns over 10 us, in 2^-64
    return math.ceil((4 + epochs / 2 ** config.kf) * step)


def rate_tolerance(config, epochs):
    # The servo's 2 LSB and f_A's own tolerance, from 2^-64 to 2^-48.
    return 2 + math.ceil(frequency_tolerance(config, epochs) / 2.0 ** 16)


def weight_tolerance(weights):
    # Hat results of one binary32 ulp and the program's 2 LSB on each raw
    # weight, as in the ensemble harness.
    return 4 + math.ceil(2e-6 * weights[0] * weights[1] / ONE)


def expected_status(ensemble):
    status = ensemble.status
    countdown = sum(1 << j for j, count in enumerate(ensemble.drop) if count)
    unavailable = sum(1 << j for j, on in enumerate(status["available"]) if not on)
    program = (int(status["coast"]) | int(status["default"]) << 1
               | int(status["gnss_decided"]) << 2 | int(status["stepped"]) << 3)
    return countdown | unavailable << 8 | program << 24


async def interval_round_trip(dut, seed, interval_us, epochs_at_interval, epochs_after=6,
                              servo=False, loop=False, b_offset=3e-6, round_trip=True):
    """10 us to `interval_us` at a whole second and back at the next one,
    with the reference locked throughout. After the first change the host
    steps the ToD by whole intervals to `epochs_at_interval` epochs before
    the next second, so that the second change comes within reach. Whole
    intervals move the grid with the time, so the reference, the phases and
    the pulses see no step. With `loop` the servo runs from lock with the
    DAC free and B present, and the ensemble is compared in every epoch.
    Without `round_trip` the run stays at `interval_us` for
    `epochs_at_interval` epochs."""
    cycles_at_interval = epochs_at_interval * interval_us * 480
    watchdog = (SECOND_EPOCH + epochs_after + 8) * INTERVAL_CYCLES + 2 * cycles_at_interval
    utc_fraction_ps = 1e12 - SECOND_EPOCH * INTERVAL_PS + 1234.5
    if loop:
        run = EnsembleEpochRun(dut, seed, utc_fraction_ps, LEAD_PS, watchdog, b_offset=b_offset)
    else:
        run = EpochRun(dut, seed, utc_fraction_ps, LEAD_PS, watchdog, with_b=not servo)
    await run.start()

    # LOCK AT 10 US
    while run.results[-1]["mode"] != TRACKING:
        await run.epoch(label="acquisition")
        if len(run.results) > SECOND_EPOCH - 4:
            raise AssertionError(f"no lock before the whole second: {summary(run)}")
    if servo or loop:
        await run.enable_servo(LOOP_SERVO if loop else SERVO)
    await run.request_interval(interval_us)
    if not await run.tod_status() & INTERVAL_PENDING:
        run.failures.append("interval request not pending")

    # TO THE NEW INTERVAL
    while not run.results[-1]["changed"]:
        await run.epoch(label="10 us")
    if round_trip:
        per_second = 1_000_000 // interval_us
        await run.request_step(0, per_second - epochs_at_interval, 0)
        await run.request_interval(10)
        while not (run.results[-1]["changed"] and run.results[-1]["interval"] == 10):
            await run.epoch(label=f"{interval_us} us")

        # BACK AT 10 US
        for _ in range(epochs_after):
            await run.epoch(label="10 us again")
    else:
        for _ in range(epochs_at_interval - 1):
            await run.epoch(label=f"{interval_us} us")
    dut._log.info(f"epoch interrupt after each tick by {run.check_ticks()} cycles")
    frames = None
    if servo or loop:
        frames = run.check_dac_frames()
        dut._log.info(f"{frames} DAC frames compared")
    await run.check_counters()
    checks(run, interval_us, epochs_at_interval, 2 if round_trip else 1)
    if loop:
        loop_checks(run, frames)
    return run


async def late_write(dut, seed, interval_us, epochs_before=4):
    """A write of the interval after the tick before the first whole
    second, which announces nothing, so the interval in force stays 10 us
    at that second. The host then steps the ToD by whole intervals to
    `epochs_before` epochs before the next second, where the change is
    announced and made. The servo runs from lock, proportional only, and
    every tick is compared with the model of the grid."""
    per_second = 100_000
    watchdog = ((SECOND_EPOCH + epochs_before + 12) * INTERVAL_CYCLES
                + 4 * interval_us * 480)
    utc_fraction_ps = 1e12 - SECOND_EPOCH * INTERVAL_PS + 1234.5
    run = EpochRun(dut, seed, utc_fraction_ps, LEAD_PS, watchdog, with_b=False)
    await run.start()

    # LOCK AT 10 US
    while run.results[-1]["mode"] != TRACKING:
        await run.epoch(label="acquisition")
        if len(run.results) > SECOND_EPOCH - 4:
            raise AssertionError(f"no lock before the whole second: {summary(run)}")
    await run.enable_servo(SERVO)
    while len(run.results) < SECOND_EPOCH - 1:
        await run.epoch(label="10 us")

    # WRITE AFTER THE LAST TICK BEFORE THE SECOND
    await run.request_interval(interval_us)
    result = await run.epoch(label="whole second")
    if result["changed"] or run.results[-2]["announced"] or result["interval"] != 10:
        run.failures.append(f"the model changed the interval at the first second: "
                            f"{summary(run)[-2:]}")
    if not await run.tod_status() & INTERVAL_PENDING:
        run.failures.append("interval request not pending after the first second")

    # TO THE NEXT SECOND
    await run.request_step(0, per_second - epochs_before - 1, 0)
    while not run.results[-1]["changed"]:
        await run.epoch(label="10 us after the step")
        if len(run.results) > SECOND_EPOCH + epochs_before + 4:
            break
    for _ in range(2):
        await run.epoch(label=f"{interval_us} us")

    run.check_dac_frames()
    await run.check_counters()
    changes = [index for index, result in enumerate(run.results) if result["changed"]]
    announced = [index for index, result in enumerate(run.results) if result["announced"]]
    planned = SECOND_EPOCH + epochs_before
    if changes != [planned] or announced != [planned - 1]:
        run.failures.append(f"change announced at results {announced} and made at {changes}, "
                            f"planned {planned - 1} and {planned}")
    if run.results[-1]["interval"] != interval_us:
        run.failures.append(f"interval {run.results[-1]['interval']} us at the end")
    locked = next(index for index, result in enumerate(run.results)
                  if result["mode"] == TRACKING)
    modes = [result["mode"] for result in run.results[locked:]]
    if any(mode != TRACKING for mode in modes):
        run.failures.append(f"model lost lock: modes {modes}")
    return run


def loop_checks(run, frames):
    """Sanity of the closed-loop case on the model's side: the DAC moved,
    B carried weight across the changes and no member was dropped. The
    design sent no frame beyond those compared."""
    if len(run.dac.frames) != frames:
        run.failures.append(f"{len(run.dac.frames)} DAC frames sent, {frames} expected")
    codes = {result["servo"][1] for result in run.results if "servo" in result}
    if len(codes) < 2:
        run.failures.append(f"DAC codes {sorted(codes)}: the loop never moved the DAC")
    changes = [index for index, result in enumerate(run.results) if result["changed"]]
    for index in changes:
        if not 0 < run.ensemble_records[index][5][1] < ONE:
            run.failures.append(f"B holds no share of the model's ensemble at the change at "
                                f"tick {run.results[index]['tick']}")
    if any(run.ensemble.drops):
        run.failures.append(f"model drops {run.ensemble.drops} across the changes")
    log = run.bench.dut._log
    log.info(f"ensemble (tick, interval, design ps, model ps, weights, model) "
             f"{run.ensemble_records}")
    log.info(f"worst differences from the model: {run.worst}, RATE {run.rate_worst} LSB "
             f"(tolerances {PHASE_TOLERANCE_NS * 1e3} ps, "
             f"{frequency_tolerance(run.ensemble_config, run.epochs_planned)}, "
             f"{run.rate_tolerance} LSB)")


def summary(run):
    return [(result["tick"], result["interval"], result["mode"], int(result["valid"]),
             result.get("flags"), result.get("phases"), result.get("servo"))
            for result in run.results]


def checks(run, interval_us, epochs_at_interval, changes_planned=2):
    """Sanity of the case itself, on the model's side. The design has been
    compared with the model in every epoch."""
    locked = next(index for index, result in enumerate(run.results)
                  if result["mode"] == TRACKING)
    modes = [result["mode"] for result in run.results[locked:]]
    if any(mode != TRACKING for mode in modes):
        run.failures.append(f"model lost lock: modes {modes}")
    # The epoch number jumps at a change (seconds times the new E) and at a
    # step of whole intervals, so the correction of such an epoch goes stale
    # when its tag lies at or before the last closed tag. Every other epoch
    # after lock is valid.
    invalid = [result["tick"] for result in run.results[locked:]
               if not (result["valid"] or result["changed"] or result["stepped"])]
    if invalid:
        run.failures.append(f"model has invalid epochs after lock at ticks {invalid}")
    at_interval = [result for result in run.results if result["interval"] == interval_us]
    if len(at_interval) != epochs_at_interval:
        run.failures.append(f"{len(at_interval)} epochs at {interval_us} us in the model, "
                            f"{epochs_at_interval} planned")
    changes = [index for index, result in enumerate(run.results) if result["changed"]]
    if len(changes) != changes_planned:
        run.failures.append(f"{len(changes)} interval changes in the model")
    for index in changes:
        first_valid = next((result for result in run.results[index:] if result["valid"]), None)
        if first_valid is None or not first_valid["flags"] & AG_ORIGIN:
            run.failures.append(f"no x_AG origin at the first reference after the change at "
                                f"tick {run.results[index]['tick']}")
