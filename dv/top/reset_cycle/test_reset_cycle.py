import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

from axil import RESP_OKAY
from cycles import SAMPLE_BEFORE_RISE_PS
from fiber_bench import IRQ_STATUS, STATUS, STATUS_LINK_UP
from fiber_run import FiberRun
from reset_levels import RESET_LEVELS, ports_off_level, reset_misses
from testbench import CLOCK_PERIOD_PS, start_watchdog
from timebase import Record
from top_bench import CSR, DNL, LBK, SRV, TOD, TSC, TopBench

ID = 0x534B4430
SCRATCH = CSR + 0x00C
STREAM_SEQ = CSR + 0x02C
INTERVAL_CYCLES = 4800
SPI_DIV_SLOW = 255                   # a DAC frame of 12,495 cycles
LINK_EPOCHS = 8                      # most epochs for every link to come up


def misses(dut, reset_cycle, cycle_label):
    return [f"{cycle_label}: {miss}" for miss in reset_misses(dut, reset_cycle)]


async def before_rise(reference):
    # Just ahead of the next rising edge, where a handshake is decided.
    # reference is the time of any earlier rising edge.
    now = int(get_sim_time("ps"))
    target = (reference + ((now - reference) // CLOCK_PERIOD_PS + 1) * CLOCK_PERIOD_PS
              - SAMPLE_BEFORE_RISE_PS)
    if target <= now:
        target += CLOCK_PERIOD_PS
    await Timer(target - now, unit="ps")


async def hold_reset(dut, length, failures, label, on_fall=None):
    """Raise rst at the current falling edge and hold it for `length`
    sampling edges. Checks every port rule just ahead of each rising edge
    from the first reset cycle to the cycle in which rst falls, and returns
    the time of e_0. `on_fall` runs at the falling edge of cycle 0, after
    rst is dropped."""
    dut.rst.value = 1
    e0_time = None
    for index in range(1, length + 1):
        await RisingEdge(dut.clk)
        edge = int(get_sim_time("ps"))
        if index == length:
            e0_time = edge
            await FallingEdge(dut.clk)
            dut.rst.value = 0
            if on_fall is not None:
                on_fall()
            await before_rise(edge)
            failures += misses(dut, index, f"{label} cycle 0")
        else:
            await before_rise(edge)
            failures += misses(dut, index, f"{label} reset cycle {index}")
    return e0_time


def hold_requests(dut):
    # Every request valid and every response ready, through reset.
    dut.s_axil_araddr.value = CSR + 0x000
    dut.s_axil_awaddr.value = SCRATCH
    dut.s_axil_wdata.value = 0x5A5AA5A5
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_arvalid.value = 1
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1
    dut.s_axil_bready.value = 1
    dut.s_axil_rready.value = 1
    dut.m_axis_tready.value = 1


def log_before_first_edge(dut):
    # No rule applies before the first edge that samples rst, so the drawn
    # values are only logged, each code with the strobe that qualifies it.
    off = ports_off_level(dut)
    dut._log.info(f"ports off their reset level before the first edge: {off}")
    for rule in RESET_LEVELS:
        if rule.strobe is not None and rule.port in off:
            strobe = getattr(dut, rule.strobe).value
            dut._log.info(f"{rule.port} off its level with {rule.strobe}={strobe}")


# FIRST RESET FROM RANDOM STATE
@cocotb.test()
async def test_first_reset_from_random_start(dut):
    # The clock starts low, so the first rising edge already samples rst
    # high and every flop before it holds its random start value.
    failures = []
    dut.rst.value = 1
    dut.clk.value = 0
    dut.tdc_valid.value = 0
    dut.tdc_code.value = 0
    hold_requests(dut)
    await Timer(CLOCK_PERIOD_PS // 4, unit="ps")
    Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps", impl="gpi").start(start_high=False)
    start_watchdog(dut.clk, 20_000)
    await Timer(CLOCK_PERIOD_PS // 2 - SAMPLE_BEFORE_RISE_PS, unit="ps")
    log_before_first_edge(dut)
    e0_time = await hold_reset(dut, 3, failures, "first")
    taken = await watch_held_requests(dut, e0_time, failures, "first")
    dut._log.info(f"requests held across the release taken at {taken}")
    assert not failures, "\n".join(failures[:40])


async def watch_held_requests(dut, e0_time, failures, label, limit=200):
    """With every request held across the release, records the edge at which
    each handshake completes. Nothing may complete before e_2, the read must
    return the identifier and the write must be accepted with OKAY."""
    taken = {}
    read_data = None
    write_response = None
    for _ in range(limit):
        await before_rise(e0_time)
        edge = (int(get_sim_time("ps")) + SAMPLE_BEFORE_RISE_PS - e0_time) // CLOCK_PERIOD_PS
        for channel in ("ar", "aw", "w"):
            if (channel not in taken and int(getattr(dut, f"s_axil_{channel}valid").value)
                    and int(getattr(dut, f"s_axil_{channel}ready").value)):
                taken[channel] = edge
        if "r" not in taken and int(dut.s_axil_rvalid.value):
            taken["r"] = edge
            read_data = (int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value))
        if "b" not in taken and int(dut.s_axil_bvalid.value):
            taken["b"] = edge
            write_response = int(dut.s_axil_bresp.value)
        await FallingEdge(dut.clk)
        for channel in ("ar", "aw", "w"):
            if channel in taken:
                getattr(dut, f"s_axil_{channel}valid").value = 0
        if len(taken) == 5:
            break
    dut.s_axil_bready.value = 0
    dut.s_axil_rready.value = 0
    for channel, edge in taken.items():
        if edge < 2:
            failures.append(f"{label}: {channel} handshake at e_{edge}, before e_2")
    for channel in ("ar", "aw", "w", "r", "b"):
        if channel not in taken:
            failures.append(f"{label}: {channel} handshake missing {limit} cycles after reset")
    if read_data is not None and read_data != (ID, RESP_OKAY):
        failures.append(f"{label}: held read returned {read_data[0]:#x} resp {read_data[1]}")
    if write_response is not None and write_response != RESP_OKAY:
        failures.append(f"{label}: held write answered {write_response}")
    return {channel: f"e_{edge}" for channel, edge in taken.items()}


# RESET IN MID-TRAFFIC
class Traffic:
    """Activity on every port before a reset: a calibration holding
    fe_cal_sel, loopback injections, a slow DAC frame, records waiting on
    the stream, outputs with wide pulses and a host response waiting."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut

    async def strobes(self, first_cycle, count, channels, spacing=24):
        dut, cycles = self.dut, self.bench.cycles
        cycle = first_cycle
        for index in range(count):
            channel = channels[index % len(channels)]
            await cycles.fall(cycle)
            dut.tdc_valid.value = 1 << channel
            dut.tdc_code.value = (self.bench.rng.randrange(256)) << (8 * channel)
            await cycles.fall(cycle + 1)
            dut.tdc_valid.value = 0
            dut.tdc_code.value = 0
            cycle += spacing
        return cycle

    async def outputs_near_second(self):
        # A step of whole intervals to a few tens of microseconds before the
        # first second, then outputs of 1 us period with 400-cycle pulses.
        bench = self.bench
        tick = (bench.cycles.now() // INTERVAL_CYCLES + 1) * INTERVAL_CYCLES
        await bench.cycles.fall(tick + 100)
        for offset, value in ((0x050, 0), (0x054, 0), (0x058, 99_996), (0x05C, 0), (0x060, 0)):
            await bench.write(TOD + offset, value)
        await bench.write(TOD + 0x000, 2)
        for k in range(bench.n_out):
            await bench.write(TOD + 0x100 + 32 * k, 1_000)
            await bench.write(TOD + 0x10C + 32 * k, 400)
        await bench.cycles.fall(tick + INTERVAL_CYCLES + 100)
        for k in range(bench.n_out):
            await bench.write(TOD + 0x110 + 32 * k, 1)

    async def setup(self):
        bench = self.bench
        user = (1 << bench.n_in) - 1
        await bench.write(SRV + 0x24, SPI_DIV_SLOW)
        await bench.write(TSC + 0x000, user)
        await bench.write(LBK + 0x000, user)
        await bench.write(DNL + 0x004, 1 << bench.b_channel)
        await bench.write(CSR + 0x014, 0xFFFFFFFF)
        await bench.write(SRV + 0x00, 1)


async def wait_for(bench, condition, limit):
    for _ in range(limit):
        await bench.cycles.next_fall()
        if condition():
            return True
    return False


async def after_reset(bench, e0_time, failures, label, held):
    """Checks the block after a reset in mid-traffic: the requests held
    across the release (or a read issued in cycle 1), the stream silent with
    tready high, the sequence number back at zero and fresh records
    numbered from zero."""
    dut = bench.dut
    bench.cycles.origin = e0_time
    bench.host.aborted = False
    dut.m_axis_tready.value = 1
    if held:
        await watch_held_requests(dut, e0_time, failures, label)
        bench.host.idle()
    else:
        data, response = await bench.host.read(CSR + 0x000, first_cycle=1)
        if bench.host.handshakes.get("ar", 0) < 1:
            failures.append(f"{label}: read issued in cycle 1 taken at "
                            f"e_{bench.host.handshakes['ar'] + 1}")
        if (data, response) != (ID, RESP_OKAY):
            failures.append(f"{label}: read in cycle 1 returned {data:#x} resp {response}")
        response = await bench.host.write(SCRATCH, 0x600D)
        if response != RESP_OKAY or await bench.read(SCRATCH) != 0x600D:
            failures.append(f"{label}: scratch write after reset not kept")

    # Nothing of the old traffic may leave.
    seen = []
    for _ in range(600):
        await bench.cycles.before_rise()
        if int(dut.m_axis_tvalid.value):
            seen.append(Record(int(dut.m_axis_tdata.value)))
        await bench.cycles.next_fall()
    if seen:
        failures.append(f"{label}: {len(seen)} records left after reset, first {seen[0]}")
    sequence = await bench.read(STREAM_SEQ)
    if sequence != 0:
        failures.append(f"{label}: stream_seq {sequence} after reset")

    # Fresh records are numbered from zero.
    await bench.write(TSC + 0x000, 1)
    records = []

    async def collect():
        while True:
            await bench.cycles.before_rise()
            if int(dut.m_axis_tvalid.value) and int(dut.m_axis_tready.value):
                records.append(Record(int(dut.m_axis_tdata.value)))
            await bench.cycles.next_fall()

    collector = cocotb.start_soon(collect())
    await Traffic(bench).strobes(bench.cycles.now() + 10, 6, [0], spacing=40)
    await bench.cycles.wait(400)
    collector.cancel()
    sequences = [record.seq for record in records]
    if sequences != list(range(6)):
        failures.append(f"{label}: fresh records numbered {sequences}, expected 0 to 5")
    if any(record.flags & 0x4 for record in records):
        failures.append(f"{label}: LOSS set on a fresh record")
    await bench.write(TSC + 0x000, 1 << bench.b_channel)


async def reset_into(bench, length, failures, label, held):
    dut = bench.dut

    def release():
        bench.host.abort()
        if held:
            hold_requests(dut)

    e0_time = await hold_reset(dut, length, failures, label, on_fall=release)
    await after_reset(bench, e0_time, failures, label, held)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    # Four resets of one to four cycles, each raised while a DAC frame, a
    # calibration, stalled records, a host response and, in two rounds,
    # output pulses are active. After each, requests are either held across
    # the release or issued in cycle 1.
    bench = TopBench(dut, seed=71, watchdog=600_000)
    await bench.reset()
    failures = []
    traffic = Traffic(bench)
    rounds = (
        ("dac frame, read response waiting", 1, True, False),
        ("dac frame, write response waiting", 2, False, False),
        ("outputs pulsing, read response waiting", 4, True, True),
        ("outputs pulsing, write response waiting", 1, False, True),
    )
    for label, length, held, outputs in rounds:
        await traffic.setup()
        if outputs:
            await traffic.outputs_near_second()
        # The servo requests a code every epoch from the second tick, and
        # the slow SPI clock keeps each frame open for most of an interval.
        await bench.cycles.fall(max(bench.cycles.now() + 1, 2 * INTERVAL_CYCLES + 100))

        # Records wait on a stalled stream.
        dut.m_axis_tready.value = 0
        await traffic.strobes(bench.cycles.now() + 2, 8, list(range(bench.n_in)))
        await bench.cycles.wait(60)

        # A response waits for its ready.
        if "write" in label:
            dut.s_axil_awaddr.value = SCRATCH
            dut.s_axil_wdata.value = 0x1234
            dut.s_axil_wstrb.value = 0xF
            dut.s_axil_awvalid.value = 1
            dut.s_axil_wvalid.value = 1
            await wait_for(bench, lambda: int(dut.s_axil_bvalid.value), 100)
            dut.s_axil_awvalid.value = 0
            dut.s_axil_wvalid.value = 0
            response = "s_axil_bvalid"
        else:
            dut.s_axil_araddr.value = CSR + 0x000
            dut.s_axil_arvalid.value = 1
            await wait_for(bench, lambda: int(dut.s_axil_rvalid.value), 100)
            dut.s_axil_arvalid.value = 0
            response = "s_axil_rvalid"

        wanted = {"dac_cs_n", "m_axis_tvalid", "fe_cal_sel", response}
        if outputs:
            wanted.add("pps_pulse")
        ready = await wait_for(bench, lambda: wanted <= set(ports_off_level(dut)),
                               4 * INTERVAL_CYCLES)
        active = ports_off_level(dut)
        dut._log.info(f"{label}: reset at cycle {bench.cycles.now()} with "
                      f"{', '.join(active)} active")
        if not ready:
            failures.append(f"{label}: {', '.join(sorted(wanted - set(active)))} not active "
                            "when reset came")
        await reset_into(bench, length, failures, label, held)
    assert not failures, "\n".join(failures[:40])


@cocotb.test()
async def test_reset_on_loopback_pulse(dut):
    # Injections of user channels are placed at the same cycles of every
    # quiet epoch after reset. Once three epochs agree, reset is raised so
    # that its first sampling edge starts the cycle of the next predicted
    # pulse, and in a second round the cycle before it.
    bench = TopBench(dut, seed=72, watchdog=200_000)
    await bench.reset()
    failures = []
    for lead in (0, 1):
        label = f"loopback, reset {lead} cycles ahead"
        await bench.write(LBK + 0x000, (1 << bench.n_in) - 1)
        offsets = []
        for epoch in (2, 3, 4):
            start = epoch * INTERVAL_CYCLES
            await bench.cycles.fall(start)
            seen = []
            for _ in range(INTERVAL_CYCLES):
                await bench.cycles.before_rise()
                if int(dut.lbk_pulse.value):
                    seen.append(bench.cycles.now() - start)
                await bench.cycles.next_fall()
            offsets.append(seen)
        dut._log.info(f"{label}: pulses at epoch offsets {offsets}")
        if not offsets[0] or any(seen != offsets[0] for seen in offsets):
            failures.append(f"{label}: pulses not at fixed epoch offsets: {offsets}")
            break
        target = 5 * INTERVAL_CYCLES + offsets[0][-1]
        await bench.cycles.fall(target - 1 - lead)
        await reset_into(bench, 3, failures, label, True)
    assert not failures, "\n".join(failures[:40])


# ONE-CYCLE RESET WITH THE LINKS UP
async def links_up(run, failures, label):
    status = []
    for epoch in range(1, LINK_EPOCHS + 1):
        await run.run(1, read=False)
        status = [await run.registers[port].read(STATUS) for port in range(run.bench.n_fib)]
        if all(value & STATUS_LINK_UP for value in status):
            run.bench.dut._log.info(f"{label}: every link up after {epoch} epochs")
            return True
    failures.append(f"{label}: STATUS {[hex(value) for value in status]} after {LINK_EPOCHS} epochs")
    return False


async def ports_cleared(run, failures, label):
    for port in range(run.bench.n_fib):
        registers = run.registers[port]
        status = await registers.read(STATUS)
        irq_status = await registers.read(IRQ_STATUS)
        counts = await run.counters(port)
        if status & 0xFFFF or irq_status:
            failures.append(f"{label}: port {port} STATUS {status:#x} IRQ_STATUS {irq_status:#x}")
        if any(counts.values()):
            failures.append(f"{label}: port {port} counters {counts}")


@cocotb.test()
async def test_one_cycle_reset_links_up(dut):
    # Exchanges on every fiber port until each link is up, then rst high for
    # exactly one cycle at a point of the epoch drawn from the seed. The first
    # round issues a read in cycle 1, the second holds requests across the
    # release. Each round starts the links afresh.
    run = FiberRun(dut, seed=73, watchdog=30 * INTERVAL_CYCLES)
    bench = run.bench
    failures = []
    for held in (False, True):
        label = f"one-cycle reset, {'requests held' if held else 'read in cycle 1'}"
        if held:
            run = FiberRun(dut, seed=74, watchdog=None, bench=bench)
        await run.start()
        if not await links_up(run, failures, label):
            break
        offset = bench.rng.randrange(2, INTERVAL_CYCLES + 2)
        await run.run(1, read=False, until=offset)
        dut._log.info(f"{label}: reset {offset} cycles after the tick with every link up")

        def release(run=run, held=held):
            run.stop()
            run.board.rx.idle()
            dut.tdc_valid.value = 0
            bench.host.abort()
            if held:
                hold_requests(dut)

        e0_time = await hold_reset(dut, 1, failures, label, on_fall=release)
        await after_reset(bench, e0_time, failures, label, held)
        await ports_cleared(run, failures, label)
    assert not failures, "\n".join(failures[:40])
