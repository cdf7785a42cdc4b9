import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from testbench import reset, start_clock, start_watchdog

MASK64 = (1 << 64) - 1
CHECK_AHEAD = 3  # the engine gives the RTT three cycles ahead of the result
NS = 1 << 16
INTERVAL = 10_000 * NS  # 10 us, so a late reply is one interval long
FIELDS = ("theta", "d_ms", "rtt", "asymmetry")


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class LinkModel:
    """Link rules of doc/units/twt.rst "Link"."""

    def __init__(self):
        self.up = False
        self.last = None  # (tag, rtt) of the last accepted exchange
        self.idle = 0
        self.gate = 65536
        self.timeout = 4
        self.enable = True
        self.result = dict(tag=0, flags=0, theta=0, d_ms=0, rtt=0, asymmetry=0)
        self.events = dict(accepted=0, outlier=0, up=0, down=0)
        self.parts = []

    def exchange(self, tag, rtt, saturated, calibrated, values):
        if not self.enable:
            return
        within = self.last is not None and abs(rtt - self.last[1]) <= self.gate
        if self.up and not within:
            self.events["outlier"] += 1
            return
        comes_up = (not self.up and self.last is not None and tag == (self.last[0] + 1) % 65536 and within)
        valid = self.up or comes_up
        if comes_up:
            self.events["up"] += 1
        self.up = valid
        self.last = (tag, rtt)
        self.idle = 0
        self.events["accepted"] += 1
        self.result = dict(tag=tag, flags=int(valid) | (saturated << 1) | (calibrated << 2), rtt=rtt, **values)
        if valid and not saturated:
            self.parts.append((tag, values["x"]))

    def tick(self):
        self.idle = min(self.idle + 1, 255)
        if self.up and self.idle >= self.timeout:
            self.down()

    def down(self):
        if self.up:
            self.events["down"] += 1
        self.up = False
        self.last = None

    def disable(self):
        self.down()
        self.idle = 0
        self.enable = False


class LinkBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.model = LinkModel()
        self.queue = {}  # cycle -> result fields to drive
        self.checks = {}  # cycle -> rtt to drive
        self.cycle = 0
        self.events = dict(accepted=0, outlier=0, up=0, down=0)
        self.parts = []
        self.ticks = set()
        self.errors = []

    def fail(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    async def start(self):
        d = self.dut
        start_clock(d.clk)
        start_watchdog(d.clk, 200_000)
        d.enable.value = 1
        d.epoch_tick.value = 0
        d.rtt_gate.value = self.model.gate
        d.link_timeout.value = self.model.timeout
        d.s_check_rtt.value = 0
        d.s_result_valid.value = 0
        for name in ("tag", "generation", "station_generation", "theta", "d_ms", "rtt", "asymmetry", "x",
                     "saturated", "calibrated"):
            getattr(d, "s_result_" + name).value = 0
        await reset(d.clk, d.rst)

    def schedule(self, tag, rtt, saturated=0, calibrated=0, delay=0):
        at = self.cycle + CHECK_AHEAD + delay
        values = {name: self.rng.randrange(-(1 << 50), 1 << 50) for name in ("theta", "d_ms", "asymmetry", "x")}
        self.checks[at - CHECK_AHEAD] = rtt
        self.queue[at] = (tag, rtt, saturated, calibrated, values)
        return at

    async def step(self, cycles=1):
        d = self.dut
        for _ in range(cycles):
            d.s_check_rtt.value = self.checks.pop(self.cycle, self.rng.randrange(1 << 64)) & MASK64
            item = self.queue.pop(self.cycle, None)
            d.s_result_valid.value = int(item is not None)
            tick = self.cycle in self.ticks
            d.epoch_tick.value = int(tick)
            if item is not None:
                tag, rtt, saturated, calibrated, values = item
                d.s_result_tag.value = tag
                d.s_result_rtt.value = rtt & MASK64
                d.s_result_saturated.value = saturated
                d.s_result_calibrated.value = calibrated
                for name, value in values.items():
                    getattr(d, "s_result_" + name).value = value & MASK64
                self.model.exchange(tag, rtt, saturated, calibrated, values)
            if tick:
                accepted_now = item is not None and self.model.last is not None and \
                    self.model.last[0] == item[0] and self.model.idle == 0
                if not accepted_now:
                    self.model.tick()
            await RisingEdge(d.clk)
            await FallingEdge(d.clk)
            self.cycle += 1
            for name in self.events:
                self.events[name] += int(getattr(d, name + "_event").value)
            if int(d.m_part_valid.value):
                self.parts.append((int(d.m_part_tag.value), signed(int(d.m_part_x.value), 64)))

    async def exchange(self, tag, rtt, **kwargs):
        self.schedule(tag, rtt, **kwargs)
        await self.step(CHECK_AHEAD + 2)
        self.check(f"tag {tag}")

    async def tick(self):
        self.ticks.add(self.cycle)
        await self.step(2)

    def check(self, label):
        d = self.dut
        m = self.model
        if int(d.link_up.value) != int(m.up):
            self.fail(f"{label}: link {int(d.link_up.value)} expected {int(m.up)}")
        got = dict(tag=int(d.result_tag.value), flags=int(d.result_flags.value))
        for name in FIELDS:
            got[name] = signed(int(getattr(d, "result_" + name).value), 64)
        want = {key: m.result[key] for key in got}
        if got != want:
            self.fail(f"{label}: last result {got} expected {want}")
        if self.events != m.events:
            self.fail(f"{label}: events {self.events} expected {m.events}")
        if self.parts != m.parts:
            self.fail(f"{label}: parts {self.parts[-3:]} expected {m.parts[-3:]}")

    def finish(self):
        assert not self.errors, "; ".join(self.errors[:6])


async def new_bench(dut, seed):
    bench = LinkBench(dut, random.Random(seed))
    await bench.start()
    return bench


@cocotb.test()
async def comes_up_and_outliers(dut):
    """Two exchanges in a row bring the link up, then outliers and the gate edge."""
    bench = await new_bench(dut, 31)
    rtt = 1_000_000 * NS
    await bench.exchange(10, rtt)
    await bench.exchange(11, rtt + 65536)  # at the gate, so the link comes up
    await bench.exchange(12, rtt + 2 * 65536)
    await bench.exchange(13, rtt + 2 * 65536 + 65537)  # outlier
    await bench.exchange(14, rtt + 2 * 65536 - 65536)
    await bench.exchange(15, rtt, saturated=1, calibrated=1)  # published, no part
    bench.finish()


@cocotb.test()
async def late_reply_while_down(dut):
    """F4: one late reply while the link is down cannot bring it up."""
    bench = await new_bench(dut, 32)
    rtt = 400_000 * NS
    # reply 20 late, it pairs with mark 21 and reply 21 then finds no mark
    await bench.exchange(20, rtt + INTERVAL)
    await bench.tick()
    await bench.exchange(22, rtt)
    if bench.model.up or int(dut.link_up.value):
        bench.fail("link up after a late reply")
    await bench.tick()
    await bench.exchange(23, rtt + 100)
    # a late reply between two good ones while down
    bench.model.disable()
    dut.enable.value = 0
    await bench.step(2)
    dut.enable.value = 1
    bench.model.enable = True
    await bench.step(2)
    await bench.exchange(30, rtt)
    await bench.exchange(31, rtt + INTERVAL)
    await bench.exchange(32, rtt)
    await bench.exchange(33, rtt + 10)
    bench.check("after the late reply")
    if bench.model.events["up"] != 2:
        bench.fail(f"{bench.model.events['up']} link-up events in the model, expected 2")
    bench.finish()


@cocotb.test()
async def late_reply_while_up(dut):
    """F4: a late reply while the link is up is an outlier."""
    bench = await new_bench(dut, 33)
    rtt = 100_000 * NS
    await bench.exchange(1, rtt)
    await bench.exchange(2, rtt)
    await bench.exchange(3, rtt + INTERVAL)
    await bench.exchange(5, rtt + 5)
    if bench.events["outlier"] != 1:
        bench.fail(f"{bench.events['outlier']} outliers, expected 1")
    bench.finish()


@cocotb.test()
async def timeout_and_ticks(dut):
    """LINK_TIMEOUT ticks without an accepted exchange take the link down."""
    bench = await new_bench(dut, 34)
    rtt = 100_000 * NS
    for timeout in (4, 1, 2):
        bench.model.timeout = timeout
        dut.link_timeout.value = timeout
        await bench.exchange(100, rtt)
        await bench.exchange(101, rtt)
        for _ in range(timeout - 1):
            await bench.tick()
            bench.check(f"timeout {timeout}, before")
        # an exchange in the same cycle as the tick resets the count
        at = bench.schedule(102, rtt)
        bench.ticks.add(at)
        await bench.step(CHECK_AHEAD + 2)
        bench.check(f"timeout {timeout}, tick with an exchange")
        for _ in range(timeout):
            await bench.tick()
        bench.check(f"timeout {timeout}, after")
    if bench.events["down"] != 3:
        bench.fail(f"{bench.events['down']} down events, expected 3")
    bench.finish()


@cocotb.test()
async def random_link(dut):
    """Random exchanges, ticks, gates, disables and a reset in mid-traffic."""
    bench = await new_bench(dut, 35)
    rng = bench.rng
    tag = rng.randrange(1 << 16)
    rtt = 50_000 * NS
    for index in range(400):
        choice = rng.random()
        if choice < 0.6:
            tag = (tag + rng.choice([1, 1, 1, 2, 0])) % 65536
            await bench.exchange(tag, rtt + rng.choice([0, 1, -1, 65536, -65536, 65537, INTERVAL]))
        elif choice < 0.9:
            await bench.tick()
        elif choice < 0.95:
            gate = rng.choice([0, 1, 65536, 1 << 31])
            bench.model.gate = gate
            dut.rtt_gate.value = gate
            await bench.step(1)
        else:
            bench.model.disable()
            dut.enable.value = 0
            await bench.step(2)
            dut.enable.value = 1
            bench.model.enable = True
            await bench.step(1)
        bench.check(f"step {index}")
    # reset with a result in flight
    bench.schedule(tag, rtt)
    await bench.step(2)
    dut.rst.value = 1
    bench.queue.clear()
    await bench.step(3)
    dut.rst.value = 0
    bench.model = LinkModel()
    bench.model.gate = 65536
    dut.rtt_gate.value = 65536
    bench.events = dict.fromkeys(bench.events, 0)
    bench.parts = []
    await bench.step(3)
    bench.check("after reset")
    await bench.exchange(7, rtt)
    await bench.exchange(8, rtt)
    bench.finish()


@cocotb.test()
async def one_cycle_reset_link_up(dut):
    """A reset of one cycle takes the link down without LINK_DOWN, and an
    exchange driven in the first cycle after it is taken."""
    bench = await new_bench(dut, 36)
    rtt = 200_000 * NS
    await bench.exchange(40, rtt)
    await bench.exchange(41, rtt)
    bench.check("before reset")
    if not bench.model.up:
        bench.fail("link not up in the model before reset")
    dut.rst.value = 1
    await bench.step(1)
    dut.rst.value = 0
    bench.model = LinkModel()
    bench.events = dict.fromkeys(bench.events, 0)
    bench.parts = []
    bench.check("after reset")
    await bench.exchange(42, rtt)
    await bench.exchange(43, rtt)
    bench.check("up again")
    bench.finish()
