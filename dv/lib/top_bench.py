import random

from axil import AxiLiteMaster
from cycles import Cycles
from testbench import start_clock, start_watchdog

# WINDOWS
CSR = 0x0000
TOD = 0x0400
TSC = 0x0800
DNL = 0x0C00
LBK = 0x1000
GREF = 0x1400
PM = 0x1800
ALU = 0x1C00
AVAR = 0x2000
ENS = 0x2400
SRV = 0x2800
TWT = 0x2C00

BUILD_TAUS = {4: 11, 16: 17}


class TopBench:
    """Clock, reset, watchdog and host port of skd_gnssdo."""

    def __init__(self, dut, seed=1, watchdog=2_000_000, max_delay=3):
        self.dut = dut
        self.rng = random.Random(seed)
        self.n_ch = len(dut.tdc_valid)
        self.n_fib = len(dut.fib_mark_pulse)
        self.n_in = self.n_ch - 2 - self.n_fib
        self.n_out = len(dut.pps_pulse)
        self.n_tau = BUILD_TAUS[self.n_in]
        self.gnss_channel = self.n_in
        self.b_channel = self.n_in + 1
        self.fiber_channels = list(range(self.n_in + 2, self.n_ch))
        self.cycles = Cycles(dut)
        start_clock(dut.clk)
        start_watchdog(dut.clk, watchdog)
        dut.rst.value = 1
        dut.tdc_valid.value = 0
        dut.tdc_code.value = 0
        dut.m_axis_tready.value = 0
        # fiber ports idle: no receive traffic, transmit always ready
        dut.m_fib_tx_ready.value = (1 << self.n_fib) - 1
        dut.s_fib_rx_valid.value = 0
        dut.s_fib_rx_data.value = 0
        dut.s_fib_rx_first.value = 0
        dut.s_fib_rx_last.value = 0
        dut.s_fib_rx_error.value = 0
        self.host = AxiLiteMaster(dut, self.cycles, self.rng, max_delay)

    async def reset(self, cycles=4):
        await self.cycles.reset(cycles)

    async def read(self, address):
        return await self.host.read_ok(address)

    async def write(self, address, data):
        await self.host.write_ok(address, data)


# HOST STEP
STEP_INTERVAL_CYCLES = 4800            # the reset interval of 10 us


async def host_step(bench, tod, seconds, intervals, remainder_fine=0, margin=100):
    """Writes a step just after the next tick, so that it applies at the one
    after, and steps the time-of-day model with it. intervals may be a
    function of the time at the applying tick."""
    tick = (bench.cycles.now() // STEP_INTERVAL_CYCLES + 1) * STEP_INTERVAL_CYCLES
    await bench.cycles.fall(tick + margin)
    applied = tick + STEP_INTERVAL_CYCLES
    if callable(intervals):
        intervals = intervals(tod.fine(applied + 7))
    for offset, value in ((0x050, seconds & 0xFFFFFFFF), (0x054, (seconds >> 32) & 0xFFFF),
                          (0x058, intervals), (0x05C, remainder_fine >> 16),
                          (0x060, remainder_fine & 0xFFFF)):
        await bench.write(TOD + offset, value)
    await bench.write(TOD + 0x000, 2)
    assert bench.cycles.now() + 35 < applied, "step request too late in its epoch"
    tod.step(applied, seconds, intervals, remainder_fine)
    return applied


# TIME SNAPSHOT
async def tod_snapshot(bench):
    """Takes a snapshot of the time of day and returns its coarse count and
    its time in fine units."""
    await bench.write(TOD + 0x000, 1)
    coarse = await bench.read(TOD + 0x010)
    seconds = await bench.read(TOD + 0x014) | (await bench.read(TOD + 0x018) & 0xFFFF) << 32
    nanoseconds = await bench.read(TOD + 0x01C) & 0x3FFFFFFF
    fraction = await bench.read(TOD + 0x020) & 0xFFFF
    return coarse, (seconds * 10**9 + nanoseconds) * 65_536 + fraction
