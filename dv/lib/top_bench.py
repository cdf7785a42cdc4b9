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
