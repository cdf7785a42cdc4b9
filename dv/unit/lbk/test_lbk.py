import math
import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import lbk_model as lm
from testbench import start_clock, start_watchdog
from timebase import TIME_WRAP

P_EXACT = 136533 + 1 / 3  # coarse period in fine units
PS_PER_FINE = 1000 / 65536
FRONT_END_DELAY = 9  # cycles from the sampling edge to the fine bus
INPUTS = ("rst", "s_fine_valid", "s_fine_channel", "s_fine_code", "s_fine_cal", "s_fine_coarse",
          "s_fine_time", "s_fine_fine", "s_fine_uncal", "s_decision_valid", "s_decision_kind",
          "s_decision_channel", "s_decision_coarse", "s_decision_fine", "s_decision_time",
          "s_bedge_valid", "s_bedge_coarse", "s_bedge_fine", "s_bedge_latency", "coarse_count",
          "tod_time", "epoch_tick", "interval_us", "cal_active", "s_reg_req", "s_reg_write",
          "s_reg_addr", "s_reg_wdata")
CORR_FIELDS = ("channel", "code", "cal", "coarse", "time", "fine", "latency", "uncal", "gate",
               "lat_range")


class Interpolator:
    """Tapped delay line with uneven bins and an ideal code-density table."""

    def __init__(self, rng, spread):
        widths = rng.uniform(1 - spread, 1 + spread, 256)
        widths *= P_EXACT / widths.sum()
        self.edges = np.concatenate([[0.0], np.cumsum(widths)])
        self.centres = np.round((self.edges[:-1] + self.edges[1:]) / 2).astype(int)

    def measure(self, delay):
        code = int(np.clip(np.searchsorted(self.edges, delay, side="right") - 1, 0, 255))
        return code, int(self.centres[code])


class Bench:
    def __init__(self, dut, seed=1, time_base=0):
        self.dut = dut
        self.n_in = int(dut.N_IN.value)
        self.n_fib = int(dut.N_FIB.value)
        self.n_ch = self.n_in + 2 + self.n_fib
        self.ch_b = self.n_in + 1
        self.model = lm.LbkModel(self.n_in, self.n_fib)
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.time_base = time_base
        # Added to the ToD words alone, because float times lose their fine
        # units near the seconds wrap.
        self.tod_offset = 0
        self.cycle = 0
        self.rst = 1
        self.prev_rst = 1
        self.early_access = False
        self.checked = False
        self.last = {name: None for name in INPUTS}
        # stimulus
        self.records = {}
        self.registers = []
        self.reg_busy = False
        self.reg_results = []
        self.tick_period = None
        self.tick_phase = 0
        self.cal_active = 0
        self.bedge_delay = None
        self.decisions = {}
        # front end and reorder stand-in
        self.path_true = [0.0] * self.n_ch
        self.lat_true = [0.0] * self.n_ch
        self.jitter_ps = 0.0
        self.drop_returns = False
        self.interpolator = None
        self.decide_delay = 70
        self.fabricate = None  # (coarse offset from the pulse, fine) of a made-up SAMPLE
        self.open_pulse = None
        self.tagged = []
        self.pulses = []
        self.decided = []
        self.faults = 0
        self.corr_seen = 0
        self.pulse_path = {}
        self.live_cycles = {}
        self.tick_cycles = []
        self.bedge_records = []
        self.lat_trace = []
        self.announce_trace = []
        self.lat_max_trace = []
        self.corr_log = []
        self.lat_max_at = {}
        self.ack_cycles = []

    # TIME BASE
    def tod_fine(self, coarse):
        return self.tod_offset + self.time_base + (coarse * 25 * 65536) // 12

    def tod_true(self, coarse):
        return self.time_base + coarse * P_EXACT

    # STIMULUS
    def add_record(self, cycle, channel, coarse, fine, cal=0, code=None):
        assert cycle >= self.cycle, "record scheduled in the past"
        while cycle in self.records:
            cycle += 1
        self.records[cycle] = {
            "s_fine_valid": 1, "s_fine_channel": channel,
            "s_fine_code": self.rng.randrange(256) if code is None else code,
            "s_fine_cal": cal, "s_fine_coarse": coarse & 0xFFFFFFFF,
            "s_fine_time": lm.fine_to_time(self.tod_fine(coarse) - fine), "s_fine_fine": fine,
            "s_fine_uncal": self.rng.randrange(2),
        }
        return cycle

    def add_event(self, channel, true_time, cycle_extra=0):
        """A live event at true_time (fine units) on a channel, through its front end."""
        arrival = true_time + self.lat_true[channel]
        coarse = math.ceil((arrival - self.time_base) / P_EXACT)
        delay = self.tod_true(coarse) - arrival
        if self.interpolator is not None:
            code, fine = self.interpolator.measure(delay)
        else:
            code, fine = int(delay * 256 / P_EXACT) & 255, int(round(delay))
        return self.add_record(coarse + FRONT_END_DELAY + cycle_extra, channel, coarse, fine, code=code)

    def write(self, addr, data):
        self.registers.append((1, addr, data))

    def read(self, addr):
        self.registers.append((0, addr, 0))

    def inputs(self, c):
        inp = {name: 0 for name in INPUTS}
        inp["rst"] = self.rst
        inp["coarse_count"] = c & 0xFFFFFFFF
        inp["tod_time"] = lm.fine_to_time(self.tod_fine(c))
        inp["interval_us"] = 10
        inp["cal_active"] = self.cal_active
        if self.tick_period and c >= self.tick_phase and (c - self.tick_phase) % self.tick_period == 0:
            inp["epoch_tick"] = 1
            if self.bedge_delay is not None:
                self.add_bedge(c + self.bedge_delay)
        if c in self.records:
            inp.update(self.records.pop(c))
        if c in self.decisions:
            inp.update(self.decisions.pop(c))
        early = self.prev_rst and not self.early_access
        if self.registers and not self.reg_busy and not self.rst and not early:
            write, addr, data = self.registers.pop(0)
            inp.update({"s_reg_req": 1, "s_reg_write": write, "s_reg_addr": addr, "s_reg_wdata": data})
            self.reg_busy = True
            self.early_access = False
        return inp

    def add_bedge(self, cycle):
        # B's epoch record: the last B edge (every 48 cycles, phase 17) before the cycle
        edge = cycle - 5 - ((cycle - 5 - 17) % 48)
        self.bedge_at = getattr(self, "bedge_at", {})
        self.bedge_at[cycle] = edge

    # CYCLE LOOP
    async def run(self, cycles):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            c = self.cycle
            inp = self.inputs(c)
            bedge = getattr(self, "bedge_at", {}).pop(c, None)
            if bedge is not None:
                inp.update({"s_bedge_valid": 1, "s_bedge_coarse": bedge, "s_bedge_fine": 4321,
                            "s_bedge_latency": 0})
            for name, value in inp.items():
                if self.last[name] != value:
                    getattr(dut, name).value = value
                    self.last[name] = value
            if inp["epoch_tick"] and not inp["rst"]:
                self.tick_cycles.append(c)
            if inp["s_bedge_valid"]:
                self.bedge_records.append((c, inp["s_bedge_coarse"], inp["s_bedge_fine"]))
            await ReadOnly()
            expected = self.model.step(inp)
            if self.checked:
                self.compare(c, inp, expected)
            if self.rst:
                self.checked = True
            if inp["s_reg_req"] and (inp["rst"] or self.prev_rst):
                self.reg_busy = False
            if inp["rst"]:
                self.reg_busy = False
                self.lat_trace = []
                self.announce_trace = []
                self.lat_max_trace = []
                # a pulse in the first reset cycle gets no decision
                self.open_pulse = None
            self.prev_rst = inp["rst"]
            await RisingEdge(dut.clk)
            self.cycle += 1

    def compare(self, c, inp, expected):
        dut = self.dut
        pulse = int(dut.lbk_pulse.value)
        assert pulse == expected["lbk_pulse"], f"cycle {c}: lbk_pulse {pulse}"
        if pulse:
            assert int(dut.lbk_sel.value) == expected["lbk_sel"], f"cycle {c}: lbk_sel"
            assert int(dut.lbk_fine.value) == expected["lbk_fine"], f"cycle {c}: lbk_fine"
            self.on_pulse(c, expected)
        else:
            assert int(dut.lbk_sel.value) == 0, f"cycle {c}: lbk_sel without a pulse"
        gate = int(dut.gate_active.value)
        assert gate == expected["gate_active"], f"cycle {c}: gate_active {gate}"
        if gate:
            assert int(dut.gate_end_time.value) == expected["gate_end_time"], f"cycle {c}: gate_end_time"
        fault = int(dut.lbk_fault.value)
        assert fault == expected["lbk_fault"], f"cycle {c}: lbk_fault {fault}"
        self.faults += fault
        valid = int(dut.m_corr_valid.value)
        record = expected["m_corr"]
        assert valid == int(record is not None), f"cycle {c}: m_corr_valid {valid}"
        lat_max = int(dut.lat_max.value)
        self.lat_max_at[c] = lat_max
        if record is not None:
            self.corr_seen += 1
            self.corr_log.append((c, int(dut.m_corr_channel.value), int(dut.m_corr_latency.value)))
            for field in CORR_FIELDS:
                got = int(getattr(dut, "m_corr_" + field).value)
                assert got == record[field], f"cycle {c}: m_corr_{field} {got:#x}, expected {record[field]:#x}"
            assert lat_max >= record["latency"], f"cycle {c}: lat_max below a record latency"
            # lat_max of every cycle from o - D + 1 to o - 2 allowed for the
            # latency less the slack of the bound's margin
            if len(self.lat_max_trace) >= self.model.rise_hold - 1:
                window = self.lat_max_trace[-(self.model.rise_hold - 1):-1]
                assert record["latency"] <= min(window) + lm.RISE_SLACK, \
                    f"cycle {c}: latency {record['latency']} above the bounds of the hold"
            if record["gate"]:
                self.tagged.append(record)
            elif not record["cal"]:
                self.live_cycles.setdefault(record["channel"], []).append(c)
        # lat_max follows the latencies in use and announced six cycles back
        self.lat_max_trace.append(lat_max)
        if len(self.lat_max_trace) > self.model.rise_hold:
            self.lat_max_trace.pop(0)
        self.lat_trace.append(max(expected["lat_use"]))
        self.announce_trace.append(max(expected["lat_announce"]))
        if len(self.lat_trace) > 40:
            self.lat_trace.pop(0)
            self.announce_trace.pop(0)
            assert lat_max >= self.lat_trace[-7], f"cycle {c}: lat_max {lat_max} below the latencies in use"
            assert lat_max >= self.announce_trace[-7], f"cycle {c}: lat_max {lat_max} below an announced latency"
            assert lat_max <= max(self.announce_trace), f"cycle {c}: lat_max {lat_max} above every latency"
        ack = int(dut.s_reg_ack.value)
        assert ack == int(expected["ack"] is not None), f"cycle {c}: s_reg_ack {ack}"
        if ack:
            value, err = expected["ack"]
            got_err = int(dut.s_reg_err.value)
            got = int(dut.s_reg_rdata.value)
            assert got_err == err, f"cycle {c}: s_reg_err {got_err}"
            if value == "lat_max":
                value = got
            assert got == value, f"cycle {c}: s_reg_rdata {got:#x}, expected {value:#x}"
            self.reg_results.append((got, got_err))
            self.ack_cycles.append(c)
            self.reg_busy = False
        self.reorder_stand_in(c)

    # FRONT END AND REORDER STAND-IN
    def on_pulse(self, c, expected):
        channel = expected["lbk_sel"].bit_length() - 1
        code = expected["lbk_fine"]
        self.pulses.append((c, channel, code))
        self.pulse_path[c] = self.path_true[channel]
        self.open_pulse = (c, channel)
        self.tagged = []
        if not self.drop_returns:
            jitter = self.np_rng.normal(0.0, self.jitter_ps) / PS_PER_FINE if self.jitter_ps else 0.0
            leave = self.tod_true(c) + code * P_EXACT / 256
            self.add_event(channel, leave + self.path_true[channel] + jitter)
        self.decisions_due = c + self.decide_delay

    def reorder_stand_in(self, c):
        if self.open_pulse is None or c != getattr(self, "decisions_due", -1):
            return
        if self.fabricate is not None:
            delta, fine = self.fabricate
            decision = {"s_decision_kind": lm.SAMPLE, "s_decision_coarse": (self.open_pulse[0] + delta) & 0xFFFFFFFF,
                        "s_decision_fine": fine, "s_decision_time": 0}
        elif len(self.tagged) == 1:
            record = self.tagged[0]
            decision = {"s_decision_kind": lm.SAMPLE, "s_decision_coarse": record["coarse"],
                        "s_decision_fine": record["fine"], "s_decision_time": record["time"]}
        elif self.tagged:
            decision = {"s_decision_kind": lm.COLLIDE}
        else:
            decision = {"s_decision_kind": lm.MISSING}
        decision.update({"s_decision_valid": 1, "s_decision_channel": self.open_pulse[1]})
        self.decisions[c + 1] = decision
        self.decided.append((c + 1, self.open_pulse[1], decision["s_decision_kind"], len(self.tagged)))
        self.open_pulse = None

    async def reset(self, cycles=4):
        self.rst = 1
        await self.run(cycles)
        self.rst = 0

    async def settle(self):
        while self.registers or self.reg_busy:
            await self.run(1)


async def start(dut, seed=1, time_base=0, watchdog=400000, first_cycle=0):
    start_watchdog(dut.clk, watchdog)
    start_clock(dut.clk)
    bench = Bench(dut, seed=seed, time_base=time_base)
    bench.cycle = first_cycle
    for name in INPUTS:
        getattr(dut, name).value = 0
    dut.rst.value = 1
    await bench.reset()
    return bench


# TESTS
@cocotb.test()
async def correction_random(dut):
    """Latency subtraction with borrows through the second, range flags and resets."""
    # just under a second boundary, so that subtraction borrows a second
    bench = await start(dut, seed=11, time_base=(5 * lm.NS_PER_SEC - 200) * lm.FRAC_ONE)
    rng = bench.rng
    for round_index in range(6):
        for ch in range(bench.n_ch):
            value = rng.choice([0, rng.randrange(lm.LAT_SPAN), lm.LAT_SPAN, lm.LAT_SPAN + 1,
                                rng.randrange(1 << 24)])
            bench.write(lm.INIT + 4 * ch, value)
        await bench.settle()
        base = bench.cycle + 5
        for index in range(300):
            ch = rng.randrange(bench.n_ch + 1) if index % 50 else 31
            cycle = base + index + (rng.randrange(3) if index % 3 else 0)
            bench.add_record(cycle, ch, cycle - 12, rng.randrange(lm.P_F + 1), cal=rng.randrange(2))
            if index % 37 == 0:
                bench.write(lm.INIT + 4 * rng.randrange(bench.n_ch), rng.randrange(1 << 24))
        await bench.run(340)
        if round_index % 2:
            # reset in traffic, then a record and an access in the first cycles after it
            bench.add_record(bench.cycle + 2, 0, bench.cycle, 100)
            await bench.reset(3)
            bench.add_record(bench.cycle, 1, bench.cycle - 9, 77)
            bench.add_record(bench.cycle + 1, 2, bench.cycle - 9, 78)
            bench.registers.insert(0, (0, lm.ENABLE, 0))
            bench.early_access = True
            await bench.run(20)
    assert bench.corr_seen > 1000


@cocotb.test()
async def registers(dut):
    """Every register, unmapped and read-only offsets, clamps, counter clears."""
    bench = await start(dut, seed=12)
    rng = bench.rng
    n = bench.n_ch
    offsets = [lm.ENABLE, lm.GAIN, lm.GATE_HALF, lm.GUARD, lm.STATUS, lm.LAT_MAX, lm.SAMPLES,
               lm.COLLISIONS, lm.MISSING_COUNT, lm.SKIPPED, 0x18, 0x1C, 0x30, 0x7C, 0x02]
    for base in (lm.PATH, lm.START, lm.LENGTH, lm.INIT, lm.ESTIMATE, lm.DRIFT, lm.LAT_USE):
        offsets += [base + 4 * ch for ch in range(n)] + [base + 4 * n, base + 0x7C, base + 1]
    for _ in range(3):
        for offset in offsets:
            bench.write(offset, rng.getrandbits(32))
            bench.read(offset)
    bench.write(lm.GATE_HALF, 273067)
    bench.read(lm.GATE_HALF)
    bench.write(lm.GATE_HALF, 1000)
    bench.read(lm.GATE_HALF)
    await bench.settle()
    await bench.run(4)
    errors = sum(err for _, err in bench.reg_results)
    assert errors > 0 and errors < len(bench.reg_results)
    # a write in the first cycle after reset is refused, the next one lands
    await bench.reset(2)
    bench.registers = [(1, lm.GUARD, 5)]
    bench.early_access = True
    await bench.run(1)
    bench.registers = [(1, lm.GUARD, 6), (0, lm.GUARD, 0)]
    await bench.settle()
    assert bench.reg_results[-1] == (6, 0)


def check_schedule(bench, channels, guard, windows, b_skip=()):
    """Checks of the slot rules on the pulses seen, apart from the model."""
    ticks = bench.tick_cycles
    for index, (cycle, channel, code) in enumerate(bench.pulses):
        assert channel in channels
        epoch_start = max(t for t in ticks if t < cycle)
        same_epoch = [p for p in bench.pulses if p[1] == channel and epoch_start < p[0] <= cycle]
        assert len(same_epoch) == 1, f"channel {channel}: two pulses in the epoch of {epoch_start}"
        if index:
            previous = bench.pulses[index - 1][0]
            assert any(previous < d <= cycle for d, _, _, _ in bench.decided), \
                f"pulse at {cycle} while the injection of {previous} was open"
        start, length = windows.get(channel, (0, 0))
        assert not start <= cycle - epoch_start < start + length, f"pulse at {cycle} in the live window"
        if channel == bench.ch_b and any(low <= cycle < high for low, high in b_skip):
            pass
        elif channel == bench.ch_b:
            record_cycle, coarse_b, fine_b = max(r for r in bench.bedge_records if r[0] < cycle)
            edge = bench.tod_true(coarse_b) - fine_b
            arrival = (bench.tod_true(cycle) + code * P_EXACT / 256 + bench.pulse_path[cycle]
                       + bench.lat_true[channel])
            phase = ((arrival - edge) % (48 * P_EXACT)) / P_EXACT
            assert 22.5 <= phase <= 25.5, f"B return of {cycle} {phase:.2f} periods after an edge"
        else:
            near = [r for r in bench.live_cycles.get(channel, []) if cycle - 1 - guard <= r <= cycle - 2]
            assert not near, f"pulse at {cycle} within the guard of live records {near}"


def setup_loop(bench, channels, epoch, path=3 * 136533):
    bench.tick_period = epoch
    bench.tick_phase = bench.cycle + 10
    bench.bedge_delay = 30
    for ch in channels:
        bench.path_true[ch] = path + 1000 * ch
        bench.lat_true[ch] = 4 * lm.P_F + 2500 * ch
        bench.write(lm.PATH + 4 * ch, int(bench.path_true[ch]))
        bench.write(lm.INIT + 4 * ch, int(bench.lat_true[ch]) + bench.rng.randrange(-3000, 3000))
    bench.write(lm.ENABLE, sum(1 << ch for ch in channels))


@cocotb.test()
async def schedule_and_tracking(dut):
    """One injection per enabled channel per epoch, windows, guards, B, dither and samples."""
    bench = await start(dut, seed=13)
    n_in = bench.n_in
    channels = [0, 1, n_in, n_in + 1]
    setup_loop(bench, channels, 1400)
    bench.write(lm.START + 4 * 1, 10)
    bench.write(lm.LENGTH + 4 * 1, 300)
    bench.write(lm.GUARD, 40)
    bench.write(lm.GATE_HALF, 60000)
    await bench.settle()
    bench.decide_delay = 150
    changes = []
    for epoch in range(24):
        if epoch in (8, 16):
            # longer paths for B, so that its slot arithmetic wraps and reduces
            path_b = (30 if epoch == 8 else 100) * lm.P_F
            bench.write(lm.PATH + 4 * bench.ch_b, path_b)
            bench.path_true[bench.ch_b] = path_b
            changes.append(bench.cycle)
        tick = bench.tick_phase + bench.tick_period * ((bench.cycle - bench.tick_phase) // 1400 + 1)
        # live records of channel 0 leave just before its first possible slot,
        # and once more while it waits, so the guard moves the slot twice
        for offset in (-12.5, 25.5, 500.5):
            bench.add_event(0, bench.tod_true(tick + offset) - bench.lat_true[0])
        if epoch == 6:
            bench.cal_active = 1 << 1
        if epoch == 9:
            bench.cal_active = 0
        await bench.run(1400)
    by_channel = {}
    for cycle, channel, code in bench.pulses:
        by_channel.setdefault(channel, []).append(code)
    for ch in channels:
        codes = by_channel[ch]
        assert codes[:8] == [lm.bitrev8(i) for i in range(8)], f"channel {ch} dither {codes[:8]}"
    assert len(by_channel[1]) < len(by_channel[0])
    check_schedule(bench, channels, guard=40, windows={1: (10, 300)},
                   b_skip=[(c, c + 2 * 1400) for c in changes])
    kinds = [kind for _, _, kind, _ in bench.decided]
    assert kinds.count(lm.SAMPLE) >= 70, kinds
    for ch in channels:
        error_ps = (bench.model.lat_use[ch] - bench.lat_true[ch]) * PS_PER_FINE
        assert abs(error_ps) < 30, f"channel {ch} latency error {error_ps:.1f} ps"


@cocotb.test()
async def collisions(dut):
    """Live events before, inside and after the gate of an injection."""
    bench = await start(dut, seed=14)
    setup_loop(bench, [2], 900)
    bench.write(lm.GATE_HALF, 2 * 136533)
    await bench.settle()
    await bench.run(900 * 3)
    outcomes = []
    for where in ("before", "inside", "after", "none", "inside"):
        count = len(bench.pulses)
        while len(bench.pulses) == count:
            await bench.run(1)
        cycle, channel, code = bench.pulses[-1]
        expected = bench.tod_true(cycle) + code * P_EXACT / 256 + bench.path_true[2]
        shift = {"before": -3.5 * lm.P_F, "inside": 0.4 * lm.P_F, "after": 3.5 * lm.P_F}.get(where)
        if shift is not None:
            bench.add_event(2, expected + shift)
        await bench.run(bench.decide_delay + 4)
        outcomes.append((where, bench.decided[-1][2], bench.decided[-1][3]))
    await bench.run(200)
    assert [kind for _, kind, _ in outcomes] == [lm.SAMPLE, lm.COLLIDE, lm.SAMPLE, lm.SAMPLE, lm.COLLIDE], outcomes
    bench.read(lm.COLLISIONS)
    bench.read(lm.SAMPLES)
    await bench.settle()
    assert bench.reg_results[-2][0] == 2
    assert bench.faults >= 2


@cocotb.test()
async def missing_and_skipped(dut):
    """Returns that never come, and slots that cannot be placed."""
    bench = await start(dut, seed=15)
    setup_loop(bench, [0, 3], 700)
    await bench.settle()
    bench.drop_returns = True
    await bench.run(700 * 4)
    bench.drop_returns = False
    # channel 3 live window covers the whole epoch, so its slot is skipped
    bench.write(lm.START + 12, 0)
    bench.write(lm.LENGTH + 12, 100000)
    await bench.run(700 * 4)
    # B enabled without B's record: its slot is skipped too
    bench.bedge_delay = None
    bench.write(lm.ENABLE, (1 << bench.ch_b) | 1)
    await bench.run(700 * 3)
    # reset in the middle of an open injection
    while not bench.model.open:
        await bench.run(1)
    await bench.reset(2)
    await bench.run(200)
    for offset in (lm.MISSING_COUNT, lm.SKIPPED):
        bench.read(offset)
    await bench.settle()
    assert bench.faults >= 8


async def tracking_run(dut, alpha_shift, beta_shift, seed):
    bench = await start(dut, seed=seed, watchdog=200000)
    bench.interpolator = Interpolator(bench.np_rng, 0.5)
    bench.jitter_ps = 3.0
    epoch = 120
    # A load more than four periods above the latencies of the last rounds
    # waits up to two rounds, so the starting latency is loaded before the
    # loop runs.
    bench.write(lm.INIT, 4 * lm.P_F)
    await bench.settle()
    await bench.run(2 * (4 * bench.n_ch + 50))
    setup_loop(bench, [0], epoch, path=2 * lm.P_F)
    bench.bedge_delay = None
    bench.decide_delay = 55
    bench.write(lm.INIT, int(bench.lat_true[0]))
    bench.write(lm.GAIN, alpha_shift | (beta_shift << 8))
    await bench.settle()
    await bench.run(bench.tick_phase - bench.cycle + 1)
    base = bench.lat_true[0]
    errors = []
    for epoch_index in range(500):
        # the latency drifts 2 ps per epoch, evenly through the epoch
        for part in range(8):
            bench.lat_true[0] = base + (epoch_index + part / 8) * 2.0 / PS_PER_FINE
            await bench.run(epoch // 8)
            errors.append((bench.model.lat_use[0] - bench.lat_true[0]) * PS_PER_FINE)
    samples = sum(1 for _, _, kind, _ in bench.decided if kind == lm.SAMPLE)
    rms = float(np.sqrt(np.mean(np.square(errors))))
    dut._log.info("ka %d kb %d: residual latency error %.2f ps rms over 500 epochs, %d samples",
                  alpha_shift, beta_shift, rms, samples)
    assert samples >= 495, f"{len(bench.pulses)} pulses {bench.pulses[:3]}, decided {bench.decided[:3]}"
    assert rms <= 4.0, f"residual {rms:.2f} ps rms"


@cocotb.test()
async def tracking_target_ka2(dut):
    """Residual latency error at ka 2, kb 5 against the 4 ps target."""
    await tracking_run(dut, 2, 5, 21)


@cocotb.test()
async def tracking_target_ka3(dut):
    """Residual latency error at ka 3, kb 7 against the 4 ps target."""
    await tracking_run(dut, 3, 7, 22)


@cocotb.test()
async def tracker_load_race(dut):
    """Host loads that meet a tracker step of the same channel, and its write."""
    bench = await start(dut, seed=16)
    setup_loop(bench, [1], 160)
    bench.bedge_delay = None
    bench.decide_delay = 40
    await bench.settle()
    for delay in range(48):
        count = len(bench.decided)
        while len(bench.decided) == count:
            await bench.run(1)
        decision_cycle = bench.decided[-1][0]
        await bench.run(decision_cycle + delay - bench.cycle)
        # odd delays load another channel, which only delays the step's write
        channel = 1 if delay % 2 == 0 else 0
        bench.write(lm.INIT + 4 * channel, int(bench.lat_true[1]) + 50 * delay)
        bench.read(lm.ESTIMATE + 4)
        bench.read(lm.DRIFT + 4)
        await bench.settle()
    assert len(bench.decided) >= 48


@cocotb.test()
async def tracker_saturation(dut):
    """Made-up samples far from the estimate drive the drift into saturation both ways."""
    bench = await start(dut, seed=17, watchdog=100000)
    setup_loop(bench, [0], 120)
    bench.bedge_delay = None
    bench.decide_delay = 45
    bench.write(lm.GAIN, 15 | (15 << 8))
    await bench.settle()
    bench.fabricate = (500, 0)
    await bench.run(120 * 45)
    bench.read(lm.DRIFT)
    bench.read(lm.LAT_USE)
    await bench.settle()
    assert bench.reg_results[-2][0] == 0x7FFFFFFF, "drift did not reach the positive limit"
    assert bench.reg_results[-1][0] >> 31, "range flag clear with the estimate past the span"
    bench.write(lm.PATH, (1 << 24) - 1)
    bench.fabricate = (0, lm.P_F)
    await bench.run(120 * 300)
    bench.read(lm.DRIFT)
    await bench.settle()
    assert bench.reg_results[-1][0] == 0x80000000, "drift did not reach the negative limit"
    # a record 600 periods after its pulse cannot be a return, so the step coasts
    bench.fabricate = (600, 0)
    await bench.run(120 * 4)
    bench.read(lm.SAMPLES)
    await bench.settle()
    assert bench.reg_results[-1][0] >= 340


@cocotb.test()
async def gate_second_boundary(dut):
    """Gate edges that fall on the other side of a second boundary from the pulse."""
    bench = await start(dut, seed=18)
    setup_loop(bench, [0], 200, path=0)
    bench.bedge_delay = None
    bench.decide_delay = 40
    bench.write(lm.GATE_HALF, 2 * lm.P_F)
    bench.write(lm.GUARD, 0)
    await bench.settle()
    await bench.run(bench.tick_phase + 200 - bench.cycle)
    for offset_ns in (-4, -3, -2, -1, 0, 1, 2, 3):
        # pulses come 8 cycles after a tick here, so the time base is moved
        # to put the next one offset_ns from a whole second
        count = len(bench.decided)
        while len(bench.decided) == count:
            await bench.run(1)
        tick = bench.tick_phase + 200 * ((bench.cycle - bench.tick_phase) // 200 + 1)
        second = (7 + len(bench.decided)) * lm.NS_PER_SEC * lm.FRAC_ONE
        bench.time_base = second + offset_ns * lm.FRAC_ONE - round((tick + 8) * P_EXACT)
        await bench.run(tick + 60 - bench.cycle)
        assert bench.pulses[-1][0] == tick + 8
    await bench.run(200)
    kinds = [kind for _, _, kind, _ in bench.decided[-8:]]
    assert kinds == [lm.SAMPLE] * 8, kinds


@cocotb.test()
async def gate_seconds_wrap(dut):
    """Gates that contain the 2^48 s wrap of the seconds, and gates that end
    next to it with a live record on its other side."""
    bench = await start(dut, seed=24, watchdog=20000)
    setup_loop(bench, [0], 200, path=0)
    bench.bedge_delay = None
    bench.decide_delay = 40
    bench.write(lm.GATE_HALF, 2 * lm.P_F)
    bench.write(lm.GUARD, 0)
    await bench.settle()
    await bench.run(bench.tick_phase + 200 - bench.cycle)
    bench.tod_offset = TIME_WRAP
    last_second = lm.SEC_MOD - 1

    # T_inj in ns from the wrap, and the live event in periods from the return
    cases = ((-4, None), (-1, None), (0, None), (2, None), (-7, 3.5), (5, -3.5))
    outcomes = []
    for offset_ns, shift in cases:
        count = len(bench.decided)
        while len(bench.decided) == count:
            await bench.run(1)
        tick = bench.tick_phase + 200 * ((bench.cycle - bench.tick_phase) // 200 + 1)
        bench.time_base = offset_ns * lm.FRAC_ONE - round((tick + 8) * P_EXACT)
        await bench.run(tick + 9 - bench.cycle)
        cycle, _, code = bench.pulses[-1]
        assert cycle == tick + 8
        live_before = len(bench.live_cycles.get(0, []))
        if shift is not None:
            bench.add_event(0, bench.tod_true(cycle) + code * P_EXACT / 256 + shift * lm.P_F)
        await bench.run(tick + 60 - bench.cycle)
        live = len(bench.live_cycles.get(0, [])) - live_before
        sides = (bench.model.gate_low >> 46, bench.model.gate_high >> 46,
                 [record["time"] >> 46 for record in bench.tagged])
        outcomes.append((offset_ns, bench.decided[-1][2], bench.decided[-1][3], live, sides))

    kinds = [(kind, tagged, live) for _, kind, tagged, live, _ in outcomes]
    assert kinds == [(lm.SAMPLE, 1, 0)] * 4 + [(lm.SAMPLE, 1, 1)] * 2, outcomes
    returns = set()
    for offset_ns, _, _, _, (low, high, tagged) in outcomes[:4]:
        assert (low, high) == (last_second, 0), f"gate of {offset_ns} ns does not contain the wrap"
        returns.update(tagged)
    assert returns == {last_second, 0}, "returns on one side of the wrap only"
    assert outcomes[4][4][:2] == (last_second, last_second), "gate before the wrap"
    assert outcomes[5][4][:2] == (0, 0), "gate after the wrap"


@cocotb.test()
async def rise_hold(dut):
    """Loads on a channel with a record every cycle: rises within the slack
    of the smallest recent latency are in use at once, larger ones one to
    two rounds later, and a load in between replaces the waiting one."""
    bench = await start(dut, seed=19)
    channel = 1
    hold = 4 * bench.n_ch + 50

    def feed(cycles):
        for cycle in range(bench.cycle + 2, bench.cycle + 2 + cycles):
            bench.add_record(cycle, channel, cycle - 12, bench.rng.randrange(lm.P_F + 1))

    async def load(value, wait):
        feed(wait + 20)
        bench.write(lm.INIT + 4 * channel, value)
        await bench.settle()
        ack = bench.ack_cycles[-1]
        await bench.run(wait)
        return ack

    def first_with(latency, after):
        return next((c for c, ch, lat in bench.corr_log
                     if ch == channel and c >= after and lat == latency), None)

    # A write is in use for records entering two cycles after its request,
    # so they leave six cycles after the acknowledge. A held rise is in use
    # after the second round end that follows its write.
    await bench.run(2 * hold + 10)
    ack = await load(2 * lm.P_F, 30)
    assert first_with(2 * lm.P_F, ack) == ack + 6, "rise within the slack not at once"
    ack = await load(6 * lm.P_F, 30)
    assert first_with(6 * lm.P_F, ack) is None, "rise past the slack in use at once"
    assert bench.lat_max_at[ack + 6] >= 6 * lm.P_F, "rise not announced to lat_max"
    ack = await load(lm.P_F, 2 * hold + 20)
    assert first_with(lm.P_F, ack) == ack + 6, "fall not at once"
    assert first_with(6 * lm.P_F, 0) is None, "replaced rise still put in use"

    ack = await load(lm.LAT_SPAN, 2 * hold + 20)
    used = first_with(lm.LAT_SPAN, ack)
    assert used is not None and ack + hold + 8 <= used <= ack + 2 * hold + 7, \
        f"held rise in use {used - ack if used else None} cycles after the acknowledge"
    assert all(bench.lat_max_at[c] >= lm.LAT_SPAN for c in range(ack + 6, used + 8))
    ack = await load(lm.LAT_SPAN - 3 * lm.P_F, 40)
    ack = await load(lm.LAT_SPAN, 40)
    assert first_with(lm.LAT_SPAN, ack) == ack + 6, "rise back within the slack not at once"
    assert bench.corr_seen > 3 * hold


@cocotb.test()
async def injection_budget(dut):
    """Every channel of the build gets its injection in each 10 us epoch.

    The decision comes 60 cycles after the pulse, more than the reorder
    buffer needs with a board path of 16 periods and lat_max at the top of
    its span, and B waits for its slot between its edges.
    """
    bench = await start(dut, seed=21)
    epoch = 4800
    channels = list(range(bench.n_ch))
    setup_loop(bench, channels, epoch)
    await bench.settle()
    bench.decide_delay = 60
    epochs = 4
    await bench.run(epoch * epochs)
    ticks = [t for t in bench.tick_cycles if t > bench.tick_cycles[0]]
    for first, last in zip(ticks, ticks[1:]):
        placed = sorted(ch for cycle, ch, _ in bench.pulses if first < cycle <= last)
        assert placed == channels, f"epoch from {first}: pulses on {placed}"
        busy = max(cycle for cycle, _, _ in bench.pulses if first < cycle <= last) - first
        assert busy < epoch // 2, f"epoch from {first}: last pulse {busy} cycles after the tick"
    check_schedule(bench, channels, guard=64, windows={})
    bench.read(lm.SKIPPED)
    await bench.settle()
    assert bench.reg_results[-1] == (0, 0)


@cocotb.test()
async def fiber_windows(dut):
    """Fiber channels with live windows around the station's marks.

    Each fiber channel sees one live record per epoch at its expected mark,
    inside its live window, and its injection must miss both the window and
    the guard after the mark.
    """
    bench = await start(dut, seed=22)
    epoch = 1600
    fibers = list(range(bench.n_in + 2, bench.n_ch))
    setup_loop(bench, fibers, epoch)
    windows = {}
    for index, ch in enumerate(fibers):
        # the first window opens before the first slot can be placed
        windows[ch] = (5 + 40 * index, 160)
        bench.write(lm.START + 4 * ch, windows[ch][0])
        bench.write(lm.LENGTH + 4 * ch, windows[ch][1])
    await bench.settle()
    bench.decide_delay = 40
    for _ in range(8):
        tick = bench.tick_phase + epoch * ((bench.cycle - bench.tick_phase) // epoch + 1)
        for ch in fibers:
            opening, length = windows[ch]
            mark = tick + opening + length // 2
            bench.add_event(ch, bench.tod_true(mark - 12.5) - bench.lat_true[ch])
        await bench.run(epoch)
    check_schedule(bench, fibers, guard=64, windows=windows)
    placed = [ch for _, ch, _ in bench.pulses]
    for ch in fibers:
        assert placed.count(ch) >= 6, f"fiber channel {ch}: {placed.count(ch)} injections"
    for ch in fibers:
        opening, length = windows[ch]
        after = [c - max(t for t in bench.tick_cycles if t < c) for c, p, _ in bench.pulses if p == ch]
        assert all(a >= opening + length for a in after[1:]), f"fiber channel {ch} slots {after}"
    kinds = [kind for _, _, kind, _ in bench.decided]
    assert kinds.count(lm.SAMPLE) >= 6 * len(fibers), kinds


@cocotb.test()
async def guard_lowered_at_tick(dut):
    """A GUARD lowered at a tick leaves the longer guard of an earlier record running.

    Channel 0 has GUARD 120 in force from the first tick and GUARD 8 from the
    next tick t0. Its live records leave in epoch cycles -9 and +4 of t0, so
    the injection of that epoch must wait for the end of the first record's
    guard. In the first epoch two records leave in consecutive cycles with
    the same guard, which must run from the second.
    """
    bench = await start(dut, seed=23)
    epoch = 4800
    bench.path_true[0] = 3 * lm.P_F
    bench.write(lm.PATH, int(bench.path_true[0]))
    bench.write(lm.ENABLE, 1)
    bench.write(lm.GUARD, 120)
    await bench.settle()
    bench.tick_period = epoch
    bench.tick_phase = bench.cycle + 10
    ticks = [bench.tick_phase, bench.tick_phase + epoch]
    guard_from = [(0, 64), (ticks[0] + 1, 120), (ticks[1] + 1, 8)]

    # A record entering in cycle i leaves in i+6. Those of t0 were sampled at
    # coarse counts t0-30 and t0-17, 15 cycles before they enter.
    leaves = []
    for tick, offsets in zip(ticks, ((2, 3), (-9, 4))):
        for offset in offsets:
            entry = bench.add_record(tick + offset - 6, 0, tick + offset - 21, 1000)
            assert entry == tick + offset - 6, "record moved to a free cycle"
            leaves.append(entry + 6)

    # GUARD 8 waits in its shadow until t0
    await bench.run(ticks[0] + 200 - bench.cycle)
    bench.write(lm.GUARD, 8)
    await bench.settle()
    await bench.run(ticks[1] + 160 - bench.cycle)

    def guard_at(cycle):
        return max((start, value) for start, value in guard_from if start <= cycle)[1]

    # Each epoch's channel is chosen in the cycle after its tick, which needs
    # the injection of the first epoch decided before t0.
    assert bench.decided and bench.decided[0][0] < ticks[1], "first injection still open at t0"
    for tick in ticks:
        slot = tick + 1 + 7
        while any(slot - 1 - guard_at(leave) <= leave <= slot - 2 for leave in leaves):
            slot += 1
        placed = [cycle for cycle, channel, _ in bench.pulses if tick < cycle <= tick + 160]
        assert placed == [slot], \
            f"injection in epoch cycles {[c - tick for c in placed]}, expected {slot - tick}"
