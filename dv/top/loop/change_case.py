import math

from board_bench import PulseMonitor
from board import delay_line_time
from epoch_bench import EpochRun
from gnss_bench import INTERVAL_CYCLES, INTERVAL_FINE, INTERVAL_PS
from gref import HOLDOVER, TRACKING
from servo import ServoConfig
from timebase import signed
from top_bench import ENS, TOD

# At a 10 us interval 1 ps of error is a frequency of 1e-7, about the whole
# DAC range, so a small lead and a slow loop keep the servo off its limits.
LEAD_PS = 100.0
FIT_BLOCK = 16
SERVO = ServoConfig(tc_log2=8, fit_log2=4)
OUTPUT_PERIOD_NS = 10_000
CODE_RMS_PS = 25 / 12 * 1e3 / 256 / math.sqrt(12)     # output fine-code quantization
HOLDOVER_AFTER = 4                                     # missing pulses before holdover


class ChangeRun:
    """The servo across a change of the interval at the top, against the
    servo model run on the model's e_T. The reference locks at 10 us, the
    servo tracks from then on, and the interval changes at a whole second
    while a fit block is part full. After a few tracking epochs the pulses
    stop and the loop coasts in holdover. B sends no edges.

    With `back` the interval goes from 10 us to 20 us at the first second,
    the host steps the ToD by whole intervals to near the next second, a fit
    completes at 20 us and the interval returns to 10 us in mid-block, so
    that the holdover runs at 10 us on a slope fitted at 20 us. Without it
    the one change is from 10 us to 20 us and the holdover runs at 20 us.
    With `fitted` the case must meet a completed fit before the last change.
    A holdover of 0 leaves out the outage."""

    def __init__(self, dut, seed, second_epoch, holdover, back=False, tracking_after=6,
                 epochs_at_20=28, fitted=True):
        self.second_epoch = second_epoch
        self.holdover = holdover
        self.back = back
        self.tracking_after = tracking_after
        self.epochs_at_20 = epochs_at_20
        self.fitted = fitted
        epochs = second_epoch + 2 * (epochs_at_20 + 4) + tracking_after + holdover + 12
        utc_fraction_ps = 1e12 - second_epoch * INTERVAL_PS + 1234.5
        self.run = EpochRun(dut, seed, utc_fraction_ps, LEAD_PS,
                            epochs * 2 * INTERVAL_CYCLES, a_offset=2e-9, with_b=False)
        bench = self.run.bench
        self.pulses = PulseMonitor(dut, bench.cycles, self.run.stamp.clock, bench.n_out)
        self.failures = self.run.failures
        self.changes = []                    # (tick, model epochs into the block, slope)
        self.ensemble = []                   # (tick, interval, f_A as a fraction, model servo)

    async def epoch(self, label, send=True):
        servo = self.run.servo
        count, slope = (servo.fit_count, servo.slope) if servo else (0, 0.0)
        result = await self.run.epoch(send=send, label=label)
        bench = self.run.bench
        frequency = signed(await bench.host.read64(ENS + 0x104), 64) * 2.0 ** -64
        self.ensemble.append((result["tick"], result["interval"], frequency,
                              result.get("servo")))
        if result["changed"]:
            self.changes.append((result["tick"], count, slope))
        if len(self.run.results) % 25 == 0:
            self.run.bench.dut._log.info(f"epoch {len(self.run.results)} at tick {result['tick']}: "
                                         f"{label}, mode {result['mode']}, "
                                         f"{result['interval']} us")
        return result

    async def start(self):
        run = self.run
        await run.start()
        self.pulses.start()
        # The ToD is on UTC now, and an output's first target is the next
        # whole second.
        await run.bench.write(TOD + 0x100, OUTPUT_PERIOD_NS)
        await run.bench.write(TOD + 0x110, 1)
        latest = self.second_epoch - (FIT_BLOCK + 6 if self.fitted and not self.back else 4)
        while run.results[-1]["mode"] != TRACKING:
            await self.epoch("acquisition")
            if len(run.results) > latest:
                raise AssertionError(f"no lock by epoch {latest}")
        await run.enable_servo(SERVO)
        await run.request_interval(20)

    async def run_case(self):
        run = self.run
        await self.start()
        while not run.results[-1]["changed"]:
            await self.epoch("10 us")
        if self.back:
            # The forward step would leave the output a second of targets to
            # skip, so it is enabled again once the step is in.
            await run.bench.write(TOD + 0x110, 0)
            await run.request_step(0, 50_000 - self.epochs_at_20, 0)
            await run.request_interval(10)
            while not (run.results[-1]["changed"] and run.results[-1]["interval"] == 10):
                result = await self.epoch("20 us")
                if result["stepped"]:
                    await run.bench.write(TOD + 0x110, 1)
        for _ in range(self.tracking_after - 1):
            await self.epoch("after the change")
        if self.holdover:
            for _ in range(HOLDOVER_AFTER):
                await self.epoch("missing pulse", send=False)
            for _ in range(self.holdover):
                await self.epoch("holdover", send=False)
        self.checks()

    # CHECKS
    def checks(self):
        run = self.run
        run.check_dac_frames()
        planned = 2 if self.back else 1
        if len(self.changes) != planned:
            self.failures.append(f"{len(self.changes)} interval changes, {planned} planned")
        last_change = self.changes[-1] if self.changes else (None, 0, 0.0)
        if not 0 < last_change[1] < FIT_BLOCK or (self.fitted and last_change[2] == 0.0):
            self.failures.append(f"the case did not meet a part-full block at the change, "
                                 f"or no fitted slope: {last_change}")
        if self.holdover:
            tail = [result["mode"] for result in run.results[-self.holdover:]]
            if any(mode != HOLDOVER for mode in tail):
                self.failures.append(f"modes over the holdover {tail}")
        else:
            tail = [result["mode"] for result in run.results[-self.tracking_after:]]
            if any(mode != TRACKING for mode in tail):
                self.failures.append(f"modes after the change {tail}")

    def model_pulse(self, target_fine, near_cycle):
        # Leaving time of the model's pulse for a target: the model's ToD on
        # the board's clock.
        found = self.run.stamp.tod.pulse(target_fine, max(1, near_cycle - 200))
        if found is None:
            return None
        cycle, code = found
        return delay_line_time(self.run.stamp.clock, cycle, code)

    def utc_time(self, target_fine):
        run = self.run
        index = (target_fine - run.whole_offset) // INTERVAL_FINE - run.gnss.first_epoch
        return run.gnss.receiver.grid_time(index)

    def holdover_error(self):
        """Design and model time error (ps) of the last pulse of output 0,
        against UTC."""
        run = self.run
        if not self.pulses.pulses[0]:
            self.failures.append("output 0 sent no pulse")
            return None, None
        cycle, code, leave_ps = self.pulses.pulses[0][-1]
        tod_fine = run.stamp.tod.fine(cycle)
        period = OUTPUT_PERIOD_NS * 65_536
        target = (tod_fine + period // 2) // period * period
        model_ps = self.model_pulse(target, cycle)
        if model_ps is None:
            self.failures.append(f"no model pulse for the target at cycle {cycle}")
            return None, None
        utc = self.utc_time(target)
        return leave_ps - utc, model_ps - utc

    def compare_holdover(self):
        design, model = self.holdover_error()
        if design is None:
            return None
        if abs(design) > 1.2 * abs(model) + 2 * CODE_RMS_PS:
            self.failures.append(f"holdover error {design:.2f} ps, model {model:.2f} ps")
        return design, model

    def around_changes(self, span=3):
        """A's frequency against the ensemble as the design's ensemble holds
        it, and the rate in force, for the epochs around each change. The
        servo model takes f_A = g (D_prev - D_base) instead."""
        lines = []
        ticks = [entry[0] for entry in self.ensemble]
        changes = [ticks.index(tick) for tick, _, _ in self.changes]
        for index, (tick, interval, frequency, servo) in enumerate(self.ensemble):
            if any(abs(index - change) <= span for change in changes):
                lines.append(f"tick {tick} ({interval} us): f_A {frequency:.4e}, "
                             f"model rate and code {servo}")
        return lines
