import random
from collections import deque

import numpy as np

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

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

# ACCURACY TARGET
TARGET_RMS_PS = 5.0
TARGET_MAX_BINS = 1.5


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
        cocotb.start_soon(self.watch(self.dut.cal_done, "done"))
        cocotb.start_soon(self.watch(self.dut.cal_error, "error"))
        self.idle_inputs()
        await self.reset()

    async def watch(self, signal, name):
        # The pulse is seen at the next falling edge, in cycle self.cycle + 1.
        while True:
            await RisingEdge(signal)
            if not self.in_reset:
                self.events.append((name, self.cycle + 1))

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


async def run_hits(bench, hits, spacing=2):
    """Sends (channel, code) hits one every `spacing` cycles.

    Only the hit inputs are touched here, so no record or register access
    may be open while it runs.
    """
    dut = bench.dut
    valid = dut.s_hit_valid
    channel_in = dut.s_hit_channel
    code_in = dut.s_hit_code
    edge = FallingEdge(dut.clk)
    for channel, code in hits:
        await edge
        valid.value = 1
        channel_in.value = int(channel)
        code_in.value = int(code)
        for _ in range(spacing - 1):
            await edge
            valid.value = 0
        bench.cycle += spacing
    await edge
    valid.value = 0
    bench.cycle += 1


async def wait_event(bench, kind, limit, start=None):
    start = len(bench.events) if start is None else start
    for _ in range(limit):
        for name, cycle in bench.events[start:]:
            if name == kind:
                return cycle
        await bench.step()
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


async def wait_counting(bench, ch):
    for _ in range(2000):
        await bench.step()
        if bench.last_cal_sel >> ch & 1:
            return
    raise AssertionError("fe_cal_sel never rose")


async def calibrate(bench, ch, interp, k, m=1, rng=None, during_build=None):
    """Full calibration of one channel from uniform B phases."""
    rng = rng or np.random.default_rng(ch)
    await bench.configure(k, m)
    await bench.start_cal(1 << ch)
    await wait_counting(bench, ch)
    total = (1 << k) * m
    delays = rng.uniform(0.0, PERIOD_PS, total)
    codes = interp.codes(delays)
    taken = codes[m - 1::m]
    bins = np.bincount(taken, minlength=CODES).tolist()
    table = build_table(bins, k)
    bench.note_build(ch, table)
    first_event = len(bench.events)
    await run_hits(bench, [(ch, code) for code in codes])
    if during_build is not None:
        await during_build()
    cycle = await wait_event(bench, "done", 4000, first_event)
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


async def reset_with_first_cycle_access(bench):
    """Reset, then a register request and a record in the first cycle after it."""
    dut = bench.dut
    await bench.reset()
    dut.s_reg_req.value = 1
    dut.s_reg_write.value = 1
    dut.s_reg_addr.value = CAL_START
    dut.s_reg_wdata.value = 1
    dut.s_stamp_valid.value = 1
    dut.s_stamp_channel.value = 0
    dut.s_stamp_code.value = 9
    dut.s_stamp_time.value = random_time()
    bench.ack = {"cycle": bench.cycle, "result": None}
    while bench.ack["result"] is None:
        await bench.step()
    _, err, _ = bench.ack["result"]
    bench.ack = None
    assert err == 1, "request in the first cycle after reset was taken"
    await bench.idle(LATENCY + 2)
    assert not bench.outputs, "record in the first cycle after reset was taken"
    assert await bench.read(CALIBRATING) == 0


@cocotb.test()
async def reset_mid_calibration_then_accuracy(dut):
    """Reset in mid-calibration, then 2^16 hits and the error against true time."""
    start_watchdog(dut.clk, 400000)
    bench = DnlBench(dut)
    await bench.start()
    interp = Interpolator(seed=11)
    ch = bench.n_ch - 1

    # Reset with hits and records in flight
    await bench.configure(16, 1)
    await bench.start_cal(1 << ch)
    await wait_counting(bench, ch)
    codes = interp.codes(np.random.default_rng(3).uniform(0.0, PERIOD_PS, 20000))
    await run_hits(bench, [(ch, code) for code in codes[:19990]])
    for code in codes[19990:]:
        bench.hits.append((ch, int(code)))
        bench.queue_stamp(ch, int(code), random_time())
    await bench.step()
    await bench.step()
    bench.sent.pop("stamps", None)
    bench.outputs = []
    await reset_with_first_cycle_access(bench)
    assert await bench.read(UNCAL) == (1 << bench.n_ch) - 1
    assert await bench.read(HIT_COUNT + 4 * ch) == 0
    assert int(dut.fe_cal_sel.value) == 0 and int(dut.cal_active.value) == 0
    assert not bench.events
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


@cocotb.test()
async def abort_then_full_run(dut):
    """An aborted run leaves the old table, and the next run starts from clear bins."""
    start_watchdog(dut.clk, 400000)
    bench = DnlBench(dut)
    await bench.start()
    interp = Interpolator(seed=21)
    ch = 1
    await bench.configure(16, 1)
    await bench.start_cal(1 << ch)
    await wait_counting(bench, ch)
    codes = interp.codes(np.random.default_rng(8).uniform(0.0, PERIOD_PS, 30000))
    await run_hits(bench, [(ch, code) for code in codes])
    assert await bench.read(HIT_COUNT + 4 * ch) == 30000

    # A second start of a calibrating channel is refused
    await bench.start_cal((1 << ch) | 1)
    assert await bench.read(ERROR) == E_START
    await bench.write(ERROR, E_START)
    assert await bench.read(ERROR) == 0
    assert await bench.read(CALIBRATING) == 1 << ch

    await bench.write(CAL_ABORT, 1 << ch)
    assert await bench.read(CALIBRATING) == 0
    assert int(dut.fe_cal_sel.value) == 0 and int(dut.cal_active.value) == 0
    assert await bench.read(UNCAL) >> ch & 1
    for code in range(0, CODES, 5):
        bench.queue_stamp(ch, code, random_time())
    await drain_stamps(bench)
    bench.check_records()

    # Full run with load and swap attempted while the table is built
    async def refused_during_build():
        await bench.write(TABLE_CHANNEL, ch)
        assert await bench.read(BUILDING) == 1 << ch
        await bench.write(TABLE_DATA, 1234)
        await bench.write(TABLE_SWAP, 0)
        await bench.start_cal(1 << ch)
        assert await bench.read(ERROR) == E_LOAD | E_SWAP | E_START
        assert await bench.read(BANK) == 0

    table, _ = await calibrate(bench, ch, interp, 16, rng=np.random.default_rng(9),
                               during_build=refused_during_build)
    assert table is not None
    assert await read_table(bench, ch) == table
    assert await bench.read(BANK) == 1 << ch
    assert await bench.read(CALIBRATED) == 1 << ch
    for _ in range(600):
        bench.queue_stamp(ch, random.randrange(CODES), random_time())
    await drain_stamps(bench)
    assert bench.check_records() == 600


@cocotb.test()
async def host_load_and_swap(dut):
    """Load into the inactive bank, swap it in, and swap under a record stream."""
    start_watchdog(dut.clk, 60000)
    bench = DnlBench(dut)
    await bench.start()
    ch = 2
    first = sorted(random.randrange(PERIOD_FINE + 1) for _ in range(CODES))
    second = sorted(random.randrange(PERIOD_FINE + 1) for _ in range(CODES))

    await bench.write(TABLE_CHANNEL, 31, expect_err=1)
    await bench.write(TABLE_CHANNEL, bench.n_ch, expect_err=1)
    await bench.write(TABLE_CHANNEL, ch)
    assert await bench.read(TABLE_CHANNEL) == ch
    await bench.write(TABLE_CODE, 0)
    for value in first:
        await bench.write(TABLE_DATA, value)
    assert await bench.read(TABLE_CODE) == 0
    # The channel still reads the linear table until the swap
    assert await read_table(bench, ch) == linear_table()
    ack = await bench.write(TABLE_SWAP, 0)
    bench.tables[ch].append((ack, first))
    assert await bench.read(BANK) == 1 << ch
    assert not await bench.read(UNCAL) >> ch & 1
    assert await read_table(bench, ch) == first

    # Second table under a record stream on every cycle
    await bench.write(TABLE_CODE, 0)
    for value in second:
        await bench.write(TABLE_DATA, value)
    for _ in range(400):
        bench.queue_stamp(ch, random.randrange(CODES), random_time())
    for _ in range(40):
        await bench.step()
    ack = await bench.write(TABLE_SWAP, 0)
    bench.tables[ch].append((ack, second))
    await drain_stamps(bench)
    assert bench.check_records() == 400
    assert await bench.read(BANK) == 0
    assert await read_table(bench, ch) == second

    # Swap back and forth between records
    for _ in range(6):
        for _ in range(50):
            bench.queue_stamp(ch, random.randrange(CODES), random_time())
        for _ in range(random.randrange(3, 20)):
            await bench.step()
        ack = await bench.write(TABLE_SWAP, 0)
        previous = bench.table_at(ch, ack - 1)
        bench.tables[ch].append((ack, first if previous is second else second))
    await drain_stamps(bench)
    assert bench.check_records() == 300


@cocotb.test()
async def registers_and_errors(dut):
    """Configuration checks, unmapped offsets, prescaler, drops and counters."""
    start_watchdog(dut.clk, 40000)
    bench = DnlBench(dut)
    await bench.start()
    assert await bench.read(CAL_CONFIG) == 16 | (1 << 16)
    all_channels = (1 << bench.n_ch) - 1
    for offset, value in ((ERROR, 0), (CALIBRATING, 0), (BUILDING, 0), (CALIBRATED, 0),
                          (UNCAL, all_channels), (BANK, 0), (TABLE_CHANNEL, 0), (TABLE_CODE, 0)):
        assert await bench.read(offset) == value, f"reset value at {offset:#x}"
    await bench.read(0x3FC, expect_err=1)
    await bench.read(0x002, expect_err=1)
    await bench.read(HIT_COUNT + 4 * bench.n_ch, expect_err=1)
    await bench.write(0x100, 5, expect_err=1)
    for k, m in ((15, 1), (21, 1), (16, 0), (16, 257)):
        await bench.configure(k, m)
        assert await bench.read(ERROR) == E_CONFIG
        await bench.write(ERROR, 0xFF)
    assert await bench.read(CAL_CONFIG) == 16 | (1 << 16)
    await bench.configure(20, 256)
    assert await bench.read(CAL_CONFIG) == 20 | (256 << 16)
    assert await bench.read(ERROR) == 0

    # Prescaler: every M-th hit counts
    await bench.configure(16, 3)
    await bench.start_cal(1 << 3)
    await wait_counting(bench, 3)
    await run_hits(bench, [(3, 7)] * 31 + [(4, 7)] * 5)
    assert await bench.read(HIT_COUNT + 4 * 3) == 10
    assert await bench.read(HIT_COUNT + 4 * 4) == 0

    # A burst on every cycle overflows the queue
    await bench.configure(16, 1)
    await bench.start_cal(1 << 0)
    await wait_counting(bench, 0)
    await run_hits(bench, [(0, 5)] * 60, spacing=1)
    await bench.idle(60)
    counted = await bench.read(HIT_COUNT)
    drops = await bench.read(DROP_COUNT)
    assert drops > 0 and counted + drops == 60, (counted, drops)
    assert await bench.read(ERROR) == E_HIT_DROP
    await bench.write(DROP_COUNT, 0)
    assert await bench.read(DROP_COUNT) == 0
    assert await bench.read(CALIBRATING) == (1 << 3) | 1
    await bench.write(CAL_ABORT, (1 << 3) | 1)
    assert await bench.read(CALIBRATING) == 0
    assert await bench.read(DONE_COUNT) == 0


@cocotb.test()
async def check_failure_and_build_order(dut):
    """Corrupt bin totals fail the check and keep the old table.

    The hit counters are forced close to 2^K through the simulator so that
    two channels finish with far fewer than 2^K hits in their bins. This is
    the only way to reach the check failure, which cannot happen with a
    healthy histogram.
    """
    start_watchdog(dut.clk, 60000)
    bench = DnlBench(dut)
    await bench.start()
    ch_a, ch_b = 0, 3
    old = sorted(random.randrange(PERIOD_FINE + 1) for _ in range(CODES))
    await bench.write(TABLE_CHANNEL, ch_a)
    await bench.write(TABLE_CODE, 0)
    for value in old:
        await bench.write(TABLE_DATA, value)
    ack = await bench.write(TABLE_SWAP, 0)
    bench.tables[ch_a].append((ack, old))

    await bench.configure(16, 1)
    await bench.start_cal((1 << ch_a) | (1 << ch_b))
    await wait_counting(bench, ch_b)
    await wait_counting(bench, ch_a)
    await run_hits(bench, [(ch_a, 10), (ch_b, 20)] * 4)
    await bench.idle(4)
    for ch in (ch_a, ch_b):
        counter = getattr(dut.u_ctrl.g_channel[ch], "count_reg")
        counter.value = (1 << 16) - 2
    await bench.step()
    await run_hits(bench, [(ch_a, 11), (ch_b, 21), (ch_a, 12), (ch_b, 22)])
    building_seen = set()
    first_event = len(bench.events)
    for _ in range(3000):
        await bench.step()
        building = int(dut.u_ctrl.building.value)
        assert building & (building - 1) == 0, "two builds at once"
        if building:
            building_seen.add(building)
        if len([e for e in bench.events[first_event:] if e[0] == "error"]) == 2:
            break
    errors = [e for e in bench.events[first_event:] if e[0] == "error"]
    assert len(errors) == 2 and errors[0][1] != errors[1][1], bench.events
    assert building_seen == {1 << ch_a, 1 << ch_b}
    assert await bench.read(ERROR) == E_CHECK
    assert await bench.read(FAIL_COUNT) == 2
    assert await bench.read(CALIBRATED) == 0
    assert await bench.read(BANK) == 1 << ch_a
    assert (await bench.read(UNCAL)) >> ch_b & 1
    assert await read_table(bench, ch_a) == old
    for _ in range(200):
        bench.queue_stamp(random.choice((ch_a, ch_b)), random.randrange(CODES), random_time())
    await drain_stamps(bench)
    assert bench.check_records() == 200


@cocotb.test()
async def hit_budget(dut):
    """The worst hit load of the largest build: 22 hits in 48 cycles.

    The hits come in bursts on consecutive cycles, spread over every counting
    channel, while the last channel's clear sweep competes for the histogram.
    No hit may be dropped.
    """
    start_watchdog(dut.clk, 40000)
    bench = DnlBench(dut)
    await bench.start()
    rng = random.Random(11)
    burst, window, rounds = 22, 48, 12
    counting = list(range(bench.n_ch - 1))
    await bench.configure(16, 1)
    await bench.start_cal(sum(1 << ch for ch in counting))
    for ch in counting:
        await wait_counting(bench, ch)
    await bench.start_cal(1 << (bench.n_ch - 1))
    assert await bench.read(CALIBRATING) == (1 << bench.n_ch) - 1
    sent = [0] * bench.n_ch
    pattern = []
    for _ in range(rounds):
        for index in range(window):
            if index < burst:
                ch = counting[index % len(counting)]
                sent[ch] += 1
                pattern.append((ch, rng.randrange(CODES)))
            else:
                pattern.append(None)
    edge = FallingEdge(dut.clk)
    for hit in pattern:
        await edge
        dut.s_hit_valid.value = int(hit is not None)
        if hit is not None:
            dut.s_hit_channel.value = hit[0]
            dut.s_hit_code.value = hit[1]
        bench.cycle += 1
    await edge
    dut.s_hit_valid.value = 0
    bench.cycle += 1
    await bench.idle(40)
    counted = [await bench.read(HIT_COUNT + 4 * ch) for ch in counting]
    drops = await bench.read(DROP_COUNT)
    assert drops == 0, f"{drops} hits dropped, counted {counted} of {sent}"
    assert await bench.read(ERROR) == 0
    for ch in counting:
        assert counted[ch] == sent[ch], f"hits of channel {ch}"
    # the clear sweep of the last channel runs to its end after the abort
    await bench.write(CAL_ABORT, (1 << bench.n_ch) - 1)
    await bench.idle(600)
    assert await bench.read(CALIBRATING) == 0


def calibration_error(table, interp, delays):
    fine_ps = np.asarray(table, dtype=float) * FINE_PS
    return fine_ps[interp.codes(delays)] - delays


def model_spread(k, calibrations, events, rng):
    """Error of the model's tables over many calibrations of 2^k hits."""
    rms = np.empty(calibrations)
    over = np.empty(calibrations, dtype=bool)
    for index in range(calibrations):
        interp = Interpolator(seed=rng.integers(1 << 32))
        # Bin counts of 2^k hits at uniform phases
        bins = rng.multinomial(1 << k, interp.widths / PERIOD_PS).tolist()
        errors = calibration_error(build_table(bins, k), interp,
                                   rng.uniform(0.0, PERIOD_PS, events))
        rms[index] = np.sqrt(np.mean(errors ** 2))
        over[index] = np.abs(errors).max() > TARGET_MAX_BINS * interp.widths.max()
    return rms, over


@cocotb.test()
async def accuracy_over_calibrations(dut):
    """Every channel calibrates on 2^16 hits, in rounds, each on its own seeds.

    Each table must equal the model's, and each calibration must meet the
    error target on its own. The model's spread over many calibrations is
    logged for K = 16 to 20.
    """
    rounds, events, k = 4, 4000, 16
    start_watchdog(dut.clk, rounds * 1_200_000)
    bench = DnlBench(dut)
    await bench.start()
    all_channels = (1 << bench.n_ch) - 1

    # Model spread
    rng = np.random.default_rng(40)
    for model_k in range(16, 21):
        rms, over = model_spread(model_k, 400, events, rng)
        dut._log.info(f"model, K = {model_k}, 400 calibrations: mean {rms.mean():.2f} ps rms, "
                      f"95th percentile {np.percentile(rms, 95):.2f} ps, largest {rms.max():.2f} ps, "
                      f"{np.mean(rms > TARGET_RMS_PS):.2%} above {TARGET_RMS_PS} ps rms, "
                      f"{np.mean(over):.2%} above {TARGET_MAX_BINS} x widest bin")

    misses = []
    results = []
    for round_index in range(rounds):
        seeds = [round_index * bench.n_ch + ch for ch in range(bench.n_ch)]
        interps = [Interpolator(seed=100 + seed) for seed in seeds]
        codes = [interp.codes(np.random.default_rng(200 + seed).uniform(0.0, PERIOD_PS, 1 << k))
                 for seed, interp in zip(seeds, interps)]
        tables = [build_table(np.bincount(channel_codes, minlength=CODES).tolist(), k)
                  for channel_codes in codes]

        # Calibration of every channel at once
        await bench.configure(k, 1)
        await bench.start_cal(all_channels)
        for ch in range(bench.n_ch):
            await wait_counting(bench, ch)
        first_event = len(bench.events)
        await run_hits(bench, [(ch, codes[ch][index])
                               for index in range(1 << k) for ch in range(bench.n_ch)])
        for _ in range(200):
            if len(bench.events) - first_event >= bench.n_ch:
                break
            await bench.idle(100)
        kinds = [name for name, _ in bench.events[first_event:]]
        assert kinds == ["done"] * bench.n_ch, f"builds ended with {kinds}"
        assert await bench.read(CALIBRATING) == 0
        assert await bench.read(ERROR) == 0
        assert await bench.read(DROP_COUNT) == 0
        for ch in range(bench.n_ch):
            assert await bench.read(HIT_COUNT + 4 * ch) == 1 << k
            table = await read_table(bench, ch)
            differ = sum(a != b for a, b in zip(table, tables[ch]))
            assert differ == 0, f"seed {seeds[ch]}: table differs from the model at {differ} codes"
            bench.tables[ch].append((bench.cycle, tables[ch]))

        # Events at uniform true delays
        delays = []
        for ch, (seed, interp) in enumerate(zip(seeds, interps)):
            channel_delays = np.random.default_rng(300 + seed).uniform(0.0, PERIOD_PS, events)
            for delay in channel_delays:
                bench.queue_stamp(ch, interp.code(delay), random_time())
            delays.append(channel_delays)
        stamps = list(bench.stamps)
        await drain_stamps(bench)
        outputs = list(bench.outputs)
        assert bench.check_records() == bench.n_ch * events
        applied = np.array([time_units(stamp["time"]) - time_units(out["time"])
                            for stamp, out in zip(stamps, outputs)], dtype=float)
        for ch, seed in enumerate(seeds):
            errors = applied[ch * events:(ch + 1) * events] * FINE_PS - delays[ch]
            rms = float(np.sqrt(np.mean(errors ** 2)))
            worst = float(np.abs(errors).max())
            widest = float(interps[ch].widths.max())
            results.append(rms)
            dut._log.info(f"seed {seed}: {rms:.2f} ps rms, {worst:.2f} ps max, widest bin "
                          f"{widest:.2f} ps ({worst / widest:.2f} of it)")
            if rms > TARGET_RMS_PS or worst > TARGET_MAX_BINS * widest:
                misses.append(f"seed {seed} ({rms:.2f} ps rms, {worst / widest:.2f} x widest bin)")

    results = np.array(results)
    dut._log.info(f"{len(results)} calibrations: mean {results.mean():.2f} ps rms, "
                  f"{results.min():.2f} to {results.max():.2f} ps rms")
    assert not misses, (f"{len(misses)} of {len(results)} calibrations miss "
                        f"{TARGET_RMS_PS} ps rms or {TARGET_MAX_BINS} x the widest bin: "
                        + ", ".join(misses))
