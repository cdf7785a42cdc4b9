from board import FrontEnd, Interpolator, OscillatorA, OscillatorB
from board_bench import SignalHistory, TdcDriver
from dnl import linear_table
from records import RecordModel
from stream import StreamMonitor
from timebase import P_PS
from tod import TimeOfDay
from records import capture
from top_bench import CSR, LBK, TSC

LAT_USE_POLLS = 100


class StampBench:
    """Board and scoreboard around the timestamp path of the top: an ideal
    oscillator A, B with its own offset, one interpolator and front end per
    channel, and the record model with the linear tables of a fresh reset."""

    def __init__(self, bench, seed=1, latencies_ps=None, jitter_ps=0.0, b_offset=3.7e-7,
                 ready=1.0, spread=0.5, enable=None):
        self.bench = bench
        dut = bench.dut
        n_ch = bench.n_ch
        self.clock = OscillatorA(seed=seed)
        self.oscillator_b = OscillatorB(offset=b_offset, seed=seed + 1, start_ps=37_000.0)
        self.interpolators = [Interpolator(seed=seed * 100 + ch, spread=spread) for ch in range(n_ch)]
        latencies_ps = latencies_ps or [0.0] * n_ch
        self.frontends = [FrontEnd(latencies_ps[ch], jitter_ps=jitter_ps, seed=seed * 200 + ch)
                          for ch in range(n_ch)]
        self.latency_fine = [int(round(value * 65.536)) for value in latencies_ps]
        self.cal_select = SignalHistory(dut, "fe_cal_sel", bench.cycles)
        self.driver = TdcDriver(dut, bench.cycles, self.clock, self.interpolators,
                                self.frontends, bench.n_in, self.oscillator_b, self.cal_select)
        self.tod = TimeOfDay()
        self.model = RecordModel(self.tod, [linear_table()] * n_ch, self.latency_fine,
                                 [True] * n_ch)
        self.stream = StreamMonitor(dut, bench.cycles, ready, bench.rng)
        user = (1 << bench.n_in) - 1
        self.enable = (user | 1 << bench.b_channel) if enable is None else enable
        self.enable_from = 0

    async def start(self):
        await self.bench.reset()
        self.cal_select.start()
        for ch, latency in enumerate(self.latency_fine):
            if latency:
                await self.bench.write(LBK + 0x200 + 4 * ch, latency)
        # A load more than four periods above the latency after reset comes
        # into use one to two rounds of the loopback unit later.
        for ch, latency in enumerate(self.latency_fine):
            polls = 0
            while latency and (await self.bench.read(LBK + 0x380 + 4 * ch)) & 0xFFFFFF != latency:
                polls += 1
                assert polls < LAT_USE_POLLS, f"latency load of channel {ch} not in use"
        await self.bench.write(TSC + 0x000, self.enable)
        self.enable_from = self.bench.cycles.now()
        self.driver.start()
        self.stream.start()

    def stop(self):
        self.driver.stop()
        self.stream.stop()
        self.cal_select.stop()

    def user_events(self, first_cycle, last_cycle, spacing=32, channels=None, rng=None):
        # One event per channel every `spacing` cycles at a random phase.
        rng = rng or self.bench.rng
        channels = range(self.bench.n_in) if channels is None else channels
        count = 0
        for ch in channels:
            cycle = first_cycle + rng.randrange(spacing)
            while cycle < last_cycle:
                time_ps = self.clock.edge_time(cycle) + rng.random() * P_PS
                self.driver.pin_event(ch, time_ps)
                cycle += spacing
                count += 1
        return count

    def _enabled(self, cycle, channel):
        if channel == self.bench.b_channel and cycle < self.enable_from:
            return True
        return cycle >= self.enable_from and (self.enable >> channel) & 1

    def expect_driven(self):
        # Live strobes on user channels that capture accepts.
        strobes = [(strobe.driven, strobe.channel, strobe) for strobe in self.driver.driven]
        accepted, self.drops = capture(strobes, self._enabled)
        for _, channel, strobe in accepted:
            if strobe.kind == "live" and channel < self.bench.n_in:
                self.model.expect(strobe)
        return accepted

    async def stream_drops(self):
        return await self.bench.read(CSR + 0x028)

    def true_errors_ps(self):
        # Record time against the true event time, for live events.
        errors = []
        for _, time, _, strobe in self.model.expected:
            errors.append(time / 65.536 - strobe.pin_time)
        return errors
