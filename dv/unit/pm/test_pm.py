import random
from fractions import Fraction

import cocotb
from cocotb.triggers import FallingEdge

from testbench import start_clock, start_watchdog

PERIOD = Fraction(409600, 3)  # coarse period, fine units
B_PERIOD = 6553600  # 100 ns
B_HALF = B_PERIOD // 2
FINE_PER_NS = 65536
FINE_PER_SEC = 1_000_000_000 * FINE_PER_NS
MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1
LS_VALID, LS_X_AG, LS_X_AB, LS_X_BG, LS_E_T = 0x080, 0x081, 0x082, 0x083, 0x084
REG_STATUS, REG_AB_STEP, REG_AG_RESTART, REG_B_OLD = 0x000, 0x004, 0x008, 0x00C


def to_time(fine):
    sec, rest = divmod(fine, FINE_PER_SEC)
    ns, frac = divmod(rest, FINE_PER_NS)
    return (sec << 46) | (ns << 16) | frac


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def nearest(value):
    return int((value + Fraction(1, 2)).__floor__())


class PmModel:
    """Phase measurement as doc/units/pm.rst specifies it, in exact arithmetic."""

    def __init__(self, interval_cycles):
        self.interval_cycles = interval_cycles
        self.origin = None  # (unwrapped count, offset) of the origin reference
        self.prev_count = None
        self.nominal = 0
        self.last_phase = None
        self.x_ab = 0
        self.counters = {"ab_step": 0, "ag_restart": 0, "b_old": 0}
        self.epoch = {}

    def tick(self):
        self.nominal += self.interval_cycles
        self.epoch = {}

    def reference(self, count, offset, time_error):
        # count is the unwrapped cycle count of the pulse's sampling edge.
        restart = self.origin is None
        if not restart:
            deviation = count - self.prev_count - self.nominal
            if not -32768 <= deviation <= 32767:
                restart = True
                self.counters["ag_restart"] += 1
            else:
                self.deviation += deviation
        if restart:
            self.origin = offset
            self.deviation = 0
        self.prev_count = count
        self.nominal = 0
        phase = self.origin + self.deviation * PERIOD
        self.epoch["x_ag"] = nearest(phase) - offset
        self.epoch["ag_restart"] = restart
        self.epoch["e_t"] = time_error

    def b_edge(self, count, fine, latency):
        residue = count % 48
        raw = residue * 136533 + nearest(Fraction(residue, 3)) - fine - latency
        phase = raw % B_PERIOD
        if self.last_phase is None:
            self.x_ab = phase
            self.epoch["ab_restart"] = True
            self.epoch["x_ab_valid"] = True
        else:
            change = phase - self.last_phase
            if change >= B_HALF:
                change -= B_PERIOD
            elif change < -B_HALF:
                change += B_PERIOD
            if abs(change) == B_HALF:
                self.counters["ab_step"] += 1
                self.epoch["x_ab_valid"] = False
            else:
                self.x_ab += change
                self.epoch["x_ab_valid"] = True
            self.epoch["ab_restart"] = False
        self.last_phase = phase

    def published(self):
        e = self.epoch
        ag = "x_ag" in e
        ab = e.get("x_ab_valid", False)
        flags = int(ag) | int(ab) << 1 | int(ag and ab) << 2 | int(ag) << 3
        flags |= int(ag and e["ag_restart"]) << 4 | int(ab and e.get("ab_restart", False)) << 5
        return {
            "flags": flags,
            LS_X_AG: (e["x_ag"] if ag else 0) & MASK64,
            LS_X_AB: (self.x_ab if ab else 0) & MASK64,
            LS_X_BG: ((e["x_ag"] - self.x_ab) if ag and ab else 0) & MASK64,
            LS_E_T: (e["e_t"] if ag else 0) & MASK64,
        }


class PmBench:
    def __init__(self, dut, interval_us=1, count_start=0):
        self.dut = dut
        self.interval_us = interval_us
        self.interval_cycles = interval_us * 480
        self.count_start = count_start  # a multiple of 48, standing in for a long run
        self.model = PmModel(self.interval_cycles)
        self.cycle = 0
        self.events = {}
        self.ls_pending = {}
        self.ls_results = []
        self.published = 0
        # Inputs of the reading and its model
        self.tick_tag = 0
        self.generation = 0
        self.mode = 0
        self.reading_epoch = None  # [tag, generation, usable] since the last tick
        self.expected_readings = {}  # cycle of m_reading_valid: (tag, value, generation, usable)
        self.readings = []

    async def start(self):
        dut = self.dut
        start_clock(dut.clk)
        for name in ("s_ref_valid", "s_ref_coarse", "s_ref_offset", "s_ref_time", "s_bedge_valid",
                     "s_bedge_coarse", "s_bedge_fine", "s_bedge_latency", "coarse_count", "epoch_tick",
                     "grid_time", "program_start", "s_reg_req", "s_reg_write", "s_reg_addr", "s_reg_wdata",
                     "s_ls_rd", "s_ls_wr", "s_ls_addr", "s_ls_wdata", "tick_tag", "tod_generation",
                     "gnss_mode"):
            getattr(dut, name).value = 0
        dut.interval_us.value = self.interval_us
        dut.rst.value = 1
        for _ in range(4):
            await FallingEdge(dut.clk)

    def at(self, cycle, event):
        self.events.setdefault(cycle, []).append(event)

    async def run(self, cycles):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            n = self.cycle
            if n in self.ls_pending:
                self.ls_results.append((self.ls_pending.pop(n), int(dut.s_ls_rdata.value)))
            else:
                assert int(dut.s_ls_rdata.value) == 0
            self.check_reading(n)
            dut.rst.value = 0
            dut.coarse_count.value = (self.count_start + n) & MASK32
            for name in ("epoch_tick", "program_start", "s_ref_valid", "s_bedge_valid", "s_ls_rd"):
                getattr(dut, name).value = 0
            started = self.events.pop(n, [])
            for event in started:
                kind = event[0]
                if kind == "tick":
                    dut.epoch_tick.value = 1
                    dut.grid_time.value = to_time(event[1])
                    self.model.tick()
                    self.tick_tag = event[2] if len(event) > 2 else (self.tick_tag + 1) & 0xFFFF
                    self.reading_epoch = [self.tick_tag, self.generation, self.mode == 0] if n >= 1 else None
                elif kind == "generation":
                    self.generation = event[1] & 0xFF
                elif kind == "mode":
                    self.mode = event[1]
                elif kind == "ref":
                    _, count, offset, time_error, grid = event
                    dut.s_ref_valid.value = 1
                    dut.s_ref_coarse.value = count & MASK32
                    dut.s_ref_offset.value = offset & ((1 << 26) - 1)
                    dut.s_ref_time.value = to_time(grid + time_error)
                    self.model.reference(count, offset, time_error)
                elif kind == "bedge":
                    _, count, fine, latency = event
                    dut.s_bedge_valid.value = 1
                    dut.s_bedge_coarse.value = count & MASK32
                    dut.s_bedge_fine.value = fine
                    dut.s_bedge_latency.value = latency
                    self.model.b_edge(count, fine, latency)
                elif kind == "start":
                    dut.program_start.value = 1
                    self.expected = self.model.published()
                elif kind == "read":
                    dut.s_ls_rd.value = 1
                    dut.s_ls_addr.value = event[1]
                    if n >= 1:
                        self.ls_pending[n + 2] = event[1]
            dut.tick_tag.value = self.tick_tag
            dut.tod_generation.value = self.generation
            dut.gnss_mode.value = self.mode
            self.reading_cycle(n, any(event[0] == "start" for event in started) and n >= 1)
            self.cycle += 1

    # READING
    def reading_cycle(self, n, start):
        # Usable needs tracking and an unchanged generation in every cycle
        # from the tick to the program start, both included.
        epoch = self.reading_epoch
        if epoch is not None:
            epoch[2] = epoch[2] and self.mode == 0 and self.generation == epoch[1]
        if start and epoch is not None and "x_ag" in self.model.epoch:
            value = self.model.epoch["e_t"] & MASK64
            self.expected_readings[n + 1] = (epoch[0], value, epoch[1], int(epoch[2]))

    def check_reading(self, n):
        dut = self.dut
        expected = self.expected_readings.pop(n, None)
        valid = int(dut.m_reading_valid.value)
        if expected is None:
            assert valid == 0, f"unexpected reading at cycle {n}"
            return
        assert valid == 1, f"no reading at cycle {n}, expected {expected}"
        got = (int(dut.m_reading_tag.value), int(dut.m_reading_value.value),
               int(dut.m_reading_generation.value), int(dut.m_reading_usable.value))
        assert got == expected, f"reading {got} at cycle {n}, expected {expected}"
        self.readings.append((n,) + got)

    async def read_ls(self, addr):
        self.at(self.cycle, ("read", addr))
        await self.run(3)
        got, value = self.ls_results.pop(0)
        assert got == addr
        return value

    async def check(self, label):
        expected = self.expected
        flags = await self.read_ls(LS_VALID)
        assert flags & 0x3F == expected["flags"], f"{label} flags {flags & 0x3F:#x}, expected {expected['flags']:#x}"
        for addr, name in ((LS_X_AG, "x_AG"), (LS_X_AB, "x_AB"), (LS_X_BG, "x_BG"), (LS_E_T, "e_T")):
            value = await self.read_ls(addr)
            assert value == expected[addr], \
                f"{label} {name} {signed(value, 64)}, expected {signed(expected[addr], 64)}"


class Scenario:
    """A, B and GNSS seen from A's raw count, epoch by epoch."""

    def __init__(self, bench, drift=0, b_speed=0, grid_start=3 * FINE_PER_SEC - 5 * 1000 * FINE_PER_NS):
        self.bench = bench
        self.tick = 20
        self.pulse = Fraction(self.tick * PERIOD) + 100 * PERIOD
        self.drift = drift  # A's extra cycles per epoch, as a fraction
        self.b_phase = random.randrange(B_PERIOD)
        self.b_speed = b_speed
        self.grid = grid_start

    def b_edge_for(self, tick, phase):
        latency = random.randrange(0, 1 << 20)
        target = (phase + latency) % B_PERIOD
        residue = -(-Fraction(target + 1) // PERIOD)
        if residue >= 48:
            residue = 0
            target -= B_PERIOD
        rounded = residue * 136533 + nearest(Fraction(residue, 3))
        fine = rounded - target
        count = tick + 60
        count += (residue - count) % 48
        return count, int(fine), latency

    async def epoch(self, label, ref=True, b_step=None, b_edge=True, check=True):
        bench = self.bench
        base = bench.count_start
        tick = self.tick
        interval = bench.interval_cycles
        if not getattr(self, "explicit_tick", False):
            bench.at(tick, ("tick", self.grid))
        self.explicit_tick = False
        if ref:
            edge = int(-(-self.pulse // PERIOD))
            offset = int(edge * PERIOD - self.pulse)
            if offset < 1 << 24:
                offset += random.randrange(0, 1 << 24)
                self.pulse = edge * PERIOD - offset
            time_error = random.randrange(-FINE_PER_NS * 900, FINE_PER_NS * 900)
            bench.at(tick + 160, ("ref", base + edge, offset, time_error, self.grid))
        if b_edge:
            step = self.b_speed if b_step is None else b_step
            self.b_phase = (self.b_phase + step) % B_PERIOD
            count, fine, latency = self.b_edge_for(tick, self.b_phase)
            bench.at(count + 120, ("bedge", base + count, fine, latency))
        bench.at(tick + 300, ("start",))
        await bench.run(tick + 302 - bench.cycle)
        if check:
            await bench.check(label)
        await bench.run(tick + interval - bench.cycle)
        self.tick += interval
        self.pulse += interval * PERIOD + self.drift + random.randrange(-3000, 3000)
        self.grid += bench.interval_us * 1000 * FINE_PER_NS


async def open_bench(dut, **kwargs):
    bench = PmBench(dut, **kwargs)
    await bench.start()
    await bench.run(1)
    return bench


@cocotb.test()
async def exact_phase_across_wrap(dut):
    """x_AG over many epochs against exact rational arithmetic, across the count wrap."""
    start_watchdog(dut.clk, 400000)
    random.seed(21)
    count_start = ((1 << 32) - 60000) // 48 * 48
    bench = await open_bench(dut, count_start=count_start)
    scenario = Scenario(bench, drift=Fraction(7 * 409600, 3) + 5, b_speed=1234567)
    for index in range(400):
        await scenario.epoch(f"epoch {index}", check=index % 4 == 0 or 110 <= index <= 140)
    assert bench.cycle + count_start > 1 << 32, "the count did not wrap"


@cocotb.test()
async def b_unwrap_limit(dut):
    """B moving near 50 ns per epoch, one step of exactly 50 ns, and missing epochs."""
    start_watchdog(dut.clk, 200000)
    random.seed(22)
    count_start = ((1 << 32) - 20000) // 48 * 48
    bench = await open_bench(dut, count_start=count_start)
    scenario = Scenario(bench)
    steps = [0, B_HALF - 1, -(B_HALF - 1), B_HALF - 65536, -B_HALF + 1, B_HALF, 3 * 65536, B_HALF - 7]
    for index in range(60):
        step = steps[index % len(steps)]
        await scenario.epoch(f"epoch {index} step {step}", b_step=step, ref=index % 9 != 4,
                             b_edge=index % 11 != 6)
    assert bench.model.counters["ab_step"] >= 5


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in the middle of an epoch, then measurements restart from their origin."""
    start_watchdog(dut.clk, 100000)
    random.seed(23)
    bench = await open_bench(dut)
    scenario = Scenario(bench, b_speed=-777777)
    for index in range(5):
        await scenario.epoch(f"before {index}")
    await bench.run(150)
    dut.rst.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk)
    bench2 = PmBench(dut, count_start=48 * 1000)
    bench2.at(0, ("read", LS_X_AG))
    await bench2.run(4)
    assert not bench2.ls_results, "a load in the first cycle after reset was answered"
    scenario2 = Scenario(bench2, b_speed=2000000)
    for index in range(8):
        await scenario2.epoch(f"after {index}")


@cocotb.test()
async def reading_per_epoch(dut):
    """One reading per epoch with e_T, its tag and generation, and usable cleared by a step or a mode."""
    start_watchdog(dut.clk, 100000)
    random.seed(24)
    bench = await open_bench(dut)
    scenario = Scenario(bench, b_speed=333333)
    # (label, events as (offset from the tick, event), reference, expected usable or None for no reading)
    # Offsets past the program start and beyond 480 fall before the next tick.
    plan = [
        ("tracking", [], True, 1),
        ("step between tick and start", [(200, ("generation", 1))], True, 0),
        ("step in the start cycle", [(300, ("generation", 2))], True, 0),
        ("step after the start", [(301, ("generation", 3))], True, 1),
        ("tracking after a step", [(450, ("mode", 2))], True, 1),
        ("holdover", [(450, ("mode", 1))], True, 0),
        ("acquisition at the tick", [(5, ("mode", 0))], True, 0),
        ("tracking again", [], True, 1),
        ("lost lock before the start", [(250, ("mode", 2)), (450, ("mode", 0))], True, 0),
        ("back to tracking", [], True, 1),
        ("no reference", [], False, None),
        ("tag wrap", [(0, ("tag", 0xFFFF))], True, 1),
        ("after the wrap", [(470, ("generation", 9))], True, 1),
        ("step before the tick", [], True, 1),
    ]
    await scenario.epoch("settle")
    usable = []
    for label, events, ref, expected in plan:
        for offset, event in events:
            if event[0] == "tag":
                bench.at(scenario.tick + offset, ("tick", scenario.grid, event[1]))
                continue
            bench.at(scenario.tick + offset, event)
        if any(event[0] == "tag" for _, event in events):
            # The explicit tick above replaces the scenario's own.
            scenario.explicit_tick = True
        before = len(bench.readings)
        await scenario.epoch(label, ref=ref)
        got = bench.readings[before:]
        if expected is None:
            assert not got, f"{label}: reading {got} without e_T"
        else:
            assert len(got) == 1, f"{label}: readings {got}"
            usable.append(got[0][4])
            assert got[0][4] == expected, f"{label}: usable {got[0][4]}, expected {expected}"
    generations = [reading[3] for reading in bench.readings]
    assert generations[-1] == 9, f"generations {generations}"
    tags = [reading[1] for reading in bench.readings]
    assert 0xFFFF in tags and 0 in tags, f"tags {tags} did not wrap"
    assert len(usable) == sum(1 for item in plan if item[3] is not None)
