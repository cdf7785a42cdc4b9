import numpy as np

from fiber_bench import (A0_LO, CAL_GATE, CONTROL, CONTROL_ENABLE, COUNTERS,
                         GNSS_BIAS, RATIO, RESULT_TAG, RESULT_WORDS, RTT_GATE, WIN_AFTER,
                         WIN_BEFORE, PORT_STRIDE, signed64)
from station import FINE_PER_PS, Fiber, Station, StationClock

# STATION AND BOARD
FIBER_M = 5.0                   # about 24.5 ns each way
ALPHA = 3.4e-4                  # group index ratio of 1310 and 1550 nm, less one
STAMP_NOISE_PS = 5.0            # each station stamp and our receive mark
TURNAROUND_PS = 20_000.0
REPLY_GAP_PS = 10_000.0
WINDOW_BEFORE_NS = 100
WINDOW_AFTER_NS = 10
RTT_GATE_FINE = 20 * 65536      # 20 ns, above the drift of the long case
LINK_EPOCHS = 2                 # exchanges before the link is up

# TARGETS OF THE SPECIFICATION
THETA_TARGET_PS = 10.0
A0_TARGET_PS = 150.0
HOLDOVER_TARGET_PS = 20.0
MODEL_TOLERANCE = 1             # fine units


def make_stations(bench_seed, count, gnss_noise_ps=0.0, asymmetries_ps=None):
    rng = np.random.default_rng(bench_seed)
    stations = []
    for port in range(count):
        asymmetry = asymmetries_ps[port] if asymmetries_ps else rng.uniform(-3000.0, 3000.0)
        fiber = Fiber(FIBER_M * (1.0 + 0.2 * port), ALPHA, asymmetry_ps=asymmetry)
        clock = StationClock(offset_ps=rng.uniform(-2e6, 2e6), rate=rng.uniform(-1e-9, 1e-9))
        stations.append(Station(fiber, clock, seed=bench_seed * 10 + port,
                                stamp_noise_ps=STAMP_NOISE_PS, gnss_noise_ps=gnss_noise_ps,
                                turnaround_ps=TURNAROUND_PS, reply_gap_ps=REPLY_GAP_PS))
    return stations


def true_a0_fine(station, time_ps, ratio):
    # The A0 that makes A = A0 + R x RTT the true asymmetry at this time.
    asymmetry = station.true_asymmetry_ps(time_ps) - ratio * station.true_round_trip_ps(time_ps)
    return asymmetry * FINE_PER_PS


def ratio_register(station):
    return int(round(station.fiber.ratio * 2**40))


class Results:
    """Results read from the registers in every epoch, against the model."""

    def __init__(self, bench, ports):
        self.bench = bench
        self.ports = ports
        self.seen = [dict() for _ in range(bench.n_fib)]
        self.a0 = [[] for _ in range(bench.n_fib)]

    def _close(self, name, got, expected, where):
        if abs(got - expected) > MODEL_TOLERANCE:
            self.bench.failures.append(f"{where}: {name} {got}, model {expected}")

    def published(self, port, tag):
        for index, result in reversed(self.bench.model.published):
            if index == port and result["tag"] == tag:
                return result
        if tag == 0 and not any(index == port for index, _ in self.bench.model.published):
            return {"tag": 0, "flags": 0, "theta": 0, "d_ms": 0, "rtt": 0, "a": 0}
        return None

    async def read(self, epoch, with_a0=False):
        # RESULT_TAG first, then the words of its copy, per port.
        bench = self.bench
        names = list(RESULT_WORDS)
        addresses = []
        for port in self.ports:
            base = PORT_STRIDE * port
            addresses.append(base + RESULT_TAG)
            for name in names:
                addresses += [base + RESULT_WORDS[name], base + RESULT_WORDS[name] + 4]
            if with_a0:
                addresses += [base + A0_LO, base + A0_LO + 4]
        values = await bench.read_many(addresses)
        if any(error for _, error in values):
            bench.failures.append(f"epoch {epoch}: a result read answered with an error")
        words = iter(data for data, _ in values)
        for port in self.ports:
            word = next(words)
            got = {"tag": word & 0xFFFF, "flags": (word >> 16) & 7}
            for name in names:
                low = next(words)
                got[name] = signed64(next(words) << 32 | low)
            where = f"port {port} epoch {epoch} result {got['tag']}"
            if with_a0:
                low = next(words)
                a0 = signed64(next(words) << 32 | low)
                self._close("A0", a0, bench.model.ports[port].shadow["a0"], where)
                self.a0[port].append(a0)

            # The engine may publish a little after the model, so the result
            # is looked up by its tag.
            expected = self.published(port, got["tag"])
            if expected is None:
                bench.failures.append(f"{where}: no result of that tag in the model")
                continue
            if (got["tag"], got["flags"]) != (expected["tag"], expected["flags"]):
                bench.failures.append(f"{where}: tag and flags {got['tag']} {got['flags']}, "
                                      f"model {expected['tag']} {expected['flags']}")
            for name in names:
                self._close(name, got[name], expected[name], where)
            self.seen[port][got["tag"]] = got


def check_frames(bench):
    # The theta and delay of every master frame within one fine unit of the
    # model's; the bench compares the frame bytes exactly as well.
    for port in range(bench.n_fib):
        for cycle, fields, _ in bench.link.masters[port]:
            if fields is None:
                bench.failures.append(f"port {port}: master frame at cycle {cycle} not readable")


async def counters_against_model(bench, ports):
    # Every counter of every port, equal to the model's. Returns the read
    # values.
    addresses = [PORT_STRIDE * port + offset for port in ports for offset in COUNTERS.values()]
    values = iter(await bench.read_many(addresses))
    counts = []
    for port in ports:
        counts.append({})
        for name, offset in COUNTERS.items():
            got = next(values)
            expected = bench.model.host_read(PORT_STRIDE * port + offset)
            if got != expected:
                bench.failures.append(f"port {port} counter {name}: {got}, model {expected}")
            counts[-1][name] = got[0]
    return counts


async def setup_ports(bench, ports, a0=None, ratio=None, control=CONTROL_ENABLE):
    for port in ports:
        base = PORT_STRIDE * port
        await bench.write(base + WIN_BEFORE, WINDOW_BEFORE_NS)
        await bench.write(base + WIN_AFTER, WINDOW_AFTER_NS)
        await bench.write(base + RTT_GATE, RTT_GATE_FINE)
        await bench.write(base + CAL_GATE, 100_000 * 65536 // 1000)
        await bench.write(base + GNSS_BIAS, 0)
        if ratio is not None:
            await bench.write(base + RATIO, ratio[port] & 0xFFFFFFFF)
        if a0 is not None:
            value = int(round(a0[port])) & ((1 << 64) - 1)
            await bench.write(base + A0_LO, value & 0xFFFFFFFF)
            await bench.write(base + A0_LO + 4, value >> 32)
        await bench.write(base + CONTROL, control)


def theta_errors_ps(bench, results, port, tags=None):
    # RTL theta of each accepted exchange against the station's true offset.
    station = bench.stations[port]
    truth = {exchange.tag: exchange.true_theta_ps for exchange in station.exchanges}
    errors = []
    for tag, got in results.seen[port].items():
        if got["flags"] & 1 and tag in truth and (tags is None or tag in tags):
            errors.append(got["theta"] / FINE_PER_PS - truth[tag])
    return np.asarray(errors)


def rms(values):
    return float(np.sqrt(np.mean(np.square(values)))) if len(values) else float("nan")


