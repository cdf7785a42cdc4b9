import cocotb

from board import OscillatorA
from board_bench import PulseMonitor
from timebase import FINE_PER_NS, NS_PER_S, P_PS
from tod import TimeOfDay
from top_bench import CSR, TOD, TopBench, host_step, tod_snapshot

INTERVAL_CYCLES = 4800
FINE_PER_S = NS_PER_S * FINE_PER_NS
UTC_SECONDS = 1_800_000_000

# TOD REGISTERS
EVENTS = TOD + 0x008
INTERVAL = TOD + 0x030
INTERVAL_ACTIVE = TOD + 0x034
SKIP_TOTAL = TOD + 0x078


def output(k, offset):
    return TOD + 0x100 + 32 * k + offset


def intervals_to_second(leave):
    # Whole intervals that bring a time to `leave` intervals before its next second.
    def count(time_fine):
        return (FINE_PER_S - time_fine % FINE_PER_S) // (10_000 * FINE_PER_NS) - leave
    return count


async def check_snapshots(bench, model, count):
    failures = []
    for _ in range(count):
        await bench.cycles.wait(bench.rng.randint(50, 3000))
        coarse, time = await tod_snapshot(bench)
        expected = model.fine(coarse)
        if time != expected:
            failures.append(f"snapshot at cycle {coarse}: {time}, model {expected} "
                            f"({time - expected:+d} fine units)")
    return failures


@cocotb.test()
async def test_tod_nominal_snapshots(dut):
    bench = TopBench(dut, watchdog=100_000)
    await bench.reset()
    model = TimeOfDay()
    failures = await check_snapshots(bench, model, 12)
    assert not failures, "\n".join(failures)


@cocotb.test()
async def test_utc_step_after_reset(dut):
    # A step of whole seconds, whole intervals and a remainder to UTC.
    bench = TopBench(dut, watchdog=200_000)
    await bench.reset()
    model = TimeOfDay()
    remainder = 3_217 * FINE_PER_NS + 0x2B5C
    applied = await host_step(bench, model, UTC_SECONDS, 99_990, remainder)
    await bench.cycles.fall(applied + 200)
    events = await bench.read(EVENTS)
    status = await bench.read(CSR + 0x010)
    failures = await check_snapshots(bench, model, 6)
    if not events & 0x4:
        failures.append(f"EVENTS {events:#x} without step done")
    if events & 0x3:
        failures.append(f"EVENTS {events:#x} with an error")
    if not status & (1 << 10):
        failures.append(f"irq_status {status:#x} without step_done")
    assert not failures, "\n".join(failures)


@cocotb.test()
async def test_step_whole_intervals_utc_past_second(dut):
    # UTC is 0.3 s past a second at T = 0. Whole seconds and 30,000 whole
    # intervals move time and grid together, so ticks keep their cycles. A
    # second step of whole intervals brings T near the next second, where an
    # output with the interval as period shows the ticks.
    bench = TopBench(dut, watchdog=200_000)
    await bench.reset()
    model = TimeOfDay()
    applied = await host_step(bench, model, UTC_SECONDS, 30_000, 0)
    await bench.cycles.fall(applied + 200)
    failures = await check_snapshots(bench, model, 4)
    applied = await host_step(bench, model, 0, intervals_to_second(4), 0)
    await bench.cycles.fall(applied + 20)
    clock = OscillatorA()
    monitor = PulseMonitor(dut, bench.cycles, clock, bench.n_out).start()
    await bench.write(output(0, 0x00), 10_000)
    await bench.write(output(0, 0x10), 1)
    start = bench.cycles.now()
    await bench.cycles.wait(9 * INTERVAL_CYCLES)
    pulses = monitor.pulses[0]
    if len(pulses) < 4:
        failures.append(f"{len(pulses)} pulses on output 0")
    for index, (cycle, code, _) in enumerate(pulses):
        target = (UTC_SECONDS + 1) * FINE_PER_S + index * 10_000 * FINE_PER_NS
        expected = model.pulse(target, start)
        if (cycle, code) != expected:
            failures.append(f"pulse {index}: cycle {cycle} code {code}, model {expected}")
        if cycle % INTERVAL_CYCLES:
            failures.append(f"pulse {index} at cycle {cycle}, off the tick grid")
    failures += await check_snapshots(bench, model, 2)
    assert not failures, "\n".join(failures)


@cocotb.test()
async def test_pulse_second_rollover_fine_delay(dut):
    # Targets a fraction of a nanosecond past whole seconds and whole
    # intervals, so the pulse cycle lies in the previous nanosecond or
    # second and the fine delay carries across the rollover.
    bench = TopBench(dut, watchdog=200_000)
    await bench.reset()
    model = TimeOfDay()
    applied = await host_step(bench, model, UTC_SECONDS, 99_996, 0)
    await bench.cycles.fall(applied + 20)
    clock = OscillatorA()
    monitor = PulseMonitor(dut, bench.cycles, clock, bench.n_out).start()
    fractions = [0x0001, 0x4000, 0x8000, 0xFFFF, 0x2222, 0xC000, 0xE000, 0x0800][: bench.n_out]
    starts = []
    for k, fraction in enumerate(fractions):
        await bench.write(output(k, 0x00), 10_000)
        await bench.write(output(k, 0x04), 0)
        await bench.write(output(k, 0x08), fraction)
        await bench.write(output(k, 0x0C), 3)
        await bench.write(output(k, 0x10), 1)
        starts.append(bench.cycles.now())
    await bench.cycles.wait(4 * INTERVAL_CYCLES + 500)
    failures = []
    for k, fraction in enumerate(fractions):
        pulses = monitor.pulses[k]
        if len(pulses) < 3:
            failures.append(f"output {k}: {len(pulses)} pulses")
        for index, (cycle, code, leave_ps) in enumerate(pulses):
            target = (UTC_SECONDS + 1) * FINE_PER_S + fraction + index * 10_000 * FINE_PER_NS
            expected = model.pulse(target, starts[k])
            if (cycle, code) != expected:
                failures.append(f"output {k} pulse {index}: cycle {cycle} code {code}, "
                                f"model {expected}")
                continue
            # Against true time: the instant at which an ideal A-driven ToD
            # reaches the target.
            ideal_ps = clock.edge_time(cycle) + (target - model.fine(cycle)) / 65.536
            if abs(leave_ps - ideal_ps) > P_PS / 512 + 0.1:
                failures.append(f"output {k} pulse {index}: {leave_ps - ideal_ps:+.2f} ps "
                                "from the target")
    skips = await bench.read(SKIP_TOTAL)
    if skips:
        failures.append(f"SKIP_TOTAL {skips}")
    assert not failures, "\n".join(failures)


@cocotb.test()
async def test_interval_change_short(dut):
    # 10 us to 20 us and back, at whole-second ticks.
    bench = TopBench(dut, watchdog=400_000)
    await bench.reset()
    model = TimeOfDay()
    applied = await host_step(bench, model, UTC_SECONDS, 99_994, 0)
    await bench.cycles.fall(applied + 100)
    await bench.write(INTERVAL, 20)
    second_cycle = model.tick_cycles([(UTC_SECONDS + 1) * FINE_PER_S])[0]
    clock = OscillatorA()
    monitor = PulseMonitor(dut, bench.cycles, clock, bench.n_out).start()
    await bench.write(output(0, 0x00), 10_000)
    await bench.write(output(0, 0x10), 1)
    failures = []
    if await bench.read(INTERVAL_ACTIVE) != 10:
        failures.append("interval changed before the whole second")
    await bench.cycles.fall(second_cycle + 10)
    active = await bench.read(INTERVAL_ACTIVE)
    if active != 20:
        failures.append(f"INTERVAL_ACTIVE {active} after the whole second")
    await bench.write(INTERVAL, 10)
    await bench.cycles.fall(second_cycle + 3 * 9600)
    if await bench.read(INTERVAL_ACTIVE) != 20:
        failures.append("interval went back before the next whole second")
    assert not failures, "\n".join(failures)


@cocotb.test()
async def test_interval_refused(dut):
    bench = TopBench(dut, watchdog=100_000)
    await bench.reset()
    failures = []
    for value in (0, 9, 7, 30, 1_000_001, 2_000_000):
        await bench.write(EVENTS, 0xF)
        await bench.write(INTERVAL, value)
        events = await bench.read(EVENTS)
        if not events & 1:
            failures.append(f"interval {value}: no config error")
        if await bench.read(INTERVAL) != 10:
            failures.append(f"interval {value} kept")
    assert not failures, "\n".join(failures)


@cocotb.test()
async def test_pulses_follow_rate(dut):
    # A rate of 2^-18 moves the time of day by about 38 ps an interval
    # against A. Every output must pulse where the steered time reaches its
    # target, cycle and fine code alike.
    bench = TopBench(dut, watchdog=200_000)
    await bench.reset()
    model = TimeOfDay()
    applied = await host_step(bench, model, UTC_SECONDS, 99_996, 0)
    await bench.cycles.fall(applied + 20)
    rate = 1 << 30
    await bench.write(TOD + 0x038, rate)
    model.set_rate(applied + INTERVAL_CYCLES, rate)
    clock = OscillatorA()
    monitor = PulseMonitor(dut, bench.cycles, clock, bench.n_out).start()
    fractions = [0x0001, 0x4000, 0x8000, 0xFFFF, 0x2222, 0xC000, 0xE000, 0x0800][: bench.n_out]
    starts = []
    for k, fraction in enumerate(fractions):
        await bench.write(output(k, 0x00), 10_000)
        await bench.write(output(k, 0x08), fraction)
        await bench.write(output(k, 0x10), 1)
        starts.append(bench.cycles.now())
    await bench.cycles.wait(5 * INTERVAL_CYCLES)
    failures = []
    for k, fraction in enumerate(fractions):
        pulses = monitor.pulses[k]
        if len(pulses) < 3:
            failures.append(f"output {k}: {len(pulses)} pulses")
        for index, (cycle, code, _) in enumerate(pulses):
            target = (UTC_SECONDS + 1) * FINE_PER_S + fraction + index * 10_000 * FINE_PER_NS
            expected = model.pulse(target, starts[k])
            if (cycle, code) != expected:
                failures.append(f"output {k} pulse {index}: cycle {cycle} code {code}, "
                                f"model {expected}")
    assert not failures, "\n".join(failures)
