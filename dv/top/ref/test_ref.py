import cocotb

from gnss_bench import (CLOSE, INTERVAL_CYCLES, INTERVAL_FINE, INTERVAL_PS, GnssBench,
                        ReferenceModel)
from gref import ACQUISITION, HOLDOVER, TRACKING
from timebase import P_PS
from top_bench import CSR, TOD, TopBench

IRQ_LOCK = 1 << 3
IRQ_HOLDOVER = 1 << 4


class ReferenceRun:
    """One run of the reference unit after a UTC step with a chosen lead of
    the ToD, epoch by epoch against the model."""

    def __init__(self, bench, seed, lead_ps, noise_ps=0.0):
        self.bench = bench
        self.gnss = GnssBench(self.bench, seed, utc_fraction_ps=0.3e12 + 1234.5,
                              noise_ps=noise_ps)
        self.model = ReferenceModel(self.gnss)
        self.lead = lead_ps
        self.failures = []
        self.tick = None
        self.grid = None
        self.results = []
        self.stopped = False
        self.writing = False

    async def start(self):
        bench, gnss = self.bench, self.gnss
        await gnss.start()
        seconds, intervals, remainder = gnss.step_to_utc(self.lead, 2 * INTERVAL_CYCLES)
        applied = await gnss.host_step(seconds, intervals, remainder)
        assert applied == 2 * INTERVAL_CYCLES

        # The epochs before the step have no pulse.
        self.model.epoch(INTERVAL_CYCLES, 0)
        self.model.epoch(applied, INTERVAL_CYCLES)
        self.grid = INTERVAL_FINE * 2 + (seconds * 10**9 * 65_536 + intervals * INTERVAL_FINE)
        self.tick = applied

    async def host_step(self, seconds, intervals, remainder):
        # Applied at the next tick of the model's grid.
        bench = self.bench
        tick = self.gnss.stamp.tod.tick_cycles([self.grid + INTERVAL_FINE], start=self.tick + 1)[0]
        for offset, value in ((0x050, seconds & 0xFFFFFFFF), (0x054, (seconds >> 32) & 0xFFFF),
                              (0x058, intervals), (0x05C, remainder >> 16),
                              (0x060, remainder & 0xFFFF)):
            await bench.write(TOD + offset, value)
        await bench.write(TOD + 0x000, 2)
        assert bench.cycles.now() + 35 < tick, "step request too late for its tick"
        self.gnss.stamp.tod.step(tick, seconds, intervals, remainder)
        return tick

    def next_tick(self):
        # Tick of the grid time after the current one.
        self.grid += INTERVAL_FINE
        self.tick = self.gnss.stamp.tod.tick_cycles([self.grid], start=self.tick + 1)[0]
        return self.tick

    def pulse_cycle(self, index):
        return self.gnss.stamp.clock.first_edge_at_or_after(self.gnss.receiver.grid_time(index))

    def first_pulse_after(self, cycle):
        index = 0
        while self.pulse_cycle(index) < cycle:
            index += 1
        return index

    async def schedule(self, first, count, missing=(), late=(), never=(), shifts=None, extra=None):
        # Pulses and their corrections, each written 2,000 cycles ahead of
        # its pulse (or after the deadline, or never). Sets and maps are
        # indexed relative to the first pulse.
        indices = range(first, first + count)
        missing = {first + index for index in missing}
        late = {first + index for index in late}
        never = {first + index for index in never}
        shifts = {first + index: value for index, value in (shifts or {}).items()}
        extra = {first + index: value for index, value in (extra or {}).items()}
        for index in indices:
            if index in missing:
                continue
            self.gnss.pulse(index, shifts.get(index, 0.0))
            for shift in extra.get(index, ()):
                self.gnss.pulse(index, shift, extra=True)
        for index in indices:
            if index in never or index in missing:
                continue
            at = self.pulse_cycle(index) - 2000
            if index in late:
                at = self.pulse_cycle(index) + 1600
            if self.stopped:
                return
            await self.bench.cycles.fall(at)
            if self.stopped:
                return
            self.writing = True
            await self.gnss.write_correction(index, at)
            self.writing = False
            self.model.write(self.gnss.tag(index), self.gnss.pulses[index][1], self.bench.cycles.now())

    def start_schedule(self, first, count, **options):
        self.task = cocotb.start_soon(self.schedule(first, count, **options))

    async def stop(self):
        # A correction write of this run must not reach the next one.
        self.stopped = True
        while self.writing:
            await self.bench.cycles.wait(1)
        self.gnss.stamp.stop()

    async def epochs(self, count, label=""):
        bench, gnss = self.bench, self.gnss
        for _ in range(count):
            previous = self.tick
            tick = self.next_tick()
            await bench.cycles.fall(tick + CLOSE + 300)
            status, offset, residual = await gnss.decision()
            result = self.model.epoch(tick, previous)
            self.results.append(result)
            expected_status = result["mode"] | (int(result["valid"]) << 2)
            seen = (status & 0x7, offset, residual)
            expected = (expected_status, result["oc"], result["residual"])
            if result["pulse"] and seen != expected:
                strobe = result["strobe"]
                self.failures.append(f"{label} epoch at tick {tick}: status, oc, e {seen}, "
                                     f"model {expected} (record C={strobe.coarse} "
                                     f"code {strobe.code}, strobe cycle {strobe.driven})")
            elif not result["pulse"] and seen[0] != expected_status:
                self.failures.append(f"{label} epoch at tick {tick}: status {seen[0]:#x}, "
                                     f"model {expected_status:#x}")

    async def check_counters(self):
        counts = await self.gnss.counters()
        if counts != self.model.counts:
            self.failures.append(f"counters {counts}, model {self.model.counts}")
        return counts


async def acquire(bench, seed, lead_ps, epochs=3):
    run = ReferenceRun(bench, seed, lead_ps)
    await run.start()
    first = run.first_pulse_after(run.tick + 200)
    run.start_schedule(first, epochs + 2)
    await run.epochs(epochs, f"lead {lead_ps / 1000:.1f} ns")
    return run


@cocotb.test()
async def test_acquisition_residual_over_phases(dut):
    # ToD leads and lags across the whole interval, including a pulse just
    # before the end of the acquisition window (1.65 us lead) and one just
    # after it (1.70 us lead, seen in the next window).
    failures = []
    leads = [-4.6e6, -60e3, 45e3, 790 * P_PS, 815 * P_PS, 4.9e6]
    bench = TopBench(dut, seed=50, watchdog=len(leads) * 8 * INTERVAL_CYCLES)
    for number, lead_ps in enumerate(leads):
        run = await acquire(bench, 50 + number, lead_ps)
        await run.stop()
        residuals = [result["residual"] for result in run.results if result["pulse"]]
        dut._log.info(f"lead {lead_ps / 1000:.1f} ns: residuals {residuals}")
        failures += run.failures
        for result in run.results:
            if result["pulse"] and abs(result["residual"] / 65.536 - lead_ps) > 50_000:
                failures.append(f"lead {lead_ps / 1000:.1f} ns: model residual "
                                f"{result['residual'] / 65.536:.0f} ps")
    assert not failures, "\n".join(failures[:30])


@cocotb.test()
async def test_lock_after_host_step(dut):
    # A lag of 3 us is stepped out by the host from the residual, and the
    # unit locks after G consistent epochs.
    bench = TopBench(dut, seed=61, watchdog=20 * INTERVAL_CYCLES)
    run = ReferenceRun(bench, 61, -3e6)
    await run.start()
    first = run.first_pulse_after(run.tick + 200)
    run.start_schedule(first, 14)
    while not run.results or not run.results[-1]["pulse"]:
        await run.epochs(1, "acquisition")
    residual = run.results[-1]["residual"]
    applied = await run.host_step(0, 0, -residual)
    await run.epochs(9, "after step")
    modes = [result["mode"] for result in run.results]
    status = await run.bench.read(CSR + 0x010)
    dut._log.info(f"modes {modes}, irq_status {status:#x}, step at {applied}")
    if TRACKING not in modes:
        run.failures.append("model never reached tracking")
    if not status & IRQ_LOCK:
        run.failures.append(f"irq_status {status:#x} without lock")
    await run.check_counters()
    assert not run.failures, "\n".join(run.failures[:30])


async def locked_run(dut, seed, total, **schedule):
    bench = TopBench(dut, seed=seed, watchdog=(total + 6) * INTERVAL_CYCLES)
    run = ReferenceRun(bench, seed, 20_000.0)
    await run.start()
    first = run.first_pulse_after(run.tick + 200)
    run.start_schedule(first, total + 2, **schedule)
    return run, first


@cocotb.test()
async def test_missing_duplicate_early_pulses(dut):
    # In tracking: a missing pulse, a duplicate 30 ns after its pulse, and
    # an early pulse 3 us ahead of its grid time.
    run, first = await locked_run(dut, 62, 16, missing={8}, extra={10: [30_000.0], 12: [-3e6]})
    await run.epochs(16, "tracking")
    modes = [result["mode"] for result in run.results]
    dut._log.info(f"modes {modes}, model counts {run.model.counts}")
    if modes[-1] != TRACKING:
        run.failures.append(f"model left tracking: {modes}")
    await run.check_counters()
    assert not run.failures, "\n".join(run.failures[:30])


@cocotb.test()
async def test_correction_late_or_never(dut):
    # In tracking, one correction comes after its deadline and one never
    # comes. Both epochs count NO_CORRECTION and the late word goes stale.
    run, first = await locked_run(dut, 63, 14, late={8}, never={10})
    await run.epochs(14, "tracking")
    valid = [int(result["valid"]) for result in run.results]
    dut._log.info(f"valid {valid}, model counts {run.model.counts}")
    if run.model.counts["no_correction"] != 2:
        run.failures.append(f"model counts {run.model.counts}, the case was not reached")
    await run.check_counters()
    assert not run.failures, "\n".join(run.failures[:30])


@cocotb.test()
async def test_holdover_and_return(dut):
    # Five missing pulses in tracking enter holdover, and the pulses that
    # come back end it through acquisition and lock again.
    run, first = await locked_run(dut, 64, 26, missing=set(range(8, 13)))
    await run.epochs(26, "outage")
    modes = [result["mode"] for result in run.results]
    status = await run.bench.read(CSR + 0x010)
    dut._log.info(f"modes {modes}, irq_status {status:#x}")
    if HOLDOVER not in modes or modes[-1] != TRACKING:
        run.failures.append(f"model modes {modes}, the case was not reached")
    if not status & IRQ_HOLDOVER:
        run.failures.append(f"irq_status {status:#x} without holdover")
    await run.check_counters()
    assert not run.failures, "\n".join(run.failures[:30])
