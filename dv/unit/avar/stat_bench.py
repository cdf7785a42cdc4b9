from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly
from cocotb.utils import get_sim_time

from avar_math import f32
from testbench import CLOCK_PERIOD_PS, reset, start_clock

MASK64 = (1 << 64) - 1
WINDOW_AVAR = 1
WINDOW_ENS = 2
PROGRAM_DELAY = 20  # cycles from the tick to program_start


class StatBench:
    """Runs the epoch program of the Allan and ensemble sections on the RTL."""

    def __init__(self, dut, interval_us):
        self.dut = dut
        self.levels = int(dut.N_TAU.value)
        self.interval_us = interval_us
        self.cycles = []

    async def start(self, gain=0, dac_base=0):
        dut = self.dut
        start_clock(dut.clk)
        for name in ("epoch_tick", "interval_changed", "program_start", "s_reg_req",
                     "s_reg_write", "s_reg_addr", "s_reg_wdata", "pm_valid", "pm_x_ag",
                     "pm_x_bg", "pm_x_ab", "srv_dac_prev"):
            getattr(dut, name).value = 0
        dut.interval_us.value = self.interval_us
        dut.srv_gain.value = gain
        dut.srv_dac_base.value = dac_base
        dut.srv_dac_prev.value = dac_base
        await reset(dut.clk, dut.rst)
        await FallingEdge(dut.clk)

    async def epoch(self, phases_fine, validity, dac_prev=None, interval_changed=False,
                    run=True):
        dut = self.dut
        dut.pm_x_ag.value = phases_fine[0] & MASK64
        dut.pm_x_bg.value = phases_fine[1] & MASK64
        dut.pm_x_ab.value = phases_fine[2] & MASK64
        dut.pm_valid.value = validity
        if dac_prev is not None:
            dut.srv_dac_prev.value = dac_prev & MASK64
        dut.epoch_tick.value = 1
        dut.interval_changed.value = int(interval_changed)
        await FallingEdge(dut.clk)
        dut.epoch_tick.value = 0
        dut.interval_changed.value = 0
        await ClockCycles(dut.clk, PROGRAM_DELAY)
        await FallingEdge(dut.clk)
        if not run:
            return None
        dut.program_start.value = 1
        started = get_sim_time("ps")
        await FallingEdge(dut.clk)
        dut.program_start.value = 0
        await FallingEdge(dut.u_alu.run_reg)
        cycles = round((get_sim_time("ps") - started) / CLOCK_PERIOD_PS)
        await FallingEdge(dut.clk)
        assert not int(dut.overrun.value)
        self.cycles.append(cycles)
        return cycles

    async def reg(self, window, offset, data=None):
        dut = self.dut
        dut.s_reg_req.value = 1 << (window - 1)
        dut.s_reg_write.value = int(data is not None)
        dut.s_reg_addr.value = offset
        dut.s_reg_wdata.value = data or 0
        await FallingEdge(dut.clk)
        dut.s_reg_req.value = 0
        for _ in range(16):
            await ReadOnly()
            ack = int(dut.s_reg_ack.value) >> (window - 1) & 1
            if ack:
                value = (int(dut.s_reg_rdata.value) >> (32 * (window - 1))) & 0xFFFFFFFF
                error = int(dut.s_reg_err.value) >> (window - 1) & 1
                await FallingEdge(dut.clk)
                assert not error, f"register error at {offset:#x}"
                return value
            await FallingEdge(dut.clk)
        raise AssertionError(f"no acknowledge from window {window} at {offset:#x}")

    async def results(self, level):
        """The six binary32 results of a level and its pair count."""
        base = 0x100 + 32 * level
        words = [await self.reg(WINDOW_AVAR, base + 4 * j) for j in range(8)]
        return [f32(w) for w in words[:6]], words[6] | words[7] << 32

    async def rotation(self):
        return await self.reg(WINDOW_AVAR, 0x004) & 0xFF
