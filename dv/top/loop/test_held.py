import random

import cocotb

from gref import ACQUISITION, HOLDOVER, TRACKING
from loop_bench import BOUND_CAP, LoopRun
from servo import Servo, ServoConfig
from timebase import signed
from top_bench import ALU, PM, SRV

NOISE_PS = 50.0
LAG_PS = -300e3
LEAD_PS = 20e3
DAC_BASE = 0x80000
DAC_TOP = 0xFFFFF
EDGE = 1e-3                          # quotient this close to an integer may floor either way

# REGISTERS
ALU_STATUS = ALU + 0x00
RUN_COUNT = ALU + 0x0C
PM_STATUS = PM + 0x000
SRV_STATUS = SRV + 0x30
DAC_CODE = SRV + 0x34
RATE = SRV + 0x38
DAC_LIMIT_COUNT = SRV + 0x3C
RUNNING = 1 << 0
ET_VALID = 1 << 3
HELD = 1 << 4


class HeldRun(LoopRun):
    """The loop bench with SRV STATUS read after each epoch's program run.

    The expected bit comes from a servo model that runs on the e_T and f_A
    that the block published in that run, with the mode, e_T validity and
    slews of the loop model. Its clamp decisions then follow the block's
    codes. The loop model's own e_T would not do for them, because at 10 us
    one picosecond of e_T moves the integrator by up to 3,900 codes (m = 4)."""

    def __init__(self, dut, seed, lead_ps, epochs, tc_log2, fit_log2, dac_min=0,
                 dac_max=DAC_TOP):
        super().__init__(dut, seed, lead_ps, epochs + 4, noise_ps=NOISE_PS, tc_log2=tc_log2)
        config = self.servo_config
        config.fit_log2 = fit_log2
        config.dac_min = dac_min
        config.dac_max = dac_max
        self.servo = Servo(ServoConfig(tc_log2=tc_log2, fit_log2=fit_log2, dac_min=dac_min,
                                       dac_max=dac_max, slew_bound=BOUND_CAP))
        self.runs = None
        self.compared = []                   # (index, mode, model held, seen held, why)

    async def start(self):
        await super().start()
        bench = self.bench
        config = self.servo_config
        if (config.dac_min, config.dac_max) != (0, DAC_TOP):
            # The range is in force from the next tick, well ahead of the
            # first pulse, and the runs up to it hold with no pulse.
            await bench.write(SRV + 0x0C, config.dac_min)
            await bench.write(SRV + 0x10, config.dac_max)
            assert bench.cycles.now() + 1000 < self.pulse_cycle(self.first), "DAC range too late"
        self.runs = await bench.read(RUN_COUNT)

    async def _run_ended(self):
        # The bench reads well after this epoch's program start, so the
        # program is idle again only once this epoch's run has ended.
        bench = self.bench
        while True:
            count = await bench.read(RUN_COUNT)
            status = await bench.read(ALU_STATUS)
            if count > self.runs and not status & RUNNING:
                return count
            await bench.cycles.fall(bench.cycles.now() + 40)

    async def _observe(self):
        bench = self.bench
        count = await self._run_ended()
        seen = await super()._observe()
        seen["srv_status"] = await bench.read(SRV_STATUS)
        seen["dac_code"] = await bench.read(DAC_CODE)
        seen["rate"] = signed(await bench.read(RATE), 32)
        seen["limits"] = await bench.read(DAC_LIMIT_COUNT)
        seen["published"] = await bench.read(PM_STATUS)
        # Every value above belongs to one run only if the next run has
        # neither started nor ended by now.
        after = await bench.read(RUN_COUNT)
        running = await bench.read(ALU_STATUS) & RUNNING
        seen["runs"] = count - self.runs
        seen["raced"] = after != count or bool(running)
        self.runs = count
        return seen

    # CHECKS
    def check(self):
        """Runs the servo model over the records and compares STATUS bit 4,
        the DAC code and DAC_LIMIT_COUNT of every run with it."""
        failures = self.failures
        servo = self.servo
        previous = None
        for position, (index, seen, record) in enumerate(self.records):
            where = f"epoch {index}"
            if seen["raced"]:
                failures.append(f"{where}: the registers were read across the next run")
            if position and seen["runs"] != 1:
                failures.append(f"{where}: {seen['runs']} program runs ended since the "
                                f"last epoch")
            valid = record["valid"]
            if bool(seen["published"] & ET_VALID) != valid:
                failures.append(f"{where}: e_T valid {bool(seen['published'] & ET_VALID)}, "
                                f"model {valid}")
            result = servo.epoch(record["mode"], seen["e_t"] if valid else 0, valid,
                                 seen["residual"], valid, record["slewing"], 10_000.0,
                                 seen["frequencies"][0])
            expected = not result.updated
            held = bool(seen["srv_status"] & HELD)
            why = self._reason(record, result)
            self.compared.append((index, record["mode"], int(expected), int(held), why))
            if held != expected and not self._edge_clamp(record, result):
                failures.append(f"{where}: STATUS bit 4 {int(held)}, model {int(expected)} "
                                f"({why})")
            if previous is not None:
                self._check_outputs(where, seen, result, previous)
            previous = (index, seen, result)
        return self.compared

    def _check_outputs(self, where, seen, result, previous):
        # The frame started at this tick carries the last run's code, while
        # the count has taken this run's write.
        _, seen_before, result_before = previous
        if seen["dac_code"] not in self._codes(result_before):
            self.failures.append(f"{where}: DAC_CODE {seen['dac_code']}, model "
                                 f"{result_before.dac} from the last run")
        limits = seen["limits"] - seen_before["limits"]
        if limits != int(result.clamped):
            self.failures.append(f"{where}: DAC_LIMIT_COUNT rose by {limits} in this run, "
                                 f"model clamped {result.clamped}")

    def check_rates(self):
        # RATE of each run within 2 LSB of the model for the code sent. The
        # first run is left out, because the model does not know the code
        # in force before it.
        servo = Servo(self.servo.config)
        for position, (index, seen, record) in enumerate(self.records):
            valid = record["valid"]
            result = servo.epoch(record["mode"], seen["e_t"] if valid else 0, valid,
                                 seen["residual"], valid, record["slewing"], 10_000.0,
                                 seen["frequencies"][0])
            if not position:
                continue
            code = result.dac
            if position + 1 < len(self.records):
                code = self.records[position + 1][1]["dac_code"]
            expected = servo.rate(result, code)
            if abs(seen["rate"] - expected) > 2:
                self.failures.append(f"epoch {index}: RATE {seen['rate']}, model {expected}")

    def _codes(self, result):
        # Codes that conform: the floor of the quotient, or either code
        # about an integer that the quotient lies at.
        config = self.servo.config
        nearest = round(result.quotient)
        if abs(result.quotient - nearest) > EDGE:
            return {result.dac}
        return {max(config.dac_min, min(config.dac_max, DAC_BASE + step))
                for step in (nearest - 1, nearest)}

    def _edge_clamp(self, record, result):
        # A quotient at an integer may clamp either way when one of its two
        # codes lies outside the range.
        config = self.servo.config
        nearest = round(result.quotient)
        if record["mode"] != TRACKING or abs(result.quotient - nearest) > EDGE:
            return False
        inside = [config.dac_min <= DAC_BASE + step <= config.dac_max
                  for step in (nearest - 1, nearest)]
        return inside[0] != inside[1]

    @staticmethod
    def _reason(record, result):
        if record["mode"] == ACQUISITION:
            return "acquisition"
        if record["mode"] == HOLDOVER:
            return "holdover"
        if not record["valid"]:
            return "no valid e_T"
        if record["slewing"]:
            return "slew seen"
        if result.clamped:
            return "clamped"
        return "updated"

    def reasons(self):
        counts = {}
        for _, _, _, _, why in self.compared:
            counts[why] = counts.get(why, 0) + 1
        return counts

    def pattern(self):
        return "".join(str(held) for _, _, _, held, _ in self.compared)

    def model_pattern(self):
        return "".join(str(expected) for _, _, expected, _, _ in self.compared)


async def held_case(dut, seed, lead_ps, epochs, tc_log2, fit_log2, needed, missing=(),
                    **range_args):
    run = HeldRun(dut, seed, lead_ps, epochs, tc_log2, fit_log2, **range_args)
    await run.start()
    await run.run(epochs, missing={run.first + offset for offset in missing})
    run.check()
    run.check_rates()
    counts = run.reasons()
    dut._log.info(f"LOOP {fit_log2 << 8 | tc_log2:#x}: runs by reason {counts}")
    dut._log.info(f"STATUS bit 4 {run.pattern()}")
    dut._log.info(f"model        {run.model_pattern()}")
    codes = [seen["dac_code"] - DAC_BASE for _, seen, _ in run.records]
    dut._log.info(f"DAC codes less D_base {codes}")
    for why, least in needed.items():
        if counts.get(why, 0) < least:
            run.failures.append(f"{counts.get(why, 0)} runs of '{why}', the case needs {least}")
    assert not run.failures, "\n".join(run.failures[:20])


@cocotb.test()
async def test_held_tracking(dut):
    # Lock after a 300 ns lag with h = 6 and m drawn from 4 to 12. Every
    # tracking run updates the integrator unless its code clamps.
    tc_log2 = random.Random(331).randint(4, 12)
    await held_case(dut, 331, LAG_PS, 30, tc_log2, 6, {"acquisition": 3, "updated": 12})


@cocotb.test()
async def test_held_loop_406(dut):
    # The same with LOOP 0x406 (m = 6, h = 4).
    await held_case(dut, 332, LAG_PS, 30, 6, 4, {"acquisition": 3, "updated": 12})


@cocotb.test()
async def test_held_slew(dut):
    # A 20 ns lead is slewed back while the reference locks, so the first
    # tracking runs see the slew and hold.
    await held_case(dut, 333, LEAD_PS, 26, 8, 6, {"slew seen": 3, "updated": 8})


@cocotb.test()
async def test_held_outage(dut):
    # Twenty tracking epochs complete a fit block of 16, then ten pulses are
    # missing: no valid e_T for three runs and holdover for the rest. The
    # reference then returns through acquisition to tracking.
    await held_case(dut, 334, LAG_PS, 50, 6, 4,
                    {"no valid e_T": 2, "holdover": 5, "acquisition": 6, "updated": 20},
                    missing=range(22, 32))


@cocotb.test()
async def test_held_clamped(dut):
    # A range of 500 codes either side of D_base, inside the integrator's
    # walk, so tracking runs both clamp and update.
    await held_case(dut, 335, LAG_PS, 30, 8, 6, {"clamped": 3, "updated": 3},
                    dac_min=DAC_BASE - 500, dac_max=DAC_BASE + 500)
