import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

CLOCK_PERIOD_PS = 2084


class WatchdogExpired(AssertionError):
    pass


def start_clock(clk, period_ps=CLOCK_PERIOD_PS):
    # Start low, with the first rise half a period later. A rise at time 0
    # shares its step with the test's first write of rst, and whether it
    # counts as an edge depends on the simulator and on the start value of
    # clk. The low level is written at once, so that an edge trigger set
    # after this call never sees the step from the start value.
    clk.set(Immediate(0))
    return Clock(clk, period_ps, unit="ps", impl="gpi").start(start_high=False)


async def reset(clk, rst, cycles=4):
    # Drive reset on the falling edge, away from the edge that samples it.
    rst.value = 1
    await ClockCycles(clk, cycles)
    await FallingEdge(clk)
    rst.value = 0


async def _watch(clk, cycles, period_ps):
    # Count the first and the last edge and sleep through the rest in one
    # timer, which ends mid-cycle, so that the bound is the same edge as with
    # ClockCycles without waking on every edge.
    await RisingEdge(clk)
    if cycles > 1:
        await Timer((cycles - 1) * period_ps - period_ps // 2, unit="ps")
        await RisingEdge(clk)
    raise WatchdogExpired(f"cycle watchdog expired after {cycles} cycles")


def start_watchdog(clk, cycles, period_ps=CLOCK_PERIOD_PS):
    # Bound every test in clock cycles, so that a hang fails the test instead
    # of running into the wall-clock limit of the run.
    return cocotb.start_soon(_watch(clk, cycles, period_ps))
