"""Bench of skd_twt_port: a world of time of day and delivery bound, a
stimulus schedule, and a loop that drives each cycle and compares every
output with the cycle model of port_model.py."""

from collections import defaultdict

from cocotb.triggers import FallingEdge

from port_model import EVENTS, FINE_NS, MASTER_LEN, PortModel, sort_key, to_time
from testbench import start_clock

PERIOD_NUM, PERIOD_DEN = 409600, 3  # fine units per cycle, 2.0833 ns
T0 = 1_000_000 * 1_000_000_000 * FINE_NS + 123_456_789  # about 11.6 days after zero
MASK64 = (1 << 64) - 1

DECISION_FIELDS = (
    ("exchange", "m_decision_exchange"), ("tag", "m_decision_tag"), ("t1", "m_decision_t1"),
    ("t2", "m_decision_t2"), ("t3", "m_decision_t3"), ("t4", "m_decision_t4"),
    ("generation", "m_decision_generation"), ("station_generation", "m_decision_station_generation"),
    ("status", "m_decision_station_status"), ("reading_tag", "m_decision_reading_tag"),
    ("reading_flags", "m_decision_reading_flags"), ("reading_generation", "m_decision_reading_generation"),
    ("reading_value", "m_decision_reading_value"))


class World:
    """Time of day, step generations and the delivery bound, as true times.

    A step at cycle s moves the time of day forward by its size from cycle s
    on and counts the step generation up. The bound D of cycle x is the time
    of day of cycle x - lag less lag_extra, in the generation of that cycle.
    """

    def __init__(self, t0=T0, lag=60, lag_extra=0):
        self.t0 = t0
        self.lag = lag
        self.lag_extra = lag_extra
        self.steps = []  # (cycle, size)
        self.generation_changes = []  # (cycle, our generation from then on)
        self.slewing = []  # (first, last) cycles of a slew

    def add_step(self, cycle, size):
        self.steps.append((cycle, size))

    def tod(self, x):
        fine = self.t0 + (x * PERIOD_NUM) // PERIOD_DEN
        return fine + sum(size for cycle, size in self.steps if cycle <= x)

    def step_generation(self, x):
        return sum(1 for cycle, _ in self.steps if cycle <= x) % 4

    def bound(self, x):
        y = max(x - self.lag, 0)
        return self.step_generation(y), self.tod(y) - self.lag_extra

    def tod_generation(self, x):
        gen = 0
        for cycle, value in self.generation_changes:
            if cycle <= x:
                gen = value
        return gen

    def tod_slewing(self, x):
        return int(any(first <= x <= last for first, last in self.slewing))

    def deadline(self, time, gen):
        """Last cycle at which a receive mark at (gen, time) may be
        delivered: the first cycle whose D has passed it."""
        x = 0
        while True:
            bgen, btime = self.bound(x)
            ahead = (bgen - gen) % 4
            if ahead in (1, 2) or (ahead == 0 and btime > time):
                return x
            x += 1

    def cycle_at(self, time):
        """First cycle whose time of day is at or after time (no steps)."""
        x = max(((time - self.t0) * PERIOD_DEN) // PERIOD_NUM - 2, 0)
        while self.tod(x) < time:
            x += 1
        return x


class PortBench:
    LEVELS = dict(enable=1, win_before=2000, win_after=500, tx_delay=0, status=0, result_tag=0,
                  result_flags=0, result_theta=0, result_d_ms=0)

    def __init__(self, dut, world=None):
        self.dut = dut
        self.world = world or World()
        self.model = PortModel()
        self.pulses = defaultdict(dict)
        self.levels = dict(self.LEVELS)
        self.level_changes = defaultdict(dict)
        self.rst_cycles = set(range(0, 4))
        self.ready = lambda x: 1
        self.cycle = 0
        self.written = {}
        self.compare = False
        # What the DUT did
        self.tx_frames = []  # (first cycle, bytes)
        self.tx_partial = []
        self.tx_first = None
        self.decisions = []  # (cycle, dict)
        self.counts = dict.fromkeys(EVENTS, 0)
        self.counts["mark_unpaired"] = 0
        self.handles = {}

    # STIMULUS
    def at(self, cycle, **values):
        self.pulses[cycle].update(values)

    def set_at(self, cycle, **values):
        self.level_changes[cycle].update(values)

    def reset_at(self, first, cycles=3):
        self.rst_cycles.update(range(first, first + cycles))

    def mark(self, cycle, tag, time, gen=0, slewing=0, **values):
        fields = dict(mark_valid=1, mark_tag=tag & 0xFFFF, mark_time=to_time(time),
                      mark_generation=gen, mark_slewing=slewing)
        fields.update(values)
        self.at(cycle, **fields)

    def rx_bytes(self, cycle, frame, gaps=None, errors=(), first=True, last=True):
        """Bytes of one frame from cycle on; gaps[i] idle cycles before byte i."""
        x = cycle
        for i, byte in enumerate(frame):
            if gaps:
                x += gaps.get(i, 0)
            self.at(x, rx_valid=1, rx_data=byte, rx_first=int(first and i == 0),
                    rx_last=int(last and i == len(frame) - 1), rx_error=int(i in errors))
            x += 1
        return x - 1  # cycle of the last byte

    def rx_mark(self, cycle, time, gen=0):
        self.at(cycle, s_mark_valid=1, s_mark_true=time, s_mark_generation=gen)

    def tick(self, cycle):
        self.at(cycle, epoch_tick=1)

    # RUN
    def inputs(self, x):
        for name, value in self.level_changes.get(x, {}).items():
            self.levels[name] = value
        inp = dict(self.levels)
        inp.update(rst=int(x in self.rst_cycles), ready=self.ready(x), mark_valid=0, mark_tag=0,
                   mark_time=0, mark_generation=0, mark_slewing=0, rx_valid=0, rx_data=0, rx_first=0,
                   rx_last=0, rx_error=0, s_mark_valid=0, s_mark_true=0, s_mark_generation=0, epoch_tick=0)
        inp.update(self.pulses.pop(x, {}))
        return inp

    def drive(self, inp, x):
        world = self.world
        bgen, btime = world.bound(x)
        values = dict(
            rst=inp["rst"], enable=inp["enable"], win_before=inp["win_before"], win_after=inp["win_after"],
            tx_delay=inp["tx_delay"] & 0xFFFFFFFF, mark_valid=inp["mark_valid"], mark_tag=inp["mark_tag"],
            mark_generation=inp["mark_generation"], mark_slewing=inp["mark_slewing"],
            mark_time=inp["mark_time"], tod_time=to_time(world.tod(x)),
            tod_generation=world.tod_generation(x), tod_slewing=world.tod_slewing(x),
            epoch_tick=inp["epoch_tick"], step_generation=world.step_generation(x),
            delivery_bound=(bgen << 32) | sort_key(btime), s_mark_valid=inp["s_mark_valid"],
            s_mark_time=to_time(inp["s_mark_true"]), s_mark_generation=inp["s_mark_generation"],
            m_tx_ready=inp["ready"], s_rx_valid=inp["rx_valid"], s_rx_data=inp["rx_data"],
            s_rx_first=inp["rx_first"], s_rx_last=inp["rx_last"], s_rx_error=inp["rx_error"],
            status=inp["status"], result_tag=inp["result_tag"], result_flags=inp["result_flags"],
            result_theta=inp["result_theta"] & MASK64, result_d_ms=inp["result_d_ms"] & MASK64)
        for name, value in values.items():
            if self.written.get(name) != value:
                self.handle(name).value = value
                self.written[name] = value

    def handle(self, name):
        if name not in self.handles:
            self.handles[name] = getattr(self.dut, name)
        return self.handles[name]

    def read(self, name):
        return int(self.handle(name).value)

    def observe(self, x, ready):
        """Read the outputs of cycle x, compare them with the model and
        collect what the DUT did."""
        out, decision, events, unpaired, last_tag = self.model.outputs()
        valid = self.read("m_tx_valid")
        got_decision = self.read("m_decision_valid")
        got_events = {name: self.read("event_" + name) for name in EVENTS}
        got_unpaired = self.read("event_mark_unpaired")
        if self.compare:
            where = f"cycle {x}"
            assert valid == out["valid"], f"{where}: m_tx_valid {valid}, expected {out['valid']}"
            if valid:
                data, last = self.read("m_tx_data"), self.read("m_tx_last")
                assert (data, last) == (out["data"], out["last"]), \
                    f"{where}: byte {data:#04x} last {last}, expected {out['data']:#04x} last {out['last']}"
            assert got_decision == int(decision is not None), \
                f"{where}: m_decision_valid {got_decision}, expected {int(decision is not None)}"
            if decision is not None:
                for key, name in DECISION_FIELDS:
                    expected = decision[key]
                    if key == "t1" and expected:
                        expected = to_time(expected)
                    if key == "reading_value":
                        expected &= MASK64
                    got = self.read(name)
                    assert got == expected, f"{where}: {name} {got:#x}, expected {expected:#x}"
            for name in EVENTS:
                assert got_events[name] == events[name], \
                    f"{where}: event_{name} {got_events[name]}, expected {events[name]}"
            assert got_unpaired == unpaired, f"{where}: event_mark_unpaired {got_unpaired}, expected {unpaired}"
            got_tag = self.read("last_mark_tag")
            assert got_tag == last_tag, f"{where}: last_mark_tag {got_tag:#x}, expected {last_tag:#x}"
        # Collect
        if valid and ready:
            if not self.tx_partial:
                self.tx_first = x
            self.tx_partial.append(self.read("m_tx_data"))
            if self.read("m_tx_last"):
                self.tx_frames.append((self.tx_first, bytes(self.tx_partial)))
                self.tx_partial = []
        if got_decision:
            self.decisions.append((x, {key: self.read(name) for key, name in DECISION_FIELDS}))
        for name in EVENTS:
            self.counts[name] += got_events[name]
        self.counts["mark_unpaired"] += got_unpaired

    async def start(self):
        start_clock(self.dut.clk)
        self.handle("rst").value = 1
        self.written["rst"] = 1

    async def run(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            x = self.cycle
            inp = self.inputs(x)
            self.observe(x, inp["ready"])
            self.drive(inp, x)
            self.model.step(x, inp, self.world)
            if inp["rst"]:
                self.compare = True
                self.tx_partial = []
            self.cycle += 1

    async def run_until_quiet(self, limit=200000):
        """Run until nothing is scheduled, the port is idle and no decision is
        due, then a margin."""
        for _ in range(limit // 100):
            busy = (any(c >= self.cycle for c in self.pulses) or self.model.queue or self.model.cur
                    or self.model.check or self.model.rx is not None)
            if not busy:
                break
            await self.run(100)
        await self.run(50)

    def totals(self):
        return {name: value for name, value in self.counts.items() if value}

    def assert_totals(self, **expected):
        got = self.totals()
        want = {name: value for name, value in expected.items() if value}
        assert got == want, f"counts {got}, expected {want}"


def tx_frame_bytes(bench):
    return [frame for _, frame in bench.tx_frames]


def master_len():
    return MASTER_LEN
