import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from cal_bench import UNCAL
from dnl import build_table, histogram
from dnl_host import load_table
from fiber_bench import CONTROL, FIB, STATUS, RxDriver
from board_bench import LoopbackPath
from fiber_run import FE_LATENCY_PS, FiberRun
from lbk import LoopbackModel
from loopback_bench import lbk_channel
from records import check_stream
from timebase import P_PS, signed
from top_bench import LBK

THETA_BOUND_PS = 40.0       # linear code table with 20% bin spread, 3 ps station noise
THETA_CAL_BOUND_PS = 15.0   # the same with the code tables of the model
LOOPBACK_GAINS = (2, 5)
LOOPBACK_PATH_PS = 3000.0
LOOPBACK_EPOCHS = 6
LIVE_HALF_CYCLES = 150      # live window each side of the station's mark
DROP_COUNTERS = ("tx_skip", "rx_crc", "rx_length", "rx_type", "rx_phy", "rx_restart",
                 "queue_full", "stale", "duplicate", "no_mark", "multi_mark", "stepped",
                 "outlier")


def summary(run, port, expected, errors):
    return (f"port {port}: {len(expected)} exchanges in the model, "
            f"{len(run.seen[port])} results read, theta against the station's true offset "
            f"{np.sqrt(np.mean(errors ** 2)) if len(errors) else float('nan'):.2f} ps rms, "
            f"{np.abs(errors).max() if len(errors) else float('nan'):.2f} ps max")


async def check_ports(run, dut, ports, bound_ps, first_valid_tag=None):
    """Marks, frames and register results of every port against the model,
    theta against the truth, and every exchange accepted."""
    failures = run.failures
    for port in ports:
        expected = run.expected(port)
        run.check_marks(port, run.grids)
        run.check_frame_results(port, expected)
        run.check_register_results(port, expected)
        errors = run.theta_errors_ps(port, expected)
        dut._log.info(summary(run, port, expected, errors))
        if len(errors) == 0:
            failures.append(f"port {port}: no valid result")
        elif np.abs(errors).max() > bound_ps:
            failures.append(f"port {port}: theta {np.abs(errors).max():.1f} ps from the truth")
    return failures


@cocotb.test()
async def test_exchanges_4km(dut):
    # A station behind 4 km of fibre on every port, A0 written as the true
    # asymmetry, back-pressure on transmit and gaps on receive. Every mark,
    # frame and result against the model, theta against the true offset.
    run = FiberRun(dut, seed=81, watchdog=20 * 4800)
    await run.start()
    await run.run(12)
    ports = range(run.bench.n_fib)
    failures = await check_ports(run, dut, ports, THETA_BOUND_PS)
    for port in ports:
        counts = await run.counters(port)
        dut._log.info(f"port {port}: counters {counts}")
        for name in DROP_COUNTERS:
            if counts[name]:
                failures.append(f"port {port}: {name} counted {counts[name]}")
        if counts["accepted"] < 6:
            failures.append(f"port {port}: {counts['accepted']} exchanges accepted in 12 epochs")
        if not await run.registers[port].read(STATUS) & 1:
            failures.append(f"port {port}: link not up")
    failures += run.board.errors
    assert not failures, "\n".join(failures[:20])


@cocotb.test()
async def test_user_burst_before_station_mark(dut):
    # Every user channel fires at its full rate in the 600 cycles before each
    # station mark reaches its front end, and once more in the three cycles
    # just before it, so the mark meets a full merge backlog. No exchange is
    # lost, and every user record leaves once and in order.
    run = FiberRun(dut, seed=82, watchdog=20 * 4800, stream_ready=0.95)
    bench = run.bench
    stamp = run.stamp
    offered = [0]
    deliver = run.board._deliver

    def deliver_with_burst(port, true_ps, exchange):
        deliver(port, true_ps, exchange)
        cycle = stamp.clock.first_edge_at_or_after(true_ps)
        offered[0] += stamp.user_events(cycle - 600, cycle - 4, spacing=32)
        for channel in range(bench.n_in):
            stamp.driver.pin_event(channel, stamp.clock.edge_time(cycle - 1 - channel % 3)
                                   + 0.3 * P_PS)
            offered[0] += 1

    run.board.link.deliver_mark = deliver_with_burst
    await run.start()
    await run.run(12)
    ports = range(bench.n_fib)
    failures = await check_ports(run, dut, ports, THETA_BOUND_PS)
    for port in ports:
        counts = await run.counters(port)
        dut._log.info(f"port {port}: counters {counts}")
        for name in DROP_COUNTERS + ("mark_unpaired",):
            if counts[name]:
                failures.append(f"port {port}: {name} counted {counts[name]}")
        marks_back = sum(1 for _, strobe in run.board.returns[port] if strobe.driven is not None)
        if counts["accepted"] < marks_back - 2:
            failures.append(f"port {port}: {counts['accepted']} accepted of {marks_back} marks")
    stamp.stream.ready = 1.0
    await bench.cycles.wait(800)
    stamp.expect_driven()
    user = [record for record in stamp.stream.records if record.channel < bench.n_in]
    stream_failures, text = check_stream(stamp.model, user, await stamp.stream_drops())
    driven = sum(1 for strobe in stamp.driver.driven
                 if strobe.kind == "live" and strobe.channel < bench.n_in)
    dut._log.info(f"{driven} user events driven of {offered[0]} placed, {text}, "
                  f"{len(stamp.stream.records) - len(user)} other records on the stream")
    failures += stream_failures + run.board.errors + stamp.stream.errors
    assert not failures, "\n".join(failures[:20])


@cocotb.test()
async def test_fiber_channel_calibration(dut):
    # Code tables built by the model from 2^16 uniform hits are loaded into
    # every fiber channel and swapped in, each channel's loopback latency is
    # loaded, and the exchanges then equal the model's with those tables.
    # Port 0's channel then runs the loopback tracker with its live window
    # around the station's mark: every injection is a sample, the tracker
    # follows the model, and the injections never take the mark's place.
    run = FiberRun(dut, seed=83, watchdog=40 * 4800, spread=0.5)
    bench = run.bench
    stamp = run.stamp
    rng = np.random.default_rng(83)
    failures = run.failures
    fiber_mask = sum(1 << channel for channel in run.fiber_channels)

    async def load_tables():
        for channel in run.fiber_channels:
            interpolator = stamp.interpolators[channel]
            codes = [interpolator.code(delay) for delay in rng.uniform(0.0, P_PS, 1 << 16)]
            table = build_table(histogram(codes), 16)
            await load_table(bench, channel, table)
            stamp.model.tables[channel] = table
            stamp.model.uncal[channel] = False
        uncal = await bench.read(UNCAL)
        if uncal & fiber_mask:
            failures.append(f"UNCAL {uncal:#x} after the tables of the fiber channels")

    await run.start(prepare=load_tables)
    await run.run(8)
    await check_ports(run, dut, range(bench.n_fib), THETA_CAL_BOUND_PS)

    # LOOPBACK ON PORT 0
    channel = run.fiber_channels[0]
    table = stamp.model.tables[channel]
    model = LoopbackModel(bench.n_ch, *LOOPBACK_GAINS)
    path_fine = int(round(LOOPBACK_PATH_PS * 65.536))
    model.path[channel] = path_fine
    tracker = model.trackers[channel]
    initial = stamp.latency_fine[channel]
    tracker.load(initial)
    exchange = run.stations[0].exchanges[-1]
    tick = run.grids[exchange.tag][1]
    arrival = stamp.clock.first_edge_at_or_after(exchange.mark_back_ps) - tick
    window_start = (arrival - LIVE_HALF_CYCLES) % 4800
    loopback = LoopbackPath(dut, bench.cycles, stamp.clock, stamp.driver, LOOPBACK_PATH_PS).start()
    await bench.write(lbk_channel(0x100, channel), window_start)
    await bench.write(lbk_channel(0x180, channel), 2 * LIVE_HALF_CYCLES)
    await bench.write(lbk_channel(0x200, channel), initial)
    await bench.write(LBK + 0x004, LOOPBACK_GAINS[0] | LOOPBACK_GAINS[1] << 8)
    await bench.write(lbk_channel(0x080, channel), path_fine)
    await bench.write(LBK + 0x000, 1 << channel)
    before = await run.counters(0)
    handled = 0
    injections = 0
    for _ in range(LOOPBACK_EPOCHS):
        await run.run(1)
        pulses = loopback.pulses[handled:]
        handled = len(loopback.pulses)
        for cycle, pulse_channel, code, strobe in pulses:
            injections += 1
            if pulse_channel != channel:
                failures.append(f"injection on channel {pulse_channel}")
                continue
            expected_code = model.expected_code(channel)
            if code != expected_code:
                failures.append(f"loopback code {code}, model {expected_code}")
            returns = [(strobe.coarse, strobe.code)] if strobe.driven is not None else []
            kind, _ = model.injection(channel, code, cycle, returns, table)
            if kind != "sample":
                failures.append(f"loopback return at cycle {cycle} was {kind}")
            offset = (cycle - run.tick) % 4800
            if (offset - window_start) % 4800 < 2 * LIVE_HALF_CYCLES:
                failures.append(f"injection {offset} cycles after the tick, inside the live window")
        estimate = signed(await bench.read(lbk_channel(0x280, channel)), 32)
        drift = signed(await bench.read(lbk_channel(0x300, channel)), 32)
        in_use = await bench.read(lbk_channel(0x380, channel))
        expected = (tracker.estimate, tracker.drift, tracker.register)
        if (estimate, drift, in_use) != expected:
            failures.append(f"estimate, drift, in use {(estimate, drift, in_use)}, model {expected}")
    loopback_counts = {name: await bench.read(LBK + 0x020 + 4 * index)
                       for index, name in enumerate(("samples", "collisions", "missing", "skipped"))}
    after = await run.counters(0)
    dut._log.info(f"port 0 loopback: {injections} injections, counters {loopback_counts}, "
                  f"latency in use {tracker.in_use / 65.536:.2f} ps against "
                  f"{FE_LATENCY_PS:.2f} ps, exchanges accepted {after['accepted'] - before['accepted']}")
    if injections < LOOPBACK_EPOCHS - 1:
        failures.append(f"{injections} injections in {LOOPBACK_EPOCHS} epochs")
    if loopback_counts["collisions"] or loopback_counts["missing"]:
        failures.append(f"loopback counters {loopback_counts}")
    for name in ("no_mark", "multi_mark", "mark_unpaired"):
        if after[name] != before[name]:
            failures.append(f"port 0: {name} moved from {before[name]} to {after[name]} "
                            f"under loopback")
    if after["accepted"] - before["accepted"] < LOOPBACK_EPOCHS - 2:
        failures.append(f"port 0: {after['accepted'] - before['accepted']} exchanges accepted "
                        f"in {LOOPBACK_EPOCHS} loopback epochs")
    failures += run.board.errors + loopback.errors
    assert not failures, "\n".join(failures[:20])


@cocotb.test()
async def test_interval_10_to_20us(dut):
    # Our time is stepped to 100 us before a whole second, the interval is
    # then changed from 10 to 20 us at that second, and the exchanges go on
    # at the new interval, each against the model.
    run = FiberRun(dut, seed=84, watchdog=60 * 4800)
    await run.start()
    await run.run(2)
    await run.request_step(100_000 - 13)
    await run.run(2)
    await run.request_interval(20)
    await run.run(10)
    await run.run(6)
    failures = run.failures
    if run.interval_us != 20:
        failures.append(f"interval {run.interval_us} us in the model at the end")
    active = await run.bench.read(0x0400 + 0x034)
    if active != 20:
        failures.append(f"INTERVAL_ACTIVE {active}")
    ports = range(run.bench.n_fib)
    await check_ports(run, dut, ports, THETA_BOUND_PS)
    after = [tag for tag, (grid, tick) in run.grids.items() if grid % (20_000 * 65536) == 0
             and grid >= 10**9 * 65536]
    for port in ports:
        valid_after = [tag for tag in run.seen[port] if tag in after
                       and run.seen[port][tag]["flags"] & 1]
        counts = await run.counters(port)
        dut._log.info(f"port {port}: {len(valid_after)} valid results at 20 us, counters {counts}")
        if len(valid_after) < 2:
            failures.append(f"port {port}: {len(valid_after)} valid results after the change")
    failures += run.board.errors
    assert not failures, "\n".join(failures[:20])


@cocotb.test()
async def test_step_of_our_time(dut):
    # A forward step of three intervals while exchanges are in flight. The
    # jumped marks are not issued, every reply in flight across the step is
    # dropped (no receive mark of its generation, or stepped), and the
    # exchanges after it give theta against the stepped time.
    run = FiberRun(dut, seed=85, watchdog=40 * 4800)
    await run.start()
    await run.run(6)
    await run.request_step(3)
    await run.run(10)
    ports = range(run.bench.n_fib)
    failures = await check_ports(run, dut, ports, THETA_BOUND_PS)
    step_tick, moved = run.steps[0]
    for port in ports:
        counts = await run.counters(port)
        tags = [fields["tag"] for _, fields, _ in run.board.link.masters[port] if fields]
        jumped = [tag for tag in range(min(tags), max(tags)) if tag not in tags]
        in_flight = [exchange.tag for exchange in run.stations[port].exchanges
                     if run.board.link.marks[port] and exchange.tag in run.grids
                     and run.grids[exchange.tag][1] < step_tick
                     and exchange.first_byte_ps > run.stamp.clock.edge_time(step_tick + 7)]
        dut._log.info(f"port {port}: tags {tags}, jumped {jumped}, in flight {in_flight}, "
                      f"counters {counts}")
        if len(jumped) != 3:
            failures.append(f"port {port}: {len(jumped)} marks jumped, expected 3")
        dropped = counts["stepped"] + counts["no_mark"]
        if dropped != len(in_flight):
            failures.append(f"port {port}: {dropped} replies dropped (stepped or no mark), "
                            f"{len(in_flight)} in flight across the step")
        published_in_flight = [tag for tag in in_flight if tag in run.seen[port]]
        if published_in_flight:
            failures.append(f"port {port}: results of {published_in_flight} published")
    failures += run.board.errors
    assert not failures, "\n".join(failures[:20])


@cocotb.test()
async def test_reset_mid_exchange(dut):
    # Reset while master frames are being sent and replies are on their way,
    # with a fiber register read issued in the first cycle after reset. No
    # mark or byte leaves during reset, every port is back at its reset
    # values, and a reply that arrives after it is ignored uncounted. A new
    # start then brings every link up again.
    run = FiberRun(dut, seed=86, watchdog=40 * 4800)
    bench = run.bench
    await run.start()
    await run.run(5, read=False)
    failures = run.failures

    # Middle of port 0's master frame
    mark_cycle = run.stamp.tod.pulse(run.mark_target(run.grid + 10_000 * 65536, 0), run.tick)[0]
    await bench.cycles.fall(mark_cycle + 15)
    last_reply = run.board.rx.sent[0][-1][1] if run.board.rx.sent[0] else None
    run.stop()
    leaks = []

    async def watch():
        edges = 0
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.rst.value):
                continue
            edges += 1
            if edges > 1 and (int(dut.fib_mark_pulse.value) or int(dut.m_fib_tx_valid.value)):
                leaks.append(edges)

    watcher = cocotb.start_soon(watch())
    # The cycle that the first edge sampling rst high ends may still hold
    # the levels from before, so the watch counts from the edge after it.
    await bench.cycles.reset(3)
    data, response = await bench.host.read(FIB + CONTROL, first_cycle=1)
    if bench.host.handshakes.get("ar", 0) < 1:
        failures.append("read issued in cycle 1 taken before e_2")
    if (data, response) != (0, 0):
        failures.append(f"CONTROL read in cycle 1: {data:#x} resp {response}")
    watcher.cancel()
    if leaks:
        failures.append(f"mark or byte during reset in cycles {leaks[:4]}")

    # A late reply of the old exchange
    late = RxDriver(dut, bench.cycles, bench.n_fib).start()
    if last_reply is not None:
        late.schedule(0, bench.cycles.now() + 5, last_reply)
    marks = 0
    for _ in range(300):
        await bench.cycles.next_fall()
        marks += int(dut.fib_mark_pulse.value != 0) + int(dut.m_fib_tx_valid.value != 0)
    if marks:
        failures.append(f"{marks} cycles with a mark or a byte from disabled ports")
    for port in range(bench.n_fib):
        counts = await run.counters(port)
        if any(counts.values()):
            failures.append(f"port {port}: counters after reset {counts}")
        status = await run.registers[port].read(STATUS)
        if status & 0xFFFF:
            failures.append(f"port {port}: STATUS {status:#x} after reset")
    late.stop()

    # A fresh start on the same clock
    again = FiberRun(dut, seed=87, watchdog=None, bench=bench)
    await again.start()
    await again.run(10)
    for port in range(bench.n_fib):
        if not await again.registers[port].read(STATUS) & 1:
            failures.append(f"port {port}: link not up after the new start")
    await check_ports(again, dut, range(bench.n_fib), THETA_BOUND_PS)
    failures += again.failures + again.board.errors
    assert not failures, "\n".join(failures[:20])
