import random
from fractions import Fraction

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from testbench import start_clock, start_watchdog
from tod import TimeOfDay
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
          "loop_slew_count", "loop_slew_rem", "link_enable", "link_phase")


def out_addr(index, field):
    return OUT_BASE + 0x20 * index + OUT_FIELDS[field]


class TodBench:
    def __init__(self, dut):
        self.dut = dut
        self.n_out = int(dut.N_OUT.value)
        self.n_fib = int(dut.N_FIB.value)
        self.model = TodModel(self.n_out, self.n_fib)
        self.link_phase = [0] * self.n_fib
        self.link_enable = [False] * self.n_fib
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
        self.model = TodModel(self.n_out, self.n_fib)
        self.link_phase = [0] * self.n_fib
        self.link_enable = [False] * self.n_fib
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
                "next": int(dut.interval_next_us.value),
                "changed": int(dut.interval_changed.value),
                "pulse": [(pulse >> i) & 1 for i in range(self.n_out)],
                "fine": [(fine >> (8 * i)) & 0xFF for i in range(self.n_out)],
                "slewing": int(dut.tod_slewing.value),
                "generation": int(dut.tod_generation.value),
                "tick_tag": int(dut.tick_tag.value),
                "mark": int(dut.fib_mark_pulse.value),
                "mark_fine": int(dut.fib_mark_fine.value),
                "mark_valid": int(dut.mark_valid.value),
                "mark_tag": int(dut.mark_tag.value),
                "mark_generation": int(dut.mark_generation.value),
                "mark_slewing": int(dut.mark_slewing.value),
                "mark_time": int(dut.mark_time.value),
            })
            for key in self.events:
                if int(getattr(dut, key).value):
                    self.events[key].append(n)

    @property
    def cycle(self):
        # The coarse count is the cycle number since reset, whichever of the
        # monitor and the test runs first at a falling edge.
        return int(self.dut.coarse_count.value)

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

    async def set_link(self, index, enable, phase=None):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.link_enable[index] = enable
        if phase is not None:
            self.link_phase[index] = phase
        dut.link_enable.value = sum(int(on) << i for i, on in enumerate(self.link_enable))
        dut.link_phase.value = sum(value << (30 * i) for i, value in enumerate(self.link_phase))
        self.model.add(self.cycle, "link", index, enable, self.link_phase[index])

    def marks(self, index):
        """Marks of a port as seen at the ports: (pulse cycle, code, tag, generation, slewing, time)."""
        found = []
        for n, row in enumerate(self.rows):
            if row["mark"] >> index & 1:
                found.append([n, row["mark_fine"] >> (8 * index) & 0xFF])
        valids = [n for n, row in enumerate(self.rows) if row["mark_valid"] >> index & 1]
        for mark, valid in zip(found, valids):
            row = self.rows[valid]
            assert valid - mark[0] <= 8, f"port {index}: mark at {mark[0]} valid only at {valid}"
            mark += [valid, row["mark_tag"] >> (16 * index) & 0xFFFF,
                     row["mark_generation"] >> (8 * index) & 0xFF, row["mark_slewing"] >> index & 1,
                     port_to_fine(row["mark_time"] >> (94 * index) & ((1 << 94) - 1))]
        assert len(valids) in (len(found), len(found) - 1), (
            f"port {index}: marks at {[m[0] for m in found]}, mark_valid at {valids}")
        return [tuple(mark) for mark in found if len(mark) > 2]

    def check_marks(self):
        """Every port's marks against the model. The realized time is formed here from the
        exact time of the pulse cycle and the code on fib_mark_fine."""
        model = self.model
        result = []
        for index in range(self.n_fib):
            got = self.marks(index)
            want = [m for m in model.links[index].marks if m[0] + 7 < len(self.rows)]
            assert [m[0] for m in got] == [m[0] for m in want], (
                f"port {index}: marks at {[m[0] for m in got]}, expected {[m[0] for m in want]}")
            for mark, expected in zip(got, want):
                cycle, code, valid, tag, generation, slewing, realized = mark
                exact = model.exact[cycle]
                assert (exact.numerator << 16) // exact.denominator == port_to_fine(self.rows[cycle]["time"]), (
                    f"cycle {cycle}: the model's exact time is not the time read")
                own = ((exact + code * Fraction(25, 12) / 256) * 2**16).__floor__()
                assert code == expected[1], f"port {index} mark {cycle}: code {code}, expected {expected[1]}"
                assert valid == cycle + 7, f"port {index} mark {cycle}: mark_valid at {valid}"
                assert realized == own, (
                    f"port {index} mark {cycle}: time {realized}, expected {own} (code {code})")
                assert (tag, generation, slewing) == expected[2:5], (
                    f"port {index} mark {cycle}: tag, generation, slewing {(tag, generation, slewing)}, "
                    f"expected {expected[2:5]}")
            result.append(got)
        return result

    async def ls_read(self, word):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.s_ls_rd.value = 1
        dut.s_ls_addr.value = word
        await FallingEdge(dut.clk)
        dut.s_ls_rd.value = 0
        await FallingEdge(dut.clk)
        return int(dut.s_ls_rdata.value)

    async def wait_cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def wait_tick(self):
        while True:
            await FallingEdge(self.dut.clk)
            if int(self.dut.epoch_tick.value):
                return self.cycle

    # CHECK
    def check(self, fields=("time", "tick", "grid", "tag", "interval", "next", "changed", "pulse",
                            "fine", "generation", "tick_tag")):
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
        # pulse_skipped pulses two cycles before the first cycle of the pair
        # in which a target was skipped, once for any number of outputs.
        skipped = sorted({m - 2 for output in self.model.outputs for m in output.skip_log
                          if m - 2 < cycles})
        assert self.events["pulse_skipped"] == skipped, (
            f"skips at {self.events['pulse_skipped']}, expected {skipped}")
        self.check_marks()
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


def amount(sec, ns, frac):
    return ((sec & ((1 << 48) - 1)) << 46) | (ns << 16) | frac


@cocotb.test()
async def steps(dut):
    bench = await make_bench(dut, 80000)
    # whole seconds, whole intervals and a remainder
    await bench.host_step(1_800_000_000, 3, 2500, 0x1234)
    assert await bench.read(STATUS) == 0b10          # host step pending
    await bench.wait_tick()
    await bench.wait_tick()
    # a remainder that crosses the next grid time
    await bench.loop_step(amount(0, 9999, 0xFFFF))
    await bench.wait_tick()
    await bench.wait_tick()
    await bench.wait_tick()
    # refused: negative, too many intervals, remainder not below the interval
    await bench.host_step(-5, 0, 0, 0)
    await bench.host_step(0, 100000, 0, 0)
    await bench.host_step(0, 0, 10000, 0)
    await bench.loop_step(amount(1, 0, 0))
    await bench.loop_step(amount(0, 10000, 0))
    await bench.wait_tick()
    # both pending at one tick: the host's applies and the loop's is refused
    await bench.loop_step(amount(0, 700, 0x8000))
    await bench.host_step(2, 99_990, 1, 1)
    await bench.wait_tick()
    await bench.wait_tick()
    await bench.wait_cycles(50)
    # epoch number of the grid time in the load/store window
    grid = int(dut.grid_time.value)
    grid_sec, grid_ns = grid >> 46, (grid >> 16) & 0x3FFFFFFF
    number = await bench.ls_read(3)
    assert number == grid_sec * 100000 + grid_ns // 10000, (number, grid_sec, grid_ns)
    assert await bench.ls_read(4) == grid_sec
    assert await bench.ls_read(5) == grid_ns
    expected = bench.check()
    assert len(bench.events["step_done"]) == 3
    assert len(bench.events["step_refused"]) == 6
    assert expected[-1]["time"] >> 46 == 1_800_000_003


@cocotb.test()
async def slews(dut):
    bench = await make_bench(dut, 80000)
    await bench.set_bound(BOUND_CAP)
    await bench.wait_tick()
    await bench.wait_tick()
    assert await bench.read(BOUND_ACTIVE_LO) == BOUND_CAP & 0xFFFFFFFF
    assert await bench.read(BOUND_ACTIVE_HI) == BOUND_CAP >> 32
    assert await bench.ls_read(7) == BOUND_CAP
    await bench.host_slew(3000, BOUND_CAP // 3, False)
    assert await bench.read(STATUS) == 0b1000001      # slewing, slew pending
    await bench.wait_tick()
    await bench.wait_cycles(100)
    status = await bench.ls_read(6)
    assert status & 1 and 0 < status >> 32 < 3000, hex(status)
    await bench.wait_tick()
    await bench.host_slew(1000, BOUND_CAP - 1, True)
    await bench.wait_tick()
    await bench.wait_tick()
    await bench.loop_slew(0, 12345, False)
    await bench.wait_tick()
    await bench.wait_tick()
    # a slew with a remainder not below the bound, and a bound above the cap
    await bench.host_slew(5, BOUND_CAP, False)
    await bench.write(BOUND_LO, 0)
    ack = await bench.write(BOUND_HI, (BOUND_CAP + 2**32) >> 32)
    bench.model.add(ack, "bound", BOUND_CAP + 2**32)
    # host and loop at one tick: the host's runs
    await bench.set_rate(-(2**31))
    await bench.loop_slew(500, 77, True)
    await bench.host_slew(200, 99, False)
    await bench.wait_tick()
    await bench.wait_tick()
    await bench.wait_cycles(100)
    bench.check(fields=("time", "tick", "grid", "slewing"))
    assert len(bench.events["config_error"]) == 3
    assert sum(row["slewing"] for row in bench.rows) > 4000


@cocotb.test()
async def rate_taken_in_slew(dut):
    """A rate taken while a slew runs and one after it, against the time-of-day reference model."""
    bench = await make_bench(dut, 40000)
    tod = TimeOfDay()
    ticks = [INTERVAL_FINE]
    await bench.set_bound(BOUND_CAP)
    assert await bench.wait_tick() == tod.tick_cycles(ticks)[0]

    # SLEW TAKEN AT THE SECOND TICK
    remainder = 987_654_321
    ack = await bench.host_slew(8000, remainder, False)
    ticks.append(2 * INTERVAL_FINE)
    tick = tod.tick_cycles(ticks[-1:], start=bench.cycle)[0]
    assert ack + 8 <= tick
    tod.slew(tick, False, 8000, remainder, BOUND_CAP)
    assert await bench.wait_tick() == tick

    # RATES AT THE NEXT TWO TICKS, THE FIRST WHILE THE SLEW RUNS
    for rate in (-(2**30) + 12345, 2**31 - 1):
        await bench.set_rate(rate)
        ticks.append(ticks[-1] + INTERVAL_FINE)
        tick = tod.tick_cycles(ticks[-1:], start=bench.cycle)[0]
        assert bench.cycle + 6 <= tick
        tod.set_rate(tick, rate)
        assert await bench.wait_tick() == tick
    await bench.wait_cycles(200)

    assert [n for n, row in enumerate(bench.rows) if row["tick"]] == tod.tick_cycles(ticks)
    for n, row in enumerate(bench.rows):
        assert port_to_fine(row["time"]) == tod.fine(n), (
            f"cycle {n}: time {port_to_fine(row['time'])}, model {tod.fine(n)} "
            f"({port_to_fine(row['time']) - tod.fine(n):+d} fine units)")


PERIOD_NS = 1000
P_FINE_EXACT = 136533


async def near_second(bench, intervals=99_997, ns=1234, frac=0x4321):
    """Steps the time to just below one second with whole intervals and a remainder."""
    await bench.host_step(0, intervals, ns, frac)
    await bench.wait_tick()
    await bench.wait_tick()


def steer(bench, offset, period_ns=PERIOD_NS, first_target_ns=None, lead=1000):
    """Remainder that puts the output's targets at `offset` fine units after the time
    of their issue cycle, for a loop step requested now. Uses the model only."""
    now = bench.cycle
    bench.model.run(now + 9000 + lead, bench.loop_rate_at)
    ticks = [c for c in bench.model.counts["ticks"] if c >= now + 40]
    apply_tick = ticks[0]
    visible = bench.model.visible
    output = bench.model.outputs[0]
    target = output.target
    reference = visible[apply_tick + lead][1]
    while target > reference + (period_ns << 16):
        target -= period_ns << 16
    while target < reference:
        target += period_ns << 16
    issue = apply_tick + lead
    while visible[issue + 1][1] <= target - offset:
        issue += 1
    while visible[issue][1] > target - offset:
        issue -= 1
    remainder = target - offset - visible[issue][1]
    assert 0 <= remainder < 2 * P_FINE_EXACT
    return remainder, issue


@cocotb.test()
async def pulse_positions(dut):
    bench = await make_bench(dut, 150000)
    await near_second(bench)
    await bench.configure_output(0, period=PERIOD_NS, phase_ns=0, phase_frac=0, width=3)
    await bench.configure_output(1, period=10_000, phase_ns=500, phase_frac=0x8000, width=1)
    await bench.enable_output(0)
    await bench.enable_output(1)
    # the first pulse of output 0 straddles the second and the nanosecond wrap
    while int(dut.tod_time.value) >> 46 == 0:
        await bench.wait_cycles(1)
    await bench.wait_cycles(10)
    # Offsets of the target after its issue cycle, in fine units: the earliest
    # (-266), inside the last 4 ps of the period before the edge (-262 to -1),
    # zero, the code boundaries around 267, mid period and the latest.
    offsets = [-266, -262, -131, -1, 0, 1, 266, 267, 68266, 136265, 136266]
    steered = []
    for offset in offsets:
        await bench.wait_tick()
        remainder, issue = steer(bench, offset)
        await bench.loop_step(amount(0, remainder >> 16, remainder & 0xFFFF))
        steered.append((offset, issue))
        await bench.wait_tick()
        await bench.wait_cycles(1700)
    expected = bench.check()
    # the steering reached every offset, with the expected codes
    for offset, issue in steered:
        code = (512 * offset + P_FINE_EXACT) // (2 * P_FINE_EXACT)
        assert expected[issue]["pulse"][0] == 1, f"no pulse for offset {offset} at {issue}"
        assert bench.rows[issue]["fine"][0] == min(code, 255), f"offset {offset}"
    # the nanosecond and second wrap inside the first pulse of output 0
    first = next(n for n, row in enumerate(bench.rows) if row["pulse"][0])
    assert bench.rows[first]["fine"][0] != 0
    assert bench.rows[first]["time"] >> 46 == 0 and bench.rows[first + 1]["time"] >> 46 == 1
    assert bench.rows[first + 1]["pulse"][0] == 1


async def enable_around_step(dut, offsets):
    """Enables both outputs at the given cycles after the tick that applies a
    step of three intervals, with the time just below one second."""
    bench = await make_bench(dut, 200000)
    await near_second(bench, intervals=99_990)
    for index in range(2):
        await bench.configure_output(index, period=PERIOD_NS, phase_ns=0, phase_frac=0, width=1)
    ack = await bench.host_step(0, 3, 0, 0)
    bench.model.run(bench.cycle + 12000, bench.loop_rate_at)
    tick = next(cycle for cycle in bench.model.counts["step_done"] if cycle >= ack)
    for index, offset in enumerate(offsets):
        while bench.cycle < tick + offset - 3:
            await bench.wait_cycles(1)
        got = await bench.write(out_addr(index, "enable"), 1)
        assert got == tick + offset, f"enable acknowledged at {got}, wanted {tick + offset}"
        bench.model.add(got, "out_enable", index, True)
    # past the second and the three intervals
    while int(dut.tod_time.value) >> 46 == 0:
        await bench.wait_cycles(1)
    await bench.wait_cycles(16000)
    bench.check()
    for index in range(2):
        assert any(row["pulse"][index] for row in bench.rows), f"no pulse on output {index}"


@cocotb.test()
async def pulse_enable_before_step_shows(dut):
    # tod_time of the cycle before the acknowledge is still without the step
    await enable_around_step(dut, (4, 7))


@cocotb.test()
async def pulse_enable_after_step_shows(dut):
    await enable_around_step(dut, (8, 11))


@cocotb.test()
async def pulse_clamp_in_slew(dut):
    bench = await make_bench(dut, 60000)
    await bench.set_bound(BOUND_CAP)
    await near_second(bench)
    await bench.configure_output(0, period=PERIOD_NS, phase_ns=0, phase_frac=0, width=2)
    await bench.enable_output(0)
    await bench.wait_tick()
    # a forward slew at the bound, long enough to outlast the next tick
    await bench.host_slew(9000, 0, False)
    await bench.wait_tick()
    await bench.wait_cycles(100)
    remainder, issue = steer(bench, 136280, lead=2000)
    await bench.loop_step(amount(0, remainder >> 16, remainder & 0xFFFF))
    await bench.wait_tick()
    await bench.wait_cycles(2500)
    expected = bench.check()
    raw = (512 * 136280 + P_FINE_EXACT) // (2 * P_FINE_EXACT)
    assert raw == 256
    assert expected[issue]["pulse"][0] == 1
    assert bench.rows[issue]["fine"][0] == 255
    assert bench.rows[issue]["slewing"] == 1


async def wait_change(bench, limit):
    for _ in range(limit):
        await bench.wait_tick()
        if int(bench.dut.interval_changed.value):
            return
    bench.check()
    raise AssertionError("no interval change")


@cocotb.test()
async def interval_change(dut):
    bench = await make_bench(dut, 80000)
    await bench.set_interval(20)
    await bench.set_interval(30)       # does not divide a second: refused
    await bench.set_interval(7)        # below the minimum
    await near_second(bench, intervals=99_996)
    # pending until the tick on the whole second
    assert await bench.read(INTERVAL_ACTIVE) == 10
    assert await bench.read(INTERVAL) == 20
    await wait_change(bench, 8)
    await bench.wait_tick()
    await bench.wait_tick()
    assert await bench.read(INTERVAL_ACTIVE) == 20
    # to 1 ms at the next whole second
    await bench.set_interval(1000)
    grid_ns = (int(dut.grid_time.value) >> 16) & 0x3FFFFFFF
    intervals = (NS_PER_SEC - grid_ns) // 20_000 - 4
    await near_second(bench, intervals=intervals, ns=0, frac=0)
    await wait_change(bench, 4)
    await bench.wait_cycles(500)
    expected = bench.check()
    assert len(bench.model.counts["interval_changed"]) == 2
    assert sum(row["changed"] for row in bench.rows) == 2
    assert len(bench.events["config_error"]) == 2
    assert expected[-1]["interval"] == 1000
    assert expected[-1]["grid"] % NS_PER_SEC == 0


STATUS_INTERVAL_PENDING = 1 << 3


async def wait_grid(bench, grid_ns):
    """Waits for the tick whose grid time is grid_ns into its second; returns its cycle."""
    for _ in range(40):
        cycle = await bench.wait_tick()
        if (int(bench.dut.grid_time.value) >> 16) & 0x3FFFFFFF == grid_ns:
            return cycle
    bench.check()
    raise AssertionError(f"no tick at {grid_ns} ns into a second")


async def set_interval_at(bench, us, ack):
    """An interval write acknowledged in cycle ack."""
    while bench.cycle < ack - 3:
        await FallingEdge(bench.dut.clk)
    assert bench.cycle == ack - 3, f"cycle {bench.cycle} is past the issue cycle {ack - 3}"
    taken = await bench.write(INTERVAL, us)
    assert taken == ack, f"acknowledge in cycle {taken}, expected {ack}"
    bench.model.add(taken, "interval", us)


async def check_interval(bench, requested, active, pending):
    assert await bench.read(INTERVAL) == requested
    assert await bench.read(INTERVAL_ACTIVE) == active
    assert bool(await bench.read(STATUS) & STATUS_INTERVAL_PENDING) == pending


@cocotb.test()
async def interval_announce(dut):
    """A written interval is announced by the last tick before a whole second."""
    bench = await make_bench(dut, 400000)
    period = 4800                      # cycles of a 10 us epoch at rate zero

    # one cycle too late for the last tick before the second: waits a second
    await near_second(bench, intervals=99_990)
    last = await wait_grid(bench, 999_980_000) + period
    await set_interval_at(bench, 20, last - 7)
    assert await bench.wait_tick() == last
    await FallingEdge(dut.clk)
    assert int(dut.interval_next_us.value) == 10
    assert await bench.wait_tick() == last + period
    assert int(dut.interval_changed.value) == 0 and int(dut.interval_us.value) == 10
    await check_interval(bench, 20, 10, True)

    # announced at the last tick of the next second, and a step that would be
    # applied at the announcing tick waits for the tick after the change
    await bench.wait_tick()
    await near_second(bench, intervals=99_990)
    last = await wait_grid(bench, 999_980_000) + period
    step_ack = await bench.host_step(0, 1, 0, 0)
    assert last - period < step_ack + 37 <= last
    assert await bench.wait_tick() == last
    await FallingEdge(dut.clk)
    assert int(dut.interval_next_us.value) == 20 and int(dut.interval_us.value) == 10
    await set_interval_at(bench, 50, last + 50)
    second = await bench.wait_tick()
    assert second == last + period
    assert int(dut.interval_changed.value) == 1 and int(dut.interval_us.value) == 20
    assert int(dut.interval_next_us.value) == 20
    after = await bench.wait_tick()
    await FallingEdge(dut.clk)
    assert bench.events["step_done"][-1] == after, "step not applied at the tick after the change"
    await check_interval(bench, 50, 20, True)

    # a write just in time for the last tick before the second replaces the
    # one still pending
    await bench.wait_tick()
    await near_second(bench, intervals=49_990)
    last = await wait_grid(bench, 999_960_000) + 2 * period
    await set_interval_at(bench, 100, last - 8)
    assert await bench.wait_tick() == last
    await FallingEdge(dut.clk)
    assert int(dut.interval_next_us.value) == 100
    await bench.wait_tick()
    assert int(dut.interval_changed.value) == 1 and int(dut.interval_us.value) == 100
    await bench.wait_cycles(200)
    await check_interval(bench, 100, 100, False)
    bench.check()
    assert len(bench.model.counts["interval_changed"]) == 2


@cocotb.test()
async def interval_reset_in_change(dut):
    """Reset between the announcing tick and the change drops the change."""
    bench = await make_bench(dut, 120000)
    period = 4800
    await bench.wait_cycles(random.randrange(1, 3000))
    await bench.set_interval(100)
    await near_second(bench, intervals=99_990)
    last = await wait_grid(bench, 999_980_000) + period
    assert await bench.wait_tick() == last
    await bench.wait_cycles(random.randrange(2, period - 10))
    assert int(dut.interval_next_us.value) == 100
    bench.check()
    await bench.restart()
    assert int(dut.interval_next_us.value) == 10
    await check_interval(bench, 10, 10, False)
    await bench.wait_tick()
    await bench.wait_tick()
    await bench.wait_cycles(100)
    bench.check()
    assert not bench.model.counts["interval_changed"]
    assert not any(row["changed"] for row in bench.rows)


@cocotb.test()
async def reset_in_operation(dut):
    bench = await make_bench(dut, 60000)
    await bench.set_bound(BOUND_CAP // 2)
    await bench.set_rate(1 << 30)
    await near_second(bench)
    await bench.configure_output(0, period=PERIOD_NS, width=2)
    await bench.enable_output(0)
    await bench.host_slew(20000, 5, False)
    await bench.wait_tick()
    await bench.wait_cycles(random.randrange(100, 3000))
    bench.check()
    await bench.restart()
    # a request in the first cycle after reset is not taken
    dut.s_reg_req.value = 1
    dut.s_reg_write.value = 1
    dut.s_reg_addr.value = RATE
    dut.s_reg_wdata.value = 0x1234
    await FallingEdge(dut.clk)
    dut.s_reg_req.value = 0
    for _ in range(20):
        assert int(dut.s_reg_ack.value) == 0, "request in the first cycle after reset was taken"
        await FallingEdge(dut.clk)
    assert await bench.read(RATE) == 0
    assert await bench.read(INTERVAL_ACTIVE) == 10
    assert await bench.read(out_addr(0, "enable")) == 0
    assert await bench.read(BOUND_ACTIVE_LO) == 0
    await bench.wait_tick()
    await bench.wait_cycles(100)
    bench.check()
    assert bench.rows[0]["time"] == 0


@cocotb.test()
async def registers(dut):
    bench = TodBench(dut)
    start_watchdog(dut.clk, 20000)
    start_clock(dut.clk)
    for name in INPUTS:
        getattr(dut, name).value = 0
    dut.rst.value = 1
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst.value = 0
    bench.recording = True
    bench.sample()
    cocotb.start_soon(bench.monitor())
    # cycle 0 is the first cycle after reset: a request here is not taken
    dut.s_reg_req.value = 1
    dut.s_reg_write.value = 0
    dut.s_reg_addr.value = INTERVAL_ACTIVE
    await FallingEdge(dut.clk)
    # cycle 1: the first request that is served
    dut.s_reg_req.value = 1
    dut.s_reg_addr.value = INTERVAL_ACTIVE
    await FallingEdge(dut.clk)
    dut.s_reg_req.value = 0
    acks = []
    for _ in range(20):
        if int(dut.s_reg_ack.value):
            acks.append((bench.cycle, int(dut.s_reg_rdata.value), int(dut.s_reg_err.value)))
        await FallingEdge(dut.clk)
    assert acks == [(3, 10, 0)], acks
    # status and values in force after reset
    assert await bench.read(STATUS) == 0
    assert await bench.read(BOUND_ACTIVE_HI) == 0
    for addr in (RATE, STEP_SEC_LO, STEP_SEC_HI, STEP_INTERVALS, STEP_NS, STEP_FRAC,
                 SLEW_COUNT, SLEW_REM_LO, SLEW_REM_HI):
        assert await bench.read(addr) == 0, f"reset value at {addr:#x}"
    for word in (3, 4, 5, 6, 7):
        assert await bench.ls_read(word) == 0, f"word {word}"
    # unmapped offsets
    for addr in (0x00C, 0x024, 0x0FC, OUT_BASE + 0x20 * bench.n_out, OUT_BASE + 0x18, 0x3FC):
        _, err, _ = await bench.access(addr, False)
        assert err, f"{addr:#x} should be unmapped"
    # read back
    for addr, value in ((RATE, 0x89ABCDEF), (STEP_SEC_LO, 0x12345678), (STEP_NS, 999_999),
                        (SLEW_COUNT, 0xFFFFFFFF), (SLEW_REM_HI, 0x8000_0123)):
        await bench.write(addr, value)
        assert await bench.read(addr) == value
    # snapshot: time and coarse count latched in one cycle
    ack = await bench.write(CONTROL, CONTROL_SNAPSHOT)
    taken = ack - 1
    coarse = await bench.read(SNAP_COARSE)
    sec = await bench.read(SNAP_SEC_LO) | (await bench.read(SNAP_SEC_HI) << 32)
    ns = await bench.read(SNAP_NS)
    frac = await bench.read(SNAP_FRAC)
    assert coarse == taken
    assert (sec << 46 | ns << 16 | frac) == bench.rows[taken]["time"]
    # output configuration checks
    for field, value in (("period", 999), ("period", 3000), ("phase_ns", NS_PER_SEC), ("width", 0)):
        _, err, _ = await bench.access(out_addr(0, field), True, value)
        assert not err
    await bench.wait_cycles(3)
    assert len(bench.events["config_error"]) == 4
    assert await bench.read(out_addr(0, "period")) == NS_PER_SEC
    # events register, write one to clear
    assert await bench.read(EVENTS) & 1
    await bench.write(EVENTS, 1)
    assert await bench.read(EVENTS) & 1 == 0
    # load/store window: data exactly two cycles after the read, zero otherwise
    words = {0: 10, 1: 10000 << 16, 2: 100000, 8: 0}
    for word, value in words.items():
        await FallingEdge(dut.clk)
        dut.s_ls_rd.value = 1
        dut.s_ls_addr.value = word
        seen = []
        for cycle in range(4):
            await FallingEdge(dut.clk)
            dut.s_ls_rd.value = 0
            seen.append(int(dut.s_ls_rdata.value))
        assert seen == [0, value, 0, 0], (word, seen)
    await FallingEdge(dut.clk)
    dut.s_ls_rd.value = 1
    dut.s_ls_addr.value = 0x040
    await FallingEdge(dut.clk)
    dut.s_ls_rd.value = 0
    for _ in range(3):
        assert int(dut.s_ls_rdata.value) == 0
        await FallingEdge(dut.clk)
    # history: T(C) read one cycle after the request, for ages 1 to 120
    await bench.wait_cycles(130)
    for age in (1, 2, 60, 119, 120):
        await FallingEdge(dut.clk)
        target = bench.cycle - age
        dut.hist_rd_en.value = 1
        dut.hist_rd_addr.value = target & 0x7F
        await FallingEdge(dut.clk)
        dut.hist_rd_en.value = 0
        assert int(dut.hist_rd_data.value) == bench.rows[target]["time"], f"age {age}"


PERIODS = [1000, 1250, 2000, 2500, 4000, 5000, 10_000, 12_500, 100_000]


@cocotb.test()
async def random_operations(dut):
    bench = await make_bench(dut, 60000)
    bound = random.randrange(BOUND_CAP // 4, BOUND_CAP + 1)
    await bench.set_bound(bound)
    await near_second(bench, intervals=99_996, ns=random.randrange(10000),
                      frac=random.randrange(65536))
    for index in range(bench.n_out):
        await bench.configure_output(index, period=random.choice(PERIODS),
                                     phase_ns=random.randrange(20_000),
                                     phase_frac=random.randrange(65536),
                                     width=random.randrange(1, 6))
        await bench.enable_output(index)
    for _ in range(7):
        choice = random.randrange(6)
        if choice == 0:
            await bench.set_rate(random.randrange(-(2**31), 2**31))
        elif choice == 1:
            await bench.set_loop_rate(random.randrange(-(2**31), 2**31), random.randrange(2))
        elif choice == 2:
            await bench.loop_step(amount(0, random.randrange(10000), random.randrange(65536)))
        elif choice == 3:
            await bench.host_step(random.randrange(3), random.randrange(3), random.randrange(10000),
                                  random.randrange(65536))
        elif choice == 4:
            await bench.host_slew(random.randrange(3000), random.randrange(bound),
                                  random.randrange(2))
        else:
            await bench.loop_slew(random.randrange(3000), random.randrange(bound),
                                  random.randrange(2))
        await bench.wait_tick()
        await bench.wait_cycles(random.randrange(10, 3000))
    await bench.wait_cycles(200)
    bench.check(fields=("time", "tick", "grid", "tag", "interval", "next", "changed", "pulse",
                        "fine", "slewing"))
    # skip counters, per output and in total, then cleared by a write
    total = 0
    for index, output in enumerate(bench.model.outputs):
        counted = [m for m in output.skip_log if m - 2 < len(bench.rows)]
        assert await bench.read(out_addr(index, "skipped")) == len(counted)
        total += len(counted)
    assert await bench.read(SKIP_TOTAL) == total
    await bench.write(SKIP_TOTAL, 0)
    await bench.write(out_addr(0, "skipped"), 0)
    assert await bench.read(SKIP_TOTAL) == 0
    assert await bench.read(out_addr(0, "skipped")) == 0


# STEP SPACING
STEP_READY = 37
STEP_GAP = 1024
INTERVAL_FINE = 10_000 << 16


def remainder_before_tick(cycles):
    """Remainder, in fine units, of a step that leaves the time about `cycles`
    cycles short of the next grid time at rate zero."""
    return INTERVAL_FINE - (cycles * 25 * 2**16) // 12


def spaced_steps(expected, requests):
    """Ticks at which the steps requested in cycles `requests` apply, each
    requested after the one before applied: the first tick at or after both
    a + 37 and the previous step + 1,024 that does not change the interval.
    The list ends at the first step that has not applied by the end of the run."""
    ticks = [n for n, row in enumerate(expected) if row["tick"] and not row["changed"]]
    applied = []
    for request in requests:
        earliest = request + STEP_READY
        if applied:
            assert request > applied[-1], "request made before the previous step applied"
            earliest = max(earliest, applied[-1] + STEP_GAP)
        tick = next((n for n in ticks if n >= earliest), None)
        if tick is None:
            break
        applied.append(tick)
    return applied


def spacing_decides(expected, requests):
    """Count of requests whose step would have applied earlier without the
    1,024-cycle spacing."""
    ticks = [n for n, row in enumerate(expected) if row["tick"] and not row["changed"]]
    applied = spaced_steps(expected, requests)
    return sum(1 for request, previous in zip(requests[1:], applied)
               if any(request + STEP_READY <= n < previous + STEP_GAP for n in ticks))


async def load_step(bench, sec, intervals, ns, frac):
    for addr, value in ((STEP_SEC_LO, sec & 0xFFFFFFFF), (STEP_SEC_HI, (sec >> 32) & 0xFFFF),
                        (STEP_INTERVALS, intervals), (STEP_NS, ns), (STEP_FRAC, frac)):
        await bench.write(addr, value)


async def go_step(bench, sec, intervals, ns, frac):
    # The step registers were loaded beforehand, so the request costs one write.
    ack = await bench.write(CONTROL, CONTROL_STEP)
    bench.model.add(ack, "host_step", sec, intervals, ns, frac)
    return ack


async def loop_step_at(bench, value):
    await bench.loop_step(value)
    return bench.cycle - 1      # loop_step returns one cycle after its strobe


async def wait_step_done(bench, limit=12_000):
    for _ in range(limit):
        await FallingEdge(bench.dut.clk)
        if int(bench.dut.step_done.value):
            return bench.cycle
    raise AssertionError(f"no step_done within {limit} cycles")


async def step_near_tick(bench, cycles, sec=0, intervals=0):
    remainder = remainder_before_tick(cycles)
    return await bench.host_step(sec, intervals, remainder >> 16, remainder & 0xFFFF)


async def step_pair(bench, cycles, second):
    """A host step that leaves the next tick about `cycles` cycles after it,
    then `second` requested in the cycles right after it applied."""
    first = await step_near_tick(bench, cycles, sec=1, intervals=2)
    if second[0] == "host":
        await load_step(bench, *second[1:])
        await wait_step_done(bench)
        return [first, await go_step(bench, *second[1:])]
    await wait_step_done(bench)
    return [first, await loop_step_at(bench, amount(0, *second[1:]))]


def check_spacing(bench, requests):
    expected = bench.check()
    applied = spaced_steps(expected, requests)
    assert bench.events["step_done"] == applied, (
        f"step_done at {bench.events['step_done']}, expected {applied}")
    return expected


async def check_pair_after(bench, requests, ticks):
    """Runs `ticks` more ticks, then checks that both steps of the pair
    applied where the spacing puts them and that the spacing decided the
    second."""
    for _ in range(ticks):
        await bench.wait_tick()
    await bench.wait_cycles(20)
    expected = check_spacing(bench, requests)
    assert spacing_decides(expected, requests) == 1
    assert len(bench.events["step_done"]) == 2


@cocotb.test()
async def step_spacing_host_after_host(dut):
    bench = await make_bench(dut, 40000)
    await bench.wait_tick()
    requests = await step_pair(bench, 60, ("host", 0, 5, 4321, 0x1357))
    # the tick 60 cycles on leaves the second step pending
    await bench.wait_tick()
    assert await bench.read(STATUS) == 0b10
    await check_pair_after(bench, requests, 2)


@cocotb.test()
async def step_spacing_loop_after_host(dut):
    bench = await make_bench(dut, 40000)
    await bench.wait_tick()
    requests = await step_pair(bench, 45, ("loop", 777, 0x2222))
    await check_pair_after(bench, requests, 3)


@cocotb.test()
async def step_spacing_reset_in_wait(dut):
    # The first tick after reset comes 4,800 cycles after it, so a wait that
    # outlived reset could not move the first step. We check that the waiting
    # step is dropped and that the spacing starts afresh from the next step.
    bench = await make_bench(dut, 60000)
    await bench.wait_tick()
    requests = await step_pair(bench, 50, ("host", 0, 1, 100, 0))
    await bench.wait_tick()
    await bench.wait_cycles(random.randrange(10, 900))
    assert await bench.read(STATUS) == 0b10
    expected = check_spacing(bench, requests)
    assert len(bench.events["step_done"]) == 1
    assert spacing_decides(expected, requests) == 1
    await bench.restart()
    assert await bench.read(STATUS) == 0
    requests = await step_pair(bench, 50, ("loop", 9000, 0xFFFF))
    await check_pair_after(bench, requests, 3)


@cocotb.test()
async def step_spacing_random(dut):
    # Random start phase, tick distance after the first step of a pair and
    # delay of the second. The first pair always falls inside the spacing.
    bench = await make_bench(dut, 90000)
    await bench.wait_cycles(random.randrange(4800))
    requests = []
    for index in range(5):
        cycles = 50 if index == 0 else random.randrange(8, 1100)
        if random.randrange(2):
            second = ("host", random.randrange(3), random.randrange(4), random.randrange(10_000),
                      random.randrange(65536))
        else:
            second = ("loop", random.randrange(10_000), random.randrange(65536))
        first = await step_near_tick(bench, cycles, sec=random.randrange(3),
                                     intervals=random.randrange(4))
        if second[0] == "host":
            await load_step(bench, *second[1:])
        await wait_step_done(bench)
        await bench.wait_cycles(0 if index == 0 else random.randrange(1200))
        if second[0] == "host":
            requests += [first, await go_step(bench, *second[1:])]
        else:
            requests += [first, await loop_step_at(bench, amount(0, *second[1:]))]
        await wait_step_done(bench)
        await bench.wait_cycles(random.randrange(1500))
    await bench.wait_cycles(20)
    expected = check_spacing(bench, requests)
    assert spacing_decides(expected, requests) >= 1
    assert len(bench.events["step_done"]) == 10


# LINK MARKS
# Each case runs the bench against the model (bench.check, which also
# forms every mark's realized time from the exact time of its pulse cycle
# and the code read on fib_mark_fine) and then checks the case's own rule
# on the marks seen at the ports.

def mark_offsets(bench, index):
    """(pulse cycle, mark_time - grid time of its tag's tick, tag) for each mark of a port."""
    result = []
    for cycle, _, _, tag, _, _, realized in bench.marks(index):
        # The grid time of the tag's epoch, from the cycles nearest the mark
        # that show the tag (a step can move the grid without a tick).
        owner = [n for n, row in enumerate(bench.rows) if row["tick_tag"] == tag]
        assert owner, f"mark at {cycle}: no cycle with tag {tag}"
        nearest = min(owner, key=lambda n: abs(n - cycle))
        grid = port_to_fine(bench.rows[nearest]["grid"])
        result.append((cycle, realized - grid, tag))
    return result


@cocotb.test()
async def link_marks_period_and_phase(dut):
    """Marks at grid time + phase every tick, at 10 us and after a change to 20 us."""
    bench = await make_bench(dut, 200000)
    await bench.set_link(0, True, 1234)
    await bench.set_link(1, True, 0)
    for _ in range(5):
        await bench.wait_tick()
    await bench.wait_cycles(100)
    bench.check()
    for index, phase in ((0, 1234), (1, 0)):
        offsets = mark_offsets(bench, index)
        assert len(offsets) >= 3, f"port {index}: marks {offsets}"
        for cycle, offset, _ in offsets:
            # the realized time lies within half a code step of the target
            assert abs(offset - (phase << 16)) <= 300, f"port {index} mark {cycle}: offset {offset}"
        cycles = [cycle for cycle, _, _ in offsets]
        assert all(4799 <= b - a <= 4801 for a, b in zip(cycles, cycles[1:])), f"period {cycles}"
        tags = [tag for _, _, tag in offsets]
        assert all(b == (a + 1) & 0xFFFF for a, b in zip(tags, tags[1:])), f"tags {tags}"

    # 20 us from the whole second on, which a step brings near
    await bench.set_interval(20)
    await near_second(bench, intervals=99_996 - int(dut.tick_tag.value))
    await wait_change(bench, 8)
    change = bench.cycle
    for _ in range(4):
        await bench.wait_tick()
    await bench.set_link(0, True, 15000)
    phase_set = bench.cycle
    for _ in range(4):
        await bench.wait_tick()
    await bench.wait_cycles(100)
    bench.check()
    offsets = [item for item in mark_offsets(bench, 1) if item[0] > change + 10]
    cycles = [cycle for cycle, _, _ in offsets]
    assert len(cycles) >= 5 and all(9599 <= b - a <= 9601 for a, b in zip(cycles, cycles[1:])), \
        f"period at 20 us {cycles}"
    # The write follows a tick, so the marks of that tick and the next one
    # keep the old phase, and the next tick samples the new phase for the
    # mark of the tick after it.
    after = [item for item in mark_offsets(bench, 0) if item[0] > phase_set]
    assert len(after) == 4, after
    assert all(abs(offset - (1234 << 16)) <= 300 for _, offset, _ in after[:2]), after
    assert all(abs(offset - (15000 << 16)) <= 300 for _, offset, _ in after[2:]), after


@cocotb.test()
async def link_mark_phase_limit(dut):
    """A phase at or above the interval issues no mark, one just below it does."""
    bench = await make_bench(dut, 80000)
    await bench.set_link(0, True, 10000)
    await bench.set_link(1, True, 9999)
    for _ in range(5):
        await bench.wait_tick()
    await bench.wait_cycles(100)
    bench.check()
    assert bench.marks(0) == [], "a mark with the phase at the interval"
    offsets = mark_offsets(bench, 1)
    assert len(offsets) >= 3 and all(abs(o - (9999 << 16)) <= 300 for _, o, _ in offsets), offsets


async def wait_until(bench, cycle):
    """Returns in the falling edge before cycle, so that set_link drives in cycle."""
    while bench.cycle < cycle - 1:
        await FallingEdge(bench.dut.clk)


@cocotb.test()
async def link_enable_at_tick(dut):
    """Enable and phase are sampled in the cycle of a tick and set the next tick's mark."""
    bench = await make_bench(dut, 80000)
    await bench.wait_tick()
    first = await bench.wait_tick() + 4800
    # port 0 is enabled in the tick cycle itself and port 1 one cycle later,
    # and at a later tick port 1 is disabled in the tick cycle and port 0 a
    # cycle later, so port 0 gives two marks more
    await wait_until(bench, first)
    await bench.set_link(0, True, 500)
    await bench.set_link(1, True, 500)
    last = first + 3 * 4800
    await wait_until(bench, last)
    await bench.set_link(1, False)
    await bench.set_link(0, False)
    for _ in range(3):
        await bench.wait_tick()
    await bench.wait_cycles(100)
    bench.check()
    assert bench.rows[first]["tick"] and bench.rows[last]["tick"], "ticks not where expected"
    marks = [[cycle for cycle, *_ in bench.marks(index)] for index in range(2)]
    assert len(marks[0]) == 4 and len(marks[1]) == 2, f"marks {marks}"
    assert marks[0][0] > first + 4800 and marks[0][-1] > last + 4800, f"marks {marks}"


@cocotb.test()
async def link_mark_jumped_by_step(dut):
    """A remainder step that jumps a mark's time leaves that mark out, without pulse_skipped."""
    bench = await make_bench(dut, 80000)
    await bench.set_link(0, True, 3000)
    await bench.set_link(1, True, 7000)
    await bench.wait_tick()
    await bench.wait_tick()
    # 5 us applied at the next tick: port 0's mark at +3 us is jumped, port 1's is not
    await bench.loop_step(amount(0, 5000, 0))
    for _ in range(4):
        await bench.wait_tick()
    await bench.wait_cycles(100)
    bench.check()
    assert len(bench.events["step_done"]) == 1
    done = bench.events["step_done"][0]
    tags = [[tag for *_, tag in mark_offsets(bench, index)] for index in range(2)]
    step_tag = bench.rows[done]["tick_tag"]
    assert step_tag not in tags[0], f"jumped mark issued, tags {tags[0]}"
    assert step_tag in tags[1], f"mark after the step missing, tags {tags[1]}"
    assert bench.events["pulse_skipped"] == []


@cocotb.test()
async def link_mark_time_and_code(dut):
    """Realized times over many codes, with a rate and a slew moving the subfine phase."""
    bench = await make_bench(dut, 200000)
    random.seed(31)
    await bench.set_rate(0x12345678)
    await bench.set_bound(BOUND_CAP)
    for _ in range(2):
        await bench.wait_tick()
    await bench.host_slew(2000, 12345, True)
    for count in range(14):
        await bench.set_link(count % 2, True, random.randrange(0, 10000))
        await bench.wait_tick()
    await bench.wait_cycles(100)
    bench.check()
    codes = {code for index in range(2) for _, code, *_ in bench.marks(index)}
    assert len(codes) >= 8, f"codes {codes}"


@cocotb.test()
async def generation_counts(dut):
    """tod_generation counts steps and the start and end of every slew."""
    bench = await make_bench(dut, 120000)
    await bench.set_bound(BOUND_CAP)
    await bench.wait_tick()
    await bench.wait_tick()
    await bench.host_slew(100, 55, False)
    await bench.wait_tick()
    await bench.wait_cycles(400)
    await bench.loop_step(amount(0, 300, 7))
    await bench.wait_tick()
    await bench.wait_tick()
    # a slew that replaces a running one counts its start only
    await bench.host_slew(6000, 0, True)
    await bench.wait_tick()
    await bench.loop_slew(10, 5, False)
    await bench.wait_tick()
    await bench.wait_cycles(200)
    await bench.host_step(1, 2, 3, 4)
    for _ in range(3):
        await bench.wait_tick()
    await bench.wait_cycles(100)
    bench.check(fields=("time", "tick", "grid", "generation", "tick_tag", "slewing"))
    changes = [(n, row["generation"]) for n, row in enumerate(bench.rows)
               if n and row["generation"] != bench.rows[n - 1]["generation"]]
    # two steps, three slew starts and two slew ends
    assert bench.rows[-1]["generation"] == 7, f"generation changes {changes}"
    done = bench.events["step_done"]
    assert len(done) == 2
    for cycle in done:
        assert bench.rows[cycle + 7]["generation"] == bench.rows[cycle + 6]["generation"] + 1, \
            f"no change at the step of tick {cycle}: {changes}"


@cocotb.test()
async def tick_tag_across_ticks(dut):
    """tick_tag is the low 16 bits of the epoch number, changing with epoch_tick."""
    bench = await make_bench(dut, 80000)
    await bench.host_step(0, 65530, 0, 0)
    for _ in range(8):
        tick = await bench.wait_tick()
        await bench.wait_cycles(1)
        row = bench.rows
        assert row[tick]["tick_tag"] != row[tick - 1]["tick_tag"], f"tick_tag unchanged at {tick}"
        await bench.wait_cycles(45)
        number = await bench.ls_read(3)
        assert int(dut.tick_tag.value) == number & 0xFFFF, (int(dut.tick_tag.value), number)
    bench.check()
    tags = [row["tick_tag"] for row in bench.rows if row["tick"]]
    assert 0xFFFF in tags and tags[-1] < 10, f"tags {tags}"


@cocotb.test()
async def link_marks_through_steps(dut):
    """Marks follow the grid through whole seconds and intervals, and through a
    remainder that crosses a grid time and raises a tick at once."""
    bench = await make_bench(dut, 120000)
    await bench.set_link(0, True, 0)
    await bench.set_link(1, True, 5000)
    await bench.wait_tick()
    await bench.host_step(1, 3, 2500, 0x1234)
    for _ in range(3):
        await bench.wait_tick()
    await bench.wait_cycles(1100)
    await bench.loop_step(amount(0, 9999, 0xFFFF))
    for _ in range(4):
        await bench.wait_tick()
    await bench.wait_cycles(100)
    bench.check()
    assert len(bench.events["step_done"]) == 2
    for index, phase in ((0, 0), (1, 5000)):
        offsets = mark_offsets(bench, index)
        assert len(offsets) >= 5, offsets
        assert all(abs(offset - (phase << 16)) <= 300 for _, offset, _ in offsets), offsets
    # The remainder of nearly 10 us, applied at the tick of tag t, jumps port
    # 1's mark at +5 us of that tick and port 0's mark at the grid time of
    # the tick it raises, t + 1. No other mark after the first step is lost.
    applied = bench.rows[bench.events["step_done"][1]]["tick_tag"]
    tags = [[tag for *_, tag in mark_offsets(bench, index)] for index in range(2)]
    shifted = bench.rows[bench.events["step_done"][0] + 8]["tick_tag"]
    for index, jumped in ((0, applied + 1), (1, applied)):
        after = [tag for tag in tags[index] if tag > shifted]
        expected = [tag for tag in range(after[0], tags[index][-1] + 1) if tag != jumped]
        assert after == expected, f"port {index}: tags {tags[index]}, jumped {jumped}"


@cocotb.test()
async def link_marks_reset_in_operation(dut):
    """Reset while marks are staged and waiting, then marks again from the new start."""
    bench = await make_bench(dut, 80000)
    await bench.set_link(0, True, 2000)
    await bench.set_link(1, True, 0)
    for _ in range(3):
        await bench.wait_tick()
    await bench.wait_cycles(1100)
    bench.check()
    assert len(bench.marks(0)) >= 2
    await bench.restart()
    assert int(dut.mark_valid.value) == 0 and int(dut.fib_mark_pulse.value) == 0
    await bench.set_link(1, True, 3000)
    for _ in range(4):
        await bench.wait_tick()
    await bench.wait_cycles(100)
    bench.check()
    assert bench.marks(0) == []
    offsets = mark_offsets(bench, 1)
    assert len(offsets) >= 2 and all(abs(o - (3000 << 16)) <= 300 for _, o, _ in offsets), offsets


@cocotb.test()
async def link_marks_random(dut):
    """Random phases and enables, with steps, slews and a rate, against the model."""
    bench = await make_bench(dut, 400000)
    random.seed(37)
    await bench.set_bound(BOUND_CAP)
    await bench.set_rate(random.randrange(-2**31, 2**31))
    for _ in range(36):
        action = random.randrange(6)
        if action <= 2:
            index = random.randrange(bench.n_fib)
            phase = random.choice([0, 1, 9999, 10000, random.randrange(10000), random.randrange(12000)])
            await bench.set_link(index, random.random() < 0.85, phase)
        elif action == 3:
            await bench.loop_step(amount(0, random.randrange(10000), random.randrange(65536)))
        elif action == 4:
            await bench.host_slew(random.randrange(3000), random.randrange(BOUND_CAP), random.random() < 0.5)
        await bench.wait_cycles(random.randrange(1, 2400))
        if random.random() < 0.5:
            await bench.wait_tick()
            await bench.wait_cycles(random.randrange(0, 8))
    for _ in range(2):
        await bench.wait_tick()
    await bench.wait_cycles(100)
    bench.check()
    assert sum(len(bench.marks(index)) for index in range(bench.n_fib)) >= 20
    assert len(bench.events["step_done"]) >= 2


# SECONDS WRAP
SEC_WRAP = 2**48
STEP_SEC_MAX = 2**47 - 1           # largest seconds field a step takes
LS_EPOCH_NUMBER = 3
LS_GRID_SEC = 4


async def step_short_of(bench, sec, intervals, interval_us, cycles):
    """A host step whose remainder leaves the time about `cycles` cycles short of
    the next grid time of the interval in force, at rate zero."""
    remainder = ((interval_us * 1000) << 16) - (cycles * 25 * 2**16) // 12
    return await bench.host_step(sec, intervals, remainder >> 16, remainder & 0xFFFF)


async def read_epoch_numbers(bench, count):
    """The next `count` ticks, each with the epoch number and grid seconds of the
    load/store window read once the number is valid."""
    reads = []
    for _ in range(count):
        tick = await bench.wait_tick()
        await bench.wait_cycles(45)
        number = await bench.ls_read(LS_EPOCH_NUMBER)
        seconds = await bench.ls_read(LS_GRID_SEC)
        reads.append((tick, number, seconds))
    return reads


def check_wrap(bench, interval_us, reads):
    """The ticks read run from the last grid time before the wrap, one interval
    apart, and the epoch number counts the seconds modulo the wrap."""
    model_ticks = [n for n, row in enumerate(bench.model.run(len(bench.rows), bench.loop_rate_at))
                   if row["tick"]]
    design_ticks = [n for n, row in enumerate(bench.rows) if row["tick"]]
    assert design_ticks == model_ticks, f"ticks at {design_ticks[-8:]}, expected {model_ticks[-8:]}"
    expected = bench.check()
    grid = {n: row["grid"] for n, row in enumerate(expected) if row["tick"]}
    interval_ns = interval_us * 1000
    period = interval_ns * 12 // 25
    eps = 10**6 // interval_us
    ticks = [tick for tick, _, _ in reads]
    want = [SEC_WRAP * NS_PER_SEC + k * interval_ns for k in range(-1, len(reads) - 1)]
    assert [grid.get(tick) for tick in ticks] == want, (
        f"grid times {[grid.get(tick) for tick in ticks]} at ticks {ticks}, expected {want}")
    assert [b - a for a, b in zip(ticks, ticks[1:])] == [period] * (len(ticks) - 1), (
        f"ticks at {ticks}, expected {period} cycles apart")
    for tick, number, seconds in reads:
        sec, ns = divmod(grid[tick], NS_PER_SEC)
        own = ((sec % SEC_WRAP) * eps + ns // interval_ns) % 2**64
        assert (number, seconds) == (own, sec % SEC_WRAP), (
            f"tick {tick}: epoch number {number}, seconds {seconds}, "
            f"expected {own}, {sec % SEC_WRAP}")


@cocotb.test()
async def epoch_tick_across_wrap(dut):
    """Ticks at 10 us from the last grid time before the seconds wrap to second 0."""
    bench = await make_bench(dut, 26000)
    await step_short_of(bench, STEP_SEC_MAX, 99_999, 10, 1040)
    await wait_step_done(bench)
    await step_short_of(bench, STEP_SEC_MAX, 99_997, 10, 300)
    await wait_step_done(bench)
    reads = await read_epoch_numbers(bench, 4)
    check_wrap(bench, 10, reads)


@cocotb.test()
async def epoch_tick_across_wrap_16us(dut):
    """The same at 16 us, which the interval change puts in force a second after
    the first step."""
    bench = await make_bench(dut, 40000)
    await bench.set_interval(16)
    await step_short_of(bench, STEP_SEC_MAX, 99_997, 10, 1040)
    await wait_change(bench, 4)
    await step_short_of(bench, STEP_SEC_MAX, 62_497, 16, 300)
    await wait_step_done(bench)
    reads = await read_epoch_numbers(bench, 3)
    check_wrap(bench, 16, reads)

