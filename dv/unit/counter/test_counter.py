import os
import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from testbench import reset, start_clock, start_watchdog

RULES = ("CLEAR_WINS", "EVENT_WINS", "COUNT_AFTER_CLEAR")


def next_count(count, clear, step, rule, maximum):
    """Counter after one cycle, from the register pages' clear rules."""
    counted = min(count + step, maximum)
    if not clear:
        return counted
    if rule == "EVENT_WINS":
        return counted if step else 0
    if rule == "COUNT_AFTER_CLEAR":
        return min(step, maximum)
    return 0


class CounterBench:
    def __init__(self, dut):
        self.dut = dut
        self.width = int(dut.WIDTH.value)
        self.step_w = int(dut.STEP_W.value)
        self.maximum = (1 << self.width) - 1
        self.rule = os.environ["COUNTER_RULE"]
        assert self.rule in RULES, f"unknown rule {self.rule}"
        self.expected = 0
        self.saturated = 0
        self.clear_with_event = 0

    async def start(self):
        dut = self.dut
        dut.clear.value = 0
        dut.step.value = 0
        dut.rst.value = 1
        await Timer(1, unit="ns")
        start_clock(dut.clk)
        await reset(dut.clk, dut.rst)
        self.expected = 0

    async def run(self, cycles, clear_chance, step_chance, reset_at=None):
        dut = self.dut
        for cycle in range(cycles):
            await FallingEdge(dut.clk)
            if reset_at is not None and cycle == reset_at:
                dut.rst.value = 1
            if reset_at is not None and cycle == reset_at + 3:
                dut.rst.value = 0
            clear = int(random.random() < clear_chance)
            step = random.randrange(1, 1 << self.step_w) if random.random() < step_chance else 0
            dut.clear.value = clear
            dut.step.value = step
            await ReadOnly()
            assert int(dut.count.value) == self.expected, \
                f"cycle {cycle}: count {int(dut.count.value)}, expected {self.expected}"
            if int(dut.rst.value):
                self.expected = 0
            else:
                self.saturated += int(self.expected == self.maximum)
                self.clear_with_event += int(clear and step > 0)
                self.expected = next_count(self.expected, clear, step, self.rule, self.maximum)
            await RisingEdge(dut.clk)



@cocotb.test()
async def random_counting(dut):
    start_watchdog(dut.clk, 20000)
    bench = CounterBench(dut)
    await bench.start()
    for clear_chance, step_chance in [(0.05, 0.5), (0.01, 0.9), (0.3, 0.3), (0.5, 1.0)]:
        await bench.run(3000, clear_chance, step_chance)
    assert bench.saturated > 100, "the counter never held at saturation"
    assert bench.clear_with_event > 100, "a clear never met an event"


@cocotb.test()
async def first_cycle_after_reset(dut):
    start_watchdog(dut.clk, 2000)
    bench = CounterBench(dut)
    await bench.start()
    for _ in range(20):
        await bench.run(40, 0.0, 1.0, reset_at=random.randrange(0, 30))
    await bench.run(40, 1.0, 1.0, reset_at=0)


@cocotb.test()
async def reset_in_traffic(dut):
    start_watchdog(dut.clk, 20000)
    bench = CounterBench(dut)
    await bench.start()
    for _ in range(8):
        await bench.run(300, 0.05, 0.7, reset_at=random.randrange(50, 250))
