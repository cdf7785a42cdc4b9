import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import station
from testbench import reset, start_clock, start_watchdog
from timebase import signed

# Cases from the counterexamples of the pairing models (formal/model,
# "Counterexamples"). Port 0 runs the case, the other ports stay disabled.

FINE_NS = 1 << 16
FINE_SEC = 10**9 * FINE_NS
PERIOD = 136533
T0 = 2000 * FINE_SEC + 987654321
EPOCH = 2400
MARK_AFTER = 20
BOUND_LAG = 60
D_MAX = (1 << 31) * 10**9

CONTROL, STATUS = 0x000, 0x004
WIN_BEFORE, WIN_AFTER = 0x028, 0x02C
MULTI_MARK = 0x0B0
RESULT_TAG, RTT_LO = 0x040, 0x054
DUPLICATE, NO_MARK, MARK_UNPAIRED = 0x0A8, 0x0AC, 0x0B4
OUTLIER, ACCEPTED = 0x0BC, 0x0C0
VALID = 1


def tod(cycle):
    return T0 + cycle * PERIOD


def cycle_at(fine):
    return -(-(fine - T0) // PERIOD)


def to_time(fine):
    sec, rest = divmod(fine, FINE_SEC)
    ns, frac = divmod(rest, FINE_NS)
    return ((sec % (1 << 48)) << 46) | (ns << 16) | frac


def saturate(value):
    return max(-D_MAX, min(D_MAX, value))


def reply_frame(tag, t2, t3):
    return station.reply_frame(0x01, tag, t2, t3, 0, tag, 0, 0, 0)


class CaseBench:
    """One station on port 0 whose replies and marks the case shifts."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.theta = self.rng.randrange(-3000, 3000) * FINE_NS
        self.d_ms = 400 * FINE_NS + self.rng.randrange(FINE_NS)
        self.d_sm = 400 * FINE_NS - self.rng.randrange(FINE_NS)
        self.turn = 800 * FINE_NS
        self.cycle = 0
        self.events = {}
        self.exchanges = {}  # epoch -> times of its exchange
        self.hold = None  # (cycle, time): the bound stays at or below time until cycle
        self.errors = []

    def fail(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    def at(self, cycle, kind, payload=None):
        self.events.setdefault(cycle, []).append((kind, payload))

    def plan_epoch(self, index, tick_cycle, tag, mark=True, reply_late=False, reply_copies=1,
                   mark_shift=0, reply_at=100 * FINE_NS):
        """Plan epoch index. reply_late sends the reply one epoch later, 300 ns
        before the next epoch's receive mark, and mark_shift times the
        receive mark later by that many fine units."""
        self.at(tick_cycle, "tick")
        if not mark:
            return
        mark_cycle = tick_cycle + MARK_AFTER
        t1 = tod(mark_cycle) + self.rng.randrange(256) * PERIOD // 256
        self.at(mark_cycle, "mark", (tag, t1))
        t2 = t1 + self.d_ms + self.theta
        t3 = t2 + self.turn
        t4 = t3 - self.theta + self.d_sm + mark_shift
        self.exchanges[index] = dict(tag=tag, t1=t1, t2=t2, t3=t3, t4=t4)
        self.at(cycle_at(t4) + 10, "fib", t4)
        if reply_late:
            sof = cycle_at(t4 + EPOCH * PERIOD - 300 * FINE_NS)
        else:
            sof = cycle_at(t4 - mark_shift + reply_at)
        frame = reply_frame(tag, t2, t3)
        for copy in range(reply_copies):
            start = sof + copy * (len(frame) + 8)
            for position, byte in enumerate(frame):
                self.at(start + position, "rx", (byte, position == 0, position == len(frame) - 1))

    def rtt(self, reply, mark):
        """RTT of the reply of epoch reply paired with the receive mark of epoch mark."""
        a, b = self.exchanges[reply], self.exchanges[mark]
        return saturate(saturate(a["t2"] - a["t1"]) + saturate(b["t4"] - a["t3"]))

    def drive(self):
        d = self.dut
        mark_valid = mark_tag = mark_time = 0
        fib_valid = 0
        rx_valid = rx_data = rx_first = rx_last = 0
        d.epoch_tick.value = 0
        for kind, payload in self.events.pop(self.cycle, []):
            if kind == "tick":
                d.epoch_tick.value = 1
            elif kind == "mark":
                tag, t1 = payload
                mark_valid, mark_tag, mark_time = 1, tag, to_time(t1)
            elif kind == "rx":
                byte, first, last = payload
                rx_valid, rx_data, rx_first, rx_last = 1, byte, int(first), int(last)
            elif kind == "fib":
                fib_valid = 1
                d.s_fib_port.value = 0
                d.s_fib_time.value = to_time(payload)
        d.mark_valid.value = mark_valid
        d.mark_tag.value = mark_tag
        d.mark_time.value = mark_time
        d.s_fib_valid.value = fib_valid
        d.s_fib_rx_valid.value = rx_valid
        d.s_fib_rx_data.value = rx_data
        d.s_fib_rx_first.value = rx_first
        d.s_fib_rx_last.value = rx_last
        d.tod_time.value = to_time(tod(self.cycle))
        bound = tod(self.cycle - BOUND_LAG)
        if self.hold and self.cycle < self.hold[0]:
            bound = min(bound, self.hold[1])
        d.delivery_bound.value = bound % (1 << 32)

    async def clock(self):
        while True:
            self.drive()
            await RisingEdge(self.dut.clk)
            await FallingEdge(self.dut.clk)
            self.cycle += 1

    async def access(self, offset, write=False, data=0):
        d = self.dut
        d.s_reg_req.value = 1
        d.s_reg_write.value = int(write)
        d.s_reg_addr.value = offset
        d.s_reg_wdata.value = data
        await RisingEdge(d.clk)
        await FallingEdge(d.clk)
        d.s_reg_req.value = 0
        for _ in range(16):
            if int(d.s_reg_ack.value):
                if int(d.s_reg_err.value):
                    self.fail(f"error on {offset:#x}")
                return int(d.s_reg_rdata.value)
            await RisingEdge(d.clk)
            await FallingEdge(d.clk)
        self.fail(f"no acknowledge for {offset:#x}")
        return 0

    async def until(self, cycle):
        while self.cycle < cycle:
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)

    async def result(self):
        word = await self.access(RESULT_TAG)
        rtt = await self.access(RTT_LO) | (await self.access(RTT_LO + 4) << 32)
        return word & 0xFFFF, word >> 16, signed(rtt, 64)

    async def expect(self, what, offset, value, mask=None):
        read = await self.access(offset)
        if mask is not None:
            read &= mask
        if read != value:
            self.fail(f"{what}: read {read:#x}, expected {value:#x}")

    def finish(self):
        assert not self.errors, "; ".join(self.errors[:6])


def idle_inputs(dut):
    for name in ("mark_valid", "mark_tag", "mark_generation", "mark_slewing", "mark_time", "tod_time",
                 "tod_generation", "tod_slewing", "epoch_tick", "s_fib_valid", "s_fib_port", "s_fib_time",
                 "s_fib_generation", "delivery_bound", "step_generation", "s_reading_valid", "s_reading_tag",
                 "s_reading_value", "s_reading_generation", "s_reading_usable", "gnss_mode", "s_fib_rx_valid",
                 "s_fib_rx_data", "s_fib_rx_first", "s_fib_rx_last", "s_fib_rx_error", "s_reg_req",
                 "s_reg_write", "s_reg_addr", "s_reg_wdata"):
        getattr(dut, name).value = 0
    dut.m_fib_tx_ready.value = (1 << int(dut.N_FIB.value)) - 1


async def start(dut, seed, epochs):
    start_clock(dut.clk)
    start_watchdog(dut.clk, (epochs + 3) * EPOCH + 20_000)
    idle_inputs(dut)
    await reset(dut.clk, dut.rst)
    bench = CaseBench(dut, seed)
    cocotb.start_soon(bench.clock())
    await bench.access(CONTROL, True, 0x1)
    return bench, bench.cycle + 50


def read_at(first, epoch):
    """A cycle late in epoch, after its decisions and before the next mark."""
    return first + (epoch + 1) * EPOCH - 200


@cocotb.test()
async def two_late_replies_bring_the_link_up(dut):
    """C1: replies 0 and 1 each one epoch late pair with marks 1 and 2 and bring the link up."""
    bench, first = await start(dut, 61, 5)
    for n in range(5):
        bench.plan_epoch(n, first + n * EPOCH, 300 + n, reply_late=n < 2)
    await bench.until(read_at(first, 1))
    tag, flags, rtt = await bench.result()
    if (tag, flags & VALID, rtt) != (300, 0, bench.rtt(0, 1)):
        bench.fail(f"after epoch 1: result {tag} {flags:#x} {rtt}, expected 300 invalid {bench.rtt(0, 1)}")
    await bench.expect("link after one late reply", STATUS, 0, 1)
    await bench.until(read_at(first, 2))
    tag, flags, rtt = await bench.result()
    if (tag, flags & VALID, rtt) != (301, VALID, bench.rtt(1, 2)):
        bench.fail(f"after epoch 2: result {tag} {flags:#x} {rtt}, expected 301 valid {bench.rtt(1, 2)}")
    await bench.expect("link after two late replies", STATUS, 1, 1)
    await bench.expect("NO_MARK after reply 2", NO_MARK, 1)
    await bench.until(read_at(first, 3))
    await bench.expect("OUTLIER after reply 3", OUTLIER, 1)
    await bench.expect("ACCEPTED", ACCEPTED, 2)
    bench.finish()


@cocotb.test()
async def link_on_a_wrong_rtt_recovers(dut):
    """C2: two receive marks 300 ns late bring the link up; on-time exchanges are outliers until the timeout."""
    epochs = 8
    bench, first = await start(dut, 62, epochs)
    for n in range(epochs):
        bench.plan_epoch(n, first + n * EPOCH, 700 + n, mark_shift=300 * FINE_NS if n < 2 else 0)
    await bench.until(read_at(first, 1))
    await bench.expect("link after exchanges 0 and 1", STATUS, 1, 1)
    await bench.until(read_at(first, 4))
    await bench.expect("OUTLIER after exchanges 2 to 4", OUTLIER, 3)
    await bench.expect("link before the timeout", STATUS, 1, 1)
    await bench.until(read_at(first, 5))
    await bench.expect("link after the timeout", STATUS, 0, 1)
    tag, flags, rtt = await bench.result()
    if (tag, flags & VALID, rtt) != (705, 0, bench.rtt(5, 5)):
        bench.fail(f"after epoch 5: result {tag} {flags:#x} {rtt}, expected 705 invalid {bench.rtt(5, 5)}")
    await bench.until(read_at(first, 6))
    await bench.expect("link after exchanges 5 and 6", STATUS, 1, 1)
    await bench.expect("ACCEPTED", ACCEPTED, 4)
    bench.finish()


@cocotb.test()
async def link_forgets_an_old_exchange(dut):
    """C3 (proposed rule): tag 101 after five epochs without an exchange does not join tag 100."""
    epochs = 8
    bench, first = await start(dut, 63, epochs)
    bench.plan_epoch(0, first, 100)
    for n in range(1, 6):
        bench.plan_epoch(n, first + n * EPOCH, 0, mark=False)
    bench.plan_epoch(6, first + 6 * EPOCH, 101)
    bench.plan_epoch(7, first + 7 * EPOCH, 102)
    await bench.until(read_at(first, 6))
    tag, flags, rtt = await bench.result()
    if (tag, flags & VALID) != (101, 0):
        bench.fail(f"after tag 101: result {tag} {flags:#x}, expected 101 invalid")
    await bench.expect("link after tag 101", STATUS, 0, 1)
    await bench.until(read_at(first, 7))
    await bench.expect("link after tag 102", STATUS, 1, 1)
    bench.finish()


@cocotb.test()
async def duplicate_reply_back_to_back(dut):
    """P2: a reply and its copy right behind it; the copy is a duplicate and takes no mark."""
    epochs = 3
    bench, first = await start(dut, 64, epochs)
    for n in range(epochs):
        bench.plan_epoch(n, first + n * EPOCH, 40 + n, reply_copies=2 if n == 1 else 1)
    await bench.until(read_at(first, 2))
    await bench.expect("DUPLICATE", DUPLICATE, 1)
    await bench.expect("NO_MARK", NO_MARK, 0)
    await bench.expect("MARK_UNPAIRED", MARK_UNPAIRED, 0)
    await bench.expect("ACCEPTED", ACCEPTED, 3)
    await bench.expect("link", STATUS, 1, 1)
    bench.finish()


async def decision_at_tick(dut, seed, late):
    """The decision of reply 0 is held until the second tick after its mark
    arrived, and falls in the cycle of that tick or, with late, one after."""
    bench, first = await start(dut, seed, 3)
    bench.plan_epoch(0, first, 900)
    bench.plan_epoch(1, first + EPOCH, 0, mark=False)
    bench.plan_epoch(2, first + 2 * EPOCH, 0, mark=False)
    # the bound passes T in cycle c, so the decision comes in c + 3
    tick = first + 2 * EPOCH
    bench.hold = (tick - 3 + int(late), tod(first))
    await bench.until(read_at(first, 2))
    if late:
        await bench.expect("NO_MARK", NO_MARK, 1)
        await bench.expect("MARK_UNPAIRED", MARK_UNPAIRED, 1)
        await bench.expect("ACCEPTED", ACCEPTED, 0)
    else:
        await bench.expect("NO_MARK", NO_MARK, 0)
        await bench.expect("MARK_UNPAIRED", MARK_UNPAIRED, 0)
        await bench.expect("ACCEPTED", ACCEPTED, 1)
        tag, flags, rtt = await bench.result()
        if (tag, flags & VALID, rtt) != (900, 0, bench.rtt(0, 0)):
            bench.fail(f"result {tag} {flags:#x} {rtt}, expected 900 invalid {bench.rtt(0, 0)}")
    bench.finish()


@cocotb.test()
async def decision_in_the_cycle_of_a_tick(dut):
    """P1: a tick in the cycle of a decision acts after it, so the waiting mark pairs."""
    await decision_at_tick(dut, 65, False)


@cocotb.test()
async def decision_in_the_cycle_after_a_tick(dut):
    """P1: a tick in the cycle before a decision drops the waiting mark first."""
    await decision_at_tick(dut, 66, True)


@cocotb.test()
async def widest_windows_inside_the_epoch(dut):
    """C4: WIN_BEFORE + WIN_AFTER, a frame and the bound's lag just inside an
    epoch, replies at either edge of the station's range; every exchange pairs."""
    epochs = 8
    bench, first = await start(dut, 67, epochs)
    # ns, with 94 ns of frame and 125 ns of lag in 5 us; the early edge
    # stays after our mark, which the station's reply cannot precede
    before, after = 3500, 1000
    await bench.access(WIN_BEFORE, True, before)
    await bench.access(WIN_AFTER, True, after)
    for n in range(epochs):
        edge = (before - 20) if n % 2 else -(after - 20)
        bench.plan_epoch(n, first + n * EPOCH, 60 + n, reply_at=edge * FINE_NS)
    # the last reply, at the late edge, is decided in the epoch after it
    await bench.until(read_at(first, epochs))
    await bench.expect("ACCEPTED", ACCEPTED, epochs)
    await bench.expect("NO_MARK", NO_MARK, 0)
    await bench.expect("MULTI_MARK", MULTI_MARK, 0)
    await bench.expect("MARK_UNPAIRED", MARK_UNPAIRED, 0)
    await bench.expect("link", STATUS, 1, 1)
    bench.finish()
