from bisect import bisect_left, bisect_right
from collections import namedtuple

import cocotb
import numpy as np

from axil import RESP_OKAY
from records import FLAG_LOSS, check_stream
from stamp_bench import StampBench
from timebase import P_PS
from top_bench import CSR, TSC, TopBench

IRQ_STATUS = CSR + 0x010
STREAM_LEVEL = CSR + 0x024
STREAM_DROPS = CSR + 0x028
STREAM_SEQ = CSR + 0x02C
STREAM_DEPTH = 68                    # FIFO of 64 and an output stage of 4
OUTPUT_STAGE = 4
IRQ_STREAM_LOSS = 1 << 5
IRQ_CAPTURE_DROP = 1 << 6
ENTRY_SPAN = 120                     # merge to stream FIFO, with margin


def spread_latencies(bench, periods):
    # Unequal front-end latencies within the permitted span of 16 periods.
    return [bench.rng.uniform(0.0, periods) * P_PS for _ in range(bench.n_ch)]


async def settle(stamp, cycles=400):
    await stamp.bench.cycles.wait(cycles)
    stamp.stream.ready = 1.0
    await stamp.bench.cycles.wait(cycles)


@cocotb.test()
async def test_rated_load_all_channels(dut):
    # One event per user channel every 32 cycles, with random backpressure
    # that the stream can absorb, for three epochs.
    bench = TopBench(dut, seed=11, watchdog=200_000)
    stamp = StampBench(bench, seed=11, latencies_ps=spread_latencies(bench, 12), ready=0.8)
    await stamp.start()
    first = bench.cycles.now() + 50
    offered = stamp.user_events(first, first + 3 * 4800)
    await bench.cycles.fall(first + 3 * 4800 + 200)
    await settle(stamp)
    stamp.expect_driven()
    drops = await stamp.stream_drops()
    failures, summary = check_stream(stamp.model, stamp.stream.records, drops)
    dut._log.info(f"offered {offered}, driven {len(stamp.model.expected)}, {summary}")
    errors = np.asarray(stamp.true_errors_ps())
    dut._log.info(f"error against true time with the linear table: "
                  f"{errors.std():.2f} ps rms, {abs(errors).max():.2f} ps max")
    if drops:
        failures.append(f"{drops} records dropped at rated load")
    if len(stamp.model.expected) != offered:
        failures.append(f"{offered - len(stamp.model.expected)} events not driven by the board")
    failures += stamp.stream.errors
    assert not failures, "\n".join(failures[:20])


@cocotb.test()
async def test_same_and_adjacent_periods_unequal_latency(dut):
    # Groups of events on several channels inside one coarse period and in
    # neighbouring periods, with latencies up to 15 periods apart, so that
    # the merge order differs from the corrected-time order.
    bench = TopBench(dut, seed=12, watchdog=200_000)
    stamp = StampBench(bench, seed=12, latencies_ps=spread_latencies(bench, 15), ready=0.9)
    await stamp.start()
    rng = bench.rng
    cycle = bench.cycles.now() + 60
    for _ in range(150):
        base = stamp.clock.edge_time(cycle)
        for ch in rng.sample(range(bench.n_in), min(bench.n_in, rng.randint(2, 6))):
            offset = rng.choice([0.0, 0.0, -1.0, 1.0, 2.0]) * P_PS
            stamp.driver.pin_event(ch, base + offset + rng.choice([0.05, 0.5, 0.95]) * P_PS)
        cycle += 40
    await bench.cycles.fall(cycle + 200)
    await settle(stamp)
    stamp.expect_driven()
    failures, summary = check_stream(stamp.model, stamp.stream.records,
                                     await stamp.stream_drops())
    dut._log.info(f"{summary}, merged at the interpolator {len(stamp.driver.merged)}")
    assert not failures, "\n".join(failures[:20])


@cocotb.test()
async def test_burst_above_rate_counted_drops(dut):
    # Every user channel fires on every cycle for a while. Strobes are lost
    # only at a full code FIFO, where the capture model counts each one.
    bench = TopBench(dut, seed=13, watchdog=200_000)
    stamp = StampBench(bench, seed=13)
    await stamp.start()
    first = bench.cycles.now() + 50
    stamp.user_events(first, first + 300, spacing=1)
    stamp.user_events(first + 300, first + 2000, spacing=32)
    await bench.cycles.fall(first + 2300)
    await settle(stamp)
    stamp.expect_driven()
    capture_drops = sum(stamp.drops.values())
    failures, summary = check_stream(stamp.model, stamp.stream.records,
                                     await stamp.stream_drops(), capture_losses=0)
    status = await bench.read(IRQ_STATUS)
    dut._log.info(f"{summary}, capture drops {dict(stamp.drops)}, irq_status {status:#x}")
    for channel in range(bench.n_ch):
        counted = await bench.read(TSC + 0x100 + 4 * channel)
        if counted != stamp.drops[channel]:
            failures.append(f"DROP[{channel}] {counted}, model {stamp.drops[channel]}")
    if not capture_drops:
        failures.append("the burst dropped nothing, the case was not reached")
    if not status & IRQ_CAPTURE_DROP:
        failures.append(f"irq_status {status:#x} without capture_drop")
    tsc_status = await bench.read(TSC + 0x00C)
    if tsc_status:
        failures.append(f"tsc STATUS {tsc_status:#x}")
    assert not failures, "\n".join(failures[:20])


@cocotb.test()
async def test_backpressure_overflow_loss_and_sequence(dut):
    # tready held low for long spans fills the 68 records of the stream, so
    # records are dropped, counted, flagged with LOSS and numbered.
    bench = TopBench(dut, seed=14, watchdog=200_000)

    def ready(cycle):
        return 0.0 if (cycle // 1500) % 2 else 0.6

    stamp = StampBench(bench, seed=14, ready=ready)
    await stamp.start()
    first = bench.cycles.now() + 50
    stamp.user_events(first, first + 6000, spacing=16)
    await bench.cycles.fall(first + 6200)
    await settle(stamp, 600)
    stamp.expect_driven()
    drops = await stamp.stream_drops()
    next_seq = await bench.read(STREAM_SEQ)
    status = await bench.read(IRQ_STATUS)
    failures, summary = check_stream(stamp.model, stamp.stream.records, drops, next_seq=next_seq)
    dut._log.info(f"{summary}, stream_drops {drops}, stream_seq {next_seq}")
    if drops == 0:
        failures.append("backpressure dropped nothing, the case was not reached")
    if next_seq != len(stamp.model.expected) % (1 << 16):
        failures.append(f"stream_seq {next_seq}, model {len(stamp.model.expected)}")
    if not status & IRQ_STREAM_LOSS:
        failures.append(f"irq_status {status:#x} without stream_loss")
    await bench.write(CSR + 0x028, 0)
    if await stamp.stream_drops():
        failures.append("stream_drops not cleared by a write")
    assert not failures, "\n".join(failures[:20])


@cocotb.test()
async def test_reset_mid_traffic(dut):
    # Reset lands while records are in flight. After it the stream numbers
    # from zero and every later event leaves exactly once against the
    # restarted time.
    bench = TopBench(dut, seed=15, watchdog=200_000)
    stamp = StampBench(bench, seed=15, ready=0.7)
    await stamp.start()
    first = bench.cycles.now() + 50
    stamp.user_events(first, first + 2000, spacing=8)
    await bench.cycles.fall(first + 1000)
    stamp.stop()

    fresh = StampBench(bench, seed=16, ready=0.7)
    await fresh.start()
    first = bench.cycles.now() + 1
    fresh.user_events(first, first + 2000, spacing=16)
    await bench.cycles.fall(first + 2200)
    await settle(fresh)
    fresh.expect_driven()
    failures, summary = check_stream(fresh.model, fresh.stream.records,
                                     await fresh.stream_drops(),
                                     next_seq=await bench.read(STREAM_SEQ))
    dut._log.info(f"after reset: {summary}")
    assert not failures, "\n".join(failures[:20])


@cocotb.test()
async def test_full_stream_holds_68_records(dut):
    # tready stays low from reset while 70 records of channel 0 are offered,
    # one every 8 cycles. The stream holds 68 of them, and the last two are
    # dropped. Once the stream drains, one more record must carry LOSS.
    bench = TopBench(dut, seed=17, watchdog=20_000)
    stamp = StampBench(bench, seed=17, ready=0.0, enable=1 | 1 << bench.b_channel)
    await stamp.start()
    offered = STREAM_DEPTH + 2
    first = bench.cycles.now() + 50
    for number in range(offered):
        cycle = first + 8 * number
        stamp.driver.pin_event(0, stamp.clock.edge_time(cycle) + bench.rng.random() * P_PS)
    await bench.cycles.fall(first + 8 * offered + 300)

    failures = []
    if stamp.stream.records:
        failures.append(f"{len(stamp.stream.records)} records left with tready low")
    held = {"STREAM_LEVEL": await bench.read(STREAM_LEVEL),
            "STREAM_DROPS": await bench.read(STREAM_DROPS),
            "STREAM_SEQ": await bench.read(STREAM_SEQ)}
    wanted = {"STREAM_LEVEL": STREAM_DEPTH, "STREAM_DROPS": offered - STREAM_DEPTH,
              "STREAM_SEQ": offered}
    if held != wanted:
        failures.append(f"full stream: {held}, expected {wanted}")
    status = await bench.read(IRQ_STATUS)
    if not status & IRQ_STREAM_LOSS:
        failures.append(f"irq_status {status:#x} without stream_loss")

    # DRAIN AND ONE MORE RECORD
    stamp.stream.ready = 1.0
    await bench.cycles.wait(200)
    drained = len(stamp.stream.records)
    level = await bench.read(STREAM_LEVEL)
    if level:
        failures.append(f"STREAM_LEVEL {level} after the drain")
    cycle = bench.cycles.now() + 20
    stamp.driver.pin_event(0, stamp.clock.edge_time(cycle) + bench.rng.random() * P_PS)
    await bench.cycles.fall(cycle + 200)
    stamp.expect_driven()

    # RECORDS AGAINST THE MODEL
    # The first 68 records leave in order with their own numbers, and the
    # record after the drops takes number 70 and LOSS.
    expected = [(channel, time, flags, seq) for seq, (channel, time, flags, _)
                in enumerate(stamp.model.expected)]
    if len(expected) != offered + 1:
        failures.append(f"board and capture give {len(expected)} records, {offered + 1} sent")
    expected = expected[:STREAM_DEPTH] + expected[offered:]
    expected[-1] = expected[-1][:2] + (expected[-1][2] | FLAG_LOSS,) + expected[-1][3:]
    seen = [(record.channel, record.time, record.flags, record.seq)
            for record in stamp.stream.records]
    if drained != STREAM_DEPTH:
        failures.append(f"{drained} records left after tready rose, expected {STREAM_DEPTH}")
    for index, (got, model) in enumerate(zip(seen, expected)):
        if got != model:
            failures.append(f"record {index}: (channel, time, flags, seq) {got}, model {model}")
    if len(seen) != len(expected):
        failures.append(f"{len(seen)} records in all, model {len(expected)}")
    checked, summary = check_stream(stamp.model, stamp.stream.records,
                                    await bench.read(STREAM_DROPS),
                                    next_seq=await bench.read(STREAM_SEQ))
    dut._log.info(f"full stream {held}, drained {drained}, {summary}")
    failures += checked + stamp.stream.errors
    assert not failures, "\n".join(failures[:20])


# STREAM LEVEL
Reading = namedtuple("Reading", "issued answered value")


async def poll_level(bench, first, last):
    # STREAM_LEVEL read back-to-back without delays from cycle first, until
    # a read is issued after cycle last.
    readings = []
    issued = first
    while issued <= last:
        value, response = await bench.host.read(STREAM_LEVEL, first_cycle=issued)
        assert response == RESP_OKAY, f"STREAM_LEVEL read answered {response}"
        readings.append(Reading(issued, bench.host.handshakes["r"], value))
        issued = bench.cycles.now()
    return readings


def stream_leaves(stamp, accepted):
    # Merge leave cycles of the records that the model sends to the stream.
    return [leave for leave, channel, strobe in accepted
            if strobe.kind == "live" and channel < stamp.bench.n_in]


class WaitingCount:
    """Records waiting in the stream in each cycle, as a range. The top does
    not fix the cycle in which a record enters the stream, so a record counts
    as possibly in from the cycle after it leaves the merge, and as surely in
    ENTRY_SPAN cycles later or once it has been transferred. The limits of the
    timestamp path (28 cycles from stamp to corrected record, 40 of reorder
    hold and 4 of routing) add up to about 75 cycles. A transfer in cycle t
    takes its record out from cycle t+1."""

    def __init__(self, leaves, transfers):
        self.leaves = sorted(leaves)
        self.transfers = sorted(transfers)

    def bounds(self, cycle):
        gone = bisect_left(self.transfers, cycle)
        possible = bisect_left(self.leaves, cycle)
        certain = max(bisect_right(self.leaves, cycle - ENTRY_SPAN), gone)
        return certain - gone, possible - gone

    def over(self, first, last):
        lows, highs = zip(*(self.bounds(cycle) for cycle in range(first, last + 1)))
        return min(lows), max(highs)


def check_readings(readings, count):
    # The register interface does not fix the cycle in which a read samples
    # its register, so each reading must lie in the count's range over the
    # read, from the cycle it was issued to the cycle its data was taken.
    failures = []
    for reading in readings:
        low, high = count.over(reading.issued, reading.answered)
        if not low <= reading.value <= high:
            waiting = f"{low}" if low == high else f"{low} to {high}"
            failures.append(f"STREAM_LEVEL {reading.value} read in cycles {reading.issued} to "
                            f"{reading.answered}, records waiting {waiting}")
    return failures


@cocotb.test()
async def test_level_while_a_record_moves_out(dut):
    # tready stays low from reset while 30 records of channel 0 come in. It
    # then rises for single cycles, 23 cycles apart so that every phase of
    # the back-to-back reads is met, and each time the output stage takes
    # the next record from the FIFO. The level must step down by one at
    # each transfer and never read below the records waiting.
    bench = TopBench(dut, seed=18, watchdog=20_000)
    pulses = set()
    stamp = StampBench(bench, seed=18, ready=lambda cycle: float(cycle in pulses), enable=1)
    await stamp.start()
    offered = 30
    first = bench.cycles.now() + 50
    for number in range(offered):
        cycle = first + 8 * number
        stamp.driver.pin_event(0, stamp.clock.edge_time(cycle) + bench.rng.random() * P_PS)
    start = first + 8 * offered + 300
    await bench.cycles.fall(start)
    pulses.update(start + 40 + 23 * number for number in range(20))
    readings = await poll_level(bench, start, max(pulses) + 60)
    leaves = stream_leaves(stamp, stamp.expect_driven())

    failures = []
    if len(leaves) != offered or max(leaves) + ENTRY_SPAN > start:
        failures.append(f"{len(leaves)} records for the stream, {offered} sent before cycle "
                        f"{start - ENTRY_SPAN}")
    if stamp.stream.cycles_of != sorted(pulses):
        failures.append(f"transfers in cycles {stamp.stream.cycles_of}, "
                        f"tready high in {sorted(pulses)}")
    count = WaitingCount(leaves, stamp.stream.cycles_of)
    failures += check_readings(readings, count)

    # READ PHASES
    # The reads that span the cycle two after each transfer must start at
    # every offset from it, so that one of them samples that cycle wherever
    # a read takes its data.
    shortest = min(reading.answered - reading.issued + 1 for reading in readings)
    offsets = set()
    for pulse in pulses:
        for reading in readings:
            if reading.issued <= pulse + 2 <= reading.answered:
                offsets.add(pulse + 2 - reading.issued)
    if not set(range(shortest)) <= offsets:
        failures.append(f"offsets {sorted(offsets)} from the read issue miss some of "
                        f"the {shortest} cycles of a read")
    levels = sorted({reading.value for reading in readings}, reverse=True)
    dut._log.info(f"{len(readings)} readings of {shortest} cycles or more, levels {levels}")

    # DRAIN
    stamp.stream.ready = 1.0
    await bench.cycles.wait(200)
    level = await bench.read(STREAM_LEVEL)
    if level:
        failures.append(f"STREAM_LEVEL {level} after the drain")
    checked, summary = check_stream(stamp.model, stamp.stream.records,
                                    await stamp.stream_drops())
    dut._log.info(summary)
    failures += checked + stamp.stream.errors
    assert not failures, "\n".join(failures[:20])


@cocotb.test()
async def test_level_random_traffic(dut):
    # A burst of up to 40 records on several channels in every round of 800
    # cycles. tready toggles at a low random rate for the first 350 cycles,
    # while the burst's records come in, and faster for the rest of the
    # round. STREAM_LEVEL is read back-to-back throughout, and the stream is
    # drained at the end.
    bench = TopBench(dut, seed=19, watchdog=40_000)
    rng = bench.rng
    rounds = 10
    round_cycles = 800
    fill_cycles = 350
    rates = [(rng.choice([0.01, 0.03]), rng.choice([0.1, 0.15, 0.25]))
             for _ in range(rounds)]
    origin = None

    def ready(cycle):
        if origin is None or cycle < origin:
            return 0.0
        number, phase = divmod(cycle - origin, round_cycles)
        if number >= rounds:
            return 1.0
        return rates[number][phase >= fill_cycles]

    stamp = StampBench(bench, seed=19, ready=ready)
    await stamp.start()
    origin = bench.cycles.now() + 50
    for number in range(rounds):
        base = origin + number * round_cycles
        budget = 40
        for channel in rng.sample(range(bench.n_in), rng.randint(2, min(bench.n_in, 5))):
            spacing = rng.choice([8, 12, 16])
            cycle = base + rng.randrange(spacing)
            events = min(budget, rng.randint(6, 12))
            budget -= events
            for _ in range(events):
                stamp.driver.pin_event(channel, stamp.clock.edge_time(cycle)
                                       + rng.random() * P_PS)
                cycle += spacing
    end = origin + rounds * round_cycles + 400
    readings = await poll_level(bench, origin - 20, end)
    leaves = stream_leaves(stamp, stamp.expect_driven())

    failures = []
    drops = await stamp.stream_drops()
    if drops:
        failures.append(f"{drops} records dropped at the stream, the count does not hold")
    count = WaitingCount(leaves, stamp.stream.cycles_of)
    failures += check_readings(readings, count)

    # REACH
    # Readings that would show a level one low, taken within four cycles of
    # a transfer while records surely waited in the FIFO behind the output
    # stage.
    moving = 0
    for reading in readings:
        low, high = count.over(reading.issued, reading.answered)
        first = bisect_left(count.transfers, reading.issued - 4)
        if (low > OUTPUT_STAGE and high - low <= 1
                and first < bisect_right(count.transfers, reading.answered)):
            moving += 1
    if moving < 50:
        failures.append(f"{moving} readings while records moved out of the FIFO, 50 wanted")
    if readings[-1].value or count.over(readings[-1].issued, readings[-1].answered) != (0, 0):
        failures.append(f"STREAM_LEVEL {readings[-1].value} at the end, "
                        f"{len(leaves) - len(count.transfers)} records left")
    highest = max(count.bounds(cycle)[1] for cycle in range(origin, end))
    dut._log.info(f"{len(readings)} readings, {moving} while records moved, "
                  f"{len(leaves)} records, at most {highest} waiting, rates {rates}")
    checked, summary = check_stream(stamp.model, stamp.stream.records, drops)
    dut._log.info(summary)
    failures += checked + stamp.stream.errors
    assert not failures, "\n".join(failures[:20])
