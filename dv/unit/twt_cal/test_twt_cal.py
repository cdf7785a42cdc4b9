import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from testbench import reset, start_clock, start_watchdog

MASK64 = (1 << 64) - 1
SAMPLE_LATENCY = 6  # the engine's, doc/units/twt.rst "Engine"
RANGE = 1 << 47
RESTART_RUN = 16
PART_KINDS = ("exchange", "station", "reading")


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class CalModel:
    """Calibration of doc/units/twt.rst "Asymmetry calibration", one part at a time."""

    def __init__(self):
        self.slots = {}
        self.enable = self.cal = False
        self.k_setting = 0
        self.gate = 6553600
        self.bias = 0
        self.phase = "off"
        self.k = 0
        self.total = 0
        self.count = 0
        self.a0 = 0
        self.calibrated = False
        self.run = 0
        self.events = dict(sample=0, reject=0, done=0, restart=0)

    def set_control(self, enable, cal, k):
        was = self.enable and self.cal
        self.enable, self.cal, self.k_setting = enable, cal, min(k, 16)
        now = enable and cal
        if not enable:
            self.slots.clear()
        if not now:
            self.phase = "off"
        elif not was:
            self.begin()

    def begin(self):
        self.phase, self.k, self.total, self.count, self.run = "sum", self.k_setting, 0, 0, 0

    def part(self, kind, tag, data):
        if not self.enable:
            return
        slot = self.slots.setdefault(tag % 16, {"tag": None, "closed": False, "parts": {}})
        if slot["tag"] == tag and slot["closed"]:
            return
        if slot["tag"] != tag:
            slot.update(tag=tag, closed=False, parts={})
        slot["parts"][kind] = data
        parts = slot["parts"]
        if len(parts) < 3:
            return
        slot["closed"] = True
        x, xgen, xsgen = parts["exchange"]
        gs, sgen, susable = parts["station"]
        gm, mgen, musable = parts["reading"]
        if not (self.enable and self.cal and susable and musable and mgen == xgen and sgen == xsgen):
            return
        self.events["sample"] += 1
        self.apply(x - 2 * (gs - gm - self.bias))

    def apply(self, value):
        if abs(value) >= RANGE:
            self.events["reject"] += 1
            return
        if self.phase == "sum":
            self.total += value
            self.count += 1
            if self.count == 1 << self.k:
                self.a0 = self.total >> self.k
                self.calibrated = True
                self.events["done"] += 1
                self.phase, self.run = "update", 0
        elif self.phase == "update":
            diff = value - self.a0
            if abs(diff) > self.gate:
                self.events["reject"] += 1
                self.run += 1
                if self.run == RESTART_RUN:
                    self.events["restart"] += 1
                    self.begin()
            else:
                self.run = 0
                self.a0 += diff >> self.k


class CalBench:
    def __init__(self, dut):
        self.dut = dut
        self.model = CalModel()
        self.cycle = 0
        self.in_engine = []  # (return cycle, value)
        self.last_return = -1  # no sample returned yet
        self.events = dict(sample=0, reject=0, done=0, restart=0)
        self.take_next = False
        self.errors = []

    def fail(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    def idle(self):
        d = self.dut
        for kind in PART_KINDS:
            getattr(d, f"s_{kind}_valid").value = 0
        d.a0_load.value = 0
        d.m_sample_ready.value = 0
        d.s_sample_valid.value = 0

    async def start(self):
        d = self.dut
        start_clock(d.clk)
        start_watchdog(d.clk, 400_000)
        self.idle()
        d.enable.value = 0
        d.cal_enable.value = 0
        d.k_setting.value = 0
        d.cal_gate.value = self.model.gate
        d.gnss_bias.value = 0
        d.a0_load_value.value = 0
        for kind in PART_KINDS:
            getattr(d, f"s_{kind}_tag").value = 0
        d.s_exchange_x.value = 0
        d.s_exchange_generation.value = 0
        d.s_exchange_station_generation.value = 0
        for kind in ("station", "reading"):
            getattr(d, f"s_{kind}_value").value = 0
            getattr(d, f"s_{kind}_generation").value = 0
            getattr(d, f"s_{kind}_usable").value = 0
        d.s_sample_value.value = 0
        d.s_sample_out_of_range.value = 0
        await reset(d.clk, d.rst)

    async def step(self, cycles=1):
        """One cycle; the bench stands in for the engine and its arithmetic.

        A sample that is offered is taken in the next cycle and returns
        SAMPLE_LATENCY cycles after it was taken."""
        d = self.dut
        for _ in range(cycles):
            if self.in_engine and self.in_engine[0][0] == self.cycle:
                _, value = self.in_engine.pop(0)
                self.last_return = self.cycle
                d.s_sample_valid.value = 1
                d.s_sample_value.value = value & MASK64
                d.s_sample_out_of_range.value = int(abs(value) >= RANGE)
            d.m_sample_ready.value = int(self.take_next)
            await ReadOnly()
            offered = int(d.m_sample_valid.value)
            value = None
            if offered:
                x = signed(int(d.m_sample_exchange.value), 64)
                gs = signed(int(d.m_sample_station.value), 64)
                gm = signed(int(d.m_sample_ours.value), 64)
                bias = signed(int(d.m_sample_bias.value), 32)
                value = x - 2 * (gs - gm - bias)
            taken = offered and self.take_next
            await RisingEdge(d.clk)
            await FallingEdge(d.clk)
            taken_cycle = self.cycle
            self.cycle += 1
            for name in self.events:
                self.events[name] += int(getattr(d, f"{name}_event").value)
            self.idle()
            if taken:
                self.in_engine.append((taken_cycle + SAMPLE_LATENCY, value))
                self.take_next = False
            elif offered:
                self.take_next = True

    async def part(self, kind, tag, data, settle=40):
        d = self.dut
        value, generation, extra = data
        getattr(d, f"s_{kind}_valid").value = 1
        getattr(d, f"s_{kind}_tag").value = tag
        if kind == "exchange":
            d.s_exchange_x.value = value & MASK64
            d.s_exchange_generation.value = generation
            d.s_exchange_station_generation.value = extra
        else:
            getattr(d, f"s_{kind}_value").value = value & MASK64
            getattr(d, f"s_{kind}_generation").value = generation
            getattr(d, f"s_{kind}_usable").value = int(extra)
        self.model.part(kind, tag, data)
        await self.step()
        await self.step(settle)

    async def control(self, enable, cal, k=0):
        d = self.dut
        d.enable.value = int(enable)
        d.cal_enable.value = int(cal)
        d.k_setting.value = k
        self.model.set_control(enable, cal, k)
        await self.step(2)

    def check(self, label):
        d = self.dut
        m = self.model
        got_a0 = signed(int(d.a0.value), 64)
        if got_a0 != m.a0:
            self.fail(f"{label}: A0 {got_a0} expected {m.a0}")
        if int(d.calibrated.value) != int(m.calibrated):
            self.fail(f"{label}: calibrated {int(d.calibrated.value)} expected {int(m.calibrated)}")
        if int(d.sum_phase.value) != int(m.phase == "sum"):
            self.fail(f"{label}: sum phase {int(d.sum_phase.value)} expected {m.phase}")
        if m.phase == "sum" and int(d.sum_count.value) != (m.count & 0xFF):
            self.fail(f"{label}: sum count {int(d.sum_count.value)} expected {m.count}")
        if self.events != m.events:
            self.fail(f"{label}: events {self.events} expected {m.events}")

    def finish(self):
        assert not self.errors, "; ".join(self.errors[:6])


async def new_bench(dut):
    bench = CalBench(dut)
    await bench.start()
    return bench


async def epoch(bench, tag, x, gs, gm, gens=(0, 0), usable=(True, True), order=PART_KINDS):
    data = {
        "exchange": (x, gens[0], gens[1]),
        "station": (gs, gens[1], usable[0]),
        "reading": (gm, gens[0], usable[1]),
    }
    for kind in order:
        await bench.part(kind, tag, data[kind])


def noisy(rng, truth, spread):
    # X with station and our readings that agree with the true asymmetry
    gm = rng.randrange(-(1 << 20), 1 << 20)
    gs = gm + rng.randrange(-spread, spread + 1)
    x = truth + 2 * (gs - gm)
    return x + rng.randrange(-spread, spread + 1), gs, gm


@cocotb.test()
async def sum_phase_and_updates(dut):
    """Sum phase at K = 0, 1 and 4, then 1/2^K updates, each against the model."""
    rng = random.Random(21)
    bench = await new_bench(dut)
    tag = 100
    for k in (0, 1, 4):
        bias = signed(rng.randrange(1 << 32), 32) if k == 4 else 0
        dut.gnss_bias.value = bias & 0xFFFFFFFF
        bench.model.bias = bias
        await bench.control(True, False, k)
        await bench.control(True, True, k)
        truth = rng.randrange(-(1 << 30), 1 << 30)
        for _ in range((1 << k) + 6):
            x, gs, gm = noisy(rng, truth, 5000)
            await epoch(bench, tag, x, gs, gm, order=rng.sample(PART_KINDS, 3))
            bench.check(f"K={k} tag {tag}")
            tag += 1
    if bench.events["done"] != 3 or bench.events["sample"] != 1 + 2 + 16 + 3 * 6:
        bench.fail(f"{bench.events['done']} loads and {bench.events['sample']} samples")
    bench.finish()


@cocotb.test()
async def gate_and_restart(dut):
    """Gate rejections, sixteen in a row restart the sum phase, A0 held until the load."""
    rng = random.Random(22)
    bench = await new_bench(dut)
    k = 2
    await bench.control(True, True, k)
    tag = 5
    truth = 1 << 25
    for _ in range(6):
        x, gs, gm = noisy(rng, truth, 1000)
        await epoch(bench, tag, x, gs, gm)
        tag += 1
    bench.check("calibrated")
    # fifteen rejections, one pass, then sixteen rejections
    for count in (15, 1, 16):
        for _ in range(count):
            offset = bench.model.gate + 10000 + rng.randrange(1000) if count != 1 else 0
            sign = rng.choice([1, -1])
            x, gs, gm = noisy(rng, truth + sign * offset, 0 if count != 1 else 10)
            await epoch(bench, tag, x, gs, gm)
            bench.check(f"tag {tag}")
            tag += 1
    if bench.events["restart"] != 1:
        bench.fail(f"{bench.events['restart']} restarts, expected 1")
    # the new sum phase loads A0 again
    for _ in range(1 << k):
        x, gs, gm = noisy(rng, -truth, 100)
        await epoch(bench, tag, x, gs, gm)
        tag += 1
    bench.check("after the restart")
    # gate at the exact limit passes
    bench.model.gate = 1000
    dut.cal_gate.value = 1000
    for delta in (1000, -1000, 1001, -1001):
        a0 = bench.model.a0
        await epoch(bench, tag, a0 + delta, 0, 0)
        bench.check(f"gate edge {delta}")
        tag += 1
    bench.finish()


@cocotb.test()
async def range_and_slot_rules(dut):
    """Range rejects, generations, usable flags, tag clears, closed slots and CAL off."""
    rng = random.Random(23)
    bench = await new_bench(dut)
    await bench.control(True, True, 3)
    tag = 1000
    for value in (RANGE, -RANGE, RANGE - 1, -RANGE + 1, 1 << 62, -(1 << 62)):
        await epoch(bench, tag, value, 0, 0)
        bench.check(f"range {value}")
        tag += 1
    if bench.events["reject"] != 4:
        bench.fail(f"{bench.events['reject']} range rejections, expected 4")
    # generation and usable mismatches form no sample
    for gens, usable in (((1, 2), (True, True)), ((0, 0), (False, True)), ((0, 0), (True, False))):
        data = {"exchange": (10, 3, 4), "station": (0, 4 if gens == (1, 2) else 4, usable[0]),
                "reading": (0, 3 if gens != (1, 2) else 9, usable[1])}
        for kind in PART_KINDS:
            await bench.part(kind, tag, data[kind])
        bench.check(f"mismatch {gens} {usable}")
        tag += 1
    # a part of another tag in the slot clears it; a closed slot ignores parts
    await bench.part("exchange", tag, (50, 0, 0))
    await bench.part("station", tag + 16, (0, 0, True))
    await bench.part("reading", tag, (0, 0, True))
    await bench.part("station", tag, (0, 0, True))
    await bench.part("exchange", tag, (60, 0, 0))
    await bench.part("exchange", tag, (70, 0, 0))
    bench.check("slot tags")
    tag += 1
    # a replaced part before the slot closes
    await bench.part("station", tag, (5, 0, True))
    await bench.part("station", tag, (6, 0, True))
    await bench.part("reading", tag, (1, 0, True))
    await bench.part("exchange", tag, (90, 0, 0))
    bench.check("replaced part")
    tag += 1
    # CAL off forms no sample and freezes A0
    await bench.control(True, False, 3)
    await epoch(bench, tag, 12345, 0, 0)
    bench.check("cal off")
    tag += 1
    # three parts in one cycle
    await bench.control(True, True, 0)
    d = dut
    d.s_exchange_valid.value = 1
    d.s_exchange_tag.value = tag
    d.s_exchange_x.value = 777
    d.s_exchange_generation.value = 1
    d.s_exchange_station_generation.value = 2
    d.s_station_valid.value = 1
    d.s_station_tag.value = tag
    d.s_station_value.value = 3
    d.s_station_generation.value = 2
    d.s_station_usable.value = 1
    d.s_reading_valid.value = 1
    d.s_reading_tag.value = tag
    d.s_reading_value.value = 1
    d.s_reading_generation.value = 1
    d.s_reading_usable.value = 1
    bench.model.part("exchange", tag, (777, 1, 2))
    bench.model.part("station", tag, (3, 2, True))
    bench.model.part("reading", tag, (1, 1, True))
    await bench.step()
    await bench.step(40)
    bench.check("one cycle")
    bench.finish()


@cocotb.test()
async def host_load_and_disable(dut):
    """A host A0 load, a disable that empties the slots, and reset in mid-traffic."""
    rng = random.Random(24)
    bench = await new_bench(dut)
    await bench.control(True, True, 1)
    tag = 7
    for _ in range(4):
        x, gs, gm = noisy(rng, 4000, 50)
        await epoch(bench, tag, x, gs, gm)
        tag += 1
    dut.a0_load.value = 1
    dut.a0_load_value.value = (-123456) & MASK64
    bench.model.a0 = -123456
    await bench.step()
    await bench.step(5)
    bench.check("host load")
    # two parts, a disable, then the third part forms nothing
    await bench.part("exchange", tag, (4000, 0, 0))
    await bench.part("station", tag, (0, 0, True))
    await bench.control(False, True, 1)
    await bench.control(True, True, 1)
    await bench.part("reading", tag, (0, 0, True))
    bench.check("after a disable")
    tag += 1
    # reset with parts arriving
    for _ in range(3):
        x, gs, gm = noisy(rng, 4000, 50)
        data = {"exchange": (x, 0, 0), "station": (gs, 0, True), "reading": (gm, 0, True)}
        for kind in PART_KINDS:
            await bench.part(kind, tag, data[kind], settle=1)
        tag += 1
    dut.rst.value = 1
    await bench.step(3)
    dut.rst.value = 0
    bench.model = CalModel()
    bench.events = dict.fromkeys(bench.events, 0)
    bench.in_engine.clear()
    bench.take_next = False
    dut.enable.value = 0
    dut.cal_enable.value = 0
    await bench.step(20)
    bench.check("after reset")
    await bench.control(True, True, 0)
    x, gs, gm = noisy(rng, 99, 0)
    await epoch(bench, tag, x, gs, gm)
    bench.check("first sample after reset")
    bench.finish()


@cocotb.test()
async def host_load_during_update(dut):
    """A host A0 load in every cycle around a sample's update."""
    rng = random.Random(25)
    bench = await new_bench(dut)
    k = 2
    await bench.control(True, True, k)
    tag = 300
    for _ in range(1 << k):
        x, gs, gm = noisy(rng, 50_000, 100)
        await epoch(bench, tag, x, gs, gm)
        tag += 1
    bench.check("calibrated")
    for delay in range(0, 20):
        s = bench.model.a0 + rng.randrange(-1000, 1000)
        written = s + rng.randrange(-1000, 1000)
        await bench.part("exchange", tag, (s, 0, 0))
        await bench.part("station", tag, (0, 0, True))
        # the last part, then the load DELAY cycles later
        dut.s_reading_valid.value = 1
        dut.s_reading_tag.value = tag
        dut.s_reading_value.value = 0
        dut.s_reading_generation.value = 0
        dut.s_reading_usable.value = 1
        await bench.step(1 + delay)
        dut.a0_load.value = 1
        dut.a0_load_value.value = written & MASK64
        load_cycle = bench.cycle
        await bench.step()
        await bench.step(30)
        # an update that starts after the load works on the written value
        if load_cycle <= bench.last_return:
            want = written + ((s - written) >> k)
        else:
            want = written
        bench.model.a0 = want
        bench.model.events["sample"] += 1
        bench.check(f"load {delay} cycles after the last part")
        tag += 1
    bench.finish()
