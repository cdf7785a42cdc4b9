import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from testbench import reset, start_clock, start_watchdog

FINE_PER_NS = 1 << 16
NS_PER_SEC = 10**9
D_MAX = (1 << 31) * NS_PER_SEC
TIME_W, TAG_W, GEN_W, DIFF_W = 94, 16, 8, 64
MASK64 = (1 << 64) - 1
RESULT_LIMIT = 200  # cycles from a decision to its result, from the specification
PICK_TO_RESULT = 20  # cycles from issue to the engine's result (doc/units/twt.rst, "Engine")
SAMPLE_LATENCY = 6
FRAME_CYCLES = 45


# EXACT ARITHMETIC OF doc/units/twt.rst "Numbers"
def pack_time(sec, ns, frac):
    return ((sec % (1 << 48)) << 46) | (ns << 16) | frac


def unpack_time(value):
    return value >> 46, (value >> 16) & ((1 << 30) - 1), value & 0xFFFF


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def saturate(value):
    if value > D_MAX:
        return D_MAX, True
    if value < -D_MAX:
        return -D_MAX, True
    return value, False


def time_diff(a, b):
    sa, na, fa = unpack_time(a)
    sb, nb, fb = unpack_time(b)
    seconds = signed(sa - sb, 48)
    return saturate((seconds * NS_PER_SEC + na - nb) * FINE_PER_NS + fa - fb)


def exchange(t1, t2, t3, t4, ratio, a0):
    forward, sat_f = time_diff(t2, t1)
    reverse, sat_r = time_diff(t4, t3)
    rtt, sat_rtt = saturate(forward + reverse)
    diff, sat_diff = saturate(forward - reverse)
    if abs(rtt) < (1 << 47):
        product, sat_p = (ratio * rtt + (1 << 39)) >> 40, False
    else:
        product, sat_p = 0, True
    asym, sat_a = saturate(a0 + product)
    return {
        "theta": (diff - asym) >> 1,
        "d_ms": (rtt + asym) >> 1,
        "rtt": rtt,
        "asymmetry": asym,
        "x": diff - product,
        "saturated": int(sat_f or sat_r or sat_rtt or sat_diff or sat_p or sat_a),
    }


def sample(x, station, ours, bias):
    value = x - 2 * (station - ours - bias)
    return value, abs(value) >= (1 << 47)


# STIMULUS
def random_time(rng, base_sec=None):
    sec = rng.randrange(1 << 48) if base_sec is None else base_sec
    return pack_time(sec, rng.randrange(NS_PER_SEC), rng.randrange(FINE_PER_NS))


def shifted(t, fine):
    sec, ns, frac = unpack_time(t)
    total = ((sec * NS_PER_SEC + ns) * FINE_PER_NS + frac + fine) % ((1 << 48) * NS_PER_SEC * FINE_PER_NS)
    sec, rest = divmod(total, NS_PER_SEC * FINE_PER_NS)
    ns, frac = divmod(rest, FINE_PER_NS)
    return pack_time(sec, ns, frac)


def plain_job(rng):
    # a fiber of up to 20 km, station offset up to 1 ms, our mark anywhere
    t1 = random_time(rng)
    one_way = rng.randrange(0, 100_000 * FINE_PER_NS)
    offset = rng.randrange(-1_000_000 * FINE_PER_NS, 1_000_000 * FINE_PER_NS)
    turn = rng.randrange(0, 5_000 * FINE_PER_NS)
    t2 = shifted(t1, one_way + offset)
    t3 = shifted(t2, turn)
    t4 = shifted(t3, one_way + rng.randrange(-1000, 1000) - offset)
    return t1, t2, t3, t4


def edge_job(rng):
    kind = rng.randrange(6)
    t1 = random_time(rng)
    if kind == 0:  # seconds difference near the saturation limit of 2^15 s
        span = rng.choice([1 << 15, (1 << 15) + 1, (1 << 15) - 1, 1 << 16, (1 << 16) + 1, (1 << 47) - 1])
        sign = rng.choice([1, -1])
        return t1, shifted(t1, sign * span * NS_PER_SEC * FINE_PER_NS + rng.randrange(-(1 << 40), 1 << 40)), \
            t1, shifted(t1, rng.randrange(1 << 20))
    if kind == 1:  # any two times
        return t1, random_time(rng), random_time(rng), random_time(rng)
    if kind == 2:  # RTT around 2^47, where PROD stops being formed
        rtt = (1 << 47) + rng.randrange(-3, 3)
        sign = rng.choice([1, -1])
        return t1, shifted(t1, sign * rtt), t1, t1
    if kind == 3:  # exactly D_MAX apart
        return t1, shifted(t1, rng.choice([D_MAX, -D_MAX, D_MAX + 1, -D_MAX - 1])), t1, t1
    if kind == 4:  # fwd and rev both at the limit, so RTT or DIFF saturates
        big = D_MAX - rng.randrange(1 << 20)
        return t1, shifted(t1, big), t1, shifted(t1, rng.choice([big, -big]))
    t2 = shifted(t1, rng.randrange(-(1 << 34), 1 << 34))
    return t1, t2, t2, shifted(t2, rng.randrange(-(1 << 34), 1 << 34))


def edge_ratio(rng):
    return signed(rng.choice([0, 1, -1, 1 << 31, (1 << 31) - 1, rng.randrange(1 << 32)]), 32)


def edge_a0(rng):
    return rng.choice([0, D_MAX, -D_MAX, D_MAX - 5, -(1 << 63), (1 << 63) - 1,
                       signed(rng.randrange(1 << 64), 64), rng.randrange(-(1 << 40), 1 << 40)])


class EngineBench:
    def __init__(self, dut):
        self.dut = dut
        self.ports = int(dut.N_FIB.value)
        self.cycle = 0
        self.pending = []  # expected exchange results in issue order
        self.samples = []
        self.exchange_in = [None] * self.ports
        self.sample_in = [None] * self.ports  # held until taken
        self.results = []
        self.sample_results = []
        self.errors = []

    def idle_inputs(self):
        d = self.dut
        for name in ["s_exchange_valid", "s_sample_valid"]:
            getattr(d, name).value = 0
        for name in ["s_exchange_tag", "s_exchange_t1", "s_exchange_t2", "s_exchange_t3", "s_exchange_t4",
                     "s_exchange_generation", "s_exchange_station_generation", "s_exchange_ratio",
                     "s_exchange_a0", "s_exchange_calibrated", "s_sample_exchange", "s_sample_station", "s_sample_ours",
                     "s_sample_bias"]:
            getattr(d, name).value = 0

    def drive(self):
        d = self.dut
        fields = {"tag": (TAG_W, 0), "t1": (TIME_W, 1), "t2": (TIME_W, 2), "t3": (TIME_W, 3),
                  "t4": (TIME_W, 4), "generation": (GEN_W, 5), "station_generation": (GEN_W, 6),
                  "ratio": (32, 7), "a0": (DIFF_W, 8), "calibrated": (1, 9)}
        valid = 0
        words = dict.fromkeys(fields, 0)
        for p, job in enumerate(self.exchange_in):
            if job is None:
                continue
            valid |= 1 << p
            for name, (width, index) in fields.items():
                words[name] |= (job[index] & ((1 << width) - 1)) << (p * width)
        d.s_exchange_valid.value = valid
        for name in fields:
            getattr(d, "s_exchange_" + name).value = words[name]
        valid = 0
        words = {"exchange": 0, "station": 0, "ours": 0, "bias": 0}
        widths = {"exchange": DIFF_W, "station": DIFF_W, "ours": DIFF_W, "bias": 32}
        for p, job in enumerate(self.sample_in):
            if job is None:
                continue
            valid |= 1 << p
            for index, name in enumerate(words):
                words[name] |= (job[index] & ((1 << widths[name]) - 1)) << (p * widths[name])
        d.s_sample_valid.value = valid
        for name in words:
            getattr(d, "s_sample_" + name).value = words[name]

    def fail(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    def observe(self):
        d = self.dut
        if int(d.m_exchange_valid.value):
            got = {
                "port": int(d.m_exchange_port.value),
                "tag": int(d.m_exchange_tag.value),
                "theta": signed(int(d.m_exchange_theta.value), 64),
                "d_ms": signed(int(d.m_exchange_d_ms.value), 64),
                "rtt": signed(int(d.m_exchange_rtt.value), 64),
                "asymmetry": signed(int(d.m_exchange_asymmetry.value), 64),
                "x": signed(int(d.m_exchange_x.value), 64),
                "saturated": int(d.m_exchange_saturated.value),
                "calibrated": int(d.m_exchange_calibrated.value),
                "generation": int(d.m_exchange_generation.value),
                "station_generation": int(d.m_exchange_station_generation.value),
                "cycle": self.cycle,
            }
            self.results.append(got)
        if int(d.m_sample_valid.value):
            self.sample_results.append({
                "port": int(d.m_sample_port.value),
                "value": signed(int(d.m_sample_value.value), 64),
                "out_of_range": int(d.m_sample_out_of_range.value),
                "cycle": self.cycle,
            })


async def start(dut):
    start_clock(dut.clk)
    start_watchdog(dut.clk, 200_000)
    bench = EngineBench(dut)
    bench.idle_inputs()
    await reset(dut.clk, dut.rst)
    return bench


async def step(bench, cycles=1):
    """Advance with the current inputs; a sample is held until it is taken.

    Inputs are driven on the falling edge and the handshakes are read once
    they have settled, before the rising edge that takes them."""
    d = bench.dut
    for _ in range(cycles):
        bench.drive()
        await ReadOnly()
        ready = int(d.s_sample_ready.value)
        exchange_ready = int(d.s_exchange_ready.value)
        await RisingEdge(d.clk)
        for p in range(bench.ports):
            if bench.exchange_in[p] is not None:
                if not (exchange_ready >> p) & 1:
                    bench.fail(f"port {p} exchange queue full at a decision")
                bench.exchange_in[p] = None
            if bench.sample_in[p] is not None and (ready >> p) & 1:
                bench.samples_taken.append((p, bench.sample_in[p], bench.cycle))
                bench.sample_in[p] = None
        bench.cycle += 1
        await FallingEdge(d.clk)
        bench.observe()


def may_decide(bench, port):
    # A reply takes 45 bytes, so a port decides at most twice in 45 cycles
    # (its reply queue holds two).
    recent = [w["decided"] for w in bench.pending + bench.decided_before
              if w["port"] == port and bench.cycle - w["decided"] < FRAME_CYCLES]
    return len(recent) < 2


def decide(bench, port, rng, job=None, ratio=None, a0=None):
    t1, t2, t3, t4 = job if job is not None else plain_job(rng)
    ratio = signed(rng.randrange(1 << 32), 32) if ratio is None else ratio
    a0 = rng.randrange(-(1 << 45), 1 << 45) if a0 is None else a0
    tag = rng.randrange(1 << 16)
    gen, sgen = rng.randrange(256), rng.randrange(256)
    calibrated = rng.randrange(2)
    bench.exchange_in[port] = (tag, t1, t2, t3, t4, gen, sgen, ratio, a0, calibrated)
    expected = exchange(t1, t2, t3, t4, ratio, a0)
    expected.update(port=port, tag=tag, generation=gen, station_generation=sgen, decided=bench.cycle,
                    calibrated=calibrated)
    bench.pending.append(expected)
    bench.decided_before.append(expected)


def check_exchanges(bench):
    bench.saturated_seen += sum(item["saturated"] for item in bench.pending)
    by_port = {}
    for item in bench.pending:
        by_port.setdefault(item["port"], []).append(item)
    got_by_port = {}
    for item in bench.results:
        got_by_port.setdefault(item["port"], []).append(item)
    for port in range(bench.ports):
        want = by_port.get(port, [])
        got = got_by_port.get(port, [])
        if len(want) != len(got):
            bench.fail(f"port {port}: {len(got)} results for {len(want)} exchanges")
            continue
        for w, g in zip(want, got):
            for key in ["tag", "theta", "d_ms", "rtt", "asymmetry", "x", "saturated", "generation",
                        "station_generation", "calibrated"]:
                if w[key] != g[key]:
                    bench.fail(f"port {port} tag {w['tag']}: {key} {g[key]} expected {w[key]}")
            latency = g["cycle"] - w["decided"]
            if latency >= RESULT_LIMIT:
                bench.fail(f"port {port} tag {w['tag']}: result {latency} cycles after its decision")
    bench.pending.clear()
    bench.results.clear()


def check_samples(bench):
    got = list(bench.sample_results)
    if len(got) != len(bench.samples_taken):
        bench.fail(f"{len(got)} sample results for {len(bench.samples_taken)} samples taken")
    for (port, job, taken), result in zip(bench.samples_taken, got):
        value, out = sample(*job)
        if result["port"] != port:
            bench.fail(f"sample result for port {result['port']}, expected {port}")
        if result["out_of_range"] != int(out):
            bench.fail(f"sample {job}: range flag {result['out_of_range']} expected {int(out)}")
        if not out and result["value"] != value:
            bench.fail(f"sample {job}: value {result['value']} expected {value}")
        if result["cycle"] - taken != SAMPLE_LATENCY:
            bench.fail(f"sample taken in cycle {taken - 1} returned in {result['cycle']}")
    bench.samples_taken.clear()
    bench.sample_results.clear()


def finish(bench):
    assert not bench.errors, "; ".join(bench.errors[:6])


async def new_bench(dut):
    bench = await start(dut)
    bench.samples_taken = []
    bench.decided_before = []
    bench.saturated_seen = 0
    return bench


@cocotb.test()
async def random_exchanges(dut):
    """Random exchanges on random ports against the exact arithmetic."""
    rng = random.Random(11)
    bench = await new_bench(dut)
    for _ in range(600):
        for p in range(bench.ports):
            if rng.random() < 0.2 and may_decide(bench, p):
                decide(bench, p, rng)
        await step(bench)
    await step(bench, 60)
    check_exchanges(bench)
    finish(bench)


@cocotb.test()
async def saturation_and_rounding(dut):
    """Seconds across the limit, RTT at 2^47, D_MAX, PROD halves and A at its limit."""
    rng = random.Random(12)
    bench = await new_bench(dut)
    for _ in range(400):
        p = rng.randrange(bench.ports)
        while not may_decide(bench, p):
            await step(bench)
        decide(bench, p, rng, job=edge_job(rng), ratio=edge_ratio(rng), a0=edge_a0(rng))
        await step(bench, rng.choice([1, 4, 5]))
    # PROD exactly at a half fine unit, both signs
    for rtt in [1, -1, 3, -3, 1 << 20, -(1 << 20), (1 << 47) - 1, -((1 << 47) - 1)]:
        t1 = random_time(rng)
        for ratio in [1 << 19, -(1 << 19), 3 << 18, -(3 << 18), -(1 << 31), (1 << 31) - 1]:
            p = rng.randrange(bench.ports)
            while not may_decide(bench, p):
                await step(bench)
            decide(bench, p, rng, job=(t1, shifted(t1, rtt), t1, t1), ratio=ratio, a0=0)
            await step(bench, 5)
    # theta and d_ms halves of odd sums, both signs
    for diff in [1, -1, 3, -3]:
        t1 = random_time(rng)
        p = rng.randrange(bench.ports)
        while not may_decide(bench, p):
            await step(bench)
        decide(bench, p, rng, job=(t1, shifted(t1, diff), t1, t1), ratio=0, a0=rng.choice([0, 1, -1, 2]))
        await step(bench, 5)
    await step(bench, 60)
    check_exchanges(bench)
    if bench.saturated_seen < 100:
        bench.fail(f"only {bench.saturated_seen} saturated results")
    finish(bench)


@cocotb.test()
async def every_port_at_once(dut):
    """Every port decides in one cycle, twice in a row, with samples waiting."""
    rng = random.Random(13)
    bench = await new_bench(dut)
    for round_index in range(20):
        for p in range(bench.ports):
            bench.sample_in[p] = (rng.randrange(-(1 << 40), 1 << 40), rng.randrange(-(1 << 40), 1 << 40),
                                  rng.randrange(-(1 << 40), 1 << 40), signed(rng.randrange(1 << 32), 32))
        for p in range(bench.ports):
            decide(bench, p, rng)
        decided = bench.cycle
        await step(bench)
        if round_index % 2:
            for p in range(bench.ports):
                decide(bench, p, rng)
            await step(bench)
        await step(bench, 12)
        for _, _, taken in bench.samples_taken:
            if decided < taken <= decided + bench.ports:
                bench.fail(f"sample taken in cycle {taken} ahead of waiting exchanges")
        await step(bench, 80 - 2 * FRAME_CYCLES // 3)
        await step(bench, FRAME_CYCLES)
        last = max(r["cycle"] for r in bench.results)
        first_decision = min(w["decided"] for w in bench.pending)
        if round_index % 2 == 0 and last - first_decision != PICK_TO_RESULT + bench.ports:
            bench.fail(f"last of {bench.ports} results {last - first_decision} cycles after the decision")
        check_exchanges(bench)
        check_samples(bench)
    finish(bench)


@cocotb.test()
async def samples_exact(dut):
    """Samples across the range limit of 2^47 and at the extremes of every operand."""
    rng = random.Random(14)
    bench = await new_bench(dut)
    limit = 1 << 47
    cases = []
    for _ in range(200):
        x = rng.choice([rng.randrange(-(1 << 62), 1 << 62), rng.randrange(-limit, limit), D_MAX, -D_MAX])
        station = rng.choice([signed(rng.randrange(1 << 64), 64), rng.randrange(-(1 << 30), 1 << 30),
                              -(1 << 63), (1 << 63) - 1])
        ours = rng.choice([signed(rng.randrange(1 << 64), 64), rng.randrange(-(1 << 30), 1 << 30),
                           -(1 << 63), (1 << 63) - 1])
        bias = signed(rng.randrange(1 << 32), 32)
        cases.append((x, station, ours, bias))
    for value in [limit - 1, limit, -limit, -limit + 1, 0, 1, -1]:
        # station - ours - bias = 0, so the sample is X itself
        cases.append((value, 5, 7, -2))
        cases.append((value + 2, 1, 0, 0))
    for case in cases:
        p = rng.randrange(bench.ports)
        while bench.sample_in[p] is not None:
            await step(bench)
        bench.sample_in[p] = case
        await step(bench, rng.choice([1, 2]))
    await step(bench, 20)
    check_samples(bench)
    finish(bench)


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with jobs in flight, then exact results from a clean pipeline."""
    rng = random.Random(15)
    bench = await new_bench(dut)
    for _ in range(30):
        for p in range(bench.ports):
            if rng.random() < 0.5 and may_decide(bench, p):
                decide(bench, p, rng)
            if bench.sample_in[p] is None and rng.random() < 0.3:
                bench.sample_in[p] = (rng.randrange(1 << 40), 0, 0, 0)
        await step(bench)
    dut.rst.value = 1
    bench.exchange_in = [None] * bench.ports
    bench.sample_in = [None] * bench.ports
    await step(bench, 3)
    dut.rst.value = 0
    bench.pending.clear()
    bench.results.clear()
    bench.samples_taken.clear()
    bench.sample_results.clear()
    await step(bench, 40)
    if bench.results or bench.sample_results:
        bench.fail("a result left the engine after reset")
    bench.decided_before.clear()
    for _ in range(50):
        for p in range(bench.ports):
            if rng.random() < 0.3 and may_decide(bench, p):
                decide(bench, p, rng)
        await step(bench)
    await step(bench, 60)
    check_exchanges(bench)
    finish(bench)
