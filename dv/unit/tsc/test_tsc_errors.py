import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from testbench import start_watchdog
from tsc_bench import REG_CONFIG, REG_STATUS, TscBench
from tsc_model import FLAG_COLLIDE, PERIOD_FINE, tod

STATUS_OVERFLOW = 1 << 0
STATUS_LATE = 1 << 1
STATUS_STRAY = 1 << 2


async def start(dut, seed):
    bench = TscBench(dut, seed=seed)
    await bench.start()
    bench.enable_all()
    await bench.reg_idle()
    await bench.run(200)
    return bench


@cocotb.test()
async def late_record(dut):
    """A corrected record behind the watermark sets LATE and still leaves once."""
    start_watchdog(dut.clk, 10000)
    bench = await start(dut, 19)
    late_time = tod(bench.t0, bench.cycle - 100)
    bench.forced[bench.cycle + 1] = (0, late_time, False)
    await bench.run(60)
    assert bench.out["stream"] == [(0, late_time, 0)], bench.out["stream"]
    status, _ = await bench.read(REG_STATUS)
    assert status == STATUS_LATE, f"status {status:#x}"
    assert not await bench.write(REG_STATUS, STATUS_LATE)
    status, _ = await bench.read(REG_STATUS)
    assert status == 0


@cocotb.test()
async def stray_gate(dut):
    """A record tagged in a gate with no gate open is a plain live record."""
    start_watchdog(dut.clk, 10000)
    bench = await start(dut, 21)
    time = tod(bench.t0, bench.cycle)
    bench.forced[bench.cycle + 1] = (1, time, True)
    await bench.run(100)
    assert bench.out["stream"] == [(1, time, 0)], bench.out["stream"]
    assert not bench.out["decisions"]
    status, _ = await bench.read(REG_STATUS)
    assert status == STATUS_STRAY, f"status {status:#x}"


@cocotb.test()
async def overflow(dut):
    """Records held far ahead of the watermark fill the buffer: the head is
    pushed out, OVERFLOW sets, and every record still leaves exactly once."""
    start_watchdog(dut.clk, 20000)
    bench = await start(dut, 22)
    config, _ = await bench.read(REG_CONFIG)
    depth = (config >> 8) & 0xFF
    ahead = 1500 * PERIOD_FINE
    times = []
    base = bench.cycle + 1
    for k in range(depth + 10):
        time = tod(bench.t0, bench.cycle) + ahead - 1000 * k
        times.append(time)
        bench.forced[base + k] = (2, time, False)
    await bench.run(depth + 10 + 1700)
    got = [t for _, t, _ in bench.out["stream"]]
    assert sorted(got) == sorted(times), f"{len(got)} records out of {len(times)}"
    status, _ = await bench.read(REG_STATUS)
    assert status & STATUS_OVERFLOW, f"status {status:#x}"
    assert not any(f & FLAG_COLLIDE for _, _, f in bench.out["stream"])


class PopMonitor:
    """Counts arrivals at a full buffer by the kind of pop in that cycle."""

    def __init__(self, dut):
        self.reorder = dut.u_buffer.u_reorder
        self.depth = int(self.reorder.DEPTH.value)
        self.natural = 0
        self.forced = 0
        self.task = cocotb.start_soon(self.watch(dut.clk))

    async def watch(self, clk):
        # The cells insert a record one cycle after it reaches the reorder
        # inputs, so the input stage is the arrival that meets the full row.
        while True:
            await RisingEdge(clk)
            await ReadOnly()
            reorder = self.reorder
            if int(reorder.in_valid_reg.value) and int(reorder.level_reg.value) == self.depth:
                if int(reorder.natural_pop.value):
                    self.natural += 1
                elif int(reorder.forced_pop.value):
                    self.forced += 1


def fill_and_press(bench, depth, first, ahead, pressed):
    """depth records held far ahead, then one record a cycle at the full
    buffer. Every third one lies ahead of the watermark and is pushed out by
    the next arrival (a forced pop); the others are late, due at once, and
    leave in the cycle of the next arrival (a natural pop)."""
    times = []
    for k in range(depth):
        time = tod(bench.t0, bench.cycle) + ahead - 1000 * k
        times.append(time)
        bench.forced[first + k] = (2, time, False)
    for k in range(pressed):
        cycle = first + depth + k
        if k % 3 == 0:
            time = tod(bench.t0, cycle) + 20 * PERIOD_FINE
        else:
            time = tod(bench.t0, cycle) - 40 * PERIOD_FINE
        times.append(time)
        bench.forced[cycle] = (3, time, False)
    return times


@cocotb.test()
async def full_arrival_at_pop(dut):
    """A record arriving at a full buffer in a natural or forced pop cycle
    takes a free slot: every record leaves exactly once."""
    start_watchdog(dut.clk, 20000)
    bench = await start(dut, 24)
    monitor = PopMonitor(dut)
    config, _ = await bench.read(REG_CONFIG)
    depth = (config >> 8) & 0xFF
    times = fill_and_press(bench, depth, bench.cycle + 1, 1500 * PERIOD_FINE, 150)
    await bench.run(depth + 150 + 1700)
    got = [t for _, t, _ in bench.out["stream"]]
    assert sorted(got) == sorted(times), f"{len(got)} records out of {len(times)}"
    dut._log.info("arrivals at a full buffer: %d at natural pops, %d at forced pops",
                  monitor.natural, monitor.forced)
    assert monitor.natural > 0, "no arrival at a full buffer in a natural pop"
    assert monitor.forced > 0, "no arrival at a full buffer in a forced pop"
    status, _ = await bench.read(REG_STATUS)
    assert status & STATUS_OVERFLOW, f"status {status:#x}"


@cocotb.test()
async def reset_then_full(dut):
    """Reset with the buffer full and records in flight, then fill it again
    past full: no slot is handed out twice and every record after the reset
    leaves exactly once."""
    start_watchdog(dut.clk, 20000)
    bench = await start(dut, 25)
    config, _ = await bench.read(REG_CONFIG)
    depth = (config >> 8) & 0xFF
    fill_and_press(bench, depth, bench.cycle + 1, 1500 * PERIOD_FINE, 40)
    await bench.run(depth + 20)
    await bench.restart()
    bench.enable_all()
    await bench.reg_idle()
    monitor = PopMonitor(dut)
    times = fill_and_press(bench, depth, bench.cycle + 1, 1500 * PERIOD_FINE, 150)
    await bench.run(depth + 150 + 1700)
    got = [t for _, t, _ in bench.out["stream"]]
    assert sorted(got) == sorted(times), f"{len(got)} records out of {len(times)}"
    assert monitor.natural > 0 and monitor.forced > 0, (monitor.natural, monitor.forced)


@cocotb.test()
async def first_arrival_after_reset(dut):
    """Corrected records on every cycle from the end of reset: the first one
    taken reaches the buffer three cycles after reset and finds a free slot,
    and every taken record leaves exactly once. The watermark is still
    filling then, so the arrival contract does not hold."""
    start_watchdog(dut.clk, 10000)
    bench = TscBench(dut, seed=30)
    await bench.start()
    placed = []

    async def watch_place():
        # Each rising edge starts the next cycle of the bench's count.
        for cycle in range(1, 8):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.u_buffer.s_valid.value):
                placed.append(cycle)

    cocotb.start_soon(watch_place())
    times = []
    for cycle in range(0, 40):
        time = tod(bench.t0, cycle) + 3 * PERIOD_FINE + 1000 * (cycle % 3)
        bench.forced[cycle] = (cycle % bench.n_in, time, False)
        times.append(time)
    await bench.run(400)
    # The record of cycle 0 is ignored, and the first one taken is placed
    # in cycle 3.
    assert placed and placed[0] == 3, f"placed in cycles {placed}"
    got = [t for _, t, _ in bench.out["stream"]]
    assert sorted(got) == sorted(times[1:]), f"{len(got)} records out of {len(times) - 1}"
