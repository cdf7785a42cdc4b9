import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from ram_macros import SINGLE_PORT, check_tiling
from testbench import start_clock, start_watchdog


class RamBench:
    def __init__(self, dut):
        self.dut = dut
        self.depth = int(dut.DEPTH.value)
        self.width = int(dut.WIDTH.value)
        self.contents = {}
        self.expected = None
        self.reads_checked = 0

    async def start(self):
        self.dut.en.value = 0
        self.dut.write.value = 0
        self.dut.addr.value = 0
        self.dut.wdata.value = 0
        await Timer(1, unit="ns")
        start_clock(self.dut.clk)
        await FallingEdge(self.dut.clk)

    async def cycle(self, operation, address=0, data=0):
        # A read's word is checked in every cycle until the next access,
        # which covers the hold of the output.
        dut = self.dut
        dut.en.value = int(operation != "idle")
        dut.write.value = int(operation == "write")
        dut.addr.value = address
        dut.wdata.value = data
        await ReadOnly()
        if self.expected is not None:
            assert int(dut.rdata.value) == self.expected, (
                f"rdata {dut.rdata.value}, expected {self.expected:#x}")
            self.reads_checked += 1
        await RisingEdge(dut.clk)
        if operation == "write":
            self.contents[address] = data
            self.expected = None
        elif operation == "read":
            self.expected = self.contents.get(address)
        await FallingEdge(dut.clk)

    async def sweep(self, operation, addresses):
        for address in addresses:
            await self.cycle(operation, address, random.getrandbits(self.width))


@cocotb.test()
async def macro_tiling(dut):
    check_tiling(dut, SINGLE_PORT, int(dut.DEPTH.value), int(dut.WIDTH.value))


@cocotb.test()
async def fill_and_read_back(dut):
    bench = RamBench(dut)
    start_watchdog(dut.clk, 6 * bench.depth + 100)
    await bench.start()
    await bench.sweep("write", range(bench.depth))
    await bench.sweep("read", range(bench.depth))
    await bench.sweep("read", reversed(range(bench.depth)))
    await bench.cycle("idle")
    assert bench.reads_checked >= 2 * bench.depth


@cocotb.test()
async def random_traffic(dut):
    bench = RamBench(dut)
    start_watchdog(dut.clk, 12000)
    await bench.start()
    # Concentrate traffic on a few hot addresses, including both ends and
    # the edges of the macro rows, so that reads often find written words.
    hot = sorted({0, 1, bench.depth - 1, bench.depth // 2}
                 | {min(bench.depth - 1, edge + offset)
                    for edge in range(0, bench.depth, 256) for offset in (-1, 0)
                    if edge + offset >= 0}
                 | {random.randrange(bench.depth) for _ in range(16)})
    for address in hot:
        await bench.cycle("write", address, random.getrandbits(bench.width))
    for _ in range(10000):
        operation = random.choices(["read", "write", "idle"], [5, 3, 2])[0]
        address = random.choice(hot) if random.random() < 0.8 else random.randrange(bench.depth)
        await bench.cycle(operation, address, random.getrandbits(bench.width))
    assert bench.reads_checked > 4000
