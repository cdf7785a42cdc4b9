import random

import cocotb

import twt
from timebase import TIME_WRAP
from twt_bench import (DECISION_SLACK, RESULT_CYCLES, Station, TwtBench, fine_of_ns)

ENABLE, CAL = 1, 2
ALL_IRQ = 0xF
FAULT_ROWS = ["phy", "restart", "phy_restart", "short", "long", "one_byte", "stray", "type", "crc",
              "queue", "stale", "dup", "no_mark", "multi_mark", "stepped", "early_mark"]
RANDOM_FAULTS = [row for row in FAULT_ROWS if row != "queue"] + [
    "hold", "late", "drop", "station_step", "no_reading"]


async def started(dut, **kwargs):
    bench = TwtBench(dut, **kwargs)
    await bench.start()
    return bench


def enable(bench, ports=None, control=ENABLE, phase_ns=100):
    for port in range(bench.n_fib) if ports is None else ports:
        bench.port_reg(port, twt.REG_IRQ_ENABLE, ALL_IRQ)
        bench.port_reg(port, twt.REG_PHASE, phase_ns)
        bench.port_reg(port, twt.REG_CONTROL, control)


def model_counter(bench, port, name):
    return bench.model.ports[port].counters[name]




async def finish(bench):
    bench.check_counters()
    for port in range(bench.n_fib):
        bench.port_reg(port, twt.REG_STATUS, label="STATUS")
        bench.port_reg(port, twt.REG_IRQ_STATUS, label="IRQ_STATUS")
        bench.port_reg(port, twt.REG_A0_LO, label="A0_LO")
        bench.port_reg(port, twt.REG_A0_HI, label="A0_HI")
    await bench.drain()
    bench.expect()
    bench.scenario(bench.frames_checked or not any(p.counters["TX_FRAMES"] for p in bench.model.ports),
             "master frames compared")


@cocotb.test()
async def registers(dut):
    """Reset values, SLVERR, field widths, shadowing, counter clears and an
    access in the first cycle after reset."""
    bench = await started(dut)
    offsets = sorted(twt.readable_offsets())
    for port in range(4):
        for offset in offsets:
            bench.port_reg(port, offset, label=f"reset value port {port}")
        for offset in (0x03C, 0x064, 0x07C, 0x0CC, 0x0FC):
            bench.port_reg(port, offset, label="unlisted offset")
    await bench.drain()
    for port in range(bench.n_fib):
        for offset, data in ((twt.REG_WIN_BEFORE, 0x12345), (twt.REG_WIN_AFTER, 0xFFFF1234),
                             (twt.REG_RTT_GATE, 0xDEADBEEF), (twt.REG_CAL_GATE, 0x8000_0001),
                             (twt.REG_LINK_TIMEOUT, 0), (twt.REG_IRQ_ENABLE, 0xFF),
                             (twt.REG_CONTROL, 0x1F00)):
            bench.port_reg(port, offset, data)
            bench.port_reg(port, offset, label="read back")
        bench.port_reg(port, twt.REG_LINK_TIMEOUT, 0x1FF)
        bench.port_reg(port, twt.REG_LINK_TIMEOUT, label="LINK_TIMEOUT 8 bits")
        for offset in (twt.REG_STATUS, twt.REG_RESULT_TAG, 0x044, 0x060):
            bench.port_reg(port, offset, 0xFFFF_FFFF)
            bench.port_reg(port, offset, label="read-only after a write")
        for offset in (twt.REG_PHASE, twt.REG_TX_DELAY, twt.REG_R, twt.REG_GNSS_BIAS,
                       twt.REG_A0_LO, twt.REG_A0_HI):
            bench.port_reg(port, offset, 0xC000_0000 | (port << 8) | offset)
            bench.port_reg(port, offset, label="shadowed, before the tick")
    await bench.epochs(1)
    await bench.epochs(1)
    for port in range(bench.n_fib):
        for offset in (twt.REG_PHASE, twt.REG_TX_DELAY, twt.REG_R, twt.REG_GNSS_BIAS,
                       twt.REG_A0_LO, twt.REG_A0_HI):
            bench.port_reg(port, offset, label="shadowed, after the tick")
        bench.port_reg(port, twt.REG_PHASE, 100)
        bench.port_reg(port, twt.REG_A0_HI, 0)
        bench.port_reg(port, twt.REG_A0_LO, 0)
        bench.port_reg(port, twt.REG_A0_HI, 0)
        bench.port_reg(port, twt.REG_R, 0)
        bench.port_reg(port, twt.REG_TX_DELAY, 0)
        bench.port_reg(port, twt.REG_RTT_GATE, 65536)
        bench.port_reg(port, twt.REG_WIN_BEFORE, 2000)
        bench.port_reg(port, twt.REG_WIN_AFTER, 500)
        bench.port_reg(port, twt.REG_LINK_TIMEOUT, 4)
        bench.port_reg(port, twt.REG_CONTROL, ENABLE)
    await bench.epochs(4)
    for port in range(bench.n_fib):
        bench.port_reg(port, twt.COUNTER_OFFSET["TX_FRAMES"], 0x5A5A)
        bench.port_reg(port, twt.COUNTER_OFFSET["RX_FRAMES"], 0)
        bench.port_reg(port, twt.REG_IRQ_STATUS, 0x5)
    bench.check_counters()
    await bench.drain()
    bench.scenario(model_counter(bench, 0, "ACCEPTED") >= 2, "exchanges before the clears")
    await bench.run(700)
    await bench.reset(access={"addr": twt.REG_CONTROL, "data": None, "label": "first access",
                              "check": True, "store": None})
    for offset in offsets:
        bench.port_reg(bench.n_fib - 1, offset, label="after reset")
    await bench.drain()
    await finish(bench)


@cocotb.test()
async def exchanges(dut):
    """Clean exchanges on every port: frames, results, link up, counters."""
    bench = await started(dut, seed=2)
    for port, station in enumerate(bench.stations):
        bench.stations[port] = Station(bench.rng, d_ms_ns=80 + 20 * port, d_sm_ns=90 + 20 * port,
                                       theta_ns=-300 + 170 * port)
    for port in range(bench.n_fib):
        bench.port_reg(port, twt.REG_TX_DELAY, 1000 + port)
        bench.port_reg(port, twt.REG_R, -(1 << 28) + port * 12345)
    enable(bench)
    for _ in range(8):
        await bench.epochs(1)
    for port in range(bench.n_fib):
        bench.scenario(bench.model.ports[port].link_up, f"link of port {port} up")
        bench.scenario(model_counter(bench, port, "ACCEPTED") >= 6, f"exchanges of port {port}")
    await finish(bench)


@cocotb.test()
async def reply_table(dut):
    """Every row of the reply table on port 0, clean traffic on the others."""
    bench = await started(dut, seed=3)
    bench.port_reg(0, twt.REG_WIN_BEFORE, 100)
    enable(bench)
    await bench.epochs(3)
    for row in FAULT_ROWS:
        tag = bench.epoch + 1
        if row == "queue":
            # two replies held back and sent with the third fill the reply queue
            bench.stations[0].faults[tag & 0xFFFF] = ["hold"]
            bench.stations[0].faults[(tag + 1) & 0xFFFF] = ["hold"]
            await bench.epochs(2)
        else:
            bench.stations[0].faults[tag & 0xFFFF] = [row]
        await bench.epochs(1)
        bench.check_counters(0)
    # our own slew
    await bench.next_epoch()
    bench.at(bench.tick_cycle(200), lambda now: bench.set_slewing(True))
    bench.at(bench.tick_cycle(1000), lambda now: bench.set_slewing(False))
    await bench.epochs(1)
    await bench.epochs(1)
    await bench.next_epoch()
    bench.at(bench.tick_cycle(20), lambda now: bench.set_slewing(True))
    bench.at(bench.tick_cycle(300), lambda now: bench.set_slewing(False))
    await bench.epochs(2)
    # our step between a mark and its reply
    await bench.next_epoch()
    bench.at(bench.tick_cycle(150), lambda now: bench.step_time(fine_of_ns(300)))
    await bench.epochs(2)
    # a receive mark with no reply, then five that overflow the mark queue
    bench.at(bench.tick_cycle(1000), lambda now: bench.send_record(0, bench.fine(bench.cycle)))
    await bench.epochs(2)
    for index in range(5):
        bench.at(bench.cycle + 10 + 4 * index,
                 lambda now: bench.send_record(0, bench.fine(bench.cycle)))
    await bench.epochs(2)
    for name in ("RX_PHY", "RX_RESTART", "RX_LENGTH", "RX_TYPE", "RX_CRC", "QUEUE_FULL", "STALE",
                 "DUPLICATE", "NO_MARK", "MULTI_MARK", "STEPPED", "MARK_UNPAIR"):
        bench.scenario(model_counter(bench, 0, name) >= 1, f"{name} counted")
    bench.scenario(model_counter(bench, 0, "RX_LENGTH") == 3, "short, long and one-byte frames")
    bench.scenario(model_counter(bench, 0, "RX_PHY") == 2, "a PHY error, also in a cut frame")
    bench.scenario(model_counter(bench, 0, "STEPPED") >= 4,
                   "station flag, slew at decision, slew at mark, step in the exchange")
    await finish(bench)


def read_a0(bench, port, store):
    bench.port_reg(port, twt.REG_A0_LO, store=store, label="A0_LO")
    bench.port_reg(port, twt.REG_A0_HI, store=store, label="A0_HI")


@cocotb.test()
async def f1_sum_then_updates(dut):
    """A0 after the sum phase is the mean of its 2^K samples, then each
    update pulls it by 2^-K of the difference."""
    bench = await started(dut, seed=4)
    k = 2
    for station in bench.stations:
        station.reading_noise = 3000
    enable(bench, control=ENABLE | CAL | k << 8)
    history = {port: [] for port in range(bench.n_fib)}
    for _ in range(10):
        await bench.epochs(1)
        for port in range(bench.n_fib):
            store = []
            read_a0(bench, port, store)
            formed = sum(1 for index, _ in bench.model.samples if index == port)
            history[port].append((formed, store))
        await bench.drain()
    count = 1 << k
    for port in range(bench.n_fib):
        samples = [value for index, value in bench.model.samples if index == port]
        bench.scenario(len(samples) >= count + 4, f"sum phase and updates on port {port}")
        bench.scenario(all(abs(value) < twt.SAMPLE_LIMIT for value in samples), "samples in range")
        checked = 0
        for formed, store in history[port]:
            if formed < count:
                continue
            a0 = twt.signed(store[1] << 32 | store[0], 64)
            # A0 as float64 statistics: the mean of the first 2^K samples,
            # then each update with weight 2^-K. Each floor loses under one unit.
            expected = twt.expected_offset(samples[:formed], k)
            updates = formed - count
            assert abs(a0 - expected) < updates + 1, \
                f"port {port}: A0 {a0} after {formed} samples, float64 {expected:.3f}"
            checked += 1
        bench.scenario(checked >= 4, f"A0 compared after the sum phase and its updates on port {port}")
    await finish(bench)


@cocotb.test()
async def f2_reading_ahead(dut):
    """The reply to exchange n carries the station's reading of epoch n+1,
    and one sample still forms per epoch."""
    bench = await started(dut, seed=5)
    for station in bench.stations:
        station.reading_ahead = 1
        station.reading_noise = 1000
    enable(bench, control=ENABLE | CAL | 1 << 8)
    await bench.epochs(3)
    counts = []
    for _ in range(5):
        await bench.epochs(1)
        counts.append(model_counter(bench, 0, "SAMPLES"))
        bench.port_reg(0, twt.COUNTER_OFFSET["SAMPLES"], label="SAMPLES")
    steps = [b - a for a, b in zip(counts, counts[1:])]
    bench.scenario(steps == [1] * len(steps), f"one sample per epoch, model formed {steps}")
    await finish(bench)


@cocotb.test()
async def f3_steps_and_restart(dut):
    """A step in acquisition at either end forms no sample, and sixteen gate
    rejections in a row restart the calibration."""
    bench = await started(dut, seed=6)
    for station in bench.stations:
        station.reading_noise = 500
    for port in range(bench.n_fib):
        bench.port_reg(port, twt.REG_CAL_GATE, fine_of_ns(50))
    enable(bench, control=ENABLE | CAL | 1 << 8)
    await bench.epochs(4)
    before = model_counter(bench, 0, "SAMPLES")
    # our step in acquisition, at the start of an epoch
    await bench.next_epoch()
    bench.set_gnss_mode(1)
    bench.at(bench.tick_cycle(20), lambda now: bench.step_time(fine_of_ns(700)))
    await bench.epochs(1)
    bench.set_gnss_mode(0)
    await bench.next_epoch()
    # the pm unit calls the reading usable; the generations still differ
    bench.reading_usable = True
    bench.at(bench.tick_cycle(20), lambda now: bench.step_time(fine_of_ns(300)))
    await bench.epochs(1)
    bench.reading_usable = None
    # a station step between its reading and the exchange, then the station
    # in acquisition
    for station in bench.stations:
        station.faults[(bench.epoch + 1) & 0xFFFF] = ["station_step"]
    await bench.epochs(1)
    for station in bench.stations:
        station.usable = False
    await bench.epochs(1)
    for station in bench.stations:
        station.usable = True
    await bench.epochs(1)
    formed = model_counter(bench, 0, "SAMPLES") - before
    bench.scenario(formed == 1, f"steps formed {formed} samples in five epochs, one clean")
    # sixteen rejections in a row
    for station in bench.stations:
        station.reading_offset = fine_of_ns(200)
    for _ in range(18):
        await bench.epochs(1)
    bench.scenario(bench.model.ports[0].irq_status & twt.IRQ_CAL_RESTART, "calibration restarted")
    await bench.epochs(2)
    await finish(bench)


@cocotb.test()
async def f4_late_reply(dut):
    """A late reply while the link is down does not bring it up, and while
    it is up it is an outlier."""
    bench = await started(dut, seed=7)
    enable(bench)
    await bench.next_epoch()
    first = bench.epoch & 0xFFFF
    for station in bench.stations:
        station.faults[(first + 1) & 0xFFFF] = ["late"]
    await bench.epochs(1)
    await bench.epochs(1)
    bench.scenario(not bench.model.ports[0].link_up, "link still down after the late reply")
    await bench.epochs(1)
    bench.scenario(not bench.model.ports[0].link_up, "link still down after the reply after it")
    await bench.epochs(2)
    bench.scenario(bench.model.ports[0].link_up, "link up on two clean exchanges")
    for station in bench.stations:
        station.faults[(bench.epoch + 1) & 0xFFFF] = ["late"]
    await bench.epochs(3)
    bench.scenario(model_counter(bench, 0, "OUTLIER") == 1, "one outlier")
    bench.scenario(bench.model.ports[0].link_up, "link stayed up")
    await finish(bench)


@cocotb.test()
async def saturation(dut):
    """Saturated differences, RTT, DIFF and A, and PROD not formed."""
    bench = await started(dut, seed=14)
    second = twt.FINE_PER_NS * 10**9
    limits = [(40_000 * second, 0), (20_000 * second, 20_000 * second), (0, 0), (0, -3_000 * second)]
    for port in range(bench.n_fib):
        bench.stations[port].t2_bias, bench.stations[port].t3_bias = limits[port]
    bench.port_reg(2, twt.REG_A0_LO, (twt.D_MAX - 5) & twt.MASK32)
    bench.port_reg(2, twt.REG_A0_HI, (twt.D_MAX - 5) >> 32)
    bench.port_reg(2 % bench.n_fib, twt.REG_R, (1 << 31) - 1)
    bench.port_reg(0, twt.REG_RTT_GATE, twt.MASK32)
    enable(bench, control=ENABLE | CAL)
    await bench.epochs(4)
    for port in range(bench.n_fib):
        bench.scenario(bench.model.ports[port].result["flags"] & twt.FLAG_SAT, f"SAT on port {port}")
    bench.scenario(model_counter(bench, 0, "SAMPLES") == 0, "no sample from a saturated result")
    await finish(bench)


@cocotb.test()
async def calibration_controls(dut):
    """K = 0, CAL cleared in a sum phase, a host A0 during updates and
    samples out of range."""
    bench = await started(dut, seed=15)
    for station in bench.stations:
        station.reading_noise = 800
    controls = [ENABLE | CAL, ENABLE | CAL | 3 << 8, ENABLE | CAL | 1 << 8, ENABLE | CAL | 31 << 8]
    for port in range(bench.n_fib):
        bench.port_reg(port, twt.REG_IRQ_ENABLE, ALL_IRQ)
        bench.port_reg(port, twt.REG_PHASE, 100)
        bench.port_reg(port, twt.REG_CONTROL, controls[port])
    await bench.epochs(4)
    bench.port_reg(1, twt.REG_CONTROL, ENABLE | 3 << 8)
    if bench.n_fib > 2:
        bench.stations[3].reading_offset = 1 << 46
    await bench.epochs(1)
    bench.port_reg(1, twt.REG_CONTROL, ENABLE | CAL | 2 << 8)
    await bench.epochs(4)
    bench.port_reg(0, twt.REG_A0_LO, 12345)
    bench.port_reg(0, twt.REG_A0_HI, 0)
    await bench.epochs(3)
    bench.scenario(bench.model.ports[1].calibrated, "port 1 calibrated after its second sum phase")
    if bench.n_fib > 2:
        bench.scenario(model_counter(bench, 3, "CAL_REJECT") >= 2, "samples out of range")
    await finish(bench)


@cocotb.test()
async def long_window(dut):
    """WIN_AFTER above 32,768 ns, with the receive mark near the window end."""
    bench = await started(dut, seed=16, epoch_cycles=17_000)
    for station in bench.stations:
        station.turn = fine_of_ns(33_000)
        station.lead = fine_of_ns(32_900)
    for port in range(bench.n_fib):
        bench.port_reg(port, twt.REG_WIN_AFTER, 33_000)
    enable(bench)
    await bench.epochs(3)
    for port in range(bench.n_fib):
        bench.scenario(bench.model.ports[port].link_up, f"link of port {port} up")
    await finish(bench)


@cocotb.test()
async def tag_wrap(dut):
    """Tags run past 2^16 with the link up."""
    bench = await started(dut, seed=8, first_epoch=65531, start_sec=(1 << 48) - 1,
                          start_ns=999_993_000)
    enable(bench, control=ENABLE | CAL)
    await bench.epochs(9)
    bench.scenario(bench.epoch > 65536 + 2, "tags wrapped")
    bench.scenario(bench.history[-1][0] >> 46 == 0, "seconds wrapped past 2^48")
    bench.scenario(bench.model.ports[0].link_up, "link up across the wrap")
    bench.scenario(model_counter(bench, 0, "OUTLIER") == 0, "no outlier")
    await finish(bench)


@cocotb.test()
async def t1_wrap(dut):
    """A transmit delay of 20 us carries t1 of the marks before the seconds
    wrap past it."""
    bench = await started(dut, seed=10, first_epoch=65531, start_sec=(1 << 48) - 1,
                          start_ns=999_993_000)
    delay = fine_of_ns(20_000)
    for port in range(bench.n_fib):
        bench.port_reg(port, twt.REG_TX_DELAY, delay)
    enable(bench)
    await bench.epochs(6)
    crossed = [(port, tag) for port, tag, outcome in bench.model.decisions
               if outcome == "EXCHANGE" and bench.mark_times[(port, tag)] + delay >= TIME_WRAP]
    bench.scenario(crossed, "exchange whose t1 lies past the wrap and its mark before it")
    await finish(bench)


@cocotb.test()
async def interval_change(dut):
    """The mark period changes twice while the link is up."""
    bench = await started(dut, seed=9)
    enable(bench)
    await bench.epochs(3)
    bench.epoch_cycles = 1800
    await bench.epochs(3)
    bench.epoch_cycles = 1200
    await bench.epochs(3)
    for port in range(bench.n_fib):
        bench.scenario(bench.model.ports[port].link_up, "link up")
        bench.scenario(model_counter(bench, port, "ACCEPTED") >= 8, "an exchange every epoch")
    await finish(bench)


@cocotb.test()
async def disable_and_reset(dut):
    """Disable in mid-exchange and re-enable, then reset in mid-exchange
    with a register access in the first cycle after reset."""
    bench = await started(dut, seed=10)
    enable(bench, control=ENABLE | CAL | 1 << 8)
    await bench.epochs(3)
    await bench.next_epoch()
    bench.at(bench.tick_cycle(150), lambda now: bench.port_reg(0, twt.REG_CONTROL, CAL | 1 << 8))
    await bench.epochs(1)
    bench.scenario(not bench.model.ports[0].link_up, "link down on disable")
    await bench.epochs(1)
    bench.port_reg(0, twt.REG_CONTROL, ENABLE | CAL | 1 << 8)
    await bench.epochs(3)
    bench.scenario(bench.model.ports[0].link_up, "link up again")
    await bench.run_until(bench.next_tick + 300)
    await bench.reset(access={"addr": twt.REG_CONTROL, "data": None, "label": "first access",
                              "check": True, "store": None})
    for port in range(bench.n_fib):
        bench.port_reg(port, twt.REG_STATUS, label="STATUS after reset")
        bench.port_reg(port, twt.REG_RESULT_TAG, label="RESULT_TAG after reset")
    await bench.drain()
    await bench.run(1500)
    bench.expect()
    enable(bench)
    await bench.epochs(4)
    bench.scenario(bench.model.ports[0].link_up, "link up after reset")
    await finish(bench)


@cocotb.test()
async def link_lost_and_regained(dut):
    """The station falls silent past LINK_TIMEOUT and comes back."""
    bench = await started(dut, seed=11)
    bench.port_reg(1 % bench.n_fib, twt.REG_LINK_TIMEOUT, 2)
    enable(bench)
    await bench.epochs(3)
    for station in bench.stations:
        station.silent = True
    await bench.epochs(5)
    bench.scenario(not bench.model.ports[0].link_up, "link lost")
    for station in bench.stations:
        station.silent = False
    await bench.epochs(3)
    bench.scenario(bench.model.ports[0].link_up, "link regained")
    await finish(bench)


@cocotb.test()
async def same_cycle(dut):
    """Every port decides in the same cycle, and every result is out within
    200 cycles."""
    bench = await started(dut, seed=12)
    bench.same_code = True
    for port in range(bench.n_fib):
        station = Station(random.Random(1), theta_ns=100)
        station.d_sm += port * 3
        bench.stations[port] = station
    enable(bench)
    for _ in range(3):
        await bench.next_epoch()
        start = len(bench.decision_cycles)
        for _ in range(bench.epoch_cycles):
            if len(bench.decision_cycles) > start:
                break
            await bench.step()
        bench.scenario(len(bench.decision_cycles) > start, "a decision in the epoch")
        cycle, decided = bench.decision_cycles[-1]
        bench.scenario(len(decided) == bench.n_fib, f"all ports decided in cycle {cycle}: {decided}")
        await bench.run_until(cycle + RESULT_CYCLES + DECISION_SLACK)
        for port in range(bench.n_fib):
            bench.port_reg(port, twt.REG_RESULT_TAG, label=f"result {port} within 200 cycles")
            bench.port_reg(port, twt.REG_RESULT_TAG + 0x14, label=f"RTT {port}")
        await bench.drain()
        await bench.epochs(1)
    await finish(bench)


@cocotb.test()
async def backpressure(dut):
    """Transmit back-pressure, and a frame held past the next mark."""
    bench = await started(dut, seed=13)
    for port in range(bench.n_fib):
        bench.tx_ready_rate[port] = 0.3 + 0.2 * port
    enable(bench)
    await bench.epochs(3)
    await bench.next_epoch()
    bench.at(bench.tick_cycle(60), lambda now: bench.tx_hold.__setitem__(0, bench.epoch_cycles))
    await bench.epochs(4)
    bench.scenario(model_counter(bench, 0, "TX_SKIP") == 1, "one exchange skipped")
    bench.scenario(model_counter(bench, 0, "STALE") == 1, "its reply stale")
    # held past two marks: the second frame is dropped before its first byte
    sent = model_counter(bench, 0, "TX_FRAMES")
    await bench.next_epoch()
    bench.at(bench.tick_cycle(60), lambda now: bench.tx_hold.__setitem__(0, 2 * bench.epoch_cycles))
    await bench.epochs(4)
    bench.scenario(model_counter(bench, 0, "TX_SKIP") == 3, "two more exchanges skipped")
    bench.scenario(model_counter(bench, 0, "TX_FRAMES") == sent + 3, "one frame of four dropped")
    await finish(bench)


async def random_traffic(dut, seed):
    bench = await started(dut, seed=100 + seed)
    rng = random.Random(seed)
    faults = RANDOM_FAULTS
    for station in bench.stations:
        station.jitter = rng.randrange(fine_of_ns(1) // 4)
        station.reading_noise = 2000
        station.gaps = True
    for port in range(bench.n_fib):
        bench.tx_ready_rate[port] = rng.choice((1.0, 0.7, 0.4))
        bench.port_reg(port, twt.REG_WIN_BEFORE, 100)
        bench.port_reg(port, twt.REG_LINK_TIMEOUT, rng.randrange(1, 6))
    enable(bench, control=ENABLE | CAL | 1 << 8)
    disabled = None
    for _ in range(15):
        for port, station in enumerate(bench.stations):
            if rng.random() < 0.3:
                station.faults[(bench.epoch + 1) & 0xFFFF] = [rng.choice(faults)]
        if disabled is not None:
            bench.port_reg(disabled, twt.REG_CONTROL, ENABLE | CAL | rng.randrange(4) << 8)
            disabled = None
        port = rng.randrange(bench.n_fib)
        choice = rng.randrange(9)
        if choice == 0:
            bench.port_reg(port, twt.REG_TX_DELAY, rng.randrange(-5000, 5000) & twt.MASK32)
        elif choice == 1:
            bench.port_reg(port, twt.REG_R, rng.randrange(-(1 << 31), 1 << 31) & twt.MASK32)
        elif choice == 2:
            bench.port_reg(port, twt.REG_GNSS_BIAS, rng.randrange(-50000, 50000) & twt.MASK32)
        elif choice == 3:
            bench.port_reg(port, twt.REG_RTT_GATE, rng.choice((65536, 1 << 20)))
        elif choice == 4:
            bench.port_reg(port, twt.REG_CAL_GATE, fine_of_ns(rng.choice((20, 100, 1000))))
        elif choice == 5:
            bench.at(bench.next_tick + 200, lambda now: bench.set_slewing(True))
            bench.at(bench.next_tick + 1000, lambda now: bench.set_slewing(False))
        elif choice == 6:
            bench.set_gnss_mode(rng.randrange(3))
        elif choice == 7:
            bench.port_reg(port, twt.REG_CONTROL, CAL | 1 << 8)
            disabled = port
        await bench.epochs(1)
    await finish(bench)


@cocotb.test()
async def random_seed_1(dut):
    await random_traffic(dut, 1)


@cocotb.test()
async def random_seed_2(dut):
    await random_traffic(dut, 2)


@cocotb.test()
async def random_seed_3(dut):
    await random_traffic(dut, 3)


# PAIRING MODEL COUNTEREXAMPLES
@cocotb.test()
async def c1_two_late_replies(dut):
    """Counterexample C1 of the pairing model: replies n and n + 1 start one
    interval late, in the windows of the on-time marks n + 1 and n + 2."""
    bench = await started(dut, seed=21)
    enable(bench)
    await bench.next_epoch()
    tag = bench.epoch + 1
    for station in bench.stations:
        station.faults[tag & 0xFFFF] = ["late_interval"]
        station.faults[(tag + 1) & 0xFFFF] = ["late_interval"]
    await bench.epochs(5)
    port = bench.model.ports[0]
    bench.scenario(port.link_up, "link up on the two late replies")
    bench.scenario(model_counter(bench, 0, "NO_MARK") >= 1, "the on-time reply n + 2 found no mark")
    await finish(bench)


@cocotb.test()
async def c2_up_on_a_wrong_rtt(dut):
    """Counterexample C2: the link comes up on two exchanges whose marks are
    1 us late, the on-time ones are outliers until the timeout, and the link
    comes up again two exchanges later."""
    bench = await started(dut, seed=22, epoch_cycles=1600)
    for port in range(bench.n_fib):
        bench.port_reg(port, twt.REG_LINK_TIMEOUT, 2)
    enable(bench)
    await bench.next_epoch()
    tag = bench.epoch
    for station in bench.stations:
        station.late_ns = 1000
        station.faults[tag & 0xFFFF] = ["late"]
        station.faults[(tag + 1) & 0xFFFF] = ["late"]
    await bench.epochs(8)
    port = bench.model.ports[0]
    bench.scenario(model_counter(bench, 0, "OUTLIER") >= 1, "on-time exchanges were outliers")
    bench.scenario(port.irq_status & twt.IRQ_LINK_DOWN, "the link went down")
    bench.scenario(port.link_up, "and came up again")
    await finish(bench)


@cocotb.test()
async def c3_tag_jump_while_down(dut):
    """Counterexample C3: while the link is down, an exchange with tag x + 1
    follows exchange x after LINK_TIMEOUT + 1 ticks without a mark. The
    exchange before is forgotten after LINK_TIMEOUT ticks, so the link
    stays down."""
    bench = await started(dut, seed=23)
    enable(bench)
    await bench.next_epoch()
    first = bench.epoch
    await bench.epochs(1)
    bench.marks_enabled = False
    await bench.epochs(5)
    bench.epoch = first
    bench.marks_enabled = True
    await bench.epochs(1)
    bench.scenario(not bench.model.ports[0].link_up, "link down after tag x + 1")
    await bench.epochs(1)
    bench.scenario(bench.model.ports[0].link_up, "link up after tag x + 2")
    await finish(bench)


@cocotb.test()
async def c4_wide_windows(dut):
    """Counterexample C4: WIN_BEFORE and WIN_AFTER at 4.8 us each with a
    10 us interval, just inside the limit, with every reply 4.75 us after
    its receive mark."""
    bench = await started(dut, seed=24, epoch_cycles=4800)
    for station in bench.stations:
        station.lead = -fine_of_ns(4750)
    for port in range(bench.n_fib):
        bench.port_reg(port, twt.REG_WIN_BEFORE, 4800)
        bench.port_reg(port, twt.REG_WIN_AFTER, 4800)
    enable(bench)
    await bench.epochs(5)
    for port in range(bench.n_fib):
        bench.scenario(bench.model.ports[port].link_up, f"link of port {port} up")
        bench.scenario(model_counter(bench, port, "NO_MARK") == 0, "no exchange lost")
    await finish(bench)


@cocotb.test()
async def c5_old_generation_mark(dut):
    """Counterexample C5: a step at a tick while a receive mark of the old
    step generation is still in the path. The mark is dropped unpaired and
    the exchange after the step is decided in the new generation."""
    bench = await started(dut, seed=25)
    enable(bench)
    await bench.epochs(3)
    await bench.next_epoch()
    held = {}

    def capture(now):
        held["time"] = bench.fine(bench.cycle)
        held["generation"] = bench.step_generation

    def deliver(now):
        for port in range(bench.n_fib):
            bench.send_record(port, held["time"], held["generation"], bench.cycle + 1 + port)

    bench.at(bench.tick_cycle(10), capture)
    bench.at(bench.tick_cycle(20), lambda now: bench.step_time(fine_of_ns(300)))
    bench.at(bench.tick_cycle(22), deliver)
    before = model_counter(bench, 0, "ACCEPTED")
    await bench.epochs(2)
    bench.scenario(model_counter(bench, 0, "MARK_UNPAIR") >= 1, "the old mark dropped unpaired")
    bench.scenario(model_counter(bench, 0, "ACCEPTED") == before + 2, "exchanges after the step")
    await finish(bench)


@cocotb.test()
async def p1_tick_at_a_decision(dut):
    """Counterexample P1: a receive mark that waited at one tick, and the
    next tick in the cycle before, of and after its pairing decision."""
    bench = await started(dut, seed=26)
    bench.epoch_checks = False
    for station in bench.stations:
        station.turn = fine_of_ns(2000)
        station.lead = -fine_of_ns(730)
    for port in range(bench.n_fib):
        bench.port_reg(port, twt.REG_WIN_BEFORE, 800)
        bench.port_reg(port, twt.REG_WIN_AFTER, 100)
    enable(bench)
    await bench.epochs(2)
    for offset in (2, 3, 4, 2, 3, 4):
        for _ in range(3 * bench.epoch_cycles):
            replies = bench.model.ports[0].replies
            if replies and replies[0]["passed"] is not None:
                break
            await bench.step()
        replies = bench.model.ports[0].replies
        bench.scenario(replies and replies[0]["passed"] is not None, "a reply waits for its decision")
        # no mark at the moved tick, so that one exchange is in flight at a time
        bench.next_tick = replies[0]["passed"] + offset
        bench.marks_enabled = False
        await bench.run_until(bench.next_tick + 10)
        bench.marks_enabled = True
    bench.marks_enabled = False
    await bench.epochs(3)
    bench.scenario(model_counter(bench, 0, "NO_MARK") >= 1, "a tick before the decision dropped a mark")
    bench.scenario(model_counter(bench, 0, "ACCEPTED") >= 4, "ticks at and after the decision paired")
    await finish(bench)
