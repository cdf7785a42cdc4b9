import cocotb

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
