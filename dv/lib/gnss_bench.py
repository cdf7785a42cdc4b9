import math

import cocotb

from board import GnssReceiver
from gref import ACQUISITION, TRACKING, GnssReference
from stamp_bench import StampBench
from timebase import signed
from top_bench import GREF, TOD

INTERVAL_CYCLES = 4800
INTERVAL_PS = 10_000_000.0
INTERVAL_FINE = 10_000 * 65_536
FINE_PER_S = 10**9 * 65_536
EPOCHS_PER_S = 100_000
CLOSE = 1000                                 # E = max(DEADLINE, W_c + LATENCY)
ACQUIRE_END = CLOSE - 200                    # E - LATENCY
ARRIVAL = 30                                 # strobe to gref, cycles, for window bookkeeping

# GREF REGISTERS
CTRL = GREF + 0x000
STATUS = GREF + 0x004
CORRECTION = GREF + 0x008
COUNTERS = ("early", "duplicate", "missing", "no_correction", "outlier", "stale", "full", "lost")


class GnssBench:
    """GNSS receiver, its front end and the host that feeds the sawtooth
    FIFO, around the stamp board. UTC at edge e_0 is utc_seconds plus
    utc_fraction_ps, so receiver pulses fall on UTC grid times of true time."""

    def __init__(self, bench, seed, utc_seconds=1_800_000_000, utc_fraction_ps=0.0,
                 noise_ps=0.0, latency_ps=3_000.0, quantum_ps=8_000.0):
        self.bench = bench
        latencies = [0.0] * bench.n_ch
        latencies[bench.gnss_channel] = latency_ps
        enable = 1 << bench.gnss_channel | 1 << bench.b_channel
        self.stamp = StampBench(bench, seed=seed, latencies_ps=latencies, enable=enable)
        self.utc_seconds = utc_seconds
        self.utc_fraction = utc_fraction_ps
        first_grid = math.ceil(utc_fraction_ps / INTERVAL_PS) * INTERVAL_PS - utc_fraction_ps
        self.receiver = GnssReceiver(INTERVAL_PS, noise_ps, quantum_ps,
                                     phase_ps=bench.rng.random() * quantum_ps,
                                     grid_origin_ps=first_grid, seed=seed + 7)
        self.first_epoch = (utc_seconds * EPOCHS_PER_S
                            + math.ceil(utc_fraction_ps / INTERVAL_PS))
        self.pulses = {}
        self.corrections = {}

    async def start(self):
        await self.stamp.start()
        self.stamp.model.uncal = [True] * self.bench.n_ch

    # RECEIVER
    def pulse(self, index, shift_ps=0.0, extra=False):
        # Pulse of UTC grid index (0 is the first grid time after e_0).
        time_ps, correction = self.receiver.pulse(index)
        strobe = self.stamp.driver.pin_event(self.bench.gnss_channel, time_ps + shift_ps,
                                             "live", index)
        if not extra:
            self.pulses[index] = (time_ps, correction, strobe)
        return strobe

    def tag(self, index):
        return (self.first_epoch + index) & 0xFF

    async def write_correction(self, index, at_cycle, tag=None, value=None):
        correction = self.pulses[index][1] if value is None else value
        tag = self.tag(index) if tag is None else tag
        await self.bench.cycles.fall(at_cycle)
        await self.bench.write(CORRECTION, tag << 24 | (correction & 0xFFFFFF))
        self.corrections[index] = (tag, correction)

    # UTC STEP
    def step_to_utc(self, lead_ps, applied_cycle):
        """Step that brings the ToD to UTC plus lead_ps at the applying tick,
        split into whole seconds, intervals and a remainder."""
        tod_fine = self.stamp.tod.fine(applied_cycle + 7)
        utc_ps = self.utc_fraction + self.stamp.clock.edge_time(applied_cycle + 7)
        target = self.utc_seconds * FINE_PER_S + int(round((utc_ps + lead_ps) * 65.536))
        amount = target - tod_fine
        seconds, rest = divmod(amount, FINE_PER_S)
        intervals, remainder = divmod(rest, INTERVAL_FINE)
        return seconds, intervals, remainder

    async def host_step(self, seconds, intervals, remainder):
        bench = self.bench
        now = bench.cycles.now()
        tick = (now // INTERVAL_CYCLES + 1) * INTERVAL_CYCLES
        await bench.cycles.fall(tick + 60)
        for offset, value in ((0x050, seconds & 0xFFFFFFFF), (0x054, (seconds >> 32) & 0xFFFF),
                              (0x058, intervals), (0x05C, remainder >> 16),
                              (0x060, remainder & 0xFFFF)):
            await bench.write(TOD + offset, value)
        await bench.write(TOD + 0x000, 2)
        applied = tick + INTERVAL_CYCLES
        assert bench.cycles.now() + 35 < applied
        self.stamp.tod.step(applied, seconds, intervals, remainder)
        return applied

    # READ-BACK
    async def decision(self):
        bench = self.bench
        status = await bench.read(STATUS)
        offset = signed(await bench.host.read64(GREF + 0x050), 64)
        residual = signed(await bench.host.read64(GREF + 0x058), 64)
        return status, offset, residual

    async def counters(self):
        values = {}
        for index, name in enumerate(COUNTERS):
            values[name] = await self.bench.read(GREF + 0x030 + 4 * index)
        return values

    # MODEL
    def record_time(self, strobe):
        model = self.stamp.model
        return (self.stamp.tod.fine(strobe.coarse) - model.tables[strobe.channel][strobe.code]
                - model.latencies[strobe.channel])


def before_or_at(tag, limit):
    # Signed 8-bit distance: tag lies at or before limit.
    return (limit - tag) % 256 < 128


class ReferenceModel:
    """Classifies the GNSS records that the board sent into epochs, keeps
    the sawtooth FIFO and runs the decisions of the reference unit."""

    def __init__(self, gnss, **options):
        self.gnss = gnss
        self.unit = GnssReference(**options)
        self.counts = {name: 0 for name in COUNTERS}
        self.fifo = []                       # (tag, value, written cycle)
        self.used = set()
        self.closed = None
        self.predicted = 0

    def write(self, tag, value, cycle):
        self.fifo.append((tag, value, cycle))

    def _drop_closed(self):
        while self.fifo and self.closed is not None and before_or_at(self.fifo[0][0], self.closed):
            self.fifo.pop(0)
            self.counts["stale"] += 1

    def epoch(self, tick, previous_tick, predicted=None, interval_us=10, grid=None):
        """Decision of the epoch whose tick is in cycle `tick`. The program
        writes PREDICTED as the offset of every valid epoch, so the gate of
        the next one is centred there. grid is the epoch's grid time, by
        default the grid time at or before the ToD of the tick."""
        if predicted is None:
            predicted = self.predicted
        interval_fine = interval_us * 65_536_000
        self.unit.interval = interval_fine
        if grid is None:
            grid = self.gnss.stamp.tod.fine(tick)
            grid = grid - grid % interval_fine
        tag_k = (grid // interval_fine) & 0xFF
        mode = self.unit.mode
        gnss_channel = self.gnss.bench.gnss_channel
        arrived = [strobe for strobe in self.gnss.stamp.driver.driven
                   if strobe.channel == gnss_channel and strobe.kind == "live"
                   and strobe not in self.used
                   and strobe.driven + ARRIVAL <= tick + CLOSE]
        arrived.sort(key=lambda strobe: strobe.coarse)
        candidate = None
        for strobe in arrived:
            offset = self.gnss.record_time(strobe) - grid
            if mode == ACQUISITION:
                if strobe.coarse >= tick + ACQUIRE_END:
                    continue                 # held for the next window
                if strobe.coarse < previous_tick + ACQUIRE_END:
                    self.counts["early"] += 1
                    self.used.add(strobe)
                    continue
                index = self.unit.index(offset)
            else:
                if not self.unit.in_tracking_window(offset):
                    self.counts["early"] += 1
                    self.used.add(strobe)
                    continue
                index = 0
            self.used.add(strobe)
            if candidate is None:
                candidate = (strobe, offset, index)
            else:
                self.counts["duplicate"] += 1

        # SAWTOOTH FIFO
        index = candidate[2] if candidate else 0
        tag = (tag_k + index) & 0xFF
        self._drop_closed()
        while self.fifo and before_or_at(self.fifo[0][0], (tag - 1) & 0xFF):
            self.fifo.pop(0)
            self.counts["stale"] += 1
        correction = None
        if self.fifo and self.fifo[0][0] == tag and self.fifo[0][2] <= tick + 1000:
            correction = self.fifo.pop(0)[1]

        if candidate:
            strobe, offset, index = candidate
            result = self.unit.epoch(offset, correction, predicted, index)
            result["strobe"] = strobe
            if result["valid"]:
                self.predicted = result["oc"]
        else:
            result = self.unit.epoch(None, None, predicted)
        result["tag"] = tag
        self.closed = (tag_k - 1) & 0xFF if mode == ACQUISITION else tag_k
        self._drop_closed()
        for name in ("missing", "no_correction", "outlier"):
            self.counts[name] = self.unit.counts[name]
        return result
