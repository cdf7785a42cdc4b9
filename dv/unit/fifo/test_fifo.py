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

    async def start(self):
        dut = self.dut
        dut.s_valid.value = 0
        dut.s_data.value = 0
        dut.m_ready.value = 0
        dut.rst.value = 1
        await Timer(1, unit="ns")
        start_clock(dut.clk)
        await reset(dut.clk, dut.rst)

    async def run(self, cycles, push_chance, pop_chance, reset_at=None):
        # Drive on the falling edge and sample the handshake just before the
        # rising edge, where both sides see the same values as the flops.
        dut = self.dut
        for cycle in range(cycles):
            await FallingEdge(dut.clk)
            if reset_at is not None and cycle == reset_at:
                dut.rst.value = 1
            dut.s_valid.value = int(random.random() < push_chance)
            dut.s_data.value = random.getrandbits(self.width)
            dut.m_ready.value = int(random.random() < pop_chance)
            if reset_at is not None and cycle == reset_at + 3:
                dut.rst.value = 0
                dut.s_valid.value = 1
            await ReadOnly()
            self.check_outputs()
            in_reset = int(dut.rst.value)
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
