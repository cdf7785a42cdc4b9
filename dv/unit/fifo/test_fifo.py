import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from testbench import reset, start_clock, start_watchdog


class FifoBench:
    def __init__(self, dut):
        self.dut = dut
        self.width = int(dut.WIDTH.value)
        self.depth = int(dut.DEPTH.value)
        self.expected = deque()
        self.pops = 0
        self.both_at_full = 0
        self.both_at_empty = 0

    async def start(self):
        dut = self.dut
        dut.s_valid.value = 0
        dut.s_data.value = 0
        dut.m_ready.value = 0
        dut.rst.value = 1
        await Timer(1, unit="ns")
        start_clock(dut.clk)
        await reset(dut.clk, dut.rst)

    async def cycle(self, valid, ready, rst=None):
        # Drive on the falling edge and sample the handshake just before the
        # rising edge, where both sides see the same values as the flops.
        dut = self.dut
        await FallingEdge(dut.clk)
        if rst is not None:
            dut.rst.value = int(rst)
        dut.s_valid.value = int(valid)
        dut.s_data.value = random.getrandbits(self.width)
        dut.m_ready.value = int(ready)
        await ReadOnly()
        self.check_outputs()
        in_reset = int(dut.rst.value)
        held = len(self.expected)
        if not in_reset and valid and ready:
            self.both_at_full += int(held == self.depth)
            self.both_at_empty += int(held == 0)
        push = int(dut.s_valid.value) and int(dut.s_ready.value)
        pop = int(dut.m_valid.value) and int(dut.m_ready.value)
        if pop:
            assert int(dut.m_data.value) == self.expected.popleft()
            self.pops += 1
        if push:
            self.expected.append(int(dut.s_data.value))
        await RisingEdge(dut.clk)
        if in_reset:
            self.expected.clear()

    async def run(self, cycles, push_chance, pop_chance, reset_at=None):
        for cycle in range(cycles):
            valid = random.random() < push_chance
            ready = random.random() < pop_chance
            rst = None
            if reset_at is not None and cycle == reset_at:
                rst = 1
            if reset_at is not None and cycle == reset_at + 3:
                rst = 0
                valid = True
            await self.cycle(valid, ready, rst)

    def check_outputs(self):
        dut = self.dut
        if int(dut.rst.value):
            assert int(dut.s_ready.value) == 0, "s_ready in reset"
            assert int(dut.m_valid.value) == 0, "m_valid in reset"
            return
        held = len(self.expected)
        assert int(dut.level.value) == held, f"level {int(dut.level.value)}, expected {held}"
        assert int(dut.s_ready.value) == int(held < self.depth), "s_ready"
        assert int(dut.m_valid.value) == int(held > 0), "m_valid"
        if held:
            assert int(dut.m_data.value) == self.expected[0], "m_data"


@cocotb.test()
async def random_traffic(dut):
    start_watchdog(dut.clk, 20000)
    bench = FifoBench(dut)
    await bench.start()
    for push_chance, pop_chance in [(0.5, 0.5), (0.9, 0.3), (0.3, 0.9), (1.0, 1.0)]:
        await bench.run(2000, push_chance, pop_chance)
    assert bench.pops > 2000


@cocotb.test()
async def fill_and_drain(dut):
    start_watchdog(dut.clk, 2000)
    bench = FifoBench(dut)
    await bench.start()
    await bench.run(bench.depth + 8, 1.0, 0.0)
    assert len(bench.expected) == bench.depth
    await bench.run(bench.depth + 8, 0.0, 1.0)
    assert len(bench.expected) == 0
    await bench.run(bench.depth * 4, 1.0, 1.0)


@cocotb.test()
async def reset_in_traffic(dut):
    start_watchdog(dut.clk, 20000)
    bench = FifoBench(dut)
    await bench.start()
    for _ in range(8):
        await bench.run(200, 0.7, 0.4, reset_at=random.randrange(50, 150))


@cocotb.test()
async def push_and_pop_at_full_and_empty(dut):
    """Push and pop together at empty and at full, with the pointers at
    several places around the ring, then a reset while full."""
    start_watchdog(dut.clk, 40000)
    bench = FifoBench(dut)
    await bench.start()
    depth = bench.depth
    offsets = sorted({0, 1, depth - 1} | set(random.sample(range(depth), min(depth, 6))))
    for offset in offsets:
        await bench.run(offset, 1.0, 0.0)
        await bench.run(offset, 0.0, 1.0)
        assert len(bench.expected) == 0
        # at empty only the push is taken
        await bench.cycle(True, True)
        assert len(bench.expected) == 1
        await bench.run(depth + 2, 1.0, 0.0)
        assert len(bench.expected) == depth
        # at full only the pop is taken, then both at depth - 1
        await bench.cycle(True, True)
        assert len(bench.expected) == depth - 1
        await bench.run(2 * depth + 3, 1.0, 1.0)
        assert len(bench.expected) == depth - 1
        await bench.run(depth + 2, 0.0, 1.0)
        assert len(bench.expected) == 0
    assert bench.both_at_full >= len(offsets)
    assert bench.both_at_empty >= len(offsets)

    await bench.run(depth + 2, 1.0, 0.0)
    assert len(bench.expected) == depth
    await bench.cycle(True, True, rst=1)
    await bench.cycle(True, True)
    await bench.cycle(False, True, rst=0)
    assert len(bench.expected) == 0
    await bench.run(depth + 2, 1.0, 0.0)
    await bench.run(depth + 2, 0.0, 1.0)
    assert bench.pops > len(offsets) * 2 * depth
