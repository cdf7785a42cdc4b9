import cocotb
from cocotb.triggers import RisingEdge

from cycles import Cycles
from testbench import start_clock, start_watchdog

# REGISTER WINDOWS OF THE HARNESS
ALU = 0
SRV = 1
AVAR = 2
ENS = 3

# LOAD/STORE WORDS OF THE STAND-IN
GREF_STATUS = 0x040
GREF_OFFSET = 0x041
GREF_RESIDUAL = 0x042
PM_VALID = 0x080
PM_X_AG = 0x081
PM_X_AB = 0x082
PM_X_BG = 0x083
PM_E_T = 0x084

ALU_STATUS = 0x00
ALU_LAST_CYCLES = 0x10
ALU_WORST_CYCLES = 0x14
ALU_TIMEOUT_COUNT = 0x18
ALU_OVERRUN_COUNT = 0x08

MASK64 = (1 << 64) - 1


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class StatHarness:
    """Clock, reset, host windows and epoch sequencing of skd_stat_tb. The
    test plays the measurement units: it writes the epoch's words, raises
    the tick and starts the program, and waits for the run to end."""

    def __init__(self, dut, watchdog, interval_us=10, start_delay=120):
        self.dut = dut
        self.cycles = Cycles(dut)
        self.interval_us = interval_us
        self.start_delay = start_delay
        self.epochs = 0
        self.last_run = 0
        self.tick_cycle = 0
        self.steps = []
        self.slews = []
        self.drops = 0
        start_clock(dut.clk)
        start_watchdog(dut.clk, watchdog)
        for name in ("program_start", "epoch_tick", "interval_changed", "tod_slewing",
                     "tb_write", "tb_addr", "tb_data", "reg_req", "reg_write", "reg_addr",
                     "reg_wdata"):
            getattr(dut, name).value = 0
        dut.interval_us.value = interval_us
        dut.rst.value = 1

    async def start(self):
        await self.cycles.reset()
        cocotb.start_soon(self._watch_outputs())

    async def _watch_outputs(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if int(dut.loop_step_valid.value):
                amount = int(dut.loop_step_amount.value)
                sec = amount >> 46
                ns = (amount >> 16) & ((1 << 30) - 1)
                self.steps.append((self.epochs, sec, (ns << 16) | (amount & 0xFFFF)))
            if int(dut.loop_slew_valid.value):
                self.slews.append((self.epochs, int(dut.loop_slew_negative.value),
                                   int(dut.loop_slew_count.value), int(dut.loop_slew_rem.value)))
            if int(dut.member_drop.value):
                self.drops += 1

    # HOST REGISTERS
    async def _access(self, window, offset, write, data=0):
        dut = self.dut
        await self.cycles.next_fall()
        dut.reg_req.value = 1 << window
        dut.reg_write.value = int(write)
        dut.reg_addr.value = offset
        dut.reg_wdata.value = data
        await self.cycles.next_fall()
        dut.reg_req.value = 0
        for _ in range(40):
            if (int(dut.reg_ack.value) >> window) & 1:
                error = (int(dut.reg_err.value) >> window) & 1
                value = int(dut.reg_rdata.value)
                if error:
                    raise AssertionError(f"register window {window} offset {offset:#x}: error")
                return value
            await self.cycles.next_fall()
        raise AssertionError(f"register window {window} offset {offset:#x}: no acknowledge")

    async def read(self, window, offset):
        return await self._access(window, offset, False)

    async def write(self, window, offset, data):
        await self._access(window, offset, True, data & 0xFFFFFFFF)

    async def read64(self, window, offset):
        low = await self.read(window, offset)
        high = await self.read(window, offset + 4)
        return (high << 32) | low

    # EPOCH
    async def tick(self, interval_changed=False, slewing=False):
        dut = self.dut
        await self.cycles.next_fall()
        dut.epoch_tick.value = 1
        dut.interval_changed.value = int(interval_changed)
        dut.interval_us.value = self.interval_us
        dut.tod_slewing.value = int(slewing)
        self.tick_cycle = self.cycles.now()
        await self.cycles.next_fall()
        dut.epoch_tick.value = 0
        dut.interval_changed.value = 0
        self.epochs += 1

    async def run(self, words, start=True):
        """The epoch's stand-in words, then the program run. Returns the
        run's cycle count from LAST_CYCLES."""
        dut = self.dut
        for address, value in words.items():
            dut.tb_write.value = 1
            dut.tb_addr.value = address
            dut.tb_data.value = value & MASK64
            await self.cycles.next_fall()
        dut.tb_write.value = 0
        if not start:
            return None
        await self.cycles.fall(max(self.tick_cycle + self.start_delay, self.cycles.now() + 1))
        dut.program_start.value = 1
        await self.cycles.next_fall()
        dut.program_start.value = 0
        await self.cycles.wait(400)
        for _ in range(200):
            if not await self.read(ALU, ALU_STATUS) & 1:
                break
            await self.cycles.wait(32)
        else:
            raise AssertionError("the epoch program did not end")
        self.last_run = await self.read(ALU, ALU_LAST_CYCLES) & 0xFFFF
        return self.last_run

    async def epoch(self, words, interval_changed=False, slewing=False, start=True):
        await self.tick(interval_changed, slewing)
        return await self.run(words, start)


def phase_words(x_ag, x_bg, x_ab, valid, e_t=0, e_t_valid=False, mode=0, pulse=False,
                residual=0):
    """Stand-in words of gref and pm for one epoch. valid as r35 (bit 0
    x_AG, bit 1 x_BG, bit 2 x_AB); pm numbers x_AB as bit 1 and x_BG as bit 2."""
    pm_valid = ((valid & 1) | ((valid >> 2) & 1) << 1 | ((valid >> 1) & 1) << 2
                | int(e_t_valid) << 3)
    return {
        GREF_STATUS: (mode & 3) | int(pulse) << 2,
        GREF_OFFSET: residual if pulse else 0,
        GREF_RESIDUAL: residual if pulse else 0,
        PM_VALID: pm_valid,
        PM_X_AG: x_ag if valid & 1 else 0,
        PM_X_AB: x_ab if valid & 4 else 0,
        PM_X_BG: x_bg if valid & 2 else 0,
        PM_E_T: e_t if e_t_valid else 0,
    }
