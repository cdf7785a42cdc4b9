import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, First, RisingEdge

from testbench import reset, start_clock

LS_GREF_STATUS = 0x040
LS_GREF_OFFSET = 0x041
LS_GREF_RESIDUAL = 0x042
LS_PM_VALID = 0x080
LS_PM_X_AG = 0x081
LS_PM_X_AB = 0x082
LS_PM_X_BG = 0x083
LS_PM_E_T = 0x084

WINDOW_ALU = 0
WINDOW_SRV = 1

MASK64 = (1 << 64) - 1


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class DacModel:
    """The EFC DAC: takes a 24-bit frame on the rising edges of sclk."""

    def __init__(self, dut):
        self.dut = dut
        self.code = None
        self.frames = []
        self.errors = []

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.dac_cs_n)
            bits = []
            while True:
                edge = await First(RisingEdge(dut.dac_sclk), RisingEdge(dut.dac_cs_n))
                if int(dut.dac_cs_n.value):
                    break
                bits.append(int(dut.dac_mosi.value))
            if len(bits) != 24:
                self.errors.append(f"frame of {len(bits)} bits")
                continue
            word = int("".join(map(str, bits)), 2)
            if word >> 20 != 0b0001:
                self.errors.append(f"command {word >> 20:04b}")
            self.code = word & 0xFFFFF
            self.frames.append(self.code)


class StatBench:
    def __init__(self, dut):
        self.dut = dut
        self.dac = DacModel(dut)
        self.steps = []
        self.slews = []
        self.events = {}

    async def start(self, interval_us=1000000):
        dut = self.dut
        start_clock(dut.clk)
        for name in ("program_start", "epoch_tick", "interval_changed", "tod_slewing",
                     "tb_write", "tb_addr", "tb_data", "reg_req", "reg_write", "reg_addr",
                     "reg_wdata"):
            getattr(dut, name).value = 0
        dut.interval_us.value = interval_us
        await reset(dut.clk, dut.rst)
        cocotb.start_soon(self.dac.run())
        cocotb.start_soon(self.monitor())

    async def restart(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst.value = 1
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst.value = 0
        self.dac.code = None

    async def monitor(self):
        cocotb.start_soon(self.count(self.dut.loop_step_valid, self.take_step))
        cocotb.start_soon(self.count(self.dut.loop_slew_valid, self.take_slew))
        cocotb.start_soon(self.count(self.dut.dac_limit, None))
        cocotb.start_soon(self.count(self.dut.saturation, None))
        cocotb.start_soon(self.count(self.dut.overrun, None))

    async def count(self, signal, action):
        # Pulses last one cycle, so each rising edge is one event.
        while True:
            await RisingEdge(signal)
            self.events[signal._name] = self.events.get(signal._name, 0) + 1
            if action:
                action()

    def take_step(self):
        self.steps.append(int(self.dut.loop_step_amount.value) & ((1 << 46) - 1))

    def take_slew(self):
        dut = self.dut
        self.slews.append((int(dut.loop_slew_count.value), int(dut.loop_slew_rem.value),
                           int(dut.loop_slew_negative.value)))

    async def access(self, window, address, write=False, data=0):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.reg_req.value = 1 << window
        dut.reg_write.value = int(write)
        dut.reg_addr.value = address
        dut.reg_wdata.value = data
        await FallingEdge(dut.clk)
        dut.reg_req.value = 0
        for _ in range(16):
            if int(dut.reg_ack.value) >> window & 1:
                return int(dut.reg_rdata.value), int(dut.reg_err.value) >> window & 1
            await FallingEdge(dut.clk)
        raise AssertionError(f"no acknowledge in window {window} at {address:#x}")

    async def read(self, window, address):
        value, error = await self.access(window, address)
        assert not error
        return value

    async def write(self, window, address, data):
        _, error = await self.access(window, address, True, data)
        assert not error

    async def tick(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.epoch_tick.value = 1
        await FallingEdge(dut.clk)
        dut.epoch_tick.value = 0

    async def put(self, words):
        dut = self.dut
        for address, value in words.items():
            await FallingEdge(dut.clk)
            dut.tb_write.value = 1
            dut.tb_addr.value = address
            dut.tb_data.value = value & MASK64
        await FallingEdge(dut.clk)
        dut.tb_write.value = 0

    async def run_program(self, limit=5000):
        """Starts the program and waits for it to end; returns the cycles it took."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.program_start.value = 1
        await FallingEdge(dut.clk)
        dut.program_start.value = 0
        if int(dut.u_alu.run_reg.value):
            await First(FallingEdge(dut.u_alu.run_reg), ClockCycles(dut.clk, limit))
        assert not int(dut.u_alu.run_reg.value), "program did not end"
        await FallingEdge(dut.clk)
        return int(dut.u_alu.last_cycles_reg.value)

    async def epoch(self, words, slewing=False, settle=300):
        """One epoch: tick, measurements, program. Returns the loop rate after it."""
        dut = self.dut
        dut.tod_slewing.value = int(slewing)
        await self.tick()
        await self.put(words)
        cycles = await self.run_program()
        return signed(int(dut.loop_rate.value), 32), cycles
