import numpy as np

from fiber_bench import FLAG_VALID, FiberBoard, FiberTopBench
from station import FINE_PER_PS, Fiber, Station, StationClock
from stamp_bench import StampBench
from timebase import fine_to_tod
from tod import FINE_PER_S, P_U, U_PER_FINE
from top_bench import TOD
from twt import exchange as model_exchange

LENGTH_M = 4000.0
ALPHA = 3.4e-4
PHASE_NS = 1000                      # link mark phase of port 0, ns after the grid time
PHASE_STEP_NS = 250                  # between ports
TX_PATH_PS = 1500.0
FE_LATENCY_PS = 4000.0               # front end of each fiber channel
MODEL_TOLERANCE = 1                  # fine units


class FiberRun:
    """The whole block with a station on every fiber port: the board of the
    top-level benches (ideal oscillator A, B, interpolators, front ends and
    the record model) and the stations behind 4 km fibres. Every exchange is
    computed by the reference model from the realized mark, the station's
    stamps and the record that the model gives the station's mark."""

    def __init__(self, dut, seed, watchdog, tx_ready=0.8, rx_gap=0.05, stamp_noise_ps=3.0,
                 spread=0.2, length_m=LENGTH_M, stream_ready=1.0, bench=None):
        # A run on an existing bench keeps its clock and watchdog.
        self.bench = bench = bench or FiberTopBench(dut, seed=seed, watchdog=watchdog)
        self.rng = np.random.default_rng(seed)
        n_fib = bench.n_fib
        self.fiber_channels = [bench.fiber_channel(port) for port in range(n_fib)]
        latencies = [0.0] * bench.n_ch
        for channel in self.fiber_channels:
            latencies[channel] = FE_LATENCY_PS
        enable = ((1 << bench.n_in) - 1) | 1 << bench.b_channel
        for channel in self.fiber_channels:
            enable |= 1 << channel
        self.stamp = StampBench(bench, seed=seed, latencies_ps=latencies, ready=stream_ready,
                                spread=spread, enable=enable)
        self.stamp.driver.n_ch = bench.n_ch
        self.stations = []
        for port in range(n_fib):
            fiber = Fiber(length_m * (1.0 + 0.01 * port), ALPHA,
                          asymmetry_ps=self.rng.uniform(-2000.0, 2000.0))
            clock = StationClock(offset_ps=self.rng.uniform(-1e6, 1e6),
                                 rate=self.rng.uniform(-1e-9, 1e-9))
            self.stations.append(Station(fiber, clock, seed=seed * 10 + port,
                                         stamp_noise_ps=stamp_noise_ps))
        self.tx_path = [TX_PATH_PS + 100.0 * port for port in range(n_fib)]
        self.board = FiberBoard(bench, self.stamp.clock, self.stamp.driver, self.stations,
                                tx_path_ps=self.tx_path, tx_ready=tx_ready, rx_gap=rx_gap)
        self.registers = [bench.port_registers(port) for port in range(n_fib)]
        self.settings = [dict(ratio=0, a0=0) for _ in range(n_fib)]
        self.seen = [dict() for _ in range(n_fib)]   # RTL results by tag
        self.failures = []
        self.epoch = 0
        self.grids = {}                              # tag -> (grid time, tick cycle)
        self.interval_us = 10
        self.interval_pending = None                 # (interval, ack cycle)
        self.interval_announced = None
        self.step_pending = None                     # (intervals, ack cycle)
        self.steps = []                              # (tick, amount in fine units)
        self.tick = 0
        self.grid = 0
        self.our_offset = lambda time_ps: 0.0

    # SET-UP
    def phase_ns(self, port):
        return PHASE_NS + PHASE_STEP_NS * port

    def tx_delay(self, port):
        return int(round(self.tx_path[port] * FINE_PER_PS))

    def true_a0(self, port, ratio=0.0):
        station = self.stations[port]
        return int(round((station.true_asymmetry_ps(0.0)
                          - ratio * station.true_round_trip_ps(0.0)) * FINE_PER_PS))

    async def start(self, a0=True, prepare=None):
        """Reset, latencies and channel enables, then `prepare` (a coroutine
        function), then every port set up and enabled."""
        await self.stamp.start()
        if prepare is not None:
            await prepare()
        for port in range(self.bench.n_fib):
            value = self.true_a0(port) if a0 else 0
            self.settings[port]["a0"] = value
            await self.registers[port].setup(tx_delay=self.tx_delay(port), a0=value,
                                             phase=self.phase_ns(port))
        self.board.start()

        # The grid time and tick of the epoch we are in.
        interval_fine = self.interval_us * 65_536_000
        now = self.bench.cycles.now()
        self.grid = self.stamp.tod.fine(now) // interval_fine * interval_fine
        self.tick = self.stamp.tod.tick_cycles([self.grid])[0] if self.grid else 0

    # EXPECTED VALUES
    def realized_mark(self, cycle, code):
        return (self.stamp.tod.t_u(cycle) + code * (P_U >> 8)) // U_PER_FINE

    def mark_target(self, grid_fine, port):
        return grid_fine + self.phase_ns(port) * 65536

    def expected(self, port):
        """Model results of every exchange whose mark came back through the
        board, by tag."""
        results = {}
        tables = self.stamp.model.tables
        latency = self.stamp.model.latencies
        channel = self.fiber_channels[port]
        masters = {fields["tag"]: (fields, mark) for _, fields, mark in self.board.link.masters[port]
                   if fields is not None}
        for exchange, strobe in self.board.returns[port]:
            if strobe.driven is None or exchange.tag not in masters:
                continue
            fields, mark = masters[exchange.tag]
            t4 = (self.stamp.tod.fine(strobe.coarse) - tables[channel][strobe.code]
                  - latency[channel])
            result = model_exchange(fine_to_tod(fields["t1"]), fine_to_tod(exchange.t2),
                                    fine_to_tod(exchange.t3), fine_to_tod(t4),
                                    self.settings[port]["ratio"], self.settings[port]["a0"])
            result["truth"] = exchange.true_theta_ps
            result["t4"] = t4
            results[exchange.tag] = result
        return results

    def check_marks(self, port, grids):
        """Each link mark at its grid time plus the phase, with t1 of its
        frame equal to the realized time plus TX_DELAY."""
        for cycle, fields, mark in self.board.link.masters[port]:
            if fields is None:
                self.failures.append(f"port {port}: master frame at cycle {cycle} unreadable")
                continue
            if mark is None:
                self.failures.append(f"port {port}: master frame {fields['tag']} without a mark")
                continue
            mark_cycle, code, _ = mark
            t1 = self.realized_mark(mark_cycle, code) + self.tx_delay(port)
            if fields["t1"] != t1:
                self.failures.append(f"port {port} tag {fields['tag']}: t1 {fields['t1']}, "
                                     f"model {t1}")
            if fields["tag"] not in grids:
                continue
            grid, tick = grids[fields["tag"]]
            placed = self.stamp.tod.pulse(self.mark_target(grid, port), tick)
            if placed != (mark_cycle, code):
                self.failures.append(f"port {port} tag {fields['tag']}: mark at cycle {mark_cycle} "
                                     f"code {code}, model {placed}")

    def check_frame_results(self, port, expected):
        # The last result carried by each master frame.
        for cycle, fields, _ in self.board.link.masters[port]:
            if fields is None or (fields["result_tag"] == 0 and fields["result_flags"] == 0):
                continue
            tag = fields["result_tag"]
            model = expected.get(tag)
            where = f"port {port} frame {fields['tag']} result {tag}"
            if model is None:
                self.failures.append(f"{where}: no such exchange in the model")
                continue
            self._compare(where, {"theta": fields["theta"], "d_ms": fields["delay"]}, model)

    def _compare(self, where, got, model):
        for name, value in got.items():
            if abs(value - model[name]) > MODEL_TOLERANCE:
                self.failures.append(f"{where}: {name} {value}, model {model[name]}")

    async def read_results(self, ports=None):
        ports = range(self.bench.n_fib) if ports is None else ports
        for port in ports:
            result = await self.registers[port].result()
            self.seen[port][result["tag"]] = result

    def check_register_results(self, port, expected):
        for tag, result in self.seen[port].items():
            if tag == 0 and result["flags"] == 0:
                continue
            model = expected.get(tag)
            where = f"port {port} register result {tag}"
            if model is None:
                self.failures.append(f"{where}: no such exchange in the model")
                continue
            self._compare(where, {name: result[name] for name in ("theta", "d_ms", "rtt", "a")},
                          model)
            if result["flags"] & 2 != 2 * int(model["sat"]):
                self.failures.append(f"{where}: flags {result['flags']}, model SAT {model['sat']}")

    def theta_errors_ps(self, port, expected):
        errors = []
        for tag, result in self.seen[port].items():
            if result["flags"] & FLAG_VALID and tag in expected:
                errors.append(result["theta"] / FINE_PER_PS - expected[tag]["truth"])
        return np.asarray(errors)

    async def counters(self, port):
        return await self.registers[port].counters()

    # HOST REQUESTS OF THE TIME OF DAY
    async def request_interval(self, interval_us):
        await self.bench.write(TOD + 0x030, interval_us)
        self.interval_pending = (interval_us, self.bench.cycles.now())

    async def request_step(self, intervals):
        # Whole intervals only, so that the grid moves with the time.
        bench = self.bench
        for offset, value in ((0x050, 0), (0x054, 0), (0x058, intervals), (0x05C, 0), (0x060, 0)):
            await bench.write(TOD + offset, value)
        await bench.write(TOD + 0x000, 2)
        self.step_pending = (intervals, bench.cycles.now())

    # EPOCHS
    def next_tick(self):
        """Cycle and grid time of the next tick under the time-of-day rules
        for a pending interval and a pending step."""
        tod = self.stamp.tod
        interval_fine = self.interval_us * 65_536_000
        grid = self.grid + interval_fine
        tick = tod.tick_cycles([grid], start=self.tick + 1)[0]
        changed = False
        if self.interval_announced is not None:
            self.interval_us = self.interval_announced
            self.interval_announced = None
            interval_fine = self.interval_us * 65_536_000
            changed = True
        pending = self.interval_pending
        if pending and pending[1] + 8 <= tick and (grid + interval_fine) % FINE_PER_S == 0:
            self.interval_announced = pending[0]
            self.interval_pending = None
        elif self.step_pending and self.step_pending[1] + 37 <= tick and not changed:
            intervals = self.step_pending[0]
            self.step_pending = None
            tod.step(tick, 0, intervals, 0)
            moved = intervals * interval_fine
            grid += moved
            self.steps.append((tick, moved))
            jump_ps = self.stamp.clock.edge_time(tick + 7) - 1.0
            offset_ps = sum(amount for _, amount in self.steps) / FINE_PER_PS
            previous = self.our_offset
            self.our_offset = (lambda time_ps, at=jump_ps, value=offset_ps, before=previous:
                               value if time_ps >= at else before(time_ps))
            for station in self.stations:
                station.our_offset = self.our_offset
        return tick, grid

    def epoch_number(self, grid):
        return grid // (self.interval_us * 65_536_000)

    async def run(self, epochs, read=True, until=2400):
        """Runs epochs up to cycle `until` after each tick, gives each station
        its GNSS pulse on the grid and reads every port's last result there."""
        for _ in range(epochs):
            self.tick, self.grid = self.next_tick()
            tag = self.epoch_number(self.grid) & 0xFFFF
            self.grids[tag] = (self.grid, self.tick)
            await self.bench.cycles.fall(max(self.bench.cycles.now() + 1, self.tick + 1))
            for station in self.stations:
                station.gnss_pulse(tag, (self.grid - sum(amount for _, amount in self.steps))
                                   / FINE_PER_PS)
            await self.bench.cycles.fall(max(self.bench.cycles.now() + 1, self.tick + until))
            if read:
                await self.read_results()

    def stop(self):
        self.board.stop()
        self.stamp.stop()
