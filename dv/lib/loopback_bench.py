import numpy as np

from board_bench import LoopbackPath
from dnl_host import load_table
from lbk import LoopbackModel
from pm import PhaseModel
from stamp_bench import StampBench
from timebase import signed
from top_bench import LBK, PM

INTERVAL_CYCLES = 4800
EPOCH_S = 10e-6


def lbk_channel(base, channel):
    return LBK + base + 4 * channel


class BLoopbackRun:
    """Loopback on oscillator B's channel with an ideal code-density table,
    a drifting and jittering front end, and B's epoch edge checked against
    the phase model in every epoch."""

    def __init__(self, bench, seed, latency_ps=4000.0, drift_ps_per_epoch=2.0, jitter_ps=3.0,
                 path_ps=3000.0, b_offset=3e-3, gains=(2, 5), ideal_table=True):
        self.bench = bench
        channel = bench.b_channel
        latencies = [0.0] * bench.n_ch
        latencies[channel] = latency_ps
        self.stamp = StampBench(bench, seed=seed, latencies_ps=latencies, jitter_ps=0.0,
                                b_offset=b_offset)
        front = self.stamp.frontends[channel]
        front.drift = drift_ps_per_epoch / EPOCH_S
        front.jitter = jitter_ps
        self.channel = channel
        self.path_ps = path_ps
        self.path_fine = int(round(path_ps * 65.536))
        self.gains = gains
        self.ideal_table = ideal_table
        self.model = LoopbackModel(bench.n_ch, *gains)
        self.model.path[channel] = self.path_fine
        self.phase = PhaseModel()
        self.loopback = None
        self.residuals = []
        self.failures = []
        self.injections = 0

    async def start(self):
        bench, channel = self.bench, self.channel
        await self.stamp.start()
        self.loopback = LoopbackPath(bench.dut, bench.cycles, self.stamp.clock,
                                     self.stamp.driver, self.path_ps).start()
        if self.ideal_table:
            table = self.stamp.interpolators[channel].ideal_table()
            await load_table(bench, channel, table)
            self.stamp.model.tables[channel] = table
            self.stamp.model.uncal[channel] = False
        initial = self.stamp.latency_fine[channel]
        await bench.write(lbk_channel(0x200, channel), initial)
        self.model.trackers[channel].load(initial)
        await bench.write(LBK + 0x004, self.gains[0] | self.gains[1] << 8)
        await bench.write(lbk_channel(0x080, channel), self.path_fine)
        await bench.write(LBK + 0x000, 1 << channel)
        assert bench.cycles.now() < INTERVAL_CYCLES - 20, "set-up ran past the first tick"

    def _b_record(self, tick, latency):
        grid = self.stamp.tod.fine(tick)
        table = self.stamp.model.tables[self.channel]
        for strobe in sorted(self.stamp.driver.driven, key=lambda item: item.coarse):
            if strobe.kind != "bedge" or strobe.coarse < tick - 4:
                continue
            if self.stamp.tod.fine(strobe.coarse) - table[strobe.code] - latency >= grid:
                return strobe
        return None

    async def run(self, epochs, check_every=1):
        bench, channel = self.bench, self.channel
        tracker = self.model.trackers[channel]
        table = self.stamp.model.tables[channel]
        handled = 0
        for epoch in range(1, epochs + 1):
            tick = epoch * INTERVAL_CYCLES
            await bench.cycles.fall(tick + 1500)

            # B's epoch record, corrected with the latency then in use.
            self.phase.tick(10)
            record = self._b_record(tick, tracker.in_use)
            x_ab = None
            if record is not None:
                _, _, x_ab = self.phase.b_sample(record.coarse, table[record.code], tracker.in_use)

            # Injections of this epoch.
            pulses = self.loopback.pulses[handled:]
            handled = len(self.loopback.pulses)
            if not pulses and epoch > 1:
                self.model.skip(channel)
            for cycle, pulse_channel, code, strobe in pulses:
                self.injections += 1
                expected_code = self.model.expected_code(pulse_channel)
                if code != expected_code:
                    self.failures.append(f"epoch {epoch}: code {code}, model {expected_code}")
                returns = [(strobe.coarse, strobe.code)] if strobe.driven is not None else []
                kind, measured = self.model.injection(pulse_channel, code, cycle, returns, table)
                if kind != "sample":
                    self.failures.append(f"epoch {epoch}: board return was {kind}")
                nearest = min(abs(strobe.coarse - item.coarse) for item in self.stamp.driver.driven
                              if item.kind == "bedge")
                if nearest < 20:
                    self.failures.append(f"epoch {epoch}: return {nearest} cycles from a B edge")

            if epoch % check_every:
                continue
            estimate = signed(await bench.read(lbk_channel(0x280, channel)), 32)
            drift = signed(await bench.read(lbk_channel(0x300, channel)), 32)
            in_use = await bench.read(lbk_channel(0x380, channel))
            expected = (tracker.estimate, tracker.drift, tracker.register)
            if (estimate, drift, in_use) != expected:
                self.failures.append(f"epoch {epoch}: estimate, drift, in use "
                                     f"{(estimate, drift, in_use)}, model {expected}")
            true_latency = self.stamp.frontends[channel].mean_latency(
                self.stamp.clock.edge_time(bench.cycles.now()))
            self.residuals.append((in_use & 0xFFFFFF) / 65.536 - true_latency)

            status = await bench.read(PM + 0x000)
            published = signed(await bench.host.read64(PM + 0x018), 64)
            if not status & 0x2:
                self.failures.append(f"epoch {epoch}: no valid x_AB, pm status {status:#x}")
            elif x_ab is not None and published != x_ab:
                self.failures.append(f"epoch {epoch}: x_AB {published}, model {x_ab}")

    async def counters(self):
        names = ("samples", "collisions", "missing", "skipped")
        values = {}
        for index, name in enumerate(names):
            values[name] = await self.bench.read(LBK + 0x020 + 4 * index)
        return values

    def residual_rms(self):
        values = np.asarray(self.residuals)
        return float(np.sqrt(np.mean(values ** 2))) if len(values) else float("nan")
