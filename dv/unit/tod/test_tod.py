import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from testbench import start_clock, start_watchdog
from tod_model import (BOUND_CAP, NS_PER_SEC, P_FINE, TodModel, fine_to_port, port_to_fine)

# REGISTER OFFSETS
CONTROL = 0x000
STATUS = 0x004
EVENTS = 0x008
SNAP_COARSE = 0x010
SNAP_SEC_LO = 0x014
SNAP_SEC_HI = 0x018
SNAP_NS = 0x01C
SNAP_FRAC = 0x020
INTERVAL = 0x030
INTERVAL_ACTIVE = 0x034
RATE = 0x038
RATE_ACTIVE = 0x03C
BOUND_LO = 0x040
BOUND_HI = 0x044
BOUND_ACTIVE_LO = 0x048
BOUND_ACTIVE_HI = 0x04C
STEP_SEC_LO = 0x050
STEP_SEC_HI = 0x054
STEP_INTERVALS = 0x058
STEP_NS = 0x05C
STEP_FRAC = 0x060
SLEW_COUNT = 0x068
SLEW_REM_LO = 0x06C
SLEW_REM_HI = 0x070
SKIP_TOTAL = 0x078
OUT_BASE = 0x100
OUT_FIELDS = {"period": 0x0, "phase_ns": 0x4, "phase_frac": 0x8, "width": 0xC, "enable": 0x10,
              "skipped": 0x14}

CONTROL_SNAPSHOT = 1
CONTROL_STEP = 2
CONTROL_SLEW = 4

INPUTS = ("s_reg_req", "s_reg_write", "s_reg_addr", "s_reg_wdata", "s_ls_rd", "s_ls_wr", "s_ls_addr",
          "s_ls_wdata", "hist_rd_en", "hist_rd_addr", "loop_rate", "loop_rate_enable",
          "loop_step_valid", "loop_step_amount", "loop_slew_valid", "loop_slew_negative",
          "loop_slew_count", "loop_slew_rem")


def out_addr(index, field):
    return OUT_BASE + 0x20 * index + OUT_FIELDS[field]


class TodBench:
    def __init__(self, dut):
        self.dut = dut
        self.n_out = int(dut.N_OUT.value)
        self.model = TodModel(self.n_out)
        self.rows = []
        self.events = {"step_done": [], "step_refused": [], "config_error": [], "pulse_skipped": []}
        self.recording = False
        self.loop_trace = {}

    async def start(self, cycles=4):
        dut = self.dut
        start_clock(dut.clk)
        for name in INPUTS:
            getattr(dut, name).value = 0
        dut.rst.value = 1
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst.value = 0
        self.recording = True
        self.sample()
        cocotb.start_soon(self.monitor())

    async def restart(self):
        # Reset in mid-operation: a fresh model and a fresh record follow.
        dut = self.dut
        await FallingEdge(dut.clk)
        self.recording = False
        dut.rst.value = 1
        for name in INPUTS:
            getattr(dut, name).value = 0
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst.value = 0
        self.model = TodModel(self.n_out)
        self.rows = []
        self.events = {key: [] for key in self.events}
        self.loop_trace = {}
        self.recording = True
        self.sample()

    async def monitor(self):
        while True:
            await FallingEdge(self.dut.clk)
            if self.recording:
                self.sample()

    def sample(self):
        dut = self.dut
        if True:
            n = int(dut.coarse_count.value)
            if n != len(self.rows):
                raise AssertionError(f"coarse count {n}, expected {len(self.rows)}")
            pulse = int(dut.pps_pulse.value)
            fine = int(dut.pps_fine.value)
            self.rows.append({
                "time": int(dut.tod_time.value),
                "tick": int(dut.epoch_tick.value),
                "grid": int(dut.grid_time.value),
                "tag": int(dut.epoch_tag.value),
                "interval": int(dut.interval_us.value),
                "changed": int(dut.interval_changed.value),
                "pulse": [(pulse >> i) & 1 for i in range(self.n_out)],
                "fine": [(fine >> (8 * i)) & 0xFF for i in range(self.n_out)],
                "slewing": int(dut.tod_slewing.value),
            })
            for key in self.events:
                if int(getattr(dut, key).value):
                    self.events[key].append(n)

    @property
    def cycle(self):
        return len(self.rows) - 1

    async def access(self, addr, write, data=0):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.s_reg_req.value = 1
        dut.s_reg_write.value = int(write)
        dut.s_reg_addr.value = addr
        dut.s_reg_wdata.value = data & 0xFFFFFFFF
        await FallingEdge(dut.clk)
        dut.s_reg_req.value = 0
        for _ in range(17):
            if int(dut.s_reg_ack.value):
                return int(dut.s_reg_rdata.value), int(dut.s_reg_err.value), self.cycle
            await FallingEdge(dut.clk)
        raise AssertionError(f"no acknowledge for address {addr:#x}")

    async def write(self, addr, data):
        _, err, ack = await self.access(addr, True, data)
        assert not err, f"write to {addr:#x} refused"
        return ack

    async def read(self, addr):
        data, err, _ = await self.access(addr, False)
        assert not err, f"read of {addr:#x} refused"
        return data

    # HOST OPERATIONS, MIRRORED INTO THE MODEL
    async def set_rate(self, rate):
        ack = await self.write(RATE, rate & 0xFFFFFFFF)
        self.model.add(ack, "rate", rate)

    async def set_bound(self, bound):
        await self.write(BOUND_LO, bound & 0xFFFFFFFF)
        ack = await self.write(BOUND_HI, bound >> 32)
        self.model.add(ack, "bound", bound)

    async def set_interval(self, us):
        ack = await self.write(INTERVAL, us)
        self.model.add(ack, "interval", us)

    async def host_step(self, sec, intervals, ns, frac):
        await self.write(STEP_SEC_LO, sec & 0xFFFFFFFF)
        await self.write(STEP_SEC_HI, (sec >> 32) & 0xFFFF)
        await self.write(STEP_INTERVALS, intervals)
        await self.write(STEP_NS, ns)
        await self.write(STEP_FRAC, frac)
        ack = await self.write(CONTROL, CONTROL_STEP)
        self.model.add(ack, "host_step", sec, intervals, ns, frac)
        return ack

    async def host_slew(self, count, rem, negative):
        await self.write(SLEW_COUNT, count)
        await self.write(SLEW_REM_LO, rem & 0xFFFFFFFF)
        await self.write(SLEW_REM_HI, (rem >> 32) | (int(negative) << 31))
        ack = await self.write(CONTROL, CONTROL_SLEW)
        self.model.add(ack, "host_slew", count, rem, negative)
        return ack

    async def loop_step(self, amount):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.loop_step_valid.value = 1
        dut.loop_step_amount.value = amount
        cycle = self.cycle
        await FallingEdge(dut.clk)
        dut.loop_step_valid.value = 0
        self.model.add(cycle, "loop_step", amount)

    async def loop_slew(self, count, rem, negative):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.loop_slew_valid.value = 1
        dut.loop_slew_count.value = count
        dut.loop_slew_rem.value = rem
        dut.loop_slew_negative.value = int(negative)
        cycle = self.cycle
        await FallingEdge(dut.clk)
        dut.loop_slew_valid.value = 0
        self.model.add(cycle, "loop_slew", count, rem, negative)

    async def set_loop_rate(self, rate, enable):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.loop_rate.value = rate & 0xFFFFFFFF
        dut.loop_rate_enable.value = int(enable)
        self.loop_trace[self.cycle] = (rate, int(enable))

    def loop_rate_at(self, n):
        value = (0, 0)
        for cycle in sorted(self.loop_trace):
            if cycle <= n:
                value = self.loop_trace[cycle]
        return value

    async def configure_output(self, index, **fields):
        for field, value in fields.items():
            ack = await self.write(out_addr(index, field), value)
            self.model.add(ack, "out_config", index, field, value)

    async def enable_output(self, index, enable=True):
        ack = await self.write(out_addr(index, "enable"), int(enable))
        self.model.add(ack, "out_enable", index, enable)

    async def wait_cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def wait_tick(self):
        while True:
            await FallingEdge(self.dut.clk)
            if int(self.dut.epoch_tick.value):
                return self.cycle

    # CHECK
    def check(self, fields=("time", "tick", "grid", "tag", "interval", "changed", "pulse", "fine")):
        cycles = len(self.rows)
        expected = self.model.run(cycles, self.loop_rate_at)
        for n in range(cycles):
            got = self.rows[n]
            want = expected[n]
            for field in fields:
                value = want[field]
                if field == "grid":
                    value = fine_to_port(value << 16)
                assert got[field] == value, (
                    f"cycle {n}: {field} {self.show(field, got[field])}, "
                    f"expected {self.show(field, value)}")
        counts = self.model.counts
        assert self.events["step_done"] == counts["step_done"], (
            f"step_done at {self.events['step_done']}, expected {counts['step_done']}")
        assert len(self.events["step_refused"]) == len(counts["step_refused"]), (
            f"step_refused at {self.events['step_refused']}, expected {counts['step_refused']}")
        assert len(self.events["config_error"]) == len(counts["config_error"]), (
            f"config_error at {self.events['config_error']}, expected {counts['config_error']}")
        skipped = sum(len(output.skip_log) for output in self.model.outputs)
        assert len(self.events["pulse_skipped"]) == skipped, (
            f"{len(self.events['pulse_skipped'])} skips, expected {skipped}")
        return expected

    @staticmethod
    def show(field, value):
        if field in ("time", "grid"):
            return f"{value >> 46}s {(value >> 16) & 0x3FFFFFFF}ns {value & 0xFFFF}/65536"
        return str(value)


async def make_bench(dut, cycles):
    start_watchdog(dut.clk, cycles)
    bench = TodBench(dut)
    await bench.start()
    return bench


@cocotb.test()
async def rate_accumulation(dut):
    bench = await make_bench(dut, 60000)
    for rate in (2**31 - 1, -(2**31), 12345, -1, 0x40000000):
        await bench.set_rate(rate)
        await bench.wait_tick()
        await bench.wait_cycles(random.randrange(50, 4000))
    await bench.set_loop_rate(-987654321, True)
    await bench.wait_tick()
    await bench.wait_tick()
    await bench.set_loop_rate(5, False)
    await bench.wait_tick()
    await bench.wait_cycles(100)
    bench.check()
    assert await bench.read(RATE_ACTIVE) == 0x40000000
