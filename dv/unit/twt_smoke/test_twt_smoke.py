import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import station
from testbench import reset, start_clock, start_watchdog
from timebase import signed

FINE_NS = 1 << 16
FINE_SEC = 10**9 * FINE_NS
PERIOD = 136533  # coarse period in fine units
T0 = 1000 * FINE_SEC + 123456789
EPOCH = 2400  # cycles between ticks
MARK_AFTER = 20  # cycles from a tick to its mark
READING_AT = 1900  # cycles from a tick to our reading of that epoch
BOUND_LAG = 60  # cycles that the delivery bound trails the time of day
STRIDE = 0x100
MASK64 = (1 << 64) - 1
D_MAX = (1 << 31) * 10**9

CONTROL, STATUS, RTT_GATE = 0x000, 0x004, 0x030
RESULT_TAG, THETA_LO = 0x040, 0x044
ACCEPTED, SAMPLES, RX_FRAMES, TX_FRAMES = 0x0C0, 0x0C4, 0x088, 0x080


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


def reply_frame(tag, t2, t3, rtag, gs, status=0x01, gen=0, rgen=0):
    return station.reply_frame(status, tag, t2, t3, gen, rtag, 1, rgen, gs)


class Station:
    """One end station: its offset, the fiber delays and its GNSS readings."""

    def __init__(self, rng, port):
        self.port = port
        self.theta = rng.randrange(-5000, 5000) * FINE_NS + rng.randrange(FINE_NS)
        self.d_ms = 300 * FINE_NS + rng.randrange(2000)
        self.d_sm = 300 * FINE_NS - rng.randrange(2000)
        self.turn = 1000 * FINE_NS
        self.rng = rng


class SmokeBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ports = int(dut.N_FIB.value)
        self.stations = [Station(self.rng, p) for p in range(self.ports)]
        self.cycle = 0
        self.events = {}  # cycle -> list of (kind, payload)
        self.rx = [[] for _ in range(self.ports)]  # (cycle, byte, first, last)
        self.tx = [[] for _ in range(self.ports)]
        self.frames = [[] for _ in range(self.ports)]
        self.readings = {}
        self.errors = []
        self.a0 = [0] * self.ports  # the model's A0, K = 0
        self.samples = [0] * self.ports
        self.link = [None] * self.ports
        self.up = [False] * self.ports
        self.results = [[] for _ in range(self.ports)]

    def fail(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    def at(self, cycle, kind, payload=None):
        self.events.setdefault(cycle, []).append((kind, payload))

    def plan_epoch(self, tick_cycle, tag):
        self.at(tick_cycle, "tick")
        mark_cycle = tick_cycle + MARK_AFTER
        code = self.rng.randrange(256)
        m = tod(mark_cycle) + code * PERIOD // 256
        self.at(mark_cycle, "mark", (tag, m))
        gm = self.rng.randrange(-(1 << 20), 1 << 20)
        self.readings[tag] = gm
        self.at(tick_cycle + READING_AT, "reading", (tag, gm))
        for station in self.stations:
            t1 = m
            t2 = t1 + station.d_ms + station.theta
            t3 = t2 + station.turn
            t4 = t3 - station.theta + station.d_sm
            sof = cycle_at(t4 + 100 * FINE_NS)
            rtag = (tag - 1) % 65536
            gs = self.readings.get(rtag, 0) + station.theta + self.rng.randrange(-3, 4)
            frame = reply_frame(tag, t2, t3, rtag, gs)
            for index, byte in enumerate(frame):
                self.at(sof + index, "rx", (station.port, byte, index == 0, index == len(frame) - 1))
            self.at(cycle_at(t4) + 10, "fib", (station.port, t4))
            # the expected exchange
            fwd, rev = t2 - t1, t4 - t3
            rtt, diff = saturate(fwd + rev), saturate(fwd - rev)
            self.results[station.port].append(dict(tag=tag, rtt=rtt, diff=diff, gs=(rtag, gs)))

    def drive(self):
        d = self.dut
        ports = self.ports
        mark_valid = 0
        mark_tag = mark_time = 0
        fib_valid = 0
        rx_valid = rx_data = rx_first = rx_last = 0
        d.epoch_tick.value = 0
        d.s_reading_valid.value = 0
        for kind, payload in self.events.pop(self.cycle, []):
            if kind == "tick":
                d.epoch_tick.value = 1
            elif kind == "mark":
                tag, m = payload
                for p in range(ports):
                    mark_valid |= 1 << p
                    mark_tag |= tag << (16 * p)
                    mark_time |= to_time(m) << (94 * p)
            elif kind == "reading":
                tag, gm = payload
                d.s_reading_valid.value = 1
                d.s_reading_tag.value = tag
                d.s_reading_value.value = gm & MASK64
                d.s_reading_generation.value = 0
                d.s_reading_usable.value = 1
            elif kind == "rx":
                p, byte, first, last = payload
                rx_valid |= 1 << p
                rx_data |= byte << (8 * p)
                rx_first |= int(first) << p
                rx_last |= int(last) << p
            elif kind == "fib":
                # one record per cycle at the routing output
                p, t4 = payload
                if fib_valid:
                    self.at(self.cycle + 1, "fib", payload)
                    continue
                fib_valid = 1
                d.s_fib_port.value = p
                d.s_fib_time.value = to_time(t4)
        d.mark_valid.value = mark_valid
        d.mark_tag.value = mark_tag
        d.mark_time.value = mark_time
        d.s_fib_valid.value = fib_valid
        d.s_fib_rx_valid.value = rx_valid
        d.s_fib_rx_data.value = rx_data
        d.s_fib_rx_first.value = rx_first
        d.s_fib_rx_last.value = rx_last
        d.tod_time.value = to_time(tod(self.cycle))
        d.delivery_bound.value = tod(self.cycle - BOUND_LAG) % (1 << 32)

    async def clock(self):
        d = self.dut
        while True:
            self.drive()
            await RisingEdge(d.clk)
            await FallingEdge(d.clk)
            valid = int(d.m_fib_tx_valid.value)
            data = int(d.m_fib_tx_data.value)
            last = int(d.m_fib_tx_last.value)
            for p in range(self.ports):
                if (valid >> p) & 1:
                    self.tx[p].append((data >> (8 * p)) & 0xFF)
                    if (last >> p) & 1:
                        self.frames[p].append(bytes(self.tx[p]))
                        self.tx[p] = []
            self.cycle += 1

    async def access(self, port, offset, write=False, data=0):
        d = self.dut
        d.s_reg_req.value = 1
        d.s_reg_write.value = int(write)
        d.s_reg_addr.value = (port << 8) | offset
        d.s_reg_wdata.value = data
        await RisingEdge(d.clk)
        await FallingEdge(d.clk)
        d.s_reg_req.value = 0
        for _ in range(16):
            if int(d.s_reg_ack.value):
                if int(d.s_reg_err.value):
                    self.fail(f"error on {port}:{offset:#x}")
                return int(d.s_reg_rdata.value)
            await RisingEdge(d.clk)
            await FallingEdge(d.clk)
        self.fail(f"no acknowledge for {port}:{offset:#x}")
        return 0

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


@cocotb.test()
async def exchanges_link_and_calibration(dut):
    """Every port exchanges each epoch, deciding in the same cycles, and calibrates with K = 0."""
    epochs = 8
    start_clock(dut.clk)
    start_watchdog(dut.clk, (epochs + 3) * EPOCH + 20_000)
    idle_inputs(dut)
    await reset(dut.clk, dut.rst)
    bench = SmokeBench(dut, 51)
    cocotb.start_soon(bench.clock())
    for p in range(bench.ports):
        await bench.access(p, RTT_GATE, True, 1 << 20)
        await bench.access(p, CONTROL, True, 0x3)  # ENABLE, CAL, K = 0
    first = bench.cycle + 50
    tags = [100 + n for n in range(epochs)]
    for n, tag in enumerate(tags):
        bench.plan_epoch(first + n * EPOCH, tag)
    published = [[] for _ in range(bench.ports)]
    for n, tag in enumerate(tags):
        # read each port's result before the next epoch's mark
        while bench.cycle < first + (n + 1) * EPOCH - 200:
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        for p in range(bench.ports):
            word = await bench.access(p, RESULT_TAG)
            theta = await bench.access(p, THETA_LO) | (await bench.access(p, THETA_LO + 4) << 32)
            d_ms = await bench.access(p, THETA_LO + 8) | (await bench.access(p, THETA_LO + 12) << 32)
            rtt = await bench.access(p, THETA_LO + 16) | (await bench.access(p, THETA_LO + 20) << 32)
            asym = await bench.access(p, THETA_LO + 24) | (await bench.access(p, THETA_LO + 28) << 32)
            published[p].append(dict(tag=word & 0xFFFF, flags=word >> 16, theta=signed(theta, 64),
                                     d_ms=signed(d_ms, 64), rtt=signed(rtt, 64), asymmetry=signed(asym, 64)))
    # expected: the link comes up with the second exchange, the first
    # sample (K = 0) is exchange e's X against the readings of e, which
    # arrive with reply e + 1, and A0 is then the latest sample
    for p in range(bench.ports):
        a0 = 0
        calibrated = False
        expected_samples = 0
        for n, item in enumerate(bench.results[p]):
            product = 0
            asym = saturate(a0 + product)
            valid = n >= 1
            want = dict(tag=item["tag"], flags=int(valid) | (int(calibrated) << 2),
                        theta=(item["diff"] - asym) >> 1, d_ms=(item["rtt"] + asym) >> 1, rtt=item["rtt"],
                        asymmetry=asym)
            got = published[p][n]
            if got != want:
                bench.fail(f"port {p} exchange {n}: read {got}, expected {want}")
            # reply n brings the station reading of epoch n - 1, which closes
            # that slot when exchange n - 1 was valid; the sample reaches
            # exchange n + 1 at the earliest
            if n >= 2:
                previous = bench.results[p][n - 1]
                rtag, gs = item["gs"]
                a0 = previous["diff"] - product - 2 * (gs - bench.readings[rtag])
                calibrated = True
                expected_samples += 1
        samples = await bench.access(p, SAMPLES)
        if samples != expected_samples:
            bench.fail(f"port {p}: {samples} samples, expected {expected_samples}")
        accepted = await bench.access(p, ACCEPTED)
        if accepted != epochs:
            bench.fail(f"port {p}: {accepted} accepted, expected {epochs}")
        status = await bench.access(p, STATUS)
        if status & 3 != 3:
            bench.fail(f"port {p}: status {status:#x}, link and calibrated expected")
        station = bench.stations[p]
        true_asym = station.d_ms - station.d_sm
        last = published[p][-1]
        if abs(last["asymmetry"] - true_asym) > 8 or abs(last["theta"] - station.theta) > 8:
            bench.fail(f"port {p}: A {last['asymmetry']} theta {last['theta']}, "
                       f"true {true_asym} and {station.theta}")
    # each master frame carries the result published before its mark
    for p in range(bench.ports):
        frames = bench.frames[p]
        if len(frames) != epochs:
            bench.fail(f"port {p}: {len(frames)} master frames, expected {epochs}")
        for n in range(1, len(frames)):
            frame = frames[n]
            rtag = int.from_bytes(frame[17:19], "big")
            theta = signed(int.from_bytes(frame[20:28], "big"), 64)
            if rtag != published[p][n - 1]["tag"] or theta != published[p][n - 1]["theta"]:
                bench.fail(f"port {p} frame {n}: carries result {rtag} {theta}")
    bench.finish()


IRQ_STATUS, IRQ_ENABLE = 0x008, 0x00C
LINK_UP_BIT, LINK_DOWN_BIT = 1, 2


@cocotb.test()
async def disable_and_reset_in_traffic(dut):
    """A disable takes the link down with its interrupt; reset in mid-traffic, then an access at once."""
    epochs = 6
    start_clock(dut.clk)
    start_watchdog(dut.clk, (epochs + 3) * EPOCH + 20_000)
    idle_inputs(dut)
    await reset(dut.clk, dut.rst)
    bench = SmokeBench(dut, 52)
    cocotb.start_soon(bench.clock())
    fiber_events = []

    async def watch_fiber():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.fiber_event.value):
                fiber_events.append(bench.cycle)

    cocotb.start_soon(watch_fiber())
    for p in range(bench.ports):
        await bench.access(p, RTT_GATE, True, 1 << 20)
        await bench.access(p, CONTROL, True, 0x1)
    await bench.access(1, IRQ_ENABLE, True, LINK_UP_BIT)
    first = bench.cycle + 50
    for n in range(epochs):
        bench.plan_epoch(first + n * EPOCH, 500 + n)
    while bench.cycle < first + 3 * EPOCH - 200:
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    for p in range(bench.ports):
        if not await bench.access(p, STATUS) & 1:
            bench.fail(f"port {p}: link down after three exchanges")
    if len(fiber_events) != 1:
        bench.fail(f"fiber_event in cycles {fiber_events}, expected once for port 1")
    await bench.access(0, CONTROL, True, 0x0)
    await bench.access(0, IRQ_ENABLE, True, LINK_DOWN_BIT)
    status = await bench.access(0, STATUS)
    irq = await bench.access(0, IRQ_STATUS)
    if status & 1 or irq != LINK_UP_BIT | LINK_DOWN_BIT:
        bench.fail(f"port 0 after a disable: status {status:#x}, interrupts {irq:#x}")
    before = await bench.access(0, ACCEPTED)
    while bench.cycle < first + 4 * EPOCH - 200:
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    if await bench.access(0, ACCEPTED) != before:
        bench.fail("a disabled port accepted an exchange")
    if await bench.access(1, ACCEPTED) != 4:
        bench.fail("port 1 did not go on while port 0 was disabled")
    # reset while the next epoch's frames are under way
    while bench.cycle < first + 4 * EPOCH + 800:
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst.value = 1
    for _ in range(3):
        await RisingEdge(dut.clk)
        if int(dut.m_fib_tx_valid.value) or int(dut.s_reg_ack.value):
            bench.fail("output during reset")
    await FallingEdge(dut.clk)
    dut.rst.value = 0
    gate = await bench.access(1, RTT_GATE)
    if gate != 65536:
        bench.fail(f"RTT_GATE {gate} in the first access after reset")
    for p in range(bench.ports):
        for offset in (CONTROL, STATUS, ACCEPTED, RESULT_TAG):
            value = await bench.access(p, offset)
            if offset == STATUS:
                value &= 0xFFFF
            if value:
                bench.fail(f"port {p} offset {offset:#x} reads {value:#x} after reset")
    bench.finish()
