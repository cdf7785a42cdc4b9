import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from testbench import start_watchdog
from tsc_bench import (COUNT_NAMES, REG_CONFIG, REG_CONTROL, REG_COUNT, REG_DROP,
                       REG_ENABLE, REG_LEVEL, REG_STATUS, TscBench)
from tsc_model import (COLLIDE, FLAG_COLLIDE, FINE_PER_NS, MISSING, PERIOD_FINE, SAMPLE,
                       TIME_WRAP, order_before, pack, sort_key, tod, unpack)

STATUS_OVERFLOW = 1 << 0


async def check_status_clean(bench):
    status, err = await bench.read(REG_STATUS)
    assert not err
    assert status & STATUS_OVERFLOW == 0, "reorder overflow bit set"
    assert status == 0, f"status {status:#x}"
    level, _ = await bench.read(REG_LEVEL)
    return level >> 16


async def check_drop_counters(bench):
    for ch in range(bench.n_ch):
        value, err = await bench.read(REG_DROP + 4 * ch)
        assert not err
        assert value == bench.model.drops[ch], \
            f"drop counter {ch}: {value}, expected {bench.model.drops[ch]}"


def random_latencies(bench, rng, span=16):
    for ch in range(bench.n_ch):
        bench.latency[ch] = rng.randrange(0, span * PERIOD_FINE + 1)


@cocotb.test()
async def rated_load(dut):
    """One event per channel every 32 cycles on every channel: nothing lost."""
    start_watchdog(dut.clk, 20000)
    rng = random.Random(11)
    bench = TscBench(dut, seed=11)
    random_latencies(bench, rng)
    await bench.start()
    bench.enable_all()
    await bench.run(8)

    # All channels in the same cycle, then each at its own slot in the window.
    base = 40
    for window in range(40):
        for ch in range(bench.n_ch):
            slot = 0 if window < 20 else rng.randrange(32)
            offset = ((base + 32 * window + slot) * PERIOD_FINE
                      + rng.randrange(PERIOD_FINE))
            bench.add_event(ch, offset)
    await bench.settle()
    bench.check(dut._log)
    assert sum(bench.model.drops) == 0, "the model drops at the rated load"
    assert len(bench.records) == 40 * bench.n_ch
    await check_drop_counters(bench)
    high_water = await check_status_clean(bench)
    dut._log.info("reorder high-water mark %d", high_water)


@cocotb.test()
async def bursts_drop(dut):
    """Bursts above the rate: drops are counted per channel and signalled."""
    start_watchdog(dut.clk, 20000)
    rng = random.Random(12)
    bench = TscBench(dut, seed=12)
    random_latencies(bench, rng, span=4)
    await bench.start()
    bench.enable_all()
    await bench.run(8)

    start = 50
    for cycle in range(start, start + 12):
        for ch in range(bench.n_ch):
            bench.add_strobe(cycle, ch, rng.randrange(256))
    for cycle in range(200, 260, 2):
        bench.add_strobe(cycle, 0, rng.randrange(256))
        bench.add_strobe(cycle, 1, rng.randrange(256))
    for cycle in range(300, 340):
        bench.add_strobe(cycle, bench.gnss, rng.randrange(256))
    await bench.settle()
    bench.check(dut._log)
    assert sum(bench.model.drops) > 0, "the model predicts no drops"
    await check_drop_counters(bench)

    # Counters clear on any write.
    assert not await bench.write(REG_DROP, 0x1234)
    value, _ = await bench.read(REG_DROP)
    assert value == 0
    await check_status_clean(bench)


@cocotb.test()
async def same_and_adjacent_periods(dut):
    """Events in one period and in neighbouring periods, unequal latencies,
    across a second boundary."""
    start_watchdog(dut.clk, 30000)
    rng = random.Random(13)
    # The time of day crosses a second boundary about 960 cycles in.
    bench = TscBench(dut, t0=(77 * 10**9 + 999_998_000) * 65536, seed=13)
    spread = [0, 16, 3, 9, 12, 7] * 4
    for ch in range(bench.n_ch):
        bench.latency[ch] = spread[ch] * PERIOD_FINE + rng.randrange(PERIOD_FINE)
    bench.uncal[1] = True
    bench.lat_range[2] = True
    await bench.start()
    bench.enable_all()
    await bench.run(8)

    for group in range(60):
        period = 40 + 32 * group
        for ch in range(bench.n_ch):
            near = period + rng.choice([0, 0, 1, -1, 2])
            bench.add_event(ch, near * PERIOD_FINE + rng.randrange(PERIOD_FINE))
    await bench.settle()
    bench.check(dut._log)
    await check_status_clean(bench)


@cocotb.test()
async def backlog(dut):
    """A 16-period latency on one channel, the others hit at counts 0 and 8."""
    start_watchdog(dut.clk, 20000)
    bench = TscBench(dut, seed=14)
    slow = bench.b
    for ch in range(bench.n_ch):
        bench.latency[ch] = 16 * PERIOD_FINE if ch == slow else 0
    await bench.start()
    bench.enable_all()
    await bench.run(8)

    others = [ch for ch in range(bench.n_ch) if ch != slow][:15]
    for repeat in range(8):
        zero = 60 + 32 * repeat
        for count in (zero, zero + 8):
            for ch in others:
                bench.add_strobe(count + 3, ch, (37 * ch + count) % 256)
        bench.add_strobe(zero + 3, slow, 200)
    await bench.settle()
    bench.check(dut._log)
    assert sum(bench.model.drops) == 0
    high_water = await check_status_clean(bench)
    config, _ = await bench.read(REG_CONFIG)
    depth = (config >> 8) & 0xFF
    dut._log.info("reorder high-water mark %d of %d", high_water, depth)
    assert high_water <= depth


def loopback_case(bench, channel, base, inside, before=0, after=0):
    """An injection whose gate holds `inside` records, with live ones around."""
    centre = (base + 20) * PERIOD_FINE + PERIOD_FINE // 3
    strobes = []
    for k in range(inside):
        step = (2 * k - (inside - 1)) * PERIOD_FINE * 9 // 20
        strobes.append(bench.add_event(channel, centre + step))
    for k in range(before):
        strobes.append(bench.add_event(channel, centre - (4 + k) * PERIOD_FINE))
    for k in range(after):
        strobes.append(bench.add_event(channel, centre + (4 + k) * PERIOD_FINE))
    # Live events on other channels at the same time
    other = (channel + 1) % bench.n_in
    bench.add_event(other, centre + 77)
    latency = bench.latency[channel]
    start = bench.t0 + centre - 2 * PERIOD_FINE - latency
    end = bench.t0 + centre + 2 * PERIOD_FINE - latency
    return bench.add_injection(channel, base, start, end)


@cocotb.test()
async def loopback_decisions(dut):
    """One, two and no records in the gate, live events around it."""
    start_watchdog(dut.clk, 30000)
    bench = TscBench(dut, seed=15)
    for ch in range(bench.n_ch):
        bench.latency[ch] = (ch * 5 % 17) * PERIOD_FINE // 2
    await bench.start()
    bench.enable_all()
    await bench.run(8)

    plan = [(1, 0, 0), (2, 0, 0), (0, 0, 0), (1, 1, 1), (2, 1, 1), (0, 2, 1),
            (3, 0, 0), (1, 0, 2)]
    injections = []
    for i, (inside, before, after) in enumerate(plan):
        channel = i % bench.n_in if i != 5 else bench.gnss
        injections.append(loopback_case(
            bench, channel, 60 + 150 * i, inside, before, after))
    await bench.settle(400)
    want = bench.check(dut._log)
    kinds = [kind for kind, _ in want["decisions"]]
    assert kinds == [SAMPLE, COLLIDE, MISSING, SAMPLE, COLLIDE, MISSING, COLLIDE,
                     SAMPLE], kinds
    collided = [r for r in bench.out["stream"] if r[2] & FLAG_COLLIDE]
    assert len(collided) == 2 + 2 + 3
    for name, expected in (("sample", 3), ("collide", 3), ("missing", 2)):
        value, _ = await bench.read(REG_COUNT + 4 * COUNT_NAMES.index(name))
        assert value == expected, f"{name} count {value}, expected {expected}"
    await check_status_clean(bench)


@cocotb.test()
async def b_epoch_record(dut):
    """B's first record at or after each grid time, also while B calibrates."""
    start_watchdog(dut.clk, 40000)
    bench = TscBench(dut, seed=16)
    bench.latency[bench.b] = 5 * PERIOD_FINE + 123
    await bench.start()
    bench.enable_all()
    await bench.run(8)

    # B's edges every 48 cycles (100 ns) with a slow phase walk
    for k in range(110):
        bench.add_event(bench.b, (30 + 48 * k) * PERIOD_FINE + (k * 1111) % PERIOD_FINE)
    for k in range(1, 6):
        bench.add_tick(900 * k + 17 * k)
    # B calibrates through the third and fourth epoch
    bench.cal_schedule[2500] = 1 << bench.b
    bench.cal_schedule[4200] = 0
    # A loopback return on B midway between two edges
    centre = (30 + 48 * 40 + 24) * PERIOD_FINE
    bench.add_event(bench.b, centre)
    latency = bench.latency[bench.b]
    bench.add_injection(bench.b, 30 + 48 * 40, bench.t0 + centre - PERIOD_FINE - latency,
                        bench.t0 + centre + PERIOD_FINE - latency)
    await bench.settle()
    want = bench.check(dut._log)
    assert len(want["bedge"]) == 5, want["bedge"]
    assert want["hits"], "no calibration hits"
    assert [k for k, _ in want["decisions"]] == [SAMPLE]
    await check_status_clean(bench)


async def wrap_epoch(bench, grid_lead, b_offsets):
    """One tick whose grid time lies grid_lead fine units past the seconds
    wrap, and B records at the given offsets from the wrap. Returns the
    expected outputs, the grid time and the tick cycle."""
    latency = bench.latency[bench.b]
    tick_cycle = 400
    bench.t0 = TIME_WRAP - tod(0, tick_cycle) + grid_lead
    bench.ticks.clear()
    await bench.restart()
    bench.enable_all()
    await bench.run(8)

    grid = bench.add_tick(tick_cycle)
    for offset in b_offsets:
        bench.add_event(bench.b, TIME_WRAP + offset - bench.t0 + latency)
    tick = next(cycle for cycle, time in bench.ticks.items() if time == grid)
    await bench.settle()
    return bench.check(bench.dut._log), grid, tick


@cocotb.test()
async def b_epoch_at_wrap(dut):
    """B's epoch record when the seconds wrap between the grid time and B's
    records, on either side."""
    start_watchdog(dut.clk, 4000)
    bench = TscBench(dut, seed=23)
    bench.latency[bench.b] = 5 * PERIOD_FINE + 123
    await bench.start()
    ns = FINE_PER_NS

    # Grid at second 0, a B record 2 ns before the wrap released after the tick
    want, grid, tick = await wrap_epoch(bench, 3 * ns,
                                        [-300 * ns, -100 * ns, -2 * ns, 50 * ns, 150 * ns])
    assert grid >= TIME_WRAP
    early = [r for r in bench.records if r.channel == bench.b and r.time < TIME_WRAP]
    assert early and all(r.time < grid for r in early)
    last_early = max(early, key=lambda r: r.time)
    assert tick < last_early.emit, "the record before the wrap is stamped before the tick"
    assert [t for *_, t in want["bedge"]] == [min(r.time for r in bench.records
                                                  if r.channel == bench.b and r.time >= grid)]
    assert want["bedge"][0][3] > TIME_WRAP

    # Grid 20 ns before the wrap, B's first record after it 5 ns past the wrap
    want, grid, _ = await wrap_epoch(bench, -20 * ns, [-60 * ns, 5 * ns, 100 * ns])
    assert grid < TIME_WRAP
    assert not [r for r in bench.records
                if r.channel == bench.b and grid <= r.time < TIME_WRAP]
    assert len(want["bedge"]) == 1 and want["bedge"][0][3] >= TIME_WRAP
    await check_status_clean(bench)


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in the middle of traffic, a request in the first cycle after it."""
    start_watchdog(dut.clk, 30000)
    rng = random.Random(17)
    bench = TscBench(dut, seed=17)
    random_latencies(bench, rng)
    await bench.start()
    bench.enable_all()
    await bench.run(8)
    for k in range(300):
        bench.add_event(rng.randrange(bench.n_ch), rng.randrange(20, 900) * PERIOD_FINE
                        + rng.randrange(PERIOD_FINE))
    await bench.run(500)
    await bench.restart()

    # A request in the first cycle after reset is ignored.
    dut.s_reg_req.value = 1
    dut.s_reg_write.value = 1
    dut.s_reg_addr.value = REG_ENABLE
    dut.s_reg_wdata.value = 0
    bench.drive_cache.pop("s_reg_req", None)
    await bench.run(1)
    for _ in range(20):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.s_reg_ack.value) == 0, "request in the first cycle after reset answered"
        await FallingEdge(dut.clk)
        dut.s_reg_req.value = 0
    bench.cycle += 20
    bench.drive_cache.pop("s_reg_req", None)

    enable, _ = await bench.read(REG_ENABLE)
    assert enable == 1 << bench.b, f"enable after reset {enable:#x}"
    for index in range(len(COUNT_NAMES)):
        value, _ = await bench.read(REG_COUNT + 4 * index)
        assert value == 0
    await check_drop_counters(bench)

    bench.enable_all(gnss_stream=False)
    await bench.reg_idle()
    now = bench.cycle
    for k in range(300):
        bench.add_event(rng.randrange(bench.n_ch), (now + rng.randrange(20, 900)) * PERIOD_FINE
                        + rng.randrange(PERIOD_FINE))
    await bench.settle()
    bench.check(dut._log)
    await check_status_clean(bench)


@cocotb.test()
async def registers(dut):
    """Window decode, errors, counters and reset values."""
    start_watchdog(dut.clk, 20000)
    bench = TscBench(dut, seed=18)
    await bench.start()
    await bench.run(2)

    config, err = await bench.read(REG_CONFIG)
    assert not err
    assert config & 0xFF == bench.n_ch
    assert (config >> 8) & 0xFF == 40 + 4 * bench.n_ch
    assert (config >> 16) & 0xF == 4
    assert await bench.write(REG_CONFIG, 0), "write to the configuration word accepted"
    for addr in (0x014, 0x018, 0x040, 0x0FC, 0x100 + 4 * bench.n_ch, 0x3FC, 0x001, 0x102):
        _, err = await bench.read(addr)
        assert err, f"no error at {addr:#x}"
    enable, _ = await bench.read(REG_ENABLE)
    assert enable == 1 << bench.b
    assert not await bench.write(REG_ENABLE, 0xFFFFFFFF)
    enable, _ = await bench.read(REG_ENABLE)
    assert enable == (1 << bench.n_ch) - 1
    control, _ = await bench.read(REG_CONTROL)
    assert control == 0
    assert not await bench.write(REG_CONTROL, 0xFFFFFFFF)
    control, _ = await bench.read(REG_CONTROL)
    assert control == 1 | ((1 << bench.n_fib) - 1) << 8, f"control {control:#x}"

    # Counters follow the outputs and clear on a write
    rng = random.Random(18)
    bench.cal_active = 1 << 0
    for k in range(60):
        bench.add_event(rng.randrange(bench.n_ch), (bench.cycle + 20 + 9 * k) * PERIOD_FINE)
    await bench.settle()
    bench.check()
    for name, key in (("stream", "stream"), ("hit", "hits"), ("gnss", "gnss")):
        value, _ = await bench.read(REG_COUNT + 4 * COUNT_NAMES.index(name))
        assert value == len(bench.out[key]), f"{name} count {value}"
    assert not await bench.write(REG_COUNT, 5)
    value, _ = await bench.read(REG_COUNT)
    assert value == 0

    # The high-water mark restarts from the current level on a write
    level, _ = await bench.read(REG_LEVEL)
    assert level >> 16 > 0 and level & 0xFF == 0, f"level {level:#x}"
    assert not await bench.write(REG_LEVEL, 0)
    level, _ = await bench.read(REG_LEVEL)
    assert level == 0, f"level {level:#x} after clearing the mark"
    await check_status_clean(bench)


@cocotb.test()
async def random_traffic(dut):
    """Random channels, rates, latencies, flags and injections."""
    start_watchdog(dut.clk, 60000)
    rng = random.Random(20)
    bench = TscBench(dut, seed=20)
    random_latencies(bench, rng)
    for ch in range(bench.n_ch):
        bench.uncal[ch] = rng.random() < 0.3
        bench.lat_range[ch] = rng.random() < 0.2
    await bench.start()
    bench.reg(True, REG_ENABLE, rng.getrandbits(bench.n_ch) | 1 | (1 << bench.gnss))
    bench.reg(True, REG_CONTROL, 1)
    await bench.reg_idle()
    bench.cal_schedule[1500] = 1 << 2
    bench.cal_schedule[2500] = 0
    for k in range(1, 4):
        bench.add_tick(1000 * k)
    for k in range(1500):
        ch = rng.randrange(bench.n_ch)
        bench.add_event(ch, rng.randrange(30, 3500) * PERIOD_FINE + rng.randrange(PERIOD_FINE))
    for i in range(6):
        ch = rng.randrange(bench.n_in)
        loopback_case(bench, ch, 400 + 450 * i, rng.choice([0, 1, 1, 2]))
    await bench.settle()
    bench.check(dut._log)
    await check_drop_counters(bench)
    await check_status_clean(bench)


STATUS_LATE = 1 << 1
NS = 1 << 16                          # fine units per nanosecond
KEY_SPAN = (1 << 16) * NS             # the sort key runs modulo 2^16 ns


def step_moves_key_back(amount):
    """A step whose key shift lies in the upper half of the key range puts
    every later key before the earlier ones in a bare modular compare."""
    ns_total = amount // NS
    sec, ns = divmod(ns_total, 10**9)
    shift = (ns + 512 * ((sec * 101) % 128)) % (1 << 16)
    return shift >= 1 << 15


@cocotb.test()
async def step_in_flight(dut):
    """Steps of whole seconds and a remainder with records held: order and
    exactly once across both steps."""
    start_watchdog(dut.clk, 40000)
    rng = random.Random(23)
    bench = TscBench(dut, seed=23)
    random_latencies(bench, rng)
    await bench.start()
    bench.enable_all()
    await bench.run(8)

    steps = [(300, 3 * 10**9 * NS + 40_000 * NS + NS // 2),
             (5400, 1 * 10**9 * NS + 2_345 * NS + 4321)]
    for cycle, amount in steps:
        assert step_moves_key_back(amount), "the step would not disturb a bare key order"
        bench.add_step(cycle, amount)
        # Strobes on every channel around the step, below one a cycle in all.
        for ch in range(bench.n_ch):
            count = cycle - 180 + rng.randrange(12)
            while count < cycle + 180:
                bench.add_strobe(count, ch, rng.randrange(256))
                count += bench.n_ch + rng.randrange(bench.n_ch)
    await bench.settle()
    bench.check(dut._log)
    assert sum(bench.model.drops) == 0
    before = [r for r in bench.records if r.coarse < steps[0][0] + 7]
    after = [r for r in bench.records if r.coarse >= steps[0][0] + 7]
    assert before and after, "no records on one side of the step"
    await check_status_clean(bench)


async def rise_rounds(bench, rng, hold=None):
    """Loads of 16 periods on the last user channel, each after a fall to 0
    and a quiet hold. Every user channel takes four hits in four cycles, so
    the loaded channel's records wait behind a full merge backlog, and in
    each round the burst moves so that those records reach the latency
    lookup at another place around the first lookup that uses the load."""
    loaded = bench.n_in - 1
    merge = 4 * bench.n_in
    rule = 4 * bench.n_ch + 50 if hold is None else hold
    lookup_delay = bench.corr_latency - 6
    for round_index in range(9):
        load = bench.cycle + merge + lookup_delay + 40
        first_new = load + rule + 1
        burst = first_new - lookup_delay - 6 - merge + (round_index * 3 * bench.n_in) // 8
        # GNSS records keep the floor moving, and pause during the burst so
        # that none is dropped
        for count in range(bench.cycle + 4, load + rule + 150, 5):
            if not burst - 8 <= count <= burst + merge + 8:
                bench.add_strobe(count, bench.gnss, rng.randrange(256))
        for count in range(burst - 3, burst + 1):
            for ch in range(bench.n_in):
                bench.add_strobe(count + 3, ch, rng.randrange(256))
        await bench.run(load - bench.cycle)
        bench.load_latency(loaded, 16 * PERIOD_FINE, hold)
        await bench.run(rule + merge + 120)
        bench.load_latency(loaded, 0)
        await bench.run(4 * bench.n_ch + 80)


@cocotb.test()
async def latency_rise(dut):
    """Loads of 16 periods on a live channel with its records in flight and
    in a full merge backlog: held as skd_lbk holds them, every record leaves
    in time order, LATE stays clear and nothing is lost. The same loads put
    in use at once, as a control, make records late."""
    start_watchdog(dut.clk, 40000)
    rng = random.Random(29)
    bench = TscBench(dut, seed=29)
    bench.corr_latency = 28     # the largest stamp to corrected latency the flight FIFO takes
    await bench.start()
    bench.enable_all()
    await bench.run(8)
    await rise_rounds(bench, rng)
    await bench.settle()
    bench.check(dut._log)
    assert sum(bench.model.drops) == 0
    loaded = [r for r in bench.records if r.channel == bench.n_in - 1]
    assert 0 < len([r for r in loaded if r.latency]) < len(loaded)
    await check_status_clean(bench)

    # Control: the same loads in use at once
    await bench.restart()
    bench.latency = [0] * bench.n_ch
    bench.enable_all()
    await bench.run(8)
    await rise_rounds(bench, rng, hold=0)
    await bench.settle()
    got = bench.out["stream"]
    assert sorted(got) == sorted(bench.expected()["stream"]), \
        f"stream: got {len(got)}, expected {len(bench.expected()['stream'])}"
    status, _ = await bench.read(REG_STATUS)
    assert status & STATUS_LATE, f"control: status {status:#x}"
    assert not await bench.write(REG_STATUS, status)
    status, _ = await bench.read(REG_STATUS)
    assert status == 0, f"control: status {status:#x} after the clear"


@cocotb.test()
async def group_backlog(dut):
    """Two cycles with every channel hit, then one channel a cycle until each
    holds four codes: the group FIFO builds a backlog and still hands out
    every group in order and on time."""
    start_watchdog(dut.clk, 20000)
    bench = TscBench(dut, seed=31)
    await bench.start()
    bench.enable_all()
    await bench.run(8)
    fifo = dut.u_capture.u_group_fifo
    peak = 0

    async def watch_level():
        nonlocal peak
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            peak = max(peak, int(fifo.level_reg.value))

    watcher = cocotb.start_soon(watch_level())
    start = 60
    for cycle in (start, start + 1):
        for ch in range(bench.n_ch):
            bench.add_strobe(cycle, ch, (11 * ch + cycle) % 256)
    for k in range(2 * bench.n_ch):
        bench.add_strobe(start + 2 + k, k % bench.n_ch, (7 * k) % 256)
    await bench.settle()
    watcher.cancel()
    bench.check(dut._log)
    assert sum(bench.model.drops) == 0, bench.model.drops
    depth = int(fifo.DEPTH.value)
    dut._log.info("group FIFO peak %d of %d", peak, depth)
    assert depth == 4 * bench.n_ch, f"group FIFO of {depth} entries"
    # With the small build's eight channels the merge keeps up too well to
    # build a backlog.
    if bench.n_in > 4:
        assert peak > 16, f"group FIFO peak {peak}"
    await check_status_clean(bench)


def late_sides(stream, late, held):
    """For each late record, the held records that leave ahead of it."""
    order = {(ch, t): i for i, (ch, t, _) in enumerate(stream)}
    return [sorted(t for t in held if order[(HELD_CHANNEL, t)] < order[(LATE_CHANNEL, r)])
            for r in late]


LATE_CHANNEL = 2
HELD_CHANNEL = 3


@cocotb.test()
async def hold_end_late(dut):
    """Late records while the watermark moves at the end of a latency hold.

    A late record takes the watermark it was compared with as its key and
    leaves behind the records at or before that key only. In the first part
    the hold ends as the bound catches up, with late records every other
    cycle and held records one period apart just past the watermark. In the
    second part the hold ends with the latency load removed, so the watermark
    jumps forward by 16 periods in one cycle. One late record, at a different
    cycle around the jump in each round, must then leave ahead of all the
    held records that lie inside the jump or behind all of them."""
    start_watchdog(dut.clk, 20000)
    bench = TscBench(dut, seed=31)
    await bench.start()
    bench.enable_all()
    await bench.reg_idle()
    await bench.run(200)

    # Watermark estimate from the specification: T three cycles back, the
    # floor and watermark stages, a margin of 5 periods and lat_max. It only
    # places the held records, with several periods to spare either side.
    def watermark_estimate(cycle, lat_max):
        return tod(bench.t0, cycle - 7) - 5 * PERIOD_FINE - lat_max

    load = 16 * PERIOD_FINE
    late = []
    held = []

    # Hold ending as the bound catches up
    start = bench.cycle
    bench.latency[0] = load
    frozen = watermark_estimate(start, 0)
    first_held = []
    for k in range(12):
        time = frozen + (k + 6) * PERIOD_FINE + PERIOD_FINE // 2
        bench.forced[start + 1 + k] = (HELD_CHANNEL, time, False)
        first_held.append(time)
    first_late = []
    for k in range(14, 40, 2):
        time = tod(bench.t0, start + k) - 300 * PERIOD_FINE
        bench.forced[start + k] = (LATE_CHANNEL, time, False)
        first_late.append(time)
    await bench.run(80)
    held += first_held
    late += first_late

    # Hold ending with the load removed, one round per late cycle
    rounds = []
    for offset in range(-4, 6):
        bench.latency[0] = 0
        await bench.run(30)
        start = bench.cycle
        bench.latency[0] = load
        jump = start + 40
        before = watermark_estimate(jump, load)
        inside = []
        for k in range(8):
            time = before + (4 + k) * PERIOD_FINE + PERIOD_FINE // 3
            bench.forced[start + 2 + k] = (HELD_CHANNEL, time, False)
            inside.append(time)
        time = tod(bench.t0, jump + offset) - 300 * PERIOD_FINE
        bench.forced[jump + offset] = (LATE_CHANNEL, time, False)
        await bench.run(jump - bench.cycle)
        bench.latency[0] = 0
        await bench.run(60)
        rounds.append((offset, time, inside))
        held += inside
        late.append(time)

    await bench.run(200)
    stream = bench.out["stream"]

    # Every record exactly once, the held ones in time order
    want = [(LATE_CHANNEL, t) for t in late] + [(HELD_CHANNEL, t) for t in held]
    assert sorted((ch, t) for ch, t, _ in stream) == sorted(want), \
        f"stream: got {len(stream)}, expected {len(want)}"
    kept = [t for ch, t, _ in stream if ch == HELD_CHANNEL]
    assert kept == sorted(kept), "held records out of time order"

    # A late record against the watermark before the jump leaves ahead of
    # every record inside it, one against the watermark after the jump
    # behind every one. A split means it was inserted after a record due
    # only against a later watermark had left.
    for offset, time, inside in rounds:
        ahead = late_sides(stream, [time], inside)[0]
        assert ahead in ([], sorted(inside)), \
            f"late record {offset:+d} cycles from the jump left behind " \
            f"{len(ahead)} of {len(inside)} records inside the jump"
    sides = [len(late_sides(stream, [t], inside)[0]) for _, t, inside in rounds]
    dut._log.info("records inside the jump ahead of the late record, per round: %s", sides)
    assert 0 in sides and 8 in sides, "no round placed the late record on both sides of the jump"

    status, _ = await bench.read(REG_STATUS)
    assert status == STATUS_LATE, f"status {status:#x}"


@cocotb.test()
async def rated_every_channel(dut):
    """Every channel, the fiber channels included, fires once every 32
    cycles, first all in one cycle and then each at a phase of its own:
    nothing is lost, the merge keeps its timing and the stream, with every
    fiber stream bit set, keeps time order."""
    start_watchdog(dut.clk, 30000)
    rng = random.Random(41)
    bench = TscBench(dut, seed=41)
    random_latencies(bench, rng)
    await bench.start()
    bench.enable_all(fiber_stream=(1 << bench.n_fib) - 1)
    await bench.run(8)

    windows = 40
    phases = [rng.randrange(32) for _ in range(bench.n_ch)]
    for window in range(windows):
        for ch in range(bench.n_ch):
            phase = 0 if window < windows // 2 else phases[ch]
            bench.add_strobe(40 + 32 * window + phase, ch, rng.randrange(256))
    await bench.settle()
    bench.check(dut._log)
    assert sum(bench.model.drops) == 0, bench.model.drops
    assert len(bench.records) == windows * bench.n_ch
    assert len(bench.out["fib"]) == windows * bench.n_fib
    assert len(bench.out["stream"]) == windows * (bench.n_ch - 1)
    await check_drop_counters(bench)
    high_water = await check_status_clean(bench)
    dut._log.info("%d channels, reorder high-water mark %d", bench.n_ch, high_water)


BOUND_QUIET_FROM = 40


@cocotb.test()
async def delivery_bound_backlog(dut):
    """A loopback candidate at the head of the buffer, undecided while a full
    merge backlog piles up behind it, after which the records leave one per
    cycle. No record may reach the routing output keyed below the delivery
    bound of its cycle, while many reach it after the watermark has passed
    them. The bound passes every record once the backlog has drained."""
    start_watchdog(dut.clk, 20000)
    bench = TscBench(dut, seed=43)
    await bench.start()
    bench.enable_all(fiber_stream=(1 << bench.n_fib) - 1)
    await bench.run(8)

    base = 80
    centre = (base + 20) * PERIOD_FINE + PERIOD_FINE // 3
    strobe, _ = bench.add_event(0, centre)
    burst = [ch for ch in range(1, bench.n_ch) if ch != bench.b]
    for cycle in range(strobe, strobe + 4):
        for ch in burst:
            bench.add_strobe(cycle, ch, (29 * ch + 7 * cycle) % 256)
    bench.add_injection(0, base, bench.t0 + centre - 2 * PERIOD_FINE,
                        bench.t0 + centre + 2 * PERIOD_FINE)

    # Watermark history, and the cycles with an undecided candidate at the head
    reorder = dut.u_buffer.u_reorder
    marks = []
    blocked = 0
    passed_late = 0
    lag = 0
    shown = 0

    async def watch():
        nonlocal blocked, passed_late, lag, shown
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            word = int(dut.watermark.value)
            marks.append((word >> 32, word & 0xFFFFFFFF))
            head = int(reorder.head_key.value)
            head = (head >> 32, head & 0xFFFFFFFF)
            if int(reorder.valid_reg.value) & 1 and int(reorder.head_gate.value) \
                    and int(reorder.level_reg.value) > 1 and not order_before(marks[-1], head):
                blocked += 1
            times = []
            if int(dut.m_rec_valid.value):
                times.append((int(dut.m_rec_channel.value), unpack(int(dut.m_rec_time.value))))
            if int(dut.m_fib_valid.value):
                times.append((bench.fib0 + int(dut.m_fib_port.value),
                              unpack(int(dut.m_fib_time.value))))
            for channel, time in times:
                record = bench.by_time.get((channel, time))
                if record is None:
                    continue
                shown += 1
                pair = bench.order_pair(record)
                # cycles since the watermark first lay past this record
                passed = [i for i, mark in enumerate(marks[:-1]) if order_before(pair, mark)]
                if passed:
                    passed_late += 1
                    lag = max(lag, len(marks) - 1 - passed[0])

    # B's latency, with no B record about, rises so that lat_max holds the
    # watermark between the candidate and the gate end (it settles about a
    # period below the hold given here), until
    # the backlog has arrived and some cycles more. It then falls to zero.
    hold = bench.t0 + centre + 3 * PERIOD_FINE // 2
    release = strobe + 4 * len(burst) + 45
    watcher = cocotb.start_soon(watch())
    await bench.run(strobe - 20 - bench.cycle)

    # With nothing held, the bound in cycle n is the watermark of cycle
    # n - 6, which is T(n - 13) less the margin.
    for n in range(BOUND_QUIET_FROM, strobe - 20):
        want = (0, sort_key(tod(bench.t0, n - 13) - 5 * PERIOD_FINE))
        assert bench.bounds[n] == want, f"bound {bench.bounds[n]} in cycle {n}, expected {want}"

    while bench.cycle < release:
        lift = tod(bench.t0, bench.cycle - 3) - 5 * PERIOD_FINE - hold
        bench.latency[bench.b] = min(max(lift, 0), (1 << 24) - 1) if bench.cycle >= strobe else 0
        await bench.run(1)
    bench.latency[bench.b] = 0
    await bench.settle()
    watcher.cancel()
    want = bench.check(dut._log)
    assert [kind for kind, _ in want["decisions"]] == [SAMPLE]
    assert sum(bench.model.drops) == 0
    dut._log.info("undecided head for %d cycles, %d of %d records shown after the "
                  "watermark passed them, by up to %d cycles", blocked, passed_late, shown, lag)
    assert blocked > 0, "no due record waited behind an undecided candidate"
    assert passed_late >= 3 * len(burst), "the watermark passed too few records ahead of them"
    for record in bench.records:
        assert order_before(bench.order_pair(record), bench.bound), \
            f"delivery bound {bench.bound} never passed {record}"
    await check_status_clean(bench)


@cocotb.test()
async def fiber_routing(dut):
    """Receive marks of the fiber channels go to m_fib_* with their port, time
    and step generation, across a step, and to the stream only for ports with
    their stream bit. CAL hits of a fiber channel go to the histogram and a
    loopback sample to its decision, a collided pair to the fiber output."""
    start_watchdog(dut.clk, 40000)
    rng = random.Random(47)
    bench = TscBench(dut, seed=47)
    random_latencies(bench, rng)
    mask = 0b0101 & ((1 << bench.n_fib) - 1)
    await bench.start()
    bench.enable_all(fiber_stream=mask)
    await bench.run(8)

    step = 3 * 10**9 * NS + 40_000 * NS + NS // 2
    bench.add_step(1500, step)
    # Fiber marks stay clear of the two loopback gates
    for k in range(600):
        ch = bench.fib0 + k % bench.n_fib
        period = 30 + 5 * k + rng.randrange(3)
        if min(abs(period - 920), abs(period - 1220)) > 8:
            bench.add_event(ch, period * PERIOD_FINE + rng.randrange(PERIOD_FINE))
    for k in range(300):
        bench.add_event(rng.randrange(bench.n_in),
                        rng.randrange(30, 3000) * PERIOD_FINE + rng.randrange(PERIOD_FINE))
    calibrating = bench.fib0 + bench.n_fib - 1
    bench.cal_schedule[400] = 1 << calibrating
    bench.cal_schedule[700] = 0
    loopback_case(bench, bench.fib0 + 1, 900, 1)
    loopback_case(bench, bench.fib0, 1200, 2)
    await bench.settle(400)
    want = bench.check(dut._log)

    assert [kind for kind, _ in want["decisions"]] == [SAMPLE, COLLIDE]
    fib = bench.out["fib"]
    assert {port for port, _, _ in fib} == set(range(bench.n_fib))
    assert {gen for _, _, gen in fib} == {0, 1}, "no fiber record on both sides of the step"
    streamed = {ch - bench.fib0 for ch, _, _ in bench.out["stream"] if ch >= bench.fib0}
    assert streamed == {p for p in range(bench.n_fib) if (mask >> p) & 1}, streamed
    assert any(ch == calibrating for ch, _ in bench.out["hits"]), "no fiber CAL hit"
    collided = [r for r in bench.out["stream"] if r[2] & FLAG_COLLIDE]
    assert len(collided) == 2, collided
    await check_status_clean(bench)
