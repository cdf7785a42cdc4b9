import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from testbench import start_clock, start_watchdog

MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1
STRIDE = 0x100

# doc/regs/twt.rst
CONTROL, STATUS, IRQ_STATUS, IRQ_ENABLE = 0x000, 0x004, 0x008, 0x00C
PHASE, TX_DELAY, R, GNSS_BIAS, A0_LO, A0_HI = 0x010, 0x014, 0x018, 0x01C, 0x020, 0x024
WIN_BEFORE, WIN_AFTER, RTT_GATE, CAL_GATE, LINK_TIMEOUT = 0x028, 0x02C, 0x030, 0x034, 0x038
RESULT_TAG = 0x040
RESULT_WORDS = {0x044: ("theta", 0), 0x048: ("theta", 32), 0x04C: ("d_ms", 0), 0x050: ("d_ms", 32),
                0x054: ("rtt", 0), 0x058: ("rtt", 32), 0x05C: ("asymmetry", 0), 0x060: ("asymmetry", 32)}
COUNTERS = ["tx_frames", "tx_skip", "rx_frames", "rx_crc", "rx_length", "rx_type", "rx_phy", "rx_restart",
            "queue_full", "stale", "duplicate", "no_mark", "multi_mark", "mark_unpair", "stepped", "outlier",
            "accepted", "samples", "cal_reject"]
COUNTER_BASE = 0x080
RESETS = {CONTROL: 0, STATUS: None, IRQ_STATUS: 0, IRQ_ENABLE: 0, PHASE: 0, TX_DELAY: 0, R: 0, GNSS_BIAS: 0,
          WIN_BEFORE: 2000, WIN_AFTER: 500, RTT_GATE: 65536, CAL_GATE: 6553600, LINK_TIMEOUT: 4,
          RESULT_TAG: 0}
KNOWN = set(RESETS) | {A0_LO, A0_HI} | set(RESULT_WORDS) | {COUNTER_BASE + 4 * i for i in range(len(COUNTERS))}
SHADOWED = {PHASE: ("phase_written", 30), TX_DELAY: ("tx_delay", 32), R: ("ratio", 32),
            GNSS_BIAS: ("gnss_bias", 32)}
# count_events bits 0 to 12 are the first thirteen counters, 13 to 17 the last five
EVENT_BIT = {name: (i if i < 13 else i - 1) for i, name in enumerate(COUNTERS) if name != "mark_unpair"}


class RegsBench:
    def __init__(self, dut):
        self.dut = dut
        self.ports = int(dut.N_FIB.value)
        self.cycle = 0
        self.errors = []
        self.live = [dict(tag=0, flags=0, theta=0, d_ms=0, rtt=0, asymmetry=0) for _ in range(self.ports)]
        self.state = [dict(link_up=0, calibrated=0, sum_phase=0, sum_count=0, last_mark_tag=0, a0=0)
                      for _ in range(self.ports)]

    def fail(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    def drive_state(self):
        d = self.dut
        words = {}
        widths = dict(link_up=1, calibrated=1, sum_phase=1, sum_count=8, last_mark_tag=16, a0=64)
        for name, width in widths.items():
            words[name] = sum((self.state[p][name] & ((1 << width) - 1)) << (p * width) for p in range(self.ports))
        for name, value in words.items():
            getattr(d, name).value = value
        widths = dict(tag=16, flags=3, theta=64, d_ms=64, rtt=64, asymmetry=64)
        for name, width in widths.items():
            getattr(d, "result_" + name).value = sum(
                (self.live[p][name] & ((1 << width) - 1)) << (p * width) for p in range(self.ports))

    def idle(self):
        d = self.dut
        d.s_reg_req.value = 0
        d.s_reg_write.value = 0
        d.s_reg_addr.value = 0
        d.s_reg_wdata.value = 0
        d.epoch_tick.value = 0
        d.count_events.value = 0
        d.mark_unpaired.value = 0
        d.irq_events.value = 0

    async def step(self, cycles=1):
        for _ in range(cycles):
            self.drive_state()
            await RisingEdge(self.dut.clk)
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            self.idle()

    async def access(self, port, offset, write=False, data=0, tick=False, events=None):
        """One access; returns (data, error) and checks the acknowledge cycle."""
        d = self.dut
        d.s_reg_req.value = 1
        d.s_reg_write.value = int(write)
        d.s_reg_addr.value = (port << 8) | offset
        d.s_reg_wdata.value = data & MASK32
        d.epoch_tick.value = int(tick)
        if events:
            events(d)
        await self.step()
        if int(d.s_reg_ack.value):
            self.fail(f"acknowledge one cycle after the request to {port}:{offset:#x}")
        await self.step()
        if not int(d.s_reg_ack.value):
            self.fail(f"no acknowledge two cycles after the request to {port}:{offset:#x}")
        return int(d.s_reg_rdata.value), int(d.s_reg_err.value)

    async def read(self, port, offset):
        value, error = await self.access(port, offset)
        if error:
            self.fail(f"error on the read of {port}:{offset:#x}")
        return value

    async def write(self, port, offset, data, **kwargs):
        _, error = await self.access(port, offset, True, data, **kwargs)
        if error:
            self.fail(f"error on the write of {port}:{offset:#x}")

    async def expect(self, port, offset, want, label=""):
        got = await self.read(port, offset)
        if got != want & MASK32:
            self.fail(f"{label} {port}:{offset:#x} read {got:#x} expected {want & MASK32:#x}")

    async def tick(self):
        self.dut.epoch_tick.value = 1
        await self.step()

    def port_field(self, name, port, width):
        return (int(getattr(self.dut, name).value) >> (port * width)) & ((1 << width) - 1)

    def finish(self):
        assert not self.errors, "; ".join(self.errors[:6])


async def new_bench(dut, first_access=True):
    bench = RegsBench(dut)
    start_clock(dut.clk)
    start_watchdog(dut.clk, 100_000)
    bench.idle()
    bench.drive_state()
    dut.rst.value = 1
    await bench.step(4)
    dut.rst.value = 0
    if first_access:
        # an access in the first cycle after reset
        await bench.expect(0, WIN_BEFORE, 2000, "first cycle after reset")
    return bench


@cocotb.test()
async def reset_values_and_errors(dut):
    """Reset values of every port, SLVERR for unknown offsets and absent ports."""
    bench = await new_bench(dut)
    for port in range(bench.ports):
        for offset, value in RESETS.items():
            if value is not None:
                await bench.expect(port, offset, value, "reset")
        for offset in list(RESULT_WORDS) + [COUNTER_BASE + 4 * i for i in range(len(COUNTERS))]:
            await bench.expect(port, offset, 0, "reset")
    for port in range(4):
        for offset in range(0, 0x100, 4):
            known = offset in KNOWN and port < bench.ports
            for write in (False, True):
                value, error = await bench.access(port, offset, write, 0x55AA55AA if offset != CONTROL else 0)
                if error != int(not known):
                    bench.fail(f"{port}:{offset:#x} write={write} error {error}, expected {int(not known)}")
                if error and value:
                    bench.fail(f"{port}:{offset:#x} error with data {value:#x}")
    # writes to read-only registers change nothing
    await bench.expect(0, STATUS, 0)
    await bench.expect(0, RESULT_TAG, 0)
    bench.finish()


@cocotb.test()
async def settings_and_shadows(dut):
    """Immediate settings, clamps, and shadowed settings applied at the tick."""
    rng = random.Random(41)
    bench = await new_bench(dut)
    for port in range(bench.ports):
        await bench.write(port, CONTROL, (31 << 8) | 3)
        await bench.expect(port, CONTROL, (16 << 8) | 3, "K clamp")
        if bench.port_field("k_setting", port, 5) != 16 or not bench.port_field("enable", port, 1):
            bench.fail(f"port {port} control outputs")
        await bench.write(port, LINK_TIMEOUT, 0)
        await bench.expect(port, LINK_TIMEOUT, 1, "timeout clamp")
        if bench.port_field("link_timeout", port, 8) != 1:
            bench.fail(f"port {port} link timeout output")
        for offset, name in ((WIN_BEFORE, "win_before"), (WIN_AFTER, "win_after")):
            value = rng.randrange(1 << 16)
            await bench.write(port, offset, value | (0xABCD << 16))
            await bench.expect(port, offset, value)
            if bench.port_field(name, port, 16) != value:
                bench.fail(f"port {port} {name} output")
        for offset, name in ((RTT_GATE, "rtt_gate"), (CAL_GATE, "cal_gate")):
            value = rng.randrange(1 << 32)
            await bench.write(port, offset, value)
            if bench.port_field(name, port, 32) != value:
                bench.fail(f"port {port} {name} output")
        # shadowed: held until the tick
        values = {}
        for offset, (name, width) in SHADOWED.items():
            values[offset] = rng.randrange(1 << width)
            await bench.write(port, offset, values[offset])
            await bench.expect(port, offset, 0, "before the tick")
            if name != "phase_written" and bench.port_field(name, port, width) != 0:
                bench.fail(f"port {port} {name} changed before the tick")
        if bench.port_field("phase_written", port, 30) != values[PHASE]:
            bench.fail(f"port {port} link phase does not carry the written value")
        await bench.tick()
        for offset, (name, width) in SHADOWED.items():
            await bench.expect(port, offset, values[offset], "after the tick")
            if bench.port_field(name, port, width) != values[offset]:
                bench.fail(f"port {port} {name} not in force after the tick")
        # a write in the cycle of a tick waits for the next tick
        await bench.write(port, TX_DELAY, 0x1234, tick=True)
        await bench.expect(port, TX_DELAY, values[TX_DELAY], "write in the tick cycle")
        await bench.tick()
        await bench.expect(port, TX_DELAY, 0x1234, "next tick")
        # A0: the low half is held until the high half, loaded at the tick
        await bench.write(port, A0_LO, 0xDEADBEEF)
        await bench.tick()
        if bench.port_field("a0_load", port, 1):
            bench.fail("A0 loaded without a write of A0_HI")
        await bench.write(port, A0_HI, 0x01234567)
        seen = []
        dut.epoch_tick.value = 1
        bench.drive_state()
        await RisingEdge(dut.clk)
        seen.append(bench.port_field("a0_load", port, 1))
        await FallingEdge(dut.clk)
        bench.idle()
        if seen != [1] or bench.port_field("a0_load_value", port, 64) != 0x01234567DEADBEEF:
            bench.fail(f"port {port} A0 load {seen} value {bench.port_field('a0_load_value', port, 64):#x}")
        await bench.step()
        if bench.port_field("a0_load", port, 1):
            bench.fail("A0 loaded twice")
        bench.state[port]["a0"] = 0x0123456789ABCDEF
        await bench.expect(port, A0_LO, 0x89ABCDEF, "A0 in force")
        await bench.expect(port, A0_HI, 0x01234567, "A0 in force")
    bench.finish()


@cocotb.test()
async def counters(dut):
    """Every counter counts its events, clears on a write and counts an event in the clearing cycle."""
    rng = random.Random(42)
    bench = await new_bench(dut)
    expected = [[0] * len(COUNTERS) for _ in range(bench.ports)]
    for _ in range(300):
        events = 0
        unpaired = 0
        for port in range(bench.ports):
            for name, bit in EVENT_BIT.items():
                if rng.random() < 0.2:
                    events |= 1 << (18 * port + bit)
                    expected[port][COUNTERS.index(name)] += 1
            step = rng.choice([0, 0, 1, 2, 3, 5, 7])
            unpaired |= step << (3 * port)
            expected[port][COUNTERS.index("mark_unpair")] += step
        dut.count_events.value = events
        dut.mark_unpaired.value = unpaired
        await bench.step()
    for port in range(bench.ports):
        for index, name in enumerate(COUNTERS):
            await bench.expect(port, COUNTER_BASE + 4 * index, expected[port][index], name)
    # a write clears; an event in the clearing cycle counts once
    for port in range(bench.ports):
        for index, name in enumerate(COUNTERS):
            with_event = rng.random() < 0.5

            def events(d, port=port, name=name, with_event=with_event):
                if not with_event:
                    return
                if name == "mark_unpair":
                    d.mark_unpaired.value = 3 << (3 * port)
                else:
                    d.count_events.value = 1 << (18 * port + EVENT_BIT[name])

            await bench.write(port, COUNTER_BASE + 4 * index, rng.randrange(1 << 32), events=events)
            want = (3 if name == "mark_unpair" else 1) if with_event else 0
            await bench.expect(port, COUNTER_BASE + 4 * index, want, f"{name} after a clear")
    bench.finish()


@cocotb.test()
async def interrupts(dut):
    """IRQ status set by events, write-1-to-clear, enable and fiber_event."""
    rng = random.Random(43)
    bench = await new_bench(dut)
    status = [0] * bench.ports
    enables = [rng.randrange(16) for _ in range(bench.ports)]
    for port in range(bench.ports):
        await bench.write(port, IRQ_ENABLE, enables[port])
    for _ in range(200):
        events = [rng.randrange(16) if rng.random() < 0.3 else 0 for _ in range(bench.ports)]
        dut.irq_events.value = sum(e << (4 * p) for p, e in enumerate(events))
        for p in range(bench.ports):
            status[p] |= events[p]
        await bench.step()
        want = int(any(events[p] & enables[p] for p in range(bench.ports)))
        if int(dut.fiber_event.value) != want:
            bench.fail(f"fiber_event {int(dut.fiber_event.value)} expected {want} for {events}")
        if rng.random() < 0.1:
            port = rng.randrange(bench.ports)
            await bench.expect(port, IRQ_STATUS, status[port], "status")
            clear = rng.randrange(16)
            again = rng.randrange(16)

            def same_cycle(d, port=port, again=again):
                d.irq_events.value = again << (4 * port)

            await bench.write(port, IRQ_STATUS, clear, events=same_cycle)
            status[port] = (status[port] & ~clear) | again
            await bench.expect(port, IRQ_STATUS, status[port], "after a clear")
    bench.finish()


@cocotb.test()
async def result_copy_and_status(dut):
    """RESULT_TAG takes the whole result into the read copy; STATUS fields."""
    rng = random.Random(44)
    bench = await new_bench(dut)
    for port in range(bench.ports):
        for _ in range(5):
            bench.live[port] = dict(tag=rng.randrange(1 << 16), flags=rng.randrange(8),
                                    theta=rng.randrange(1 << 64), d_ms=rng.randrange(1 << 64),
                                    rtt=rng.randrange(1 << 64), asymmetry=rng.randrange(1 << 64))
            copy = dict(bench.live[port])
            await bench.expect(port, RESULT_TAG, copy["tag"] | (copy["flags"] << 16), "result tag")
            # a new result between the reads does not reach the copy
            bench.live[port] = dict(tag=1, flags=1, theta=1, d_ms=1, rtt=1, asymmetry=1)
            for offset, (name, shift) in RESULT_WORDS.items():
                await bench.expect(port, offset, copy[name] >> shift, name)
        bench.state[port] = dict(link_up=1, calibrated=1, sum_phase=1, sum_count=0x1A5, last_mark_tag=0xBEEF,
                                 a0=0)
        await bench.expect(port, STATUS, 0xBEEF0000 | (0xA5 << 8) | 7, "status")
        bench.state[port] = dict(link_up=0, calibrated=0, sum_phase=0, sum_count=0, last_mark_tag=0, a0=0)
    bench.finish()


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with accesses and events under way, then an access in the first cycle after it."""
    rng = random.Random(45)
    bench = await new_bench(dut, first_access=False)
    for port in range(bench.ports):
        await bench.write(port, RTT_GATE, 77)
        await bench.write(port, CONTROL, 1)
    dut.count_events.value = (1 << (18 * bench.ports)) - 1
    dut.s_reg_req.value = 1
    dut.s_reg_addr.value = RTT_GATE
    dut.rst.value = 1
    await bench.step(3)
    dut.rst.value = 0
    await bench.expect(0, RTT_GATE, 65536, "first cycle after reset")
    for port in range(bench.ports):
        await bench.expect(port, CONTROL, 0, "after reset")
        await bench.expect(port, COUNTER_BASE, 0, "after reset")
        if bench.port_field("enable", port, 1):
            bench.fail("enable after reset")
    bench.finish()
