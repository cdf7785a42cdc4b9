"""Cycle driver of skd_tsc with testbench models of the ToD, dnl and lbk."""

import random
from collections import defaultdict, deque

from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from testbench import reset, start_clock
from tsc_model import (PERIOD_FINE, TIME_WRAP, TscModel, generation, linear_fine, order_before,
                       pack, sort_key, tod, tod_stepped, unpack)

CORR_LATENCY = 8          # stamp to corrected bus in the testbench's dnl and lbk
LBK_STAGES = 6            # latency lookup to corrected bus in skd_lbk
ANNOUNCE_DELAY = 7        # latency write to lat_max in skd_lbk
RISE_SLACK = 4 * PERIOD_FINE
HIST_DEPTH = 128
REG_ACK_MAX = 16
SAMPLE_KIND = 0
BOUND_FILL = 16           # reset to the first cycle whose delivery bound is checked
FIBER_STREAM_LSB = 8      # CONTROL field of the fiber stream bits

# Register offsets of the window
REG_ENABLE = 0x000
REG_CONTROL = 0x004
REG_LEVEL = 0x008
REG_STATUS = 0x00C
REG_CONFIG = 0x010
REG_COUNT = 0x020
REG_DROP = 0x100
COUNT_NAMES = ["stream", "hit", "bedge", "gnss", "discard", "sample",
               "collide", "missing"]


class Injection:
    def __init__(self, channel, open_cycle, start, end):
        self.channel = channel
        self.open_cycle = open_cycle
        self.start = start
        self.end = end
        self.tagged = []
        self.decision = None


class TscBench:
    def __init__(self, dut, t0=None, seed=1):
        self.dut = dut
        self.n_in = int(dut.N_IN.value)
        self.n_fib = int(dut.N_FIB.value)
        self.fib0 = self.n_in + 2
        self.n_ch = self.n_in + 2 + self.n_fib
        self.gnss = self.n_in
        self.b = self.n_in + 1
        self.rng = random.Random(seed)
        self.t0 = t0 if t0 is not None else (77 * 10**9 + 999_990_000) * 65536
        self.latency = [0] * self.n_ch
        self.corr_latency = CORR_LATENCY
        self.announced = {}       # channel: (first cycle in lat_max, latency)
        self.rises = {}           # channel: (first lookup cycle, latency)
        self.uncal = [False] * self.n_ch
        self.lat_range = [False] * self.n_ch
        self.enable = 1 << self.b
        self.cal_active = 0
        self.cal_schedule = {}
        self.gnss_stream = False
        self.fiber_stream = 0
        self.check_bound = True
        self.strobes = defaultdict(list)
        self.injections = []
        self.ticks = {}
        self.reg_ops = deque()
        self.reg_results = []
        self.reg_wait = None
        self.cycle = 0
        self.drive_cache = {}
        self.steps = []
        self.start_model()

    def start_model(self):
        self.model = TscModel(self.n_in, self.n_fib, self.t0, self.steps)
        self.records = []
        self.by_time = {}
        self.forced_times = set()
        self.bound = None
        self.bounds = {}          # cycle: delivery bound shown in it
        self.bound_late = []      # (cycle, record) shown keyed below the bound
        self.pipeline = deque()
        self.hist_pending = {}
        self.out = {"stream": [], "hits": [], "gnss": [], "bedge": [], "fib": [],
                    "decisions": []}
        self.drop_pulses = 0
        self.grid = None
        self.grid_list = []
        self.open_injection = None
        self.pending_injections = deque()
        self.done_injections = []
        self.stamp_count = 0
        self.forced = {}

    # INPUTS
    def drive(self, name, value):
        if self.drive_cache.get(name) != value:
            getattr(self.dut, name).value = value
            self.drive_cache[name] = value

    def add_strobe(self, cycle, channel, code):
        """One strobe; a second one on a channel in the same cycle is lost."""
        if any(ch == channel for ch, _ in self.strobes[cycle]):
            return False
        self.strobes[cycle].append((channel, code))
        return True

    def add_event(self, channel, offset):
        """An event at fine offset past T(0); returns its strobe cycle and code."""
        edge = -(-(offset * 3) // 409600)           # first edge at or after
        while tod(self.t0, edge) - self.t0 < offset:
            edge += 1
        while edge > 0 and tod(self.t0, edge - 1) - self.t0 >= offset:
            edge -= 1
        delay = tod(self.t0, edge) - self.t0 - offset
        code = min(255, (delay * 256) // PERIOD_FINE)
        self.add_strobe(edge + 3, channel, code)
        return edge + 3, code

    def corrected(self, channel, strobe, code):
        """Corrected time that the testbench's dnl and lbk give a strobe."""
        return self.time(strobe - 3) - linear_fine(code) - self.latency[channel]

    def time(self, n):
        return tod_stepped(self.t0, n, self.steps)

    def unwrap(self, word):
        """The time nearest T(0) that a 94-bit time can stand for."""
        return self.t0 + (unpack(word) - self.t0 + TIME_WRAP // 2) % TIME_WRAP - TIME_WRAP // 2

    def add_step(self, cycle, amount):
        """A forward step of the time of day, pulsed on time_step in cycle."""
        self.steps.append((cycle, amount))

    def load_latency(self, channel, value, hold=None):
        """A latency load on a channel whose latency has not changed for two
        rounds. It is announced to lat_max seven cycles after the write. A
        rise of more than four periods is used by records that reach the
        latency lookup R + 1 cycles after the write or later, two cycles
        before the earliest that skd_lbk allows. A hold given here replaces
        R."""
        last = self.announced.get(channel, (0, self.latency[channel]))[1]
        if hold is None:
            hold = 4 * self.n_ch + 50 if value > last + RISE_SLACK else 0
        self.announced[channel] = (self.cycle + ANNOUNCE_DELAY, value)
        self.rises[channel] = (self.cycle + hold + 1, value)

    def enable_all(self, gnss_stream=True, fiber_stream=0):
        self.reg(True, REG_ENABLE, (1 << self.n_ch) - 1)
        self.reg(True, REG_CONTROL, int(gnss_stream) | fiber_stream << FIBER_STREAM_LSB)

    async def read(self, addr):
        """Read one register now, running cycles until it is answered."""
        self.reg(False, addr)
        await self.reg_idle()
        return self.reg_results[-1][3], self.reg_results[-1][4]

    async def reg_idle(self):
        while self.reg_ops or self.reg_wait is not None:
            await self.run(1)

    async def write(self, addr, data):
        self.reg(True, addr, data)
        await self.reg_idle()
        return self.reg_results[-1][4]

    def add_tick(self, cycle_hint):
        """A grid time near a cycle, and the cycle of its tick."""
        grid = tod(self.t0, cycle_hint) + 777
        cycle = cycle_hint
        while tod(self.t0, cycle) < grid:
            cycle += 1
        self.ticks[cycle] = grid
        return grid

    def add_injection(self, channel, open_cycle, start, end):
        inj = Injection(channel, open_cycle, start, end)
        self.injections.append(inj)
        self.pending_injections.append(inj)
        return inj

    def reg(self, write, addr, data=0):
        self.reg_ops.append((write, addr, data))

    async def start(self):
        dut = self.dut
        start_clock(dut.clk)
        for name, value in [("tdc_valid", 0), ("tdc_code", 0), ("coarse_count", 0),
                            ("tod_time", 0), ("epoch_tick", 0), ("grid_time", 0),
                            ("cal_active", 0), ("time_step", 0), ("hist_rd_data", 0),
                            ("s_corr_valid", 0),
                            ("s_corr_gate", 0), ("lat_max", 0), ("gate_active", 0),
                            ("gate_end_time", 0), ("s_reg_req", 0), ("s_reg_write", 0),
                            ("s_reg_addr", 0), ("s_reg_wdata", 0)]:
            self.drive(name, value)
        await reset(dut.clk, dut.rst)
        self.cycle = 0

    async def restart(self, cycles=5):
        """Reset in the middle of traffic: every model starts again."""
        await FallingEdge(self.dut.clk)
        self.dut.rst.value = 1
        await reset(self.dut.clk, self.dut.rst, cycles)
        self.cycle = 0
        self.strobes = defaultdict(list)
        self.reg_ops.clear()
        self.reg_wait = None
        self.enable = 1 << self.b
        self.gnss_stream = False
        self.fiber_stream = 0
        self.steps.clear()
        self.announced.clear()
        self.rises.clear()
        self.start_model()
        self.drive("gate_active", 0)

    # CYCLE LOOP
    async def run(self, cycles):
        dut = self.dut
        for _ in range(cycles):
            n = self.cycle
            self.drive_inputs(n)
            reg_wait = self.reg_wait
            # The window ignores a request in the first cycle after reset.
            if reg_wait is None and self.reg_ops and n > 0:
                write, addr, data = self.reg_ops.popleft()
                self.drive("s_reg_req", 1)
                self.drive("s_reg_write", int(write))
                self.drive("s_reg_addr", addr)
                self.drive("s_reg_wdata", data)
                reg_wait = (write, addr, data, 0)
            else:
                self.drive("s_reg_req", 0)

            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle = n + 1
            self.sample_outputs(n + 1)
            if reg_wait is not None:
                write, addr, data, waited = reg_wait
                if int(dut.s_reg_ack.value):
                    self.reg_results.append((write, addr, data,
                                             int(dut.s_reg_rdata.value),
                                             int(dut.s_reg_err.value)))
                    if write and addr == REG_ENABLE:
                        self.enable = data
                    if write and addr == REG_CONTROL:
                        self.gnss_stream = bool(data & 1)
                        self.fiber_stream = (data >> FIBER_STREAM_LSB) & ((1 << self.n_fib) - 1)
                    reg_wait = None
                else:
                    assert waited < REG_ACK_MAX, f"no ack for register {addr:#x}"
                    reg_wait = (write, addr, data, waited + 1)
            self.reg_wait = reg_wait
            await FallingEdge(dut.clk)

    def drive_inputs(self, n):
        if n in self.cal_schedule:
            self.cal_active = self.cal_schedule[n]
        self.drive("coarse_count", n & 0xFFFFFFFF)
        self.drive("tod_time", pack(self.time(n)))
        self.drive("time_step", int(any(cycle == n for cycle, _ in self.steps)))
        self.drive("cal_active", self.cal_active)

        valid = 0
        codes = 0
        for channel, code in sorted(self.strobes.get(n, [])):
            valid |= 1 << channel
            codes |= code << (8 * channel)
            armed = bool((self.enable >> channel) & 1 or (self.cal_active >> channel) & 1)
            cal = bool((self.cal_active >> channel) & 1)
            record = self.model.strobe(n, channel, code, armed, cal)
            if record is not None:
                self.records.append(record)
        self.drive("tdc_valid", valid)
        self.drive("tdc_code", codes)

        # Epoch ticks
        if n in self.ticks:
            self.grid = self.ticks[n]
            self.grid_list.append(self.grid)
            self.drive("epoch_tick", 1)
            self.drive("grid_time", pack(self.grid))
        else:
            self.drive("epoch_tick", 0)

        # History read answered one cycle later
        if n in self.hist_pending:
            self.drive("hist_rd_data", pack(self.time(self.hist_pending.pop(n))))

        # Loopback injections: the gate drops after each decision and stays
        # low for at least one cycle before the next one opens.
        if self.open_injection is None:
            if self.drive_cache.get("gate_active") == 0 and self.pending_injections \
                    and self.pending_injections[0].open_cycle <= n:
                self.open_injection = self.pending_injections.popleft()
                self.drive("gate_end_time", pack(self.open_injection.end))
                self.drive("gate_active", 1)
            else:
                self.drive("gate_active", 0)
        for channel, (cycle, value) in list(self.rises.items()):
            if cycle <= n:
                self.latency[channel] = value
                del self.rises[channel]
        announced = [value for cycle, value in self.announced.values() if cycle <= n]
        self.drive("lat_max", max(self.latency + announced))

        # Corrected records from the testbench's dnl and lbk, which take
        # their latency six cycles before the corrected bus
        for out_cycle, record in self.pipeline:
            if out_cycle - LBK_STAGES == n:
                TscModel.correct(record, self.latency[record.channel],
                                 self.uncal[record.channel], self.lat_range[record.channel])
                self.by_time[(record.channel, record.time)] = record
        if self.pipeline and self.pipeline[0][0] == n:
            _, record = self.pipeline.popleft()
            inj = self.open_injection
            record.gate = bool(inj is not None and inj.decision is None
                               and record.channel == inj.channel
                               and inj.start <= record.time <= inj.end)
            if record.gate:
                inj.tagged.append(record)
            self.drive("s_corr_valid", 1)
            self.drive("s_corr_channel", record.channel)
            self.drive("s_corr_code", record.code)
            self.drive("s_corr_cal", int(record.cal))
            self.drive("s_corr_coarse", record.coarse)
            self.drive("s_corr_time", pack(record.time))
            self.drive("s_corr_fine", record.fine)
            self.drive("s_corr_latency", record.latency)
            self.drive("s_corr_uncal", int(record.uncal))
            self.drive("s_corr_gate", int(record.gate))
            self.drive("s_corr_lat_range", int(record.lat_range))
        elif n in self.forced:
            # A record driven straight onto the corrected bus
            channel, time, gate = self.forced.pop(n)
            self.forced_times.add((channel, time))
            self.drive("s_corr_valid", 1)
            self.drive("s_corr_channel", channel)
            self.drive("s_corr_cal", 0)
            self.drive("s_corr_uncal", 0)
            self.drive("s_corr_lat_range", 0)
            self.drive("s_corr_time", pack(time))
            self.drive("s_corr_gate", int(gate))
        else:
            self.drive("s_corr_valid", 0)
            self.drive("s_corr_gate", 0)

    def order_pair(self, record):
        return (generation(record.coarse, self.steps), sort_key(record.time))

    def shown(self, n, channel, time):
        """A record at the routing output must not lie below the bound."""
        if not self.check_bound or n < BOUND_FILL or (channel, time) in self.forced_times:
            return
        record = self.by_time.get((channel, time))
        assert record is not None, f"no record of channel {channel} at time {time}"
        pair = self.order_pair(record)
        if order_before(pair, self.bound):
            self.bound_late.append((n, record))

    def sample_outputs(self, n):
        dut = self.dut
        # n is the cycle whose register outputs are visible now
        want_generation = generation(n, self.steps)
        assert int(dut.step_generation.value) == want_generation, \
            f"step generation {int(dut.step_generation.value)} in cycle {n}, " \
            f"expected {want_generation}"
        bound = int(dut.delivery_bound.value)
        bound = (bound >> 32, bound & 0xFFFFFFFF)
        if self.check_bound and n > BOUND_FILL:
            assert not order_before(bound, self.bound), \
                f"delivery bound moved back in cycle {n}: {self.bound} to {bound}"
        self.bound = bound
        self.bounds[n] = bound
        if int(dut.hist_rd_en.value):
            addr = int(dut.hist_rd_addr.value)
            age = (n - addr) % HIST_DEPTH
            assert 1 <= age <= 120, f"history read of age {age} in cycle {n}"
            self.hist_pending[n + 1] = n - age
        if int(dut.m_stamp_valid.value):
            record = self.match_stamp(n)
            self.pipeline.append((n + self.corr_latency, record))
        if int(dut.m_rec_valid.value):
            self.out["stream"].append((int(dut.m_rec_channel.value),
                                       self.unwrap(int(dut.m_rec_time.value)),
                                       int(dut.m_rec_flags.value)))
            self.shown(n, *self.out["stream"][-1][:2])
        if int(dut.m_fib_valid.value):
            self.out["fib"].append((int(dut.m_fib_port.value),
                                    self.unwrap(int(dut.m_fib_time.value)),
                                    int(dut.m_fib_generation.value)))
            self.shown(n, self.fib0 + self.out["fib"][-1][0], self.out["fib"][-1][1])
        if int(dut.m_hit_valid.value):
            self.out["hits"].append((int(dut.m_hit_channel.value),
                                     int(dut.m_hit_code.value)))
        if int(dut.m_gnss_valid.value):
            self.out["gnss"].append((int(dut.m_gnss_coarse.value), int(dut.m_gnss_fine.value),
                                     int(dut.m_gnss_latency.value),
                                     self.unwrap(int(dut.m_gnss_time.value))))
            self.shown(n, self.gnss, self.out["gnss"][-1][3])
        if int(dut.m_bedge_valid.value):
            self.out["bedge"].append((int(dut.m_bedge_coarse.value), int(dut.m_bedge_fine.value),
                                      int(dut.m_bedge_latency.value),
                                      self.unwrap(int(dut.m_bedge_time.value))))
            self.shown(n, self.b, self.out["bedge"][-1][3])
        if int(dut.m_decision_valid.value):
            kind = int(dut.m_decision_kind.value)
            fields = (int(dut.m_decision_channel.value), int(dut.m_decision_coarse.value),
                      int(dut.m_decision_fine.value), self.unwrap(int(dut.m_decision_time.value)))
            self.out["decisions"].append((kind, fields))
            if kind == SAMPLE_KIND:
                self.shown(n, fields[0], fields[3])
            inj = self.open_injection
            assert inj is not None, "decision without an open injection"
            inj.decision = (kind, fields)
            self.done_injections.append(inj)
            self.open_injection = None
        if int(dut.capture_drop.value):
            self.drop_pulses += 1

    def match_stamp(self, n):
        """The stamped record must be the next one in the model's merge order."""
        dut = self.dut
        assert self.stamp_count < len(self.records), f"unexpected stamp in cycle {n}"
        record = self.records[self.stamp_count]
        self.stamp_count += 1
        got = (int(dut.m_stamp_channel.value), int(dut.m_stamp_code.value),
               int(dut.m_stamp_cal.value), int(dut.m_stamp_coarse.value),
               self.unwrap(int(dut.m_stamp_time.value)))
        want = (record.channel, record.code, int(record.cal), record.coarse, record.stamp)
        assert got == want, f"stamp in cycle {n}: got {got}, expected {want}"
        assert n == record.emit + 1, \
            f"record {record} stamped in cycle {n}, expected {record.emit + 1}"
        return record

    async def settle(self, cycles=300):
        """Run past the last strobe until every record has left."""
        last = max([c for c, v in self.strobes.items() if v] + [self.cycle])
        last = max([last] + [inj.open_cycle for inj in self.pending_injections])
        await self.run(max(0, last - self.cycle) + cycles)

    # CHECKS
    def expected(self):
        epochs = []
        for i, grid in enumerate(self.grid_list):
            nxt = self.grid_list[i + 1] if i + 1 < len(self.grid_list) else None
            epochs.append((grid, nxt))
        injections = [inj.tagged for inj in self.done_injections]
        return self.model.route(self.records, injections, epochs, self.gnss_stream,
                                self.fiber_stream)

    def check(self, log=None):
        assert self.stamp_count == len(self.records), \
            f"{len(self.records) - self.stamp_count} records never stamped"
        assert not self.pipeline, "records still in the testbench pipeline"
        want = self.expected()
        got = self.out
        times = [t for _, t, _ in got["stream"]]
        for i in range(1, len(times)):
            assert times[i] >= times[i - 1], \
                f"stream goes back by {times[i - 1] - times[i]} fine units at record {i}"
        for key in ("stream", "hits", "gnss", "bedge", "fib"):
            assert sorted(got[key]) == sorted(want[key]), \
                f"{key}: got {len(got[key])}, expected {len(want[key])}; " \
                f"missing {sorted(set(want[key]) - set(got[key]))[:4]} " \
                f"extra {sorted(set(got[key]) - set(want[key]))[:4]}"
        assert got["bedge"] == sorted(got["bedge"], key=lambda x: x[3])
        kinds_want = []
        for kind, record in want["decisions"]:
            fields = (0, 0, 0, 0) if record is None else \
                (record.channel, record.coarse, record.fine, record.time)
            kinds_want.append((kind, fields))
        assert got["decisions"] == kinds_want, \
            f"decisions: got {got['decisions']}, expected {kinds_want}"
        assert self.drop_pulses == len(self.model.drop_cycles), \
            f"capture_drop pulsed {self.drop_pulses} times, expected {len(self.model.drop_cycles)}"
        assert not self.bound_late, \
            f"{len(self.bound_late)} records shown keyed below the delivery bound, " \
            f"first {self.bound_late[0]}"
        if log:
            log.info("records %d, stream %d, hits %d, gnss %d, bedge %d, fib %d, decisions %d, "
                     "drops %s", len(self.records), len(got["stream"]), len(got["hits"]),
                     len(got["gnss"]), len(got["bedge"]), len(got["fib"]), len(got["decisions"]),
                     self.model.drops)
        return want
