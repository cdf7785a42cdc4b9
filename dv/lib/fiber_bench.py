import collections
import math
import random

import cocotb
from cocotb.triggers import Event, First, ReadOnly, Timer
from cocotb.utils import get_sim_time

from board import delay_line_time
from station import parse_master
from timebase import P_PS
from top_bench import TopBench

# FIBER WINDOW
FIB = 0x2C00
PORT_STRIDE = 0x100
CONTROL = 0x000
STATUS = 0x004
IRQ_STATUS = 0x008
IRQ_ENABLE = 0x00C
PHASE = 0x010
TX_DELAY = 0x014
RATIO = 0x018
GNSS_BIAS = 0x01C
A0_LO = 0x020
A0_HI = 0x024
WIN_BEFORE = 0x028
WIN_AFTER = 0x02C
RTT_GATE = 0x030
CAL_GATE = 0x034
LINK_TIMEOUT = 0x038
RESULT_TAG = 0x040
RESULT_WORDS = {"theta": 0x044, "d_ms": 0x04C, "rtt": 0x054, "a": 0x05C}
COUNTERS = collections.OrderedDict([
    ("tx_frames", 0x080), ("tx_skip", 0x084), ("rx_frames", 0x088), ("rx_crc", 0x08C),
    ("rx_length", 0x090), ("rx_type", 0x094), ("rx_phy", 0x098), ("rx_restart", 0x09C),
    ("queue_full", 0x0A0), ("stale", 0x0A4), ("duplicate", 0x0A8), ("no_mark", 0x0AC),
    ("multi_mark", 0x0B0), ("mark_unpaired", 0x0B4), ("stepped", 0x0B8), ("outlier", 0x0BC),
    ("accepted", 0x0C0), ("samples", 0x0C4), ("cal_reject", 0x0C8),
])
CONTROL_ENABLE = 1 << 0
CONTROL_CAL = 1 << 1
STATUS_LINK_UP = 1 << 0
STATUS_CALIBRATED = 1 << 1
STATUS_SUM_PHASE = 1 << 2
IRQ_LINK_UP = 1 << 0
IRQ_LINK_DOWN = 1 << 1
IRQ_CAL_DONE = 1 << 2
IRQ_CAL_RESTART = 1 << 3
FLAG_VALID = 1 << 0
FLAG_SAT = 1 << 1
FLAG_CAL = 1 << 2
CSR_IRQ_FIBER = 1 << 16


def signed64(value):
    value &= (1 << 64) - 1
    return value - (1 << 64) if value >> 63 else value


class FiberRegisters:
    """Fiber window of one port through any 32-bit register access pair:
    `read(offset)` and `write(offset, data)` on window offsets."""

    def __init__(self, read, write, port):
        self._read = read
        self._write = write
        self.base = PORT_STRIDE * port

    async def read(self, offset):
        return await self._read(self.base + offset)

    async def write(self, offset, data):
        await self._write(self.base + offset, data & 0xFFFFFFFF)

    async def write_signed64(self, low_offset, value):
        value &= (1 << 64) - 1
        await self.write(low_offset, value & 0xFFFFFFFF)
        await self.write(low_offset + 4, value >> 32)

    async def set_a0(self, value):
        await self.write_signed64(A0_LO, value)

    async def result(self):
        # RESULT_TAG first, so that the other words come from its copy.
        word = await self.read(RESULT_TAG)
        result = {"tag": word & 0xFFFF, "flags": (word >> 16) & 0x7}
        for name, offset in RESULT_WORDS.items():
            low = await self.read(offset)
            high = await self.read(offset + 4)
            result[name] = signed64((high << 32) | low)
        return result

    async def counters(self, names=None):
        values = {}
        for name in names or COUNTERS:
            values[name] = await self.read(COUNTERS[name])
        return values

    async def setup(self, tx_delay=0, ratio=0, a0=0, gnss_bias=0, phase=0, win_before=None,
                    win_after=None, rtt_gate=None, cal_gate=None, link_timeout=None,
                    control=CONTROL_ENABLE):
        await self.write(PHASE, phase)
        await self.write(TX_DELAY, tx_delay)
        await self.write(RATIO, ratio)
        await self.write(GNSS_BIAS, gnss_bias)
        await self.set_a0(a0)
        for offset, value in ((WIN_BEFORE, win_before), (WIN_AFTER, win_after),
                              (RTT_GATE, rtt_gate), (CAL_GATE, cal_gate),
                              (LINK_TIMEOUT, link_timeout)):
            if value is not None:
                await self.write(offset, value)
        await self.write(CONTROL, control)


# BYTE STREAMS
class TxSink:
    """Takes the master frames from m_fib_tx_* with random back-pressure.
    `ready` is the probability of ready per port and cycle. on_frame gets the
    port, the bytes and the cycle of the last transfer."""

    def __init__(self, dut, cycles, n_fib, on_frame, ready=1.0, rng=None, prefix="m_fib_tx"):
        self.dut = dut
        self.cycles = cycles
        self.n_fib = n_fib
        self.on_frame = on_frame
        self.ready = ready
        self.rng = rng or random.Random(3)
        self.valid = getattr(dut, f"{prefix}_valid")
        self.ready_port = getattr(dut, f"{prefix}_ready")
        self.data = getattr(dut, f"{prefix}_data")
        self.last = getattr(dut, f"{prefix}_last")
        self.partial = [bytearray() for _ in range(n_fib)]
        self.held = [None] * n_fib
        self.frames = [[] for _ in range(n_fib)]
        self.errors = []
        self.running = False
        self.ready_port.value = 0

    def start(self):
        self.running = True
        cocotb.start_soon(self._run())
        return self

    def stop(self):
        self.running = False

    def clear(self):
        # After a reset: frames in flight are gone.
        self.partial = [bytearray() for _ in range(self.n_fib)]
        self.held = [None] * self.n_fib

    def _probability(self, port):
        return self.ready[port] if isinstance(self.ready, (list, tuple)) else self.ready

    async def _run(self):
        dut = self.dut
        while self.running:
            if not int(self.valid.value) and not any(self.partial):
                # Ready is drawn anew in every cycle in which a byte waits.
                await self.valid.value_change
                continue
            cycle = await self.cycles.next_fall()
            if not self.running:
                return
            ready = 0
            for port in range(self.n_fib):
                ready |= int(self.rng.random() < self._probability(port)) << port
            self.ready_port.value = ready
            await ReadOnly()
            valid = int(self.valid.value)
            data = int(self.data.value)
            last = int(self.last.value)
            for port in range(self.n_fib):
                if not (valid >> port) & 1:
                    if self.held[port] is not None:
                        self.errors.append(f"port {port}: valid dropped without a transfer "
                                           f"at cycle {cycle}")
                    self.held[port] = None
                    continue
                byte = (data >> (8 * port)) & 0xFF
                end = (last >> port) & 1
                if self.held[port] is not None and self.held[port] != (byte, end):
                    self.errors.append(f"port {port}: byte changed while waiting at cycle {cycle}")
                if not (ready >> port) & 1:
                    self.held[port] = (byte, end)
                    continue
                self.held[port] = None
                self.partial[port].append(byte)
                if end:
                    frame = bytes(self.partial[port])
                    self.partial[port] = bytearray()
                    self.frames[port].append((cycle, frame))
                    self.on_frame(port, frame, cycle)


class RxDriver:
    """Drives the receive byte streams of every port from a schedule of
    frames. A frame starts in its cycle or after the frame before it, and
    `gap` is the probability of an idle cycle between two of its bytes."""

    def __init__(self, dut, cycles, n_fib, gap=0.0, rng=None, prefix="s_fib_rx", on_byte=None):
        self.dut = dut
        self.on_byte = on_byte
        self.cycles = cycles
        self.n_fib = n_fib
        self.gap = gap
        self.rng = rng or random.Random(4)
        self.ports = {name: getattr(dut, f"{prefix}_{name}")
                      for name in ("valid", "data", "first", "last", "error")}
        self.queues = [collections.deque() for _ in range(n_fib)]
        self.current = [None] * n_fib
        self.sent = [[] for _ in range(n_fib)]      # (first cycle, frame)
        self.kick = Event()
        self.running = False
        self.idle()

    def idle(self):
        for signal in self.ports.values():
            signal.value = 0

    def start(self):
        self.running = True
        cocotb.start_soon(self._run())
        return self

    def stop(self):
        self.running = False
        self.kick.set()

    def clear(self):
        self.queues = [collections.deque() for _ in range(self.n_fib)]
        self.current = [None] * self.n_fib
        self.idle()

    def schedule(self, port, cycle, frame, errors=(), complete=True):
        # Frames leave in the order of their cycles, as they reach the port.
        queue = self.queues[port]
        index = len(queue)
        while index and queue[index - 1][0] > cycle:
            index -= 1
        queue.insert(index, (cycle, bytes(frame), set(errors), complete))
        self.kick.set()

    def _next_cycle(self, now):
        if any(self.current):
            return now
        starts = [queue[0][0] for queue in self.queues if queue]
        return max(now, min(starts)) if starts else None

    async def _run(self):
        while self.running:
            now = self.cycles.now() + 1
            target = self._next_cycle(now)
            self.kick.clear()
            if target is None:
                await self.kick.wait()
                continue
            delta = self.cycles.fall_time(target) - int(get_sim_time("ps"))
            if delta > 0:
                await First(Timer(delta, unit="ps"), self.kick.wait())
            if not self.running:
                return
            if int(get_sim_time("ps")) != self.cycles.fall_time(target):
                continue
            self._drive(target)

    def _drive(self, cycle):
        valid = data = first = last = error = 0
        for port in range(self.n_fib):
            if self.current[port] is None and self.queues[port] and self.queues[port][0][0] <= cycle:
                start, frame, errors, complete = self.queues[port].popleft()
                self.current[port] = [frame, 0, errors, complete]
                self.sent[port].append((cycle, frame))
            if self.current[port] is None:
                continue
            frame, index, errors, complete = self.current[port]
            if index and self.gap and self.rng.random() < self.gap:
                continue
            valid |= 1 << port
            data |= frame[index] << (8 * port)
            first |= int(index == 0) << port
            error |= int(index in errors) << port
            end = index == len(frame) - 1
            if end:
                last |= int(complete) << port
                self.current[port] = None
            else:
                self.current[port][1] = index + 1
            if self.on_byte is not None:
                self.on_byte(port, cycle, frame[index], index == 0, end and complete,
                             index in errors)
        self.ports["valid"].value = valid
        self.ports["data"].value = data
        self.ports["first"].value = first
        self.ports["last"].value = last
        self.ports["error"].value = error


# LINK
class FiberLink:
    """The fibres and stations of every port. The bench tells it when our
    link mark left the board and hands it every master frame; it passes the
    mark and the frames to the station and gives the station's mark back
    through `deliver_mark(port, true_ps)` and its reply frames to the receive
    driver. `edge_ps(cycle)` is the true time of e_cycle and
    `cycle_at(true_ps)` the first cycle whose edge is at or after a time."""

    def __init__(self, stations, rx, edge_ps, cycle_at, deliver_mark, tx_path_ps=None):
        # deliver_mark(port, true_ps, exchange)
        self.stations = stations
        self.rx = rx
        self.edge_ps = edge_ps
        self.cycle_at = cycle_at
        self.deliver_mark = deliver_mark
        self.tx_path = tx_path_ps or [0.0] * len(stations)
        self.marks = [[] for _ in stations]             # (cycle, code, leave ps)
        self.masters = [[] for _ in stations]           # (cycle, fields or None, last mark)
        self.exchanges = [[] for _ in stations]
        self.enabled = True

    def mark_left(self, port, cycle, code, leave_ps):
        self.marks[port].append((cycle, code, leave_ps))
        if not self.enabled:
            return
        station = self.stations[port]
        at_fiber = leave_ps + self.tx_path[port]
        station.receive_mark(at_fiber + station.fiber.forward_ps(at_fiber))

    def master_frame(self, port, frame, last_cycle):
        mark = self.marks[port][-1] if self.marks[port] else None
        self.masters[port].append((last_cycle, parse_master(frame), mark))
        if not self.enabled:
            return
        station = self.stations[port]
        at_fiber = self.edge_ps(last_cycle + 1) + self.tx_path[port]
        exchange = station.receive_master(frame, at_fiber + station.fiber.forward_ps(at_fiber))
        if exchange is None:
            return
        self.exchanges[port].append(exchange)
        if not exchange.lose_mark:
            self.deliver_mark(port, exchange.mark_back_ps, exchange)
        for first_ps, data, errors, complete in exchange.frames:
            self.rx.schedule(port, self.cycle_at(first_ps), data, errors, complete)


# TOP LEVEL
class FiberTopBench(TopBench):
    """The top-level bench with the fiber window of each port."""

    def fiber_channel(self, port):
        return self.n_in + 2 + port

    def port_registers(self, port):
        return FiberRegisters(lambda offset: self.read(FIB + offset),
                              lambda offset, data: self.write(FIB + offset, data), port)


class LinkMarkMonitor:
    """Leaving time of every link mark, from its cycle and fine-delay code,
    like a pulse output."""

    def __init__(self, dut, cycles, clock, n_fib, on_mark):
        self.dut = dut
        self.cycles = cycles
        self.clock = clock
        self.n_fib = n_fib
        self.on_mark = on_mark
        self.errors = []
        self.running = False

    def start(self):
        self.running = True
        cocotb.start_soon(self._run())
        return self

    def stop(self):
        self.running = False

    async def _run(self):
        dut = self.dut
        previous = 0
        while self.running:
            await dut.fib_mark_pulse.value_change
            cycle = self.cycles.now()
            value = int(dut.fib_mark_pulse.value)
            codes = int(dut.fib_mark_fine.value)
            for port in range(self.n_fib):
                if (value >> port) & 1:
                    if (previous >> port) & 1:
                        self.errors.append(f"link mark {port} high for two cycles at {cycle}")
                        continue
                    code = (codes >> (8 * port)) & 0xFF
                    self.on_mark(port, cycle, code, delay_line_time(self.clock, cycle, code))
            previous = value


class FiberBoard:
    """Stations on every fiber port of the top: the link marks go out
    through each port's transmit path and fibre, and the station's mark comes
    back into the port's front end and interpolator through `driver`, the
    bench's TdcDriver. The byte streams run with back-pressure on transmit
    and optional gaps on receive."""

    def __init__(self, bench, clock, driver, stations, tx_path_ps=None, rx_path_ps=None,
                 tx_ready=1.0, rx_gap=0.0):
        self.bench = bench
        self.clock = clock
        self.driver = driver
        self.stations = stations
        n_fib = bench.n_fib
        self.rx_path = rx_path_ps or [0.0] * n_fib
        self.rx = RxDriver(bench.dut, bench.cycles, n_fib, rx_gap, random.Random(bench.rng.random()))
        self.link = FiberLink(stations, self.rx, clock.edge_time, clock.first_edge_at_or_after,
                              self._deliver, tx_path_ps)
        self.tx = TxSink(bench.dut, bench.cycles, n_fib, self.link.master_frame, tx_ready,
                         random.Random(bench.rng.random()))
        self.marks = LinkMarkMonitor(bench.dut, bench.cycles, clock, n_fib, self.link.mark_left)
        self.returns = [[] for _ in range(n_fib)]

    def _deliver(self, port, true_ps, exchange):
        strobe = self.driver.pin_event(self.bench.fiber_channel(port), true_ps + self.rx_path[port],
                                       "fiber", exchange.tag)
        self.returns[port].append((exchange, strobe))

    def start(self):
        self.tx.start()
        self.rx.start()
        self.marks.start()
        return self

    def stop(self):
        self.tx.stop()
        self.rx.stop()
        self.marks.stop()

    def tx_delay_fine(self, port):
        return int(round(self.link.tx_path[port] * 65.536))

    @property
    def errors(self):
        return self.tx.errors + self.marks.errors


def grid_epochs(first_ps, last_ps, interval_ps):
    # Grid times of true time between two times, with their epoch numbers.
    first = math.ceil(first_ps / interval_ps)
    last = math.floor(last_ps / interval_ps)
    return [(index, index * interval_ps) for index in range(first, last + 1)]


def cycle_of_ps(time_ps):
    # Ideal clock: e_n at n P.
    return max(0, math.ceil(time_ps / P_PS - 1e-9))
