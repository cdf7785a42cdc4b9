import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from ram_macros import REGISTER_FILE, check_tiling
from testbench import start_clock, start_watchdog


class RamBench:
    def __init__(self, dut):
        self.dut = dut
        self.depth = int(dut.DEPTH.value)
        self.width = int(dut.WIDTH.value)
        self.contents = {}
        self.expected = None
        self.reads_checked = 0
        self.collisions = 0

    async def start(self):
        self.dut.wr_en.value = 0
        self.dut.wr_addr.value = 0
        self.dut.wr_data.value = 0
        self.dut.rd_en.value = 0
        self.dut.rd_addr.value = 0
        await Timer(1, unit="ns")
        start_clock(self.dut.clk)
        await FallingEdge(self.dut.clk)

    async def cycle(self, write=None, read=None):
        # A read's word is checked in every cycle until the next read, which
        # covers the hold of the output across writes.
        dut = self.dut
        dut.wr_en.value = int(write is not None)
        dut.rd_en.value = int(read is not None)
        if write is not None:
            dut.wr_addr.value, dut.wr_data.value = write
        if read is not None:
            dut.rd_addr.value = read
        await ReadOnly()
        if self.expected is not None:
            assert int(dut.rd_data.value) == self.expected, (
                f"rd_data {dut.rd_data.value}, expected {self.expected:#x}")
            self.reads_checked += 1
        await RisingEdge(dut.clk)
        if read is not None:
            collide = write is not None and write[0] == read
            self.collisions += collide
            self.expected = None if collide else self.contents.get(read)
        if write is not None:
            self.contents[write[0]] = write[1]
        await FallingEdge(dut.clk)

    def word(self, address):
        return (address, random.getrandbits(self.width))


@cocotb.test()
async def macro_tiling(dut):
    check_tiling(dut, REGISTER_FILE, int(dut.DEPTH.value), int(dut.WIDTH.value))


@cocotb.test()
async def fill_and_read_back(dut):
    bench = RamBench(dut)
    start_watchdog(dut.clk, 4 * bench.depth + 100)
    await bench.start()
    for address in range(bench.depth):
        await bench.cycle(write=bench.word(address))
    # Read each word while the next one down is rewritten.
    for address in range(bench.depth):
        await bench.cycle(write=bench.word(bench.depth - 1 - address), read=address)
    for address in reversed(range(bench.depth)):
        await bench.cycle(read=address)
    await bench.cycle()
    assert bench.reads_checked >= 2 * bench.depth - 2


@cocotb.test()
async def random_traffic(dut):
    bench = RamBench(dut)
    start_watchdog(dut.clk, 12000)
    await bench.start()
    hot = sorted({0, bench.depth - 1} | {random.randrange(bench.depth) for _ in range(6)})
    for address in hot:
        await bench.cycle(write=bench.word(address))
    for _ in range(10000):
        write = bench.word(random.choice(hot)) if random.random() < 0.5 else None
        read = random.choice(hot) if random.random() < 0.6 else None
        await bench.cycle(write=write, read=read)
    assert bench.reads_checked > 5000
    assert bench.collisions > 100
