import heapq
import itertools
import math
import random

import cocotb
import numpy as np
from cocotb.triggers import Event, First, ReadOnly, Timer
from cocotb.utils import get_sim_time

from cycles import Cycles
from fiber_bench import FiberLink, RxDriver, TxSink, signed64
from station import FINE_PER_PS
from testbench import start_clock, start_watchdog
from timebase import P_PS, fine_to_tod, tod_of_cycle, tod_to_fine
from tod import P_U, U_PER_FINE, TimeOfDay
from twt import TwtModel, Now, sort_key

EPOCH_CYCLES = 256
BOUND_LAG = 24                  # skd_twt_tb parameters
DELIVERY_LAG = 8                # receive mark to its record, cycles
N_READ = 48                     # skd_twt_tb read sequencer
MASTER_LENGTH = 40
REPLY_LENGTH = 45
READING_LAG = 30                # tick to our reading, cycles
REGISTER_ACK = 4


def time_word(fine):
    return fine_to_tod(fine)


class UnitBench:
    """skd_twt_tb with the stations of every port. The test is the time of
    day's mark issuer, the timestamp path that delivers each station mark as
    a record, and the phase meter that gives our GNSS reading. Every input
    also goes to the reference model in cycle order."""

    def __init__(self, dut, stations, seed=1, watchdog=20_000_000, tx_ready=1.0,
                 our_stamp_noise_ps=0.0, our_gnss_noise_ps=0.0, rx_gap=0.0, fast=False):
        # With fast set, the testbench top takes every master frame whole and
        # plays each reply from a buffer, with ready always high and no gaps,
        # so that Python wakes once a frame and not once a byte.
        self.dut = dut
        self.rng = random.Random(seed)
        self.noise = np.random.default_rng(seed + 1000)
        self.n_fib = len(dut.mark_toggle)
        self.stations = stations
        self.cycles = Cycles(dut)
        self.tod = TimeOfDay()
        self.model = TwtModel(self.n_fib)
        self.model_cycle = -1           # last cycle the model has decided
        self.our_stamp_noise = our_stamp_noise_ps
        self.our_gnss_noise = our_gnss_noise_ps
        self.our_usable = True
        self._gnss_mode = 0
        self.toggles = {}               # pulse -> value of its toggle input
        self.mark_drive = (None, 0, 0)
        self.failures = []
        self.events = []
        self.order = itertools.count()
        self.kick = Event()
        self.record_cycles = set()
        self.marks = [[] for _ in range(self.n_fib)]        # (tag, cycle, M)
        self.frames_checked = 0
        start_clock(dut.clk)
        start_watchdog(dut.clk, watchdog)
        for name in ("rst",):
            getattr(dut, name).value = 1
        for name in ("mark_toggle", "mark_tag", "mark_generation", "mark_slewing", "mark_time",
                     "tod_generation", "tod_slewing", "s_fib_toggle", "s_fib_port", "s_fib_time",
                     "s_fib_generation", "s_reading_toggle", "s_reading_tag", "s_reading_value",
                     "s_reading_generation", "s_reading_usable", "gnss_mode", "s_reg_req",
                     "s_reg_write", "s_reg_addr", "s_reg_wdata", "tb_rx_toggle", "tb_rx_frame",
                     "tb_read_start", "tb_read_addr", "tb_read_count"):
            getattr(dut, name).value = 0
        self.fast = fast
        dut.tb_fast.value = int(fast)
        self.load_cycles = set()
        if fast:
            self.rx = self
        else:
            self.rx = RxDriver(dut, self.cycles, self.n_fib, rx_gap, random.Random(seed + 1),
                               on_byte=self._rx_byte)
        self.link = FiberLink(stations, self.rx, self.edge_ps, self.cycle_at, self._deliver_mark)
        self.tx = TxSink(dut, self.cycles, self.n_fib, self._tx_frame, tx_ready,
                         random.Random(seed + 2))
        self.register_lock = None

    @property
    def gnss_mode(self):
        return self._gnss_mode

    @gnss_mode.setter
    def gnss_mode(self, mode):
        self._gnss_mode = mode
        self.dut.gnss_mode.value = mode

    # TIME
    @staticmethod
    def edge_ps(cycle):
        return cycle * P_PS

    @staticmethod
    def cycle_at(time_ps):
        return max(0, math.ceil(time_ps / P_PS - 1e-9))

    def now(self, cycle):
        bound_fine = tod_of_cycle(cycle - BOUND_LAG) if cycle >= BOUND_LAG else 0
        return Now(cycle, time_word(tod_of_cycle(cycle)), 0, 0, 0, sort_key(time_word(bound_fine)),
                   self.gnss_mode)

    def tick_cycle(self, epoch):
        return epoch * EPOCH_CYCLES

    # MODEL IN CYCLE ORDER
    def catch_up(self, cycle):
        # The model decides in cycle order and is stepped through every cycle
        # from a waiting reply's checks on, because a reply is decided a set
        # number of cycles after the first bound that passes it.
        step = self.model_cycle + 1
        while step <= cycle:
            checked = [reply["checked"] for port in self.model.ports if port.enabled
                       for reply in port.replies]
            if not checked:
                break
            step = max(step, min(checked))
            if step > cycle:
                break
            self.model.decide(self.now(step))
            step += 1
        self.model_cycle = max(self.model_cycle, cycle)

    # EVENTS
    def at(self, cycle, action, late=False):
        # A late action runs after the others of its cycle.
        heapq.heappush(self.events, (cycle, int(late), next(self.order), action))
        self.kick.set()

    async def _run_events(self):
        while True:
            self.kick.clear()
            if not self.events:
                await self.kick.wait()
                continue
            cycle = self.events[0][0]
            delta = self.cycles.fall_time(cycle) - int(get_sim_time("ps"))
            if delta > 0:
                await First(Timer(delta, unit="ps"), self.kick.wait())
                if int(get_sim_time("ps")) != self.cycles.fall_time(cycle):
                    continue
            elif delta < 0:
                _, _, _, action = heapq.heappop(self.events)
                self.failures.append(f"event {action} at cycle {cycle} came late")
                continue
            while self.events and self.events[0][0] == cycle:
                _, _, _, action = heapq.heappop(self.events)
                action(cycle)

    # MARKS AND TICKS
    def schedule_epoch(self, epoch):
        tick = self.tick_cycle(epoch)
        self.at(tick - 1, lambda cycle: self._before_tick(epoch))
        # A mark in the cycle of the tick still sees the state before the
        # tick (the shadowed settings and the link), so the model takes the
        # tick last.
        self.at(tick, lambda cycle: self._tick(epoch), late=True)

    def _before_tick(self, epoch):
        enable = int(self.dut.link_enable.value)
        phases = int(self.dut.link_phase.value)
        model_enable = self.model.link_enable()
        model_phase = self.model.link_phase()
        tick = self.tick_cycle(epoch)
        for port in range(self.n_fib):
            phase = (phases >> (30 * port)) & ((1 << 30) - 1)
            if bool((enable >> port) & 1) != model_enable[port]:
                self.failures.append(f"port {port}: link_enable {(enable >> port) & 1} before "
                                     f"tick {epoch}, model {model_enable[port]}")
            if not (enable >> port) & 1:
                continue
            target = tod_of_cycle(tick) + phase * 65536
            cycle, code = self.tod.pulse(target, tick)
            realized = (self.tod.t_u(cycle) + code * (P_U >> 8)) // U_PER_FINE
            self.at(cycle, lambda c, p=port, e=epoch, k=code, m=realized: self._mark(p, e, k, m))

    def _tick(self, epoch):
        self.catch_up(self.cycles.now())
        self.model.tick()
        grid_ps = self.edge_ps(self.tick_cycle(epoch))
        for station in self.stations:
            station.gnss_pulse(epoch & 0xFFFF, grid_ps)
        self.at(self.tick_cycle(epoch) + READING_LAG, lambda cycle: self._reading(epoch))

    def _mark(self, port, epoch, code, realized):
        cycle = self.cycles.now()
        dut = self.dut
        self.catch_up(cycle)
        tag = epoch & 0xFFFF
        word = time_word(realized)
        self.model.mark(self.now(cycle), port, tag, 0, 0, word)
        self.marks[port].append((tag, cycle, realized))

        # Marks of several ports can share a cycle.
        at, tags, times = self.mark_drive
        if at != cycle:
            tags = times = 0
        tags |= tag << (16 * port)
        times |= word << (94 * port)
        self.mark_drive = (cycle, tags, times)
        dut.mark_tag.value = tags
        dut.mark_time.value = times
        self._pulse("mark", 1 << port)
        leave_ps = self.edge_ps(cycle) + code * P_PS / 256
        self.link.mark_left(port, cycle, code, leave_ps)

    def _pulse(self, name, bits=1):
        # Flips the toggle of a pulse, which is then high for this cycle.
        value = self.toggles.get(name, 0) ^ bits
        self.toggles[name] = value
        getattr(self.dut, f"{name}_toggle").value = value

    # RECEIVE MARKS
    def _deliver_mark(self, port, true_ps, exchange):
        noise = self.our_stamp_noise * self.noise.standard_normal() if self.our_stamp_noise else 0.0
        fine = int(math.floor((true_ps + noise) * FINE_PER_PS))
        cycle = self.cycle_at(true_ps) + DELIVERY_LAG
        while cycle in self.record_cycles:
            cycle += 1
        self.record_cycles.add(cycle)
        self.at(cycle, lambda c, p=port, f=fine: self._record(p, f))

    def _record(self, port, fine):
        cycle = self.cycles.now()
        self.record_cycles.discard(cycle)
        self.catch_up(cycle)
        word = time_word(fine)
        self.model.receive_mark(port, word, 0)
        dut = self.dut
        dut.s_fib_port.value = port
        dut.s_fib_time.value = word
        self._pulse("s_fib")

    # OUR READING
    def _reading(self, epoch):
        cycle = self.cycles.now()
        self.catch_up(cycle)
        noise = self.our_gnss_noise * self.noise.standard_normal() if self.our_gnss_noise else 0.0
        value = int(math.floor(noise * FINE_PER_PS))
        tag = epoch & 0xFFFF
        self.model.reading(tag, value, 0, int(self.our_usable))
        dut = self.dut
        dut.s_reading_tag.value = tag
        dut.s_reading_value.value = value & ((1 << 64) - 1)
        dut.s_reading_usable.value = int(self.our_usable)
        self._pulse("s_reading")

    # BYTE STREAMS
    def _rx_byte(self, port, cycle, data, first, last, error):
        self.catch_up(cycle)
        self.model.rx_byte(self.now(cycle), port, data, first, last, error)

    def _tx_frame(self, port, frame, cycle):
        self.catch_up(cycle)
        expected = self.model.frame_sent(port) if self.model.ports[port].frames else None
        if expected != frame:
            self.failures.append(f"port {port}: master frame {frame.hex()} at cycle {cycle}, "
                                 f"model {expected.hex() if expected else None}")
        self.frames_checked += 1
        self.link.master_frame(port, frame, cycle)

    # FAST BYTE PATHS
    def schedule(self, port, cycle, frame, errors=(), complete=True):
        # A reply from the buffer: loaded in the cycle before its first byte.
        if len(frame) != REPLY_LENGTH or errors or not complete:
            self.failures.append(f"port {port}: a faulty reply needs the byte drivers")
            return
        load = cycle - 1
        while load in self.load_cycles:
            load += 1
        self.load_cycles.add(load)
        self.at(load, lambda c, p=port, f=bytes(frame): self._load(p, f))

    def _load(self, port, frame):
        cycle = self.cycles.now()
        self.load_cycles.discard(cycle)
        self.catch_up(cycle)
        now = self.now(cycle + 1)
        for index, byte in enumerate(frame):
            self.model.rx_byte(now, port, byte, index == 0, index == REPLY_LENGTH - 1, 0)
        self.dut.tb_rx_frame.value = int.from_bytes(frame, "little")
        self._pulse("tb_rx", 1 << port)

    async def _take_frames(self):
        dut = self.dut
        previous = 0
        width = 8 * MASTER_LENGTH
        while True:
            await dut.tb_tx_done.value_change
            done = int(dut.tb_tx_done.value)
            frames = int(dut.tb_tx_frame.value)
            lengths = int(dut.tb_tx_length.value)
            cycle = self.cycles.now() - 1
            for port in range(self.n_fib):
                if not ((done ^ previous) >> port) & 1:
                    continue
                length = (lengths >> (6 * port)) & 0x3F
                word = (frames >> (width * port)) & ((1 << width) - 1)
                frame = word.to_bytes(MASTER_LENGTH, "little")[:length]
                if length != MASTER_LENGTH:
                    # The capture keeps the last 40 bytes only.
                    frame = bytes(length)
                self._tx_frame(port, frame, cycle)
            previous = done

    async def read_many(self, addresses):
        """Reads through the testbench's sequencer, one request at a time.
        Returns (data, error) per address."""
        dut = self.dut
        results = []
        for first in range(0, len(addresses), N_READ):
            chunk = addresses[first:first + N_READ]
            await self.cycles.next_fall()
            self.catch_up(self.cycles.now())
            word = 0
            for index, address in enumerate(chunk):
                word |= address << (10 * index)
            dut.tb_read_addr.value = word
            dut.tb_read_count.value = len(chunk)
            dut.tb_read_start.value = 1
            await self.cycles.next_fall()
            dut.tb_read_start.value = 0
            await dut.tb_read_done.value_change
            data = int(dut.tb_read_data.value)
            errors = int(dut.tb_read_err.value)
            for index in range(len(chunk)):
                results.append(((data >> (32 * index)) & 0xFFFFFFFF, (errors >> index) & 1))
        return results

    # HOST REGISTERS
    async def register(self, address, data=None):
        dut = self.dut
        await self.cycles.next_fall()
        cycle = self.cycles.now()
        self.catch_up(cycle)
        write = data is not None
        if write:
            expected = (0, self.model.host_write(address, data))
        else:
            expected = self.model.host_read(address)
        dut.s_reg_req.value = 1
        dut.s_reg_write.value = int(write)
        dut.s_reg_addr.value = address
        dut.s_reg_wdata.value = data or 0
        await self.cycles.next_fall()
        dut.s_reg_req.value = 0
        for _ in range(REGISTER_ACK + 1):
            await ReadOnly()
            if int(dut.s_reg_ack.value):
                got = (int(dut.s_reg_rdata.value), int(dut.s_reg_err.value))
                if write:
                    got = (0, got[1])
                await self.cycles.next_fall()
                return got, expected
            await self.cycles.next_fall()
        raise AssertionError(f"no acknowledge for register {address:#05x} within "
                             f"{REGISTER_ACK} cycles")

    async def write(self, address, data, check=True):
        got, expected = await self.register(address, data)
        if check and got != expected:
            self.failures.append(f"write {address:#05x}: err {got[1]}, model {expected[1]}")

    async def read(self, address, check=True):
        got, expected = await self.register(address)
        if check and got != expected:
            self.failures.append(f"read {address:#05x}: {got}, model {expected}")
        return got[0]

    async def read64(self, address, check=True):
        low = await self.read(address, check)
        high = await self.read(address + 4, check)
        return signed64(high << 32 | low)

    # RUN
    async def start(self):
        await self.cycles.reset()
        self.model.reset()
        if self.fast:
            cocotb.start_soon(self._take_frames())
        else:
            self.rx.start()
            self.tx.start()
        cocotb.start_soon(self._run_events())

    async def run_epochs(self, first, count, each=None, each_at=EPOCH_CYCLES - 80):
        """Schedules ticks first to first + count - 1 and waits for them. each
        is awaited once in every epoch, each_at cycles after its tick, or
        when the one before it has finished."""
        for epoch in range(first, first + count):
            self.schedule_epoch(epoch)
        for epoch in range(first, first + count):
            await self.cycles.fall(max(self.cycles.now() + 1, self.tick_cycle(epoch) + each_at))
            if each is not None:
                await each(epoch)
        await self.cycles.fall(max(self.cycles.now() + 1, self.tick_cycle(first + count) - 2))
