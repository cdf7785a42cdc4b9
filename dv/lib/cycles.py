from cocotb.triggers import Timer
from cocotb.utils import get_sim_time

from testbench import CLOCK_PERIOD_PS, reset

HALF_PS = CLOCK_PERIOD_PS // 2
SAMPLE_BEFORE_RISE_PS = 20


class Cycles:
    """Cycle numbers of the clock edges after reset. Edge e_0 is the last
    rising edge that samples reset high, so cycle n is the cycle that e_n
    starts. Waits jump straight to the simulated time of an edge, so idle
    cycles cost nothing in Python."""

    def __init__(self, dut):
        self.dut = dut
        self.origin = None

    async def reset(self, cycles=4):
        await reset(self.dut.clk, self.dut.rst, cycles)
        self.origin = int(get_sim_time("ps")) - HALF_PS

    def now(self):
        return (int(get_sim_time("ps")) - self.origin) // CLOCK_PERIOD_PS

    def fall_time(self, cycle):
        return self.origin + cycle * CLOCK_PERIOD_PS + HALF_PS

    async def _until(self, time_ps):
        delta = time_ps - int(get_sim_time("ps"))
        if delta > 0:
            await Timer(delta, unit="ps")

    async def fall(self, cycle):
        # Falling edge inside the given cycle, where inputs are driven.
        if self.fall_time(cycle) < int(get_sim_time("ps")):
            raise AssertionError(f"cycle {cycle} has already passed")
        await self._until(self.fall_time(cycle))

    async def next_fall(self):
        now = int(get_sim_time("ps"))
        cycle = (now - self.origin - HALF_PS) // CLOCK_PERIOD_PS + 1
        await self._until(self.fall_time(cycle))
        return cycle

    async def before_rise(self):
        # Just ahead of the next rising edge, where a handshake is decided.
        now = int(get_sim_time("ps"))
        cycle = (now - self.origin) // CLOCK_PERIOD_PS
        await self._until(self.origin + (cycle + 1) * CLOCK_PERIOD_PS - SAMPLE_BEFORE_RISE_PS)
        return cycle

    async def wait(self, count):
        await self.fall(self.now() + count)
