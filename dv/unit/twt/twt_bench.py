import random
from collections import deque

from cocotb.triggers import FallingEdge

import twt
from testbench import start_clock, start_watchdog
from timebase import fine_to_tod, tod_to_fine

THIRDS_PER_CYCLE = 409600
FINE_PER_NS = 65536
FINE_PER_SEC = 1_000_000_000 * FINE_PER_NS
MASK16 = 0xFFFF
RESET_CYCLES = 6
BOUND_LAG = 64            # the delivery bound trails the time of day by this many cycles
RECORD_LATENCY = 24       # cycles from a receive mark to its record at the routing output
ACK_LIMIT = 4
DECISION_SLACK = 10       # cycles the front end may take to see the bound pass
RESULT_CYCLES = 200
MARK_AFTER_TICK = 8       # earliest mark, and where the links are sampled
QUIET_CYCLES = 450


def fine_of_ns(ns):
    return ns * FINE_PER_NS


class Station:
    """End station of one port: delays, offset, turnaround and faults."""

    def __init__(self, rng, d_ms_ns=100, d_sm_ns=110, theta_ns=40, turn_ns=300, lead_ns=150):
        self.rng = rng
        self.d_ms = fine_of_ns(d_ms_ns) + rng.randrange(FINE_PER_NS)
        self.d_sm = fine_of_ns(d_sm_ns) + rng.randrange(FINE_PER_NS)
        self.theta = fine_of_ns(theta_ns) + rng.randrange(FINE_PER_NS)
        self.turn = fine_of_ns(turn_ns)
        self.lead = fine_of_ns(lead_ns)   # T_sof = t4 - lead
        self.jitter = 0                   # fine units of random delay on each leg
        self.generation = 0
        self.usable = True
        self.reading_ahead = 0            # reply n carries the reading of epoch n + ahead
        self.reading_noise = 0
        self.reading_offset = 0
        self.silent = False
        self.faults = {}                  # tag: list of faults
        self.gaps = False
        self.held = []
        self.t2_bias = 0                  # added to the reported t2 and t3 alone
        self.t3_bias = 0

    def reading(self, epoch_tag, our_reading):
        noise = self.rng.randint(-self.reading_noise, self.reading_noise) if self.reading_noise else 0
        return our_reading + self.theta + self.reading_offset + noise


class TwtBench:
    def __init__(self, dut, seed=1, epoch_cycles=1200, start_sec=1_000, start_ns=123_456,
                 first_epoch=100, watchdog=2_000_000):
        self.dut = dut
        self.rng = random.Random(seed)
        self.n_fib = len(dut.mark_valid)
        self.model = twt.TwtModel(self.n_fib)
        self.epoch_cycles = epoch_cycles
        self.start_fine = start_sec * FINE_PER_SEC + fine_of_ns(start_ns)
        self.offset = 0
        self.generation = 0
        self.step_generation = 0
        self.slewing = False
        self.gnss_mode = 0
        self.cycle = 0
        self.in_reset = True
        self.history = deque()
        self.events = {}
        self.next_tick = None
        self.epoch = first_epoch
        self.epoch_cycle = None
        self.tick_generation = 0
        self.our_readings = {}
        self.reading_delay = 560
        self.reading_usable = None
        self.stations = [Station(self.rng) for _ in range(self.n_fib)]
        self.tx_frames = [[] for _ in range(self.n_fib)]
        self.tx_ready_rate = [1.0] * self.n_fib
        self.tx_hold = [0] * self.n_fib
        self.offer_due = [None] * self.n_fib
        self.mark_times = {}
        self.mark_fields = {"mark_valid": 0, "mark_tag": 0, "mark_generation": 0,
                            "mark_slewing": 0, "mark_time": 0}
        self.rx_plan = [deque() for _ in range(self.n_fib)]
        self.records = []
        self.reg_queue = deque()
        self.reg_active = None
        self.errors = []
        self.pulses = 0
        self.irq_checked = 0
        self.decision_cycles = []
        self.frames_checked = 0
        self.results_checked = 0
        self.watchdog_cycles = watchdog
        self.marks_enabled = True
        self.skip_marks = set()
        self.driven = {}
        self.marks_out = None
        self.resets = 0
        self.same_code = False

    # START
    async def start(self):
        dut = self.dut
        start_clock(dut.clk)
        start_watchdog(dut.clk, self.watchdog_cycles)
        for name in ("mark_valid", "mark_tag", "mark_generation", "mark_slewing", "mark_time",
                     "tod_time", "tod_generation", "tod_slewing", "epoch_tick", "s_fib_valid",
                     "s_fib_port", "s_fib_time", "s_fib_generation", "delivery_bound",
                     "step_generation", "s_reading_valid", "s_reading_tag", "s_reading_value",
                     "s_reading_generation", "s_reading_usable", "gnss_mode", "m_fib_tx_ready",
                     "s_fib_rx_valid", "s_fib_rx_data", "s_fib_rx_first", "s_fib_rx_last",
                     "s_fib_rx_error", "s_reg_req", "s_reg_write", "s_reg_addr", "s_reg_wdata"):
            getattr(dut, name).value = 0
        dut.rst.value = 1
        await self.reset_cycles(RESET_CYCLES)
        self.next_tick = self.cycle + 200

    async def reset_cycles(self, count):
        # rst is driven on the falling edge. The model restarts with it, and
        # nothing reaches the model while rst is high.
        self.in_reset = True
        self.resets += 1
        self.dut.rst.value = 1
        self.drive("s_reg_req", 0)
        self.reg_active = None
        self.model.reset()
        self.irq_checked = 0
        self.pulses = 0
        for _ in range(count):
            await self.step()
        self.in_reset = False
        self.dut.rst.value = 0

    async def reset(self, count=RESET_CYCLES, access=None):
        """Reset in mid-traffic. access is queued so that its request is in
        the first cycle after reset in which the window takes requests."""
        await self.reset_cycles(count)
        self.reg_queue.clear()
        self.mark_times.clear()
        self.offer_due = [None] * self.n_fib
        for frames in self.tx_frames:
            frames.clear()
        if access is not None:
            self.reg_queue.append(access)

    # TIME
    def fine(self, cycle):
        return self.start_fine + (cycle * THIRDS_PER_CYCLE) // 3 + self.offset

    def cycle_of(self, fine):
        return -(-(fine - self.start_fine - self.offset) * 3 // THIRDS_PER_CYCLE)

    def now(self):
        word, step_generation, _ = self.history[-1]
        bound = self.bound()
        return twt.Now(self.cycle, word, self.generation, self.slewing, self.step_generation,
                       bound, self.gnss_mode)

    def bound(self):
        word, generation, _ = self.history[0]
        return generation << 32 | twt.sort_key(word)

    def drive(self, name, value):
        if self.driven.get(name) != value:
            self.driven[name] = value
            getattr(self.dut, name).value = value

    def at(self, cycle, action):
        self.events.setdefault(cycle, []).append(action)

    # HOST
    def reg(self, addr, data=None, label="", check=True, store=None):
        self.reg_queue.append({"addr": addr, "data": data, "label": label, "check": check,
                               "store": store})

    def port_reg(self, port, offset, data=None, **kwargs):
        self.reg(port * twt.PORT_STRIDE + offset, data, **kwargs)

    def write_all(self, offset, data):
        for port in range(self.n_fib):
            self.port_reg(port, offset, data)

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    def _reg_issue(self):
        dut = self.dut
        op = self.reg_queue.popleft()
        write = op["data"] is not None
        self.drive("s_reg_req", 1)
        self.drive("s_reg_write", int(write))
        self.drive("s_reg_addr", op["addr"])
        self.drive("s_reg_wdata", (op["data"] or 0) & twt.MASK32)
        if write:
            op["expected"] = (0, self.model.host_write(op["addr"], op["data"]))
        else:
            op["expected"] = self.model.host_read(op["addr"])
        op["cycle"] = self.cycle
        self.reg_active = op

    def _reg_poll(self):
        dut = self.dut
        op = self.reg_active
        if self.cycle == op["cycle"] + 1:
            self.drive("s_reg_req", 0)
        if int(dut.s_reg_ack.value):
            got = (int(dut.s_reg_rdata.value), int(dut.s_reg_err.value))
            expected = op["expected"]
            if op["data"] is not None:
                got, expected = (0, got[1]), (0, expected[1])
            if op["check"] and got != expected:
                self.error(f"reg {op['addr']:#05x} {op['label']}: read {got[0]:#x} err {got[1]}, "
                           f"expected {expected[0]:#x} err {expected[1]}")
            if op["store"] is not None:
                op["store"].append(got[0])
            self.reg_active = None
            return
        if self.cycle - op["cycle"] >= ACK_LIMIT:
            self.error(f"reg {op['addr']:#05x}: no acknowledge within {ACK_LIMIT} cycles")
            self.reg_active = None

    # CYCLE
    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        dut = self.dut
        fine = self.fine(self.cycle)
        word = fine_to_tod(fine)
        self.history.append((word, self.step_generation, fine))
        while len(self.history) > BOUND_LAG + 1:
            self.history.popleft()
        dut.tod_time.value = word
        dut.delivery_bound.value = self.bound()
        if self.in_reset:
            self._quiet_inputs()
            # every edge of this step sampled rst high
            if int(dut.m_fib_tx_valid.value) or int(dut.fiber_event.value) or int(dut.s_reg_ack.value):
                self.error("a byte, an event or an acknowledge while rst is high")
            return
        if int(dut.fiber_event.value):
            self.pulses += 1
        if self.reg_active is not None:
            self._reg_poll()
        self._transmit()
        now = self.now()
        self._tick_and_marks(now)
        for action in self.events.pop(self.cycle, []):
            action(now)
        if self.marks_out is not None:
            self.marks_out["mark_valid"] = self.marks_out["mark_valid"]
            for name, value in self.marks_out.items():
                self.drive(name, value)
            self.mark_fields = dict(self.marks_out, mark_valid=0)
        else:
            self.drive("mark_valid", 0)
        self._receive(now)
        self._records()
        decided = self.model.decide(now)
        if decided:
            self.decision_cycles.append((self.cycle, decided))
        if self.reg_active is None and self.reg_queue and not self._near_tick():
            self._reg_issue()

    def _quiet_inputs(self):
        for name in ("epoch_tick", "mark_valid", "s_reading_valid", "s_fib_valid", "s_fib_rx_valid",
                     "s_fib_rx_first", "s_fib_rx_last", "s_fib_rx_error"):
            self.drive(name, 0)

    def _near_tick(self):
        return self.next_tick is not None and 0 <= self.next_tick - self.cycle <= ACK_LIMIT + 2

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, cycle):
        while self.cycle < cycle:
            await self.step()

    async def drain(self, limit=2000):
        for _ in range(limit):
            if not self.reg_queue and self.reg_active is None:
                return
            await self.step()
        self.error("register queue did not drain")

    # EPOCHS
    def _tick_and_marks(self, now):
        self.marks_out = None
        self.drive("s_reading_valid", 0)
        self.drive("epoch_tick", int(self.cycle == self.next_tick))
        if self.cycle == self.next_tick:
            self.model.tick()
            self.epoch_cycle = self.cycle
            self.epoch += 1
            self.tick_generation = self.generation
            self.next_tick = self.cycle + self.epoch_cycles
            self.at(self.cycle + MARK_AFTER_TICK, self._links)
            self.at(self.cycle + self.reading_delay, self._our_reading)
            self.at(self.next_tick - QUIET_CYCLES, self._epoch_checks)

    def _links(self, now):
        dut = self.dut
        enable = int(dut.link_enable.value)
        phase = int(dut.link_phase.value)
        tag = self.epoch & MASK16
        for port in range(self.n_fib):
            expected_enable = self.model.ports[port].enabled
            if bool(enable >> port & 1) != expected_enable:
                self.error(f"link_enable[{port}] {enable >> port & 1}, expected {int(expected_enable)}")
            port_phase = (phase >> (30 * port)) & ((1 << 30) - 1)
            expected_phase = self.model.link_phase()[port]
            if port_phase != expected_phase:
                self.error(f"link_phase[{port}] {port_phase}, expected {expected_phase}")
            if not (enable >> port & 1) or not self.marks_enabled or (port, tag) in self.skip_marks:
                continue
            offset = fine_of_ns(expected_phase)
            cycles = max(offset * 3 // THIRDS_PER_CYCLE, MARK_AFTER_TICK + 1)
            code = 0 if self.same_code else self.rng.randrange(256)
            self.at(self.epoch_cycle + cycles,
                    lambda now, p=port, t=tag, c=code, r=self.resets: self._mark(now, p, t, c, r))

    def _mark(self, now, port, tag, code, resets):
        if resets != self.resets:
            return
        time = tod_to_fine(now.time) + (code * THIRDS_PER_CYCLE) // (3 * 256)
        word = fine_to_tod(time)
        if self.marks_out is None:
            self.marks_out = dict(self.mark_fields)
        out = self.marks_out
        out["mark_valid"] |= 1 << port
        for name, width, value in (("mark_tag", 16, tag), ("mark_generation", 8, self.generation),
                                   ("mark_slewing", 1, int(self.slewing)), ("mark_time", 94, word)):
            mask = ((1 << width) - 1) << (port * width)
            out[name] = (out[name] & ~mask) | (value << (port * width))
        idle = not self.model.ports[port].frames and not self.tx_frames[port]
        self.model.mark(now, port, tag, self.generation, self.slewing, word)
        if idle and self.model.ports[port].frames:
            self.offer_due[port] = self.cycle + 1
        self.mark_times[(port, tag)] = time

    def _our_reading(self, now):
        tag = self.epoch & MASK16
        value = self.our_value(tag)
        usable = self.gnss_mode == 0 and self.generation == self.tick_generation
        if self.reading_usable is not None:
            usable = self.reading_usable
        self.drive("s_reading_valid", 1)
        self.drive("s_reading_tag", tag)
        self.drive("s_reading_value", value & twt.MASK64)
        self.drive("s_reading_generation", self.tick_generation)
        self.drive("s_reading_usable", int(usable))
        self.model.reading(tag, value, self.tick_generation, usable)

    def our_value(self, tag):
        if tag not in self.our_readings:
            self.our_readings[tag] = self.rng.randint(-50_000, 50_000)
        return self.our_readings[tag]

    def _epoch_checks(self, now):
        for port in range(self.n_fib):
            self.check_result(port)
            self.port_reg(port, twt.REG_STATUS, label="STATUS")
            self.port_reg(port, twt.REG_IRQ_STATUS, label="IRQ_STATUS")
        self.check_pulses()

    def check_result(self, port):
        self.port_reg(port, twt.REG_RESULT_TAG, label=f"RESULT_TAG {port}")
        for offset, (name, shift) in twt.RESULT_WORDS.items():
            self.port_reg(port, offset, label=f"{name} {shift} port {port}")
        self.results_checked += 1

    def check_counters(self, port=None):
        for index in range(self.n_fib) if port is None else (port,):
            for name, offset in twt.COUNTER_OFFSET.items():
                self.port_reg(index, offset, label=f"{name} port {index}")

    def check_pulses(self):
        events = len(self.model.irq_events) - self.irq_checked
        self.irq_checked = len(self.model.irq_events)
        pulses, self.pulses = self.pulses, 0
        if events == 0 and pulses:
            self.error(f"fiber_event pulsed {pulses} times with no interrupt event")
        if events and not 1 <= pulses <= events:
            self.error(f"fiber_event pulsed {pulses} times for {events} interrupt events")

    async def epochs(self, count=1):
        """Run to the quiet part of an epoch, count epochs on, after the
        checks queued there. Settings written then take effect at its tick."""
        for _ in range(count):
            target = self.next_tick - QUIET_CYCLES + 1
            if self.cycle >= target:
                await self.run_until(self.next_tick + 1)
                target = self.next_tick - QUIET_CYCLES + 1
            await self.run_until(target)
        await self.drain()

    async def next_epoch(self):
        await self.run_until(self.next_tick + 1)

    def tick_cycle(self, offset):
        """Cycle offset cycles after the tick of the current epoch."""
        return self.epoch_cycle + offset

    # TRANSMIT
    def _transmit(self):
        dut = self.dut
        valid = int(dut.m_fib_tx_valid.value)
        for port in range(self.n_fib):
            if self.offer_due[port] == self.cycle:
                self.offer_due[port] = None
                if not valid >> port & 1:
                    self.error(f"port {port}: no first byte offered in the cycle after the mark")
        ready = 0
        for port in range(self.n_fib):
            if self.tx_hold[port] > 0:
                self.tx_hold[port] -= 1
            elif self.rng.random() < self.tx_ready_rate[port]:
                ready |= 1 << port
        self.drive("m_fib_tx_ready", ready)
        taken = valid & ready
        if not taken:
            return
        data = int(dut.m_fib_tx_data.value)
        last = int(dut.m_fib_tx_last.value)
        for port in range(self.n_fib):
            if not taken >> port & 1:
                continue
            self.tx_frames[port].append((data >> (8 * port)) & 0xFF)
            if last >> port & 1:
                frame = bytes(self.tx_frames[port])
                self.tx_frames[port] = []
                self._frame_done(port, frame)

    def _frame_done(self, port, frame):
        model_port = self.model.ports[port]
        if not model_port.frames:
            self.error(f"port {port}: master frame {frame.hex()} with none expected")
            return
        expected = self.model.frame_sent(port)
        self.frames_checked += 1
        if frame != expected:
            self.error(f"port {port}: master frame\n  {frame.hex()}, expected\n  {expected.hex()}")
            return
        self._station(port, frame)

    # STATION
    def _station(self, port, frame):
        station = self.stations[port]
        tag = int.from_bytes(frame[2:4], "big")
        faults = station.faults.pop(tag, [])
        if station.silent or "drop" in faults:
            return
        mark = self.mark_times.get((port, tag))
        if mark is None:
            return
        jitter = (lambda: self.rng.randint(0, station.jitter)) if station.jitter else (lambda: 0)
        received = self.fine(self.cycle + 1)
        t2 = mark + station.d_ms + station.theta + jitter()
        t3 = max(t2 + station.turn, received + station.d_ms + station.theta + fine_of_ns(100))
        t4 = t3 - station.theta + station.d_sm + jitter()
        if "late" in faults:
            # the station's mark leaves after the t3 that it reports
            t4 += fine_of_ns(300)
        t_sof = t4 - station.lead
        if "early_mark" in faults:
            t_sof = t4 + fine_of_ns(self.model.ports[port].settings["win_before"] + 10)
        sof_cycle = max(self.cycle_of(t_sof), self.cycle + 2)
        status = int(station.usable) | (2 if "stepped" in faults else 0)
        reading_tag = (tag + station.reading_ahead) & MASK16
        reading_generation = station.generation
        if "station_step" in faults:
            station.generation = (station.generation + 1) & 0xFF
        reading = station.reading(reading_tag, self.our_value(reading_tag))
        flags = 1
        if "no_reading" in faults:
            flags = 0
        reply_tag = tag
        if "stale" in faults:
            reply_tag = (tag + 5) & MASK16
        reply = bytearray(twt.reply_frame(status, reply_tag, fine_to_tod(t2 + station.t2_bias),
                                          fine_to_tod(t3 + station.t3_bias),
                                          station.generation, reading_tag, flags,
                                          reading_generation, reading))
        if "type" in faults:
            reply[0] = 0x53
            reply = bytearray(twt.with_crc(reply[:-4]))
        if "crc" in faults:
            reply[-1] ^= 0x40
        if "short" in faults:
            reply = reply[:-5] + reply[-4:]
        if "long" in faults:
            reply = reply + b"\x00"
        errors = {10} if "phy" in faults else set()
        plan = []
        if "restart" in faults:
            plan.append((bytes(reply[:12]), set(), False))
        plan.append((bytes(reply), errors, True))
        if "dup" in faults:
            plan.append((bytes(reply), set(), True))
        if "hold" in faults:
            # held back, with no receive mark, and sent ahead of the next reply
            station.held.extend(plan)
            return
        plan, station.held = station.held + plan, []
        self._send(port, sof_cycle, plan, station.gaps)
        if "no_mark" not in faults:
            self._record(port, t4)
        if "multi_mark" in faults:
            self._record(port, t4 + fine_of_ns(30))

    def _send(self, port, cycle, plan, gaps):
        queue = self.rx_plan[port]
        if queue:
            cycle = max(cycle, queue[-1][0] + 1)
        for data, errors, complete in plan:
            for index, byte in enumerate(data):
                queue.append((cycle, byte, index == 0, complete and index == len(data) - 1,
                              index in errors))
                cycle += 1 + (self.rng.randrange(3) if gaps and self.rng.random() < 0.2 else 0)

    def _record(self, port, time):
        # The mark arrives in a given cycle. A step before its delivery moves
        # its time with our time of day.
        cycle = self.cycle_of(time) + RECORD_LATENCY
        self.records.append([max(cycle, self.cycle + 1), time, port, self.offset])
        self.records.sort()

    def send_record(self, port, time):
        self._record(port, time)

    # RECEIVE
    def _receive(self, now):
        valid = first = last = error = data = 0
        for port in range(self.n_fib):
            queue = self.rx_plan[port]
            if not queue or queue[0][0] > self.cycle:
                continue
            _, byte, is_first, is_last, is_error = queue.popleft()
            valid |= 1 << port
            first |= int(is_first) << port
            last |= int(is_last) << port
            error |= int(is_error) << port
            data |= byte << (8 * port)
            self.model.rx_byte(now, port, byte, is_first, is_last, is_error)
        self.drive("s_fib_rx_valid", valid)
        self.drive("s_fib_rx_first", first)
        self.drive("s_fib_rx_last", last)
        self.drive("s_fib_rx_error", error)
        if valid:
            self.drive("s_fib_rx_data", data)

    def _records(self):
        if not self.records or self.records[0][0] > self.cycle:
            self.drive("s_fib_valid", 0)
            return
        _, time, port, offset = self.records.pop(0)
        time += self.offset - offset
        generation = self.step_generation
        word = fine_to_tod(time)
        self.drive("s_fib_valid", 1)
        self.drive("s_fib_port", port)
        self.drive("s_fib_time", word)
        self.drive("s_fib_generation", generation)
        if self.history[0][2] >= time:
            self.error(f"record of port {port} delivered after the bound passed it")
        self.model.receive_mark(port, word, generation)

    # TIME CHANGES
    def step_time(self, amount_fine):
        """A forward step now: a new generation and a new step generation."""
        self.offset += amount_fine
        self.generation = (self.generation + 1) & 0xFF
        self.step_generation = (self.step_generation + 1) & 3
        self.drive("tod_generation", self.generation)
        self.drive("step_generation", self.step_generation)

    def set_slewing(self, slewing):
        self.slewing = slewing
        self.generation = (self.generation + 1) & 0xFF
        self.drive("tod_generation", self.generation)
        self.drive("tod_slewing", int(slewing))

    def set_gnss_mode(self, mode):
        self.gnss_mode = mode
        self.drive("gnss_mode", mode)

    # CHECKS
    def scenario(self, condition, text):
        # A check on the stimulus, read from the model, after every
        # comparison so far: it fails the test when the case did not reach
        # what it was written for.
        self.expect()
        assert condition, f"scenario not reached: {text}"

    def expect(self):
        assert not self.errors, "\n".join(self.errors[:30] + [f"{len(self.errors)} mismatches"])

