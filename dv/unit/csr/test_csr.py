import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from testbench import reset, start_clock, start_watchdog

N_WIN = 11
OKAY = 0
SLVERR = 2
BLOCK_ID = 0x534B4430
BLOCK_VERSION = 1 << 16 | 1  # register map 1.1
IRQ_W = 17
IRQ_FIBER = 16
FLAG_LOSS = 1 << 2


def window_data(window, offset):
    return ((window * 0x01010101) ^ (offset * 0x9E37)) & 0xFFFFFFFF


class UnitWindows:
    """Answers the forwarded window requests as the units would."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = []
        self.error_offsets = {0x3FC}
        self.silent_windows = set()
        self.max_delay = 16
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        dut.m_reg_ack.value = 0
        dut.m_reg_err.value = 0
        dut.m_reg_rdata.value = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            req = int(dut.m_reg_req.value)
            if req == 0:
                continue
            assert req & (req - 1) == 0, f"request not one-hot: {req:#x}"
            window = req.bit_length()
            offset = int(dut.m_reg_addr.value)
            write = int(dut.m_reg_write.value)
            wdata = int(dut.m_reg_wdata.value)
            self.log.append((window, write, offset, wdata))
            if window in self.silent_windows:
                continue
            delay = self.rng.randint(1, self.max_delay)
            await FallingEdge(dut.clk)
            for _ in range(delay - 1):
                await FallingEdge(dut.clk)
            dut.m_reg_ack.value = req
            dut.m_reg_err.value = req if offset in self.error_offsets else 0
            dut.m_reg_rdata.value = window_data(window, offset) << (32 * (window - 1))
            await FallingEdge(dut.clk)
            dut.m_reg_ack.value = 0
            dut.m_reg_err.value = 0
            dut.m_reg_rdata.value = 0


class Host:
    """Minimal AXI4-Lite master with random channel delays."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        for name in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
            getattr(dut, f"s_axil_{name}").value = 0
        dut.s_axil_awprot.value = 0
        dut.s_axil_arprot.value = 0
        dut.s_axil_wstrb.value = 0xF

    async def _delay(self, limit):
        for _ in range(self.rng.randint(0, limit)):
            await FallingEdge(self.dut.clk)

    async def _handshake(self, valid, ready):
        valid.value = 1
        while True:
            await RisingEdge(self.dut.clk)
            if int(ready.value):
                break
        await FallingEdge(self.dut.clk)
        valid.value = 0

    async def _response(self, valid, ready):
        ready.value = 1
        while True:
            await RisingEdge(self.dut.clk)
            if int(valid.value):
                break
        await ReadOnly()
        return True

    async def write(self, addr, data, strb=0xF, delays=3):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.s_axil_awaddr.value = addr
        dut.s_axil_wdata.value = data
        dut.s_axil_wstrb.value = strb
        aw = cocotb.start_soon(self._handshake(dut.s_axil_awvalid, dut.s_axil_awready))
        await self._delay(delays)
        w = cocotb.start_soon(self._handshake(dut.s_axil_wvalid, dut.s_axil_wready))
        await aw
        await w
        await self._delay(delays)
        await self._response(dut.s_axil_bvalid, dut.s_axil_bready)
        resp = int(dut.s_axil_bresp.value)
        await FallingEdge(dut.clk)
        dut.s_axil_bready.value = 0
        return resp

    async def read(self, addr, delays=3):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.s_axil_araddr.value = addr
        await self._handshake(dut.s_axil_arvalid, dut.s_axil_arready)
        await self._delay(delays)
        await self._response(dut.s_axil_rvalid, dut.s_axil_rready)
        data = int(dut.s_axil_rdata.value)
        resp = int(dut.s_axil_rresp.value)
        await FallingEdge(dut.clk)
        dut.s_axil_rready.value = 0
        return data, resp


async def start(dut, seed=1, cycles=200000):
    start_clock(dut.clk)
    start_watchdog(dut.clk, cycles)
    dut.s_rec_valid.value = 0
    dut.s_rec_time.value = 0
    dut.s_rec_channel.value = 0
    dut.s_rec_flags.value = 0
    dut.irq_events.value = 0
    dut.m_axis_tready.value = 0
    units = UnitWindows(dut, seed)
    host = Host(dut, seed + 1)
    await reset(dut.clk, dut.rst)
    return host, units


@cocotb.test()
async def test_access_first_cycle_after_reset(dut):
    host, _ = await start(dut)
    # Hold a read request across the release of reset: it must not be taken
    # while reset is high or in the first cycle after it falls.
    dut.rst.value = 1
    await FallingEdge(dut.clk)
    dut.s_axil_araddr.value = 0x000
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst.value = 0
    # The edge that first samples reset low must not take the request.
    await ReadOnly()
    assert int(dut.s_axil_arready.value) == 0, "read accepted in the first cycle after reset"
    assert int(dut.s_axil_awready.value) == 0
    assert int(dut.s_axil_wready.value) == 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.s_axil_arready.value) == 1
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.s_axil_arvalid.value = 0
    while True:
        await RisingEdge(dut.clk)
        if int(dut.s_axil_rvalid.value):
            break
    assert int(dut.s_axil_rdata.value) == BLOCK_ID
    assert int(dut.s_axil_rresp.value) == OKAY


@cocotb.test()
async def test_local_registers(dut):
    host, _ = await start(dut, seed=2)
    assert await host.read(0x000) == (BLOCK_ID, OKAY)
    assert await host.read(0x004) == (BLOCK_VERSION, OKAY)
    # reset values
    for offset, value in ((0x00C, 0), (0x010, 0), (0x014, 0), (0x018, 0), (0x020, 1),
                          (0x024, 0), (0x028, 0), (0x02C, 0)):
        assert await host.read(offset) == (value, OKAY), f"reset value at {offset:#x}"
    assert int(dut.irq.value) == 0
    build, resp = await host.read(0x008)
    assert resp == OKAY and build == (2 << 24) | (11 << 16) | (2 << 8) | 4
    for value in (0xDEADBEEF, 0x00000000, 0x12345678):
        assert await host.write(0x00C, value) == OKAY
        assert await host.read(0x00C) == (value, OKAY)
    # partial writes are refused and leave the register alone
    assert await host.write(0x00C, 0xFFFFFFFF, strb=0x3) == SLVERR
    assert await host.read(0x00C) == (0x12345678, OKAY)
    # byte address bits 1:0 are ignored
    assert await host.read(0x00F) == (0x12345678, OKAY)
    assert await host.read(0x001) == (BLOCK_ID, OKAY)
    # unmapped local offsets and windows
    assert (await host.read(0x3F0))[1] == SLVERR
    assert await host.write(0x3F0, 1) == SLVERR
    for window in (12, 13, 40, 63):
        data, resp = await host.read(window << 10)
        assert (data, resp) == (0, SLVERR)
        assert await host.write((window << 10) | 4, 1) == SLVERR


@cocotb.test()
async def test_unit_windows_random(dut):
    host, units = await start(dut, seed=3)
    rng = random.Random(30)
    for _ in range(150):
        window = rng.randint(1, N_WIN)
        offset = rng.randrange(0, 1024, 4)
        addr = (window << 10) | offset
        expected_resp = SLVERR if offset in units.error_offsets else OKAY
        if rng.random() < 0.5:
            value = rng.getrandbits(32)
            assert await host.write(addr, value) == expected_resp
            assert units.log[-1] == (window, 1, offset, value)
        else:
            data, resp = await host.read(addr)
            assert resp == expected_resp
            if resp == OKAY:
                assert data == window_data(window, offset)
            assert units.log[-1][:3] == (window, 0, offset)


@cocotb.test()
async def test_unit_window_without_answer(dut):
    host, units = await start(dut, seed=4)
    units.silent_windows.add(5)
    data, resp = await host.read(5 << 10)
    assert (data, resp) == (0, SLVERR)
    assert await host.write((5 << 10) | 8, 7) == SLVERR
    units.silent_windows.clear()
    assert (await host.read(5 << 10))[1] == OKAY


@cocotb.test()
async def test_read_and_write_outstanding_together(dut):
    host, units = await start(dut, seed=5)
    for round_index in range(20):
        value = 0x1000 + round_index
        write = cocotb.start_soon(host.write(0x00C, value, delays=0))
        read = cocotb.start_soon(host.read((3 << 10) | 0x10, delays=0))
        assert await write == OKAY
        assert await read == (window_data(3, 0x10), OKAY)
        assert await host.read(0x00C) == (value, OKAY)


@cocotb.test()
async def test_interrupts(dut):
    host, _ = await start(dut, seed=6)
    assert await host.write(0x014, 0x0005) == OKAY

    async def pulse(bits):
        await FallingEdge(dut.clk)
        dut.irq_events.value = bits
        await FallingEdge(dut.clk)
        dut.irq_events.value = 0

    await pulse(0x0002)
    await ClockCycles(dut.clk, 3)
    assert await host.read(0x010) == (0x0002, OKAY)
    assert int(dut.irq.value) == 0, "disabled source raised irq"
    await pulse(0x0004)
    await ClockCycles(dut.clk, 3)
    assert int(dut.irq.value) == 1
    assert await host.read(0x018) == (0x0004, OKAY)
    assert await host.write(0x010, 0x0006) == OKAY
    await ClockCycles(dut.clk, 3)
    assert await host.read(0x010) == (0, OKAY)
    assert int(dut.irq.value) == 0


@cocotb.test()
async def test_fiber_interrupt(dut):
    host, _ = await start(dut, seed=8)
    all_sources = (1 << IRQ_W) - 1
    assert await host.write(0x014, 0xFFFFFFFF) == OKAY
    assert await host.read(0x014) == (all_sources, OKAY)
    assert await host.write(0x014, 1 << IRQ_FIBER) == OKAY
    await FallingEdge(dut.clk)
    dut.irq_events.value = (1 << IRQ_FIBER) | 0x0001
    await FallingEdge(dut.clk)
    dut.irq_events.value = 0
    await ClockCycles(dut.clk, 3)
    assert int(dut.irq.value) == 1
    assert await host.read(0x010) == ((1 << IRQ_FIBER) | 0x0001, OKAY)
    assert await host.read(0x018) == (1 << IRQ_FIBER, OKAY)
    assert await host.write(0x010, 1 << IRQ_FIBER) == OKAY
    await ClockCycles(dut.clk, 3)
    assert await host.read(0x010) == (0x0001, OKAY)
    assert int(dut.irq.value) == 0


@cocotb.test()
async def test_interrupt_set_and_clear_same_cycle(dut):
    host, _ = await start(dut, seed=7)
    assert await host.write(0x014, 0x0001) == OKAY
    dut.irq_events.value = 0
    # Raise the event level-wise so that it is present in the clear cycle.
    await FallingEdge(dut.clk)
    dut.irq_events.value = 0x0001
    assert await host.write(0x010, 0x0001) == OKAY
    await FallingEdge(dut.clk)
    dut.irq_events.value = 0
    await ClockCycles(dut.clk, 2)
    status, _ = await host.read(0x010)
    assert status & 1 == 1, "set lost against a same-cycle clear"
    assert int(dut.irq.value) == 1
    assert await host.write(0x010, 0x0001) == OKAY
    await ClockCycles(dut.clk, 2)
    assert await host.read(0x010) == (0, OKAY)
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 0


async def stream_run(dut, rng, records, ready_probability, gaps=(0, 0, 1, 2, 4)):
    """Offers records and collects the stream.

    Returns the offered records by sequence number and the received words."""
    received = []
    received_at = []
    offered = {}
    cycle = [0]
    done = [False]

    async def sink():
        # Sample the handshake after the falling edge, where it is settled for
        # the rising edge that takes it.
        while True:
            await FallingEdge(dut.clk)
            probability = ready_probability(cycle[0]) if callable(ready_probability) else ready_probability
            dut.m_axis_tready.value = 1 if (done[0] or rng.random() < probability) else 0
            await ReadOnly()
            if int(dut.m_axis_tvalid.value) and int(dut.m_axis_tready.value):
                received.append(int(dut.m_axis_tdata.value))
                received_at.append(cycle[0] + 1)
                assert int(dut.m_axis_tlast.value) == 1
            await RisingEdge(dut.clk)
            cycle[0] += 1

    sink_task = cocotb.start_soon(sink())
    offered_at = []
    for seq, (time, channel, flags) in enumerate(records):
        await FallingEdge(dut.clk)
        dut.s_rec_valid.value = 1
        dut.s_rec_time.value = time
        dut.s_rec_channel.value = channel
        dut.s_rec_flags.value = flags
        offered[seq & 0xFFFF] = (time, channel, flags)
        offered_at.append(cycle[0] + 1)
        gap = rng.choice(gaps)
        if gap:
            await FallingEdge(dut.clk)
            dut.s_rec_valid.value = 0
            for _ in range(gap - 1):
                await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.s_rec_valid.value = 0
    done[0] = True
    await ClockCycles(dut.clk, 400)
    sink_task.kill()
    return offered, offered_at, received, received_at


def check_stream(offered, offered_at, received, received_at, capacity):
    """Order, payload, sequence, LOSS marking, and drops only when full."""
    previous = -1
    for word in received:
        seq = word >> 112
        flags = (word >> 104) & 0xFF
        assert seq > previous, f"sequence {seq} after {previous}"
        time, channel, in_flags = offered[seq]
        assert word & ((1 << 94) - 1) == time
        assert (word >> 96) & 0x1F == channel
        assert (word >> 94) & 0x3 == 0 and (word >> 101) & 0x7 == 0
        assert flags & ~FLAG_LOSS == in_flags & ~FLAG_LOSS
        assert bool(flags & FLAG_LOSS) == (seq != previous + 1), f"LOSS flag wrong at {seq}"
        previous = seq
    got = {word >> 112 for word in received}
    dropped = [seq for seq in range(len(offered)) if seq not in got]
    # A record may only be dropped while the stream holds its capacity.
    for seq in dropped:
        at = offered_at[seq]
        accepted_before = sum(1 for s in got if s < seq)
        taken_before = sum(1 for c in received_at if c <= at)
        assert accepted_before - taken_before >= capacity, f"record {seq} dropped with room left"
    return dropped


@cocotb.test()
async def test_stream_backpressure_and_loss(dut):
    host, _ = await start(dut, seed=8)
    rng = random.Random(80)
    records = [(rng.getrandbits(94), rng.randrange(6), rng.choice((0, 1, 2, 8, 9))) for _ in range(600)]
    offered, offered_at, received, received_at = await stream_run(dut, rng, records, 0.3)
    dropped = check_stream(offered, offered_at, received, received_at, 64)
    assert dropped, "the test did not reach overflow"
    assert await host.read(0x028) == (len(dropped), OKAY)
    assert await host.read(0x02C) == (len(records), OKAY)
    assert await host.write(0x028, 0) == OKAY
    assert await host.read(0x028) == (0, OKAY)


@cocotb.test()
async def test_stream_full_rate(dut):
    host, _ = await start(dut, seed=9)
    rng = random.Random(90)
    records = [(rng.getrandbits(94), rng.randrange(6), 0) for _ in range(300)]
    offered, offered_at, received, received_at = await stream_run(dut, rng, records, 1.0, gaps=(0,))
    dropped = check_stream(offered, offered_at, received, received_at, 64)
    assert not dropped
    assert len(received) == len(records)


@cocotb.test()
async def test_stream_disable(dut):
    host, _ = await start(dut, seed=10)
    assert await host.write(0x020, 0) == OKAY
    await FallingEdge(dut.clk)
    dut.s_rec_valid.value = 1
    dut.m_axis_tready.value = 1
    await ClockCycles(dut.clk, 10)
    await FallingEdge(dut.clk)
    dut.s_rec_valid.value = 0
    await ClockCycles(dut.clk, 10)
    assert await host.read(0x02C) == (0, OKAY)
    assert await host.read(0x024) == (0, OKAY)


@cocotb.test()
async def test_reset_in_mid_traffic(dut):
    host, units = await start(dut, seed=11)
    rng = random.Random(110)
    dut.m_axis_tready.value = 0
    for _ in range(20):
        await FallingEdge(dut.clk)
        dut.s_rec_valid.value = 1
        dut.s_rec_time.value = rng.getrandbits(94)
    await FallingEdge(dut.clk)
    dut.s_rec_valid.value = 0
    pending = cocotb.start_soon(host.read((7 << 10) | 0x20, delays=0))
    await ClockCycles(dut.clk, 3)
    pending.kill()
    for name in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
        getattr(dut, f"s_axil_{name}").value = 0
    await reset(dut.clk, dut.rst)
    await ReadOnly()
    assert int(dut.m_axis_tvalid.value) == 0
    assert int(dut.s_axil_bvalid.value) == 0
    assert int(dut.s_axil_rvalid.value) == 0
    await FallingEdge(dut.clk)
    assert await host.read(0x02C) == (0, OKAY)
    assert await host.read(0x024) == (0, OKAY)
    assert await host.read(0x000) == (BLOCK_ID, OKAY)


STREAM_FIFO_RECORDS = 64
STREAM_OUT_RECORDS = 4
RECORD_SPACING = 8


@cocotb.test()
async def test_stream_holds_fifo_and_output_stage(dut):
    host, _ = await start(dut, seed=12, cycles=4000)
    rng = random.Random(120)
    capacity = STREAM_FIFO_RECORDS + STREAM_OUT_RECORDS
    extra = 2
    times = []
    for index in range(capacity + extra):
        ns = index * 1000 + rng.randrange(1000)
        times.append((5 << 46) | (ns << 16) | rng.getrandbits(16))

    # Offer with the sink stalled from reset
    for time in times:
        await FallingEdge(dut.clk)
        dut.s_rec_valid.value = 1
        dut.s_rec_time.value = time
        dut.s_rec_channel.value = 0
        dut.s_rec_flags.value = 0
        await FallingEdge(dut.clk)
        dut.s_rec_valid.value = 0
        for _ in range(RECORD_SPACING - 2):
            await FallingEdge(dut.clk)

    assert await host.read(0x024) == (capacity, OKAY), "STREAM_LEVEL with the sink stalled"
    assert await host.read(0x028) == (extra, OKAY), "STREAM_DROPS with the sink stalled"
    assert await host.read(0x02C) == (len(times), OKAY)

    # Drain
    # The sink samples after the falling edge, where the handshake that the
    # next rising edge takes is already settled.
    await FallingEdge(dut.clk)
    dut.m_axis_tready.value = 1
    received = []
    for _ in range(2 * capacity):
        await ReadOnly()
        if int(dut.m_axis_tvalid.value):
            received.append(int(dut.m_axis_tdata.value))
        await FallingEdge(dut.clk)

    assert len(received) == capacity, f"{len(received)} records left the stream"
    for seq, word in enumerate(received):
        assert word >> 112 == seq, f"record {seq} has sequence {word >> 112}"
        assert word & ((1 << 94) - 1) == times[seq], f"time of record {seq}"
        assert (word >> 94) & ((1 << 18) - 1) == 0, f"channel, flags or zero bits of record {seq}"
    assert await host.read(0x024) == (0, OKAY)


REG_STREAM_LEVEL = 0x024
SEQ_SHIFT = 112


class StreamLevelLog:
    """Samples the stream's level and handshakes in every cycle.

    Each entry is taken after the falling edge, so it holds the level left by
    the last rising edge and the offer and transfer that the next one takes.
    """

    def __init__(self, dut):
        self.dut = dut
        self.entries = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            level = int(dut.stream_level.value)
            offered = bool(int(dut.s_rec_valid.value))
            taken = None
            if int(dut.m_axis_tvalid.value) and int(dut.m_axis_tready.value):
                taken = int(dut.m_axis_tdata.value) >> SEQ_SHIFT
            self.entries.append((level, offered, taken))

    def check(self):
        # A record was accepted exactly when it left the stream, so the log
        # must end with the stream drained.
        self.task.kill()
        taken = [seq for _, _, seq in self.entries if seq is not None]
        accepted = set(taken)
        assert len(accepted) == len(taken), "a record left the stream twice"
        waiting = 0
        next_seq = 0
        for cycle, (level, offered, seq) in enumerate(self.entries):
            assert level == waiting, f"stream level {level} in cycle {cycle} with {waiting} records waiting"
            if offered:
                waiting += next_seq in accepted
                next_seq = (next_seq + 1) & 0xFFFF
            if seq is not None:
                waiting -= 1
        assert waiting == 0, f"{waiting} records still waiting at the end of the log"


@cocotb.test()
async def test_stream_level_with_read_in_flight(dut):
    host, _ = await start(dut, seed=13, cycles=4000)
    rng = random.Random(130)
    log = StreamLevelLog(dut)
    records = 30

    # Fill with the sink stalled from reset
    for index in range(records):
        await FallingEdge(dut.clk)
        dut.s_rec_valid.value = 1
        dut.s_rec_time.value = (index << 16) | rng.getrandbits(16)
        dut.s_rec_channel.value = 0
        dut.s_rec_flags.value = 0
        await FallingEdge(dut.clk)
        dut.s_rec_valid.value = 0
        for _ in range(RECORD_SPACING - 2):
            await FallingEdge(dut.clk)
    assert await host.read(REG_STREAM_LEVEL) == (records, OKAY)

    # One transfer at each offset from a level read, so that the read meets
    # the record on its way into the output stage
    waiting = records
    for offset in range(8):
        read = cocotb.start_soon(host.read(REG_STREAM_LEVEL, delays=0))
        for _ in range(offset + 1):
            await FallingEdge(dut.clk)
        dut.m_axis_tready.value = 1
        await FallingEdge(dut.clk)
        dut.m_axis_tready.value = 0
        level, resp = await read
        assert resp == OKAY
        assert level in (waiting, waiting - 1), \
            f"STREAM_LEVEL read {level} around the transfer of one of {waiting} records"
        waiting -= 1
        await ClockCycles(dut.clk, RECORD_SPACING)
        assert await host.read(REG_STREAM_LEVEL) == (waiting, OKAY)

    # Drain
    await FallingEdge(dut.clk)
    dut.m_axis_tready.value = 1
    await ClockCycles(dut.clk, 2 * records)
    log.check()


def ready_phases(cycle):
    # stalled, toggling and draining in turn
    phase = cycle % 2000
    if phase < 600:
        return 0.15
    if phase < 1400:
        return 0.5
    return 0.9


@cocotb.test()
async def test_stream_level_random(dut):
    host, _ = await start(dut, seed=14, cycles=20000)
    rng = random.Random(140)
    log = StreamLevelLog(dut)
    records = [(rng.getrandbits(94), rng.randrange(6), 0) for _ in range(1500)]
    offered, offered_at, received, received_at = await stream_run(dut, rng, records, ready_phases)
    dropped = check_stream(offered, offered_at, received, received_at, STREAM_FIFO_RECORDS)
    assert dropped, "the test did not reach overflow"
    log.check()
    assert await host.read(REG_STREAM_LEVEL) == (0, OKAY)
