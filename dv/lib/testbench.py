import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

CLOCK_PERIOD_PS = 2084


class WatchdogExpired(AssertionError):
    pass


def start_clock(clk, period_ps=CLOCK_PERIOD_PS):
    return cocotb.start_soon(Clock(clk, period_ps, unit="ps").start())


async def reset(clk, rst, cycles=4):
    # Drive reset on the falling edge, away from the edge that samples it.
    rst.value = 1
    await ClockCycles(clk, cycles)
    await FallingEdge(clk)
    rst.value = 0


async def _watch(clk, cycles):
    await ClockCycles(clk, cycles)
    raise WatchdogExpired(f"cycle watchdog expired after {cycles} cycles")


def start_watchdog(clk, cycles):
    # Bound every test in clock cycles, so that a hang fails the test instead
    # of running into the wall-clock limit of the run.
    return cocotb.start_soon(_watch(clk, cycles))
