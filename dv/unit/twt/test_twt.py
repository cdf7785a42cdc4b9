import random

import cocotb

import twt
from twt_bench import (DECISION_SLACK, RESULT_CYCLES, Station, TwtBench, fine_of_ns)

ENABLE, CAL = 1, 2
ALL_IRQ = 0xF
FAULT_ROWS = ["phy", "restart", "short", "long", "type", "crc", "queue", "stale", "dup",
              "no_mark", "multi_mark", "stepped", "early_mark"]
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
    # a receive mark with no reply, and a stale tag from 16 epochs back
    bench.at(bench.tick_cycle(950), lambda now: bench.send_record(0, bench.fine(bench.cycle)))
    await bench.epochs(3)
    for name in ("RX_PHY", "RX_RESTART", "RX_LENGTH", "RX_TYPE", "RX_CRC", "QUEUE_FULL", "STALE",
                 "DUPLICATE", "NO_MARK", "MULTI_MARK", "STEPPED", "MARK_UNPAIR"):
        bench.scenario(model_counter(bench, 0, name) >= 1, f"{name} counted")
    bench.scenario(model_counter(bench, 0, "RX_LENGTH") == 2, "short and long frames")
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
    # a station step between its reading and the exchange
    for station in bench.stations:
        station.faults[(bench.epoch + 1) & 0xFFFF] = ["station_step"]
    await bench.epochs(2)
    formed = model_counter(bench, 0, "SAMPLES") - before
    bench.scenario(formed <= 1, f"steps formed {formed} samples in four epochs")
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
    for _ in range(15):
        for port, station in enumerate(bench.stations):
            if rng.random() < 0.3:
                station.faults[(bench.epoch + 1) & 0xFFFF] = [rng.choice(faults)]
        port = rng.randrange(bench.n_fib)
        choice = rng.randrange(5)
        if choice == 0:
            bench.port_reg(port, twt.REG_TX_DELAY, rng.randrange(-5000, 5000) & twt.MASK32)
        elif choice == 1:
            bench.port_reg(port, twt.REG_R, rng.randrange(-(1 << 31), 1 << 31) & twt.MASK32)
        elif choice == 2:
            bench.port_reg(port, twt.REG_GNSS_BIAS, rng.randrange(-50000, 50000) & twt.MASK32)
        elif choice == 3:
            bench.port_reg(port, twt.REG_RTT_GATE, rng.choice((65536, 1 << 20)))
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
