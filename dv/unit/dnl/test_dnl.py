import random
from collections import deque

import numpy as np

import cocotb
from cocotb.triggers import FallingEdge

from dnl_model import (CODES, FINE_PS, LATENCY, PERIOD_FINE, PERIOD_PS, Interpolator,
                       build_table, linear_table, split_time, subtract_fine, time_units)
from testbench import start_clock, start_watchdog

# REGISTER OFFSETS
CAL_CONFIG = 0x000
CAL_START = 0x004
CAL_ABORT = 0x008
ERROR = 0x00C
CALIBRATING = 0x010
BUILDING = 0x014
CALIBRATED = 0x018
UNCAL = 0x01C
BANK = 0x020
TABLE_CHANNEL = 0x024
TABLE_CODE = 0x028
TABLE_DATA = 0x02C
TABLE_SWAP = 0x030
HIT_COUNT = 0x040
DROP_COUNT = 0x0C0
DONE_COUNT = 0x0C4
FAIL_COUNT = 0x0C8

E_HIT_DROP = 1 << 0
E_CHECK = 1 << 1
E_START = 1 << 2
E_LOAD = 1 << 3
E_SWAP = 1 << 4
E_CONFIG = 1 << 5
E_BUSY = 1 << 6

ACK_LIMIT = 16


class DnlBench:
    """Drives every input on the falling edge and samples every output there."""

    def __init__(self, dut):
        self.dut = dut
        self.n_ch = len(dut.cal_active)
        self.cycle = 0
        self.in_reset = True
        self.stamps = deque()
        self.hits = deque()
        self.sent = {}
        self.outputs = []
        self.events = []
        self.ack = None
        # Table in force per channel: list of (first cycle, table or None).
        self.tables = {ch: [(0, None)] for ch in range(self.n_ch)}
        self.banks = {ch: [None, None] for ch in range(self.n_ch)}
        self.bank = {ch: 0 for ch in range(self.n_ch)}
        self.pending_build = {}
        self.last_cal_sel = 0

    async def start(self):
        start_clock(self.dut.clk)
        self.idle_inputs()
        await self.reset()

    def idle_inputs(self):
        dut = self.dut
        dut.s_stamp_valid.value = 0
        dut.s_stamp_channel.value = 0
        dut.s_stamp_code.value = 0
        dut.s_stamp_cal.value = 0
        dut.s_stamp_coarse.value = 0
        dut.s_stamp_time.value = 0
        dut.s_hit_valid.value = 0
        dut.s_hit_channel.value = 0
        dut.s_hit_code.value = 0
        dut.s_reg_req.value = 0
        dut.s_reg_write.value = 0
        dut.s_reg_addr.value = 0
        dut.s_reg_wdata.value = 0

    async def reset(self, cycles=4):
        self.dut.rst.value = 1
        self.in_reset = True
        for _ in range(cycles):
            await self.step()
        self.dut.rst.value = 0
        self.in_reset = False
        self.stamps.clear()
        self.hits.clear()
        self.ack = None
        # After reset every channel is back on the linear table.
        for ch in range(self.n_ch):
            self.tables[ch] = [(self.cycle + 1, None)]
            self.bank[ch] = 0
        self.reset_cycle = self.cycle

    # CYCLE
    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.sample()
        self.drive()

    def sample(self):
        dut = self.dut
        if int(dut.m_fine_valid.value):
            self.outputs.append({
                "cycle": self.cycle,
                "channel": int(dut.m_fine_channel.value),
                "code": int(dut.m_fine_code.value),
                "cal": int(dut.m_fine_cal.value),
                "coarse": int(dut.m_fine_coarse.value),
                "time": int(dut.m_fine_time.value),
                "fine": int(dut.m_fine_fine.value),
                "uncal": int(dut.m_fine_uncal.value),
            })
        if int(dut.cal_done.value):
            self.events.append(("done", self.cycle))
        if int(dut.cal_error.value):
            self.events.append(("error", self.cycle))
        if int(dut.cal_done.value) and int(dut.cal_error.value):
            raise AssertionError("cal_done and cal_error in one cycle")
        sel = int(dut.fe_cal_sel.value)
        active = int(dut.cal_active.value)
        assert sel & ~active == 0, "fe_cal_sel without cal_active"
        self.last_cal_sel = sel
        if self.ack is not None and not self.in_reset:
            if int(dut.s_reg_ack.value):
                assert self.ack["result"] is None, "second acknowledge"
                self.ack["result"] = (int(dut.s_reg_rdata.value), int(dut.s_reg_err.value),
                                      self.cycle)
            elif self.ack["result"] is None:
                assert self.cycle - self.ack["cycle"] <= ACK_LIMIT, "acknowledge too late"

    def drive(self):
        dut = self.dut
        if self.stamps:
            stamp = self.stamps.popleft()
        else:
            stamp = None
        dut.s_stamp_valid.value = int(stamp is not None)
        if stamp is not None:
            dut.s_stamp_channel.value = stamp["channel"]
            dut.s_stamp_code.value = stamp["code"]
            dut.s_stamp_cal.value = stamp["cal"]
            dut.s_stamp_coarse.value = stamp["coarse"]
            dut.s_stamp_time.value = stamp["time"]
            stamp["cycle"] = self.cycle
            self.sent.setdefault("stamps", []).append(stamp)
        hit = self.hits.popleft() if self.hits else None
        dut.s_hit_valid.value = int(hit is not None)
        if hit is not None:
            dut.s_hit_channel.value = hit[0]
            dut.s_hit_code.value = hit[1]
        dut.s_reg_req.value = 0

    # HOST REGISTERS
    async def access(self, addr, write, data=0):
        dut = self.dut
        await self.step()
        dut.s_reg_req.value = 1
        dut.s_reg_write.value = int(write)
        dut.s_reg_addr.value = addr
        dut.s_reg_wdata.value = data
        self.ack = {"cycle": self.cycle, "result": None}
        while self.ack["result"] is None:
            await self.step()
        rdata, err, ack_cycle = self.ack["result"]
        self.ack = None
        return rdata, err, ack_cycle

    async def write(self, addr, data, expect_err=0):
        _, err, ack_cycle = await self.access(addr, True, data)
        assert err == expect_err, f"write {addr:#x}: err {err}"
        return ack_cycle

    async def read(self, addr, expect_err=0):
        rdata, err, _ = await self.access(addr, False)
        assert err == expect_err, f"read {addr:#x}: err {err}"
        return rdata

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    # CALIBRATION
    async def configure(self, k, m):
        await self.write(CAL_CONFIG, k | (m << 16))

    async def start_cal(self, mask):
        await self.write(CAL_START, mask)

    def table_at(self, ch, cycle):
        table = None
        for first, entry in self.tables[ch]:
            if first <= cycle:
                table = entry
        return table

    def note_build(self, ch, table):
        # The next cal_done belongs to this channel when it is the only build.
        self.pending_build[ch] = table

    def apply_done(self, ch, cycle):
        table = self.pending_build.pop(ch)
        self.bank[ch] ^= 1
        self.banks[ch][self.bank[ch]] = table
        self.tables[ch].append((cycle, table))

    # RECORDS
    def queue_stamp(self, channel, code, time, coarse=None, cal=0):
        self.stamps.append({"channel": channel, "code": code, "cal": cal,
                            "coarse": random.getrandbits(32) if coarse is None else coarse,
                            "time": time})

    def check_records(self):
        stamps = self.sent.pop("stamps", [])
        by_cycle = {o["cycle"]: o for o in self.outputs}
        self.outputs = []
        checked = 0
        for stamp in stamps:
            if stamp["cycle"] <= getattr(self, "reset_cycle", 0) + 1:
                continue
            out = by_cycle.pop(stamp["cycle"] + LATENCY, None)
            assert out is not None, (f"record of cycle {stamp['cycle']} missing "
                                     f"{stamp} {sorted(by_cycle)[:5]}")
            table = self.table_at(stamp["channel"], stamp["cycle"] + 1)
            if table is None:
                fine = linear_table()[stamp["code"]]
            else:
                fine = table[stamp["code"]]
            assert out["channel"] == stamp["channel"]
            assert out["code"] == stamp["code"]
            assert out["cal"] == stamp["cal"]
            assert out["coarse"] == stamp["coarse"]
            assert out["uncal"] == int(table is None), f"uncal at cycle {stamp['cycle']}"
            assert out["fine"] == fine, (
                f"ch {stamp['channel']} code {stamp['code']}: fine {out['fine']}, expected {fine}")
            assert out["time"] == subtract_fine(stamp["time"], fine), "fine time"
            checked += 1
        assert not by_cycle, f"{len(by_cycle)} records without a stamp"
        return checked


def random_time():
    return split_time(random.getrandbits(48), random.randrange(1_000_000_000),
                      random.getrandbits(16))


async def run_hits(bench, channel, codes, spacing=2):
    """Sends hits of one channel, one every `spacing` cycles."""
    for code in codes:
        bench.hits.append((channel, int(code)))
        for _ in range(spacing - 1):
            bench.hits.append(None) if False else None
        await bench.step()
        for _ in range(spacing - 1):
            await bench.step()


async def wait_event(bench, kind, limit):
    start = len(bench.events)
    for _ in range(limit):
        await bench.step()
        for name, cycle in bench.events[start:]:
            if name == kind:
                return cycle
        if any(name != kind for name, _ in bench.events[start:]):
            raise AssertionError(f"unexpected event {bench.events[start:]}")
    raise AssertionError(f"no {kind} within {limit} cycles")


async def read_table(bench, ch):
    await bench.write(TABLE_CHANNEL, ch)
    await bench.write(TABLE_CODE, 0)
    values = []
    for _ in range(CODES):
        data = await bench.read(TABLE_DATA)
        assert data >> 31 == 1, "table read not done"
        values.append(data & 0x3FFFF)
    return values


async def calibrate(bench, ch, interp, k, m=1, rng=None, spacing=2):
    """Full calibration of one channel from uniform B phases."""
    rng = rng or np.random.default_rng(ch)
    await bench.configure(k, m)
    await bench.start_cal(1 << ch)
    for _ in range(2000):
        await bench.step()
        if bench.last_cal_sel >> ch & 1:
            break
    assert bench.last_cal_sel >> ch & 1, "fe_cal_sel never rose"
    total = (1 << k) * m
    delays = rng.uniform(0.0, PERIOD_PS, total)
    codes = interp.codes(delays)
    taken = codes[m - 1::m]
    bins = np.bincount(taken, minlength=CODES).tolist()
    table = build_table(bins, k)
    bench.note_build(ch, table)
    await run_hits(bench, ch, codes, spacing)
    cycle = await wait_event(bench, "done", 4000)
    bench.apply_done(ch, cycle)
    return table, bins


# TESTS

@cocotb.test()
async def linear_table_and_borrow(dut):
    """Uncalibrated channels use the computed linear table and set UNCAL."""
    start_watchdog(dut.clk, 20000)
    bench = DnlBench(dut)
    await bench.start()
    uncal = await bench.read(UNCAL)
    assert uncal == (1 << bench.n_ch) - 1
    for code in range(CODES):
        bench.queue_stamp(random.randrange(bench.n_ch), code, random_time())
    # Borrow through nanoseconds and seconds
    for code in (1, 100, 255):
        bench.queue_stamp(0, code, split_time(1234, 0, 0))
        bench.queue_stamp(1, code, split_time(1 << 40, 1, 5))
        bench.queue_stamp(2, code, split_time(7, 0, 0xFFFF))
        bench.queue_stamp(3, code, split_time((1 << 32), 0, 3))
        bench.queue_stamp(3, code, split_time(0xFFFF_0000_0000, 0, 3))
    bench.queue_stamp(4, 0, split_time(55, 0, 0))
    for _ in range(300):
        bench.queue_stamp(random.randrange(bench.n_ch), random.randrange(CODES), random_time(),
                          cal=random.getrandbits(1))
        if random.random() < 0.3:
            bench.stamps.append(None)
    await drain_stamps(bench)
    assert bench.check_records() > 500


async def drain_stamps(bench):
    while bench.stamps:
        await bench.step()
    await bench.idle(LATENCY + 2)


@cocotb.test()
async def calibration_accuracy(dut):
    """2^16 hits, then the event-time error against true time."""
    start_watchdog(dut.clk, 400000)
    bench = DnlBench(dut)
    await bench.start()
    interp = Interpolator(seed=11)
    ch = bench.n_ch - 1
    table, bins = await calibrate(bench, ch, interp, 16)
    assert table is not None
    assert await bench.read(HIT_COUNT + 4 * ch) == 1 << 16
    assert await bench.read(CALIBRATED) == 1 << ch
    assert await bench.read(UNCAL) == ((1 << bench.n_ch) - 1) & ~(1 << ch)
    assert await bench.read(ERROR) == 0
    assert await bench.read(DONE_COUNT) == 1
    assert await read_table(bench, ch) == table

    # Records with uniform true delays
    rng = np.random.default_rng(5)
    delays = rng.uniform(0.0, PERIOD_PS, 4000)
    truth = {}
    for delay in delays:
        stamp_time = random_time()
        code = interp.code(delay)
        bench.queue_stamp(ch, code, stamp_time)
        truth[len(bench.stamps)] = None
    stamps = list(bench.stamps)
    await drain_stamps(bench)
    outputs = list(bench.outputs)
    assert bench.check_records() == len(delays)
    errors = []
    for stamp, out, delay in zip(stamps, outputs, delays):
        # T(C) - T_event is the fine value in use, and the true delay is
        # subtracted in picoseconds to keep the arithmetic exact.
        applied = time_units(stamp["time"]) - time_units(out["time"])
        errors.append(applied * FINE_PS - delay)
    errors = np.array(errors)
    rms = float(np.sqrt(np.mean(errors ** 2)))
    worst = float(np.max(np.abs(errors)))
    widest = float(interp.widths.max())
    dut._log.info(f"calibrated error: rms {rms:.3f} ps, max {worst:.3f} ps, "
                  f"widest bin {widest:.3f} ps, max/widest {worst / widest:.3f}")
    assert rms <= 5.0, f"rms error {rms:.3f} ps"
    assert worst <= 1.5 * widest, f"max error {worst:.3f} ps"
    monotonic = all(a <= b for a, b in zip(table, table[1:]))
    assert monotonic and table[-1] <= PERIOD_FINE
