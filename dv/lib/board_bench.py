import bisect
import heapq
import itertools

import cocotb
from cocotb.triggers import Event, FallingEdge, First, RisingEdge, Timer
from cocotb.utils import get_sim_time

from board import dac_frame_code, delay_line_time
from timebase import CODES, P_PS


def bits_of(value, width):
    return [(value >> index) & 1 for index in range(width)]


class SignalHistory:
    """Value of an output vector in every cycle, from its changes."""

    def __init__(self, dut, name, cycles):
        self.signal = getattr(dut, name)
        self.cycles = cycles
        self.at = [0]
        self.values = [0]
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        self.running = False

    async def _run(self):
        self.running = True
        while True:
            await self.signal.value_change
            if not self.running:
                return
            cycle = self.cycles.now()
            value = int(self.signal.value)
            if self.at[-1] == cycle:
                self.values[-1] = value
            else:
                self.at.append(cycle)
                self.values.append(value)

    def value(self, cycle):
        return self.values[bisect.bisect_right(self.at, cycle) - 1]

    def bit(self, cycle, index):
        return (self.value(cycle) >> index) & 1

    def high_cycles(self, index):
        # Cycle spans in which a bit was high, as (first, last) pairs.
        spans = []
        start = None
        for at, value in zip(self.at, self.values):
            high = (value >> index) & 1
            if high and start is None:
                start = at
            elif not high and start is not None:
                spans.append((start, at - 1))
                start = None
        if start is not None:
            spans.append((start, None))
        return spans


class Strobe:
    __slots__ = ("channel", "coarse", "code", "kind", "pin_time", "pin_cycle", "tag",
                 "delay", "driven")

    def __init__(self, channel, coarse, code, kind, pin_time, pin_cycle, tag, delay):
        self.channel = channel
        self.coarse = coarse
        self.code = code
        self.kind = kind
        self.pin_time = pin_time
        self.pin_cycle = pin_cycle
        self.tag = tag
        self.delay = delay
        self.driven = None

    def __repr__(self):
        return f"Strobe({self.kind} ch={self.channel} C={self.coarse} code={self.code})"


class TdcDriver:
    """Board between the event sources and the block: front ends, the
    calibration select that routes B's edges into a front end, and the
    interpolators, which strobe tdc_valid and tdc_code three cycles after the
    sampling edge."""

    def __init__(self, dut, cycles, clock, interpolators, frontends, n_in,
                 oscillator_b=None, cal_select=None):
        self.dut = dut
        self.cycles = cycles
        self.clock = clock
        self.interpolators = interpolators
        self.frontends = frontends
        self.n_in = n_in
        self.n_ch = len(dut.tdc_valid)
        self.b_channel = n_in + 1
        self.oscillator_b = oscillator_b
        self.next_b_edge = 0
        self.cal_select = cal_select
        self.queue = []
        self.order = itertools.count()
        self.driven = []
        self.blocked = []
        self.merged = []
        self.late = []
        self.active = False
        self.wake = None
        self.kick = Event()
        self.task = None
        self.enabled = True
        self.running = True
        dut.tdc_valid.value = 0
        dut.tdc_code.value = 0

    def start(self):
        self.task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        # The task ends at its next wake-up. A cancel from outside does not
        # sit well with its combined trigger.
        self.running = False
        self.kick.set()
        self.dut.tdc_valid.value = 0
        self.dut.tdc_code.value = 0

    def pin_event(self, channel, time_ps, kind="live", tag=None):
        arrival = time_ps + self.frontends[channel].delay(time_ps)
        coarse = self.clock.first_edge_at_or_after(arrival)
        delay = self.clock.edge_time(coarse) - arrival
        code = self.interpolators[channel].code(min(max(delay, 0.0), P_PS * (1 - 1e-12)))
        pin_cycle = max(0, self.clock.first_edge_at_or_after(time_ps) - 1)
        strobe = Strobe(channel, coarse, code, kind, time_ps, pin_cycle, tag, delay)
        heapq.heappush(self.queue, (coarse, next(self.order), strobe))
        if self.wake is not None and coarse + 3 < self.wake:
            self.wake = coarse + 3
            self.kick.set()
        return strobe

    def _expand_b_edges(self, last_cycle):
        # B's edges whose pin cycle has passed: B's own channel always, and
        # every channel whose calibration select is high at the pin.
        if self.oscillator_b is None:
            return
        while True:
            time_ps = self.oscillator_b.edge_time(self.next_b_edge)
            pin_cycle = self.clock.first_edge_at_or_after(time_ps) - 1
            if pin_cycle > last_cycle:
                return
            self.pin_event(self.b_channel, time_ps, "bedge", self.next_b_edge)
            if self.cal_select is not None:
                select = self.cal_select.value(pin_cycle)
                for channel in range(self.n_ch):
                    if channel != self.b_channel and (select >> channel) & 1:
                        self.pin_event(channel, time_ps, "cal", self.next_b_edge)
            self.next_b_edge += 1

    def _next_b_cycle(self):
        if self.oscillator_b is None:
            return None
        time_ps = self.oscillator_b.edge_time(self.next_b_edge)
        return self.clock.first_edge_at_or_after(time_ps) + 2

    async def _run(self):
        dut = self.dut
        while True:
            candidates = [self.queue[0][0] + 3] if self.queue else []
            b_cycle = self._next_b_cycle()
            if b_cycle is not None:
                candidates.append(b_cycle)
            if self.active:
                candidates.append(self.cycles.now() + 1)
            now = self.cycles.now() + 1
            target = max(now, min(candidates)) if candidates else now + 1000
            self.wake = target
            delta = self.cycles.fall_time(target) - int(get_sim_time("ps"))
            self.kick.clear()
            await First(Timer(delta, unit="ps"), self.kick.wait())
            if not self.running:
                return
            if int(get_sim_time("ps")) != self.cycles.fall_time(target):
                continue
            cycle = target
            self._expand_b_edges(cycle - 3)
            valid = 0
            codes = 0
            while self.queue and self.queue[0][0] + 3 <= cycle:
                coarse, _, strobe = heapq.heappop(self.queue)
                if coarse + 3 < cycle:
                    self.late.append(strobe)
                    continue
                if (strobe.kind == "live" and self.cal_select is not None
                        and strobe.channel != self.b_channel
                        and self.cal_select.bit(strobe.pin_cycle, strobe.channel)):
                    self.blocked.append(strobe)
                    continue
                if not self.enabled:
                    continue
                bit = 1 << strobe.channel
                if valid & bit:
                    self.merged.append(strobe)
                    continue
                valid |= bit
                codes |= strobe.code << (8 * strobe.channel)
                strobe.driven = cycle
                self.driven.append(strobe)
            dut.tdc_valid.value = valid
            dut.tdc_code.value = codes
            self.active = valid != 0


class LoopbackPath:
    """Board path from the loopback output through a fixed delay into the
    selected front end."""

    def __init__(self, dut, cycles, clock, driver, path_ps):
        self.dut = dut
        self.cycles = cycles
        self.clock = clock
        self.driver = driver
        self.path = path_ps
        self.pulses = []
        self.errors = []
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())
        return self

    def on_pulse(self, strobe):
        pass

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.lbk_pulse)
            cycle = self.cycles.now()
            code = int(dut.lbk_fine.value)
            select = int(dut.lbk_sel.value)
            channels = [ch for ch in range(self.driver.n_ch) if (select >> ch) & 1]
            if len(channels) != 1:
                self.errors.append(f"lbk_sel {select:#x} not one-hot at cycle {cycle}")
                continue
            leave = delay_line_time(self.clock, cycle, code)
            strobe = self.driver.pin_event(channels[0], leave + self.path, "lbk", len(self.pulses))
            self.pulses.append((cycle, channels[0], code, strobe))
            self.on_pulse(strobe)
            await self.cycles.fall(cycle + 1)
            if int(dut.lbk_pulse.value):
                self.errors.append(f"lbk_pulse high for more than one cycle at {cycle}")


class PulseMonitor:
    """True leaving time of every pps_pulse output, from its cycle and
    fine-delay code."""

    def __init__(self, dut, cycles, clock, n_out):
        self.dut = dut
        self.cycles = cycles
        self.clock = clock
        self.n_out = n_out
        self.pulses = [[] for _ in range(n_out)]
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())
        return self

    async def _run(self):
        dut = self.dut
        previous = 0
        while True:
            await dut.pps_pulse.value_change
            cycle = self.cycles.now()
            value = int(dut.pps_pulse.value)
            codes = int(dut.pps_fine.value)
            for output in range(self.n_out):
                if (value >> output) & 1 and not (previous >> output) & 1:
                    code = (codes >> (8 * output)) & 0xFF
                    self.pulses[output].append(
                        (cycle, code, delay_line_time(self.clock, cycle, code)))
            previous = value


class DacSlave:
    """SPI slave of the EFC DAC. Each frame steers oscillator A from the
    cycle in which chip select rises."""

    def __init__(self, dut, cycles, clock=None):
        self.dut = dut
        self.cycles = cycles
        self.clock = clock
        self.frames = []
        self.errors = []
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())
        return self

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.dac_cs_n)
            start = self.cycles.now()
            bits = []
            while True:
                await First(RisingEdge(dut.dac_sclk), RisingEdge(dut.dac_cs_n))
                if int(dut.dac_cs_n.value):
                    break
                bits.append(int(dut.dac_mosi.value))
            end = self.cycles.now()
            if len(bits) != 24:
                self.errors.append(f"DAC frame of {len(bits)} bits at cycle {start}")
                continue
            command, code = dac_frame_code(bits)
            if command != 0b0001:
                self.errors.append(f"DAC command {command:#x} at cycle {start}")
            self.frames.append((start, end, code))
            if self.clock is not None:
                self.clock.set_dac(end, code)
