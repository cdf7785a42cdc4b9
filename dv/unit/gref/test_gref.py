import random

import cocotb
from cocotb.triggers import FallingEdge

from testbench import start_clock, start_watchdog

THIRDS_PER_CYCLE = 409600  # one coarse period in thirds of a fine unit
FINE_PER_NS = 65536
FINE_PER_SEC = 1_000_000_000 * FINE_PER_NS
MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1
DECIDE_CYCLES = 96
CLASSIFY_CYCLES = 7  # record presented to its EARLY or DUPLICATE count, queue idle

MODE_TRACK, MODE_ACQUIRE, MODE_HOLDOVER = 0, 1, 2

REG_CTRL, REG_STATUS, REG_CORRECTION, REG_START = 0x000, 0x004, 0x008, 0x00C
REG_WINDOW, REG_GATE, REG_GROWTH, REG_DEADLINE = 0x010, 0x014, 0x018, 0x01C
REG_LATENCY, REG_COUNTS = 0x020, 0x024
COUNTER_NAMES = ["early", "duplicate", "missing", "no_corr", "outlier", "stale", "full", "lost"]
REG_COUNTER_BASE = 0x030
LS_STATUS, LS_OFFSET, LS_RESIDUAL, LS_PREDICTED, LS_INNOVATION = 0x040, 0x041, 0x042, 0x043, 0x044
LS_HOLD_EXTRA = 0x045
LS_COUNTER_BASE = 0x048
HOLD_EXTRA_LIMIT = 1 << 46


def to_time(fine):
    sec, rest = divmod(fine, FINE_PER_SEC)
    ns, frac = divmod(rest, FINE_PER_NS)
    return (sec << 46) | (ns << 16) | frac


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def tag_stale(tag, closed):
    return signed(tag - closed, 8) <= 0


class Config:
    def __init__(self, window=6553600, gate=1310720, growth=65536, deadline=1000,
                 latency=200, hold=4, lock=4):
        self.window, self.gate, self.growth = window, gate, growth
        self.deadline, self.latency, self.hold, self.lock = deadline, latency, hold, lock

    @property
    def close(self):
        return max(self.deadline, (self.window >> 17) + 4 + self.latency)

    @property
    def start(self):
        return self.close + DECIDE_CYCLES

    @property
    def acq_end(self):
        return self.close - self.latency


class GrefModel:
    """Transaction model of doc/units/gref.rst, stepped once per cycle."""

    def __init__(self, interval_us):
        self.interval_fine = interval_us * 1000 * FINE_PER_NS
        self.interval_cycles = interval_us * 480
        self.active = Config()
        self.shadow = Config()
        self.pending = False
        self.config_error = False
        self.full_error = False
        self.mode = MODE_ACQUIRE
        self.good = self.bad = 0
        self.hold_extra = 0
        self.hold_epochs = 0
        self.force = False
        self.fifo = []  # [tag, value, write cycle]
        self.prune = None
        self.counters = dict.fromkeys(COUNTER_NAMES, 0)
        self.predicted = 0
        self.cur = None
        self.next = None
        self.tick = None  # (cycle, grid, tag, coarse)
        self.ticked = False
        self.tick_seen_from = None
        self.end_cur = None
        self.end_prev = None
        self.close_cycle = None
        self.deadline_cycle = None
        self.start_cycle = None
        self.decisions = []
        self.due_counts = []  # (cycle, counter name)

    # CONFIGURATION
    def write_config(self, **fields):
        for key, value in fields.items():
            setattr(self.shadow, key, value)
        self.pending = True

    def on_tick(self, cycle, grid, tag, coarse):
        self.tick = (cycle, grid, tag, coarse)
        self.ticked = True
        if self.pending:
            self.pending = False
            if self.shadow.start + 3200 <= self.interval_cycles:
                self.active = Config(**vars(self.shadow))
            else:
                self.config_error = True
        cfg = self.active
        self.close_cycle = cycle + cfg.close
        self.deadline_cycle = cycle + cfg.deadline
        self.start_cycle = cycle + cfg.start
        self.tick_seen_from = cycle + 2
        self.end_cur = (coarse + cfg.acq_end) & MASK32

    # CORRECTIONS
    def prune_heads(self, limit):
        while self.fifo and limit is not None and tag_stale(self.fifo[0][0], limit):
            self.fifo.pop(0)
            self.counters["stale"] += 1

    def write_correction(self, cycle, word):
        if len(self.fifo) == 16:
            self.counters["full"] += 1
            self.full_error = True
        else:
            self.fifo.append([word >> 24, signed(word, 24), cycle])
        self.prune_heads(self.prune)

    # RECORDS
    def record(self, arrival, coarse, fine, latency, time_fine):
        if self.tick is None:
            grid, after_tick = self.interval_fine, False
        elif self.close_cycle is not None:
            grid, after_tick = self.tick[1], arrival >= self.tick_seen_from
        else:
            grid, after_tick = self.tick[1] + self.interval_fine, False
        offset = time_fine - grid
        rec = {"offset": offset, "coarse": coarse, "fine": fine, "latency": latency,
               "time": time_fine, "shift": False}
        far = time_fine // FINE_PER_SEC - grid // FINE_PER_SEC not in (-1, 0, 1)
        if far:
            self.count_later(arrival, "early")
        elif self.mode == MODE_ACQUIRE:
            after_prev = self.end_prev is None or signed(coarse - self.end_prev, 32) >= 0
            beyond = after_tick and signed(coarse - self.end_cur, 32) >= 0
            half = self.interval_fine // 2
            rec["nearest"] = -1 if offset + half <= 0 else (1 if offset - half > 0 else 0)
            if after_prev and not beyond:
                self.take(arrival, "cur", rec)
            elif after_prev and beyond:
                self.take(arrival, "next", rec)
            else:
                self.count_later(arrival, "early")
        else:
            rec["nearest"] = 0
            if abs(offset) <= self.active.window + self.hold_extra:
                self.take(arrival, "cur", rec)
            else:
                self.count_later(arrival, "early")

    def take(self, arrival, slot, rec):
        if getattr(self, slot) is None:
            setattr(self, slot, rec)
        else:
            self.count_later(arrival, "duplicate")

    def count_later(self, arrival, name):
        self.due_counts.append((arrival + CLASSIFY_CYCLES, name))

    def apply_counts(self, cycle):
        # Runs after the host writes of the cycle, so an event in the cycle
        # of a clear leaves the counter at one.
        for due, name in [c for c in self.due_counts if c[0] <= cycle]:
            self.counters[name] += 1
        self.due_counts = [c for c in self.due_counts if c[0] > cycle]

    # DECISION
    def close(self):
        tick_cycle, grid, tag_k, _ = self.tick
        cfg = self.active
        acquiring = self.mode == MODE_ACQUIRE
        self.end_prev = self.end_cur if self.tick_seen_from is not None else None
        cand = self.cur
        self.cur, self.next = self.next, None
        if self.cur is not None:
            self.cur["shift"] = True
        found = cand is not None
        offset = nearest = 0
        if found:
            offset = cand["offset"] - (self.interval_fine if cand["shift"] else 0)
            nearest = cand["nearest"] - (1 if cand["shift"] else 0)
        tag = (tag_k + nearest) & 0xFF
        self.prune_heads((tag - 1) & 0xFF)
        corr = 0
        corr_found = False
        if self.fifo and self.fifo[0][0] == tag and self.fifo[0][2] <= self.deadline_cycle:
            corr = self.fifo.pop(0)[1]
            corr_found = True
        self.prune = (tag_k - 1) & 0xFF if acquiring else tag_k
        corrected = offset + corr
        residual = corrected - nearest * self.interval_fine
        innovation = corrected - signed(self.predicted, 64)
        gate_ok = abs(innovation) <= cfg.gate + self.hold_extra
        lock_ok = abs(residual) <= cfg.window
        valid = found and corr_found and (acquiring or gate_ok)
        if not found:
            self.counters["missing"] += 1
        elif not corr_found:
            self.counters["no_corr"] += 1
        elif not acquiring and not gate_ok:
            self.counters["outlier"] += 1
        window_mode = self.mode
        lock_event = holdover_event = False
        if self.mode == MODE_ACQUIRE:
            if valid and lock_ok:
                if self.good + 1 >= cfg.lock:
                    self.mode, self.good, self.bad, lock_event = MODE_TRACK, 0, 0, True
                else:
                    self.good += 1
            else:
                self.good = 0
        elif self.mode == MODE_HOLDOVER:
            if self.hold_extra < HOLD_EXTRA_LIMIT:
                self.hold_extra += cfg.growth
            self.hold_epochs = min(self.hold_epochs + 1, 0xFFFF)
            if valid:
                if self.good + 1 >= cfg.lock:
                    self.mode, self.good, self.hold_extra = MODE_ACQUIRE, 0, 0
                else:
                    self.good += 1
            else:
                self.good = 0
        else:
            if valid:
                self.bad = 0
            elif self.bad + 1 >= cfg.hold:
                self.mode, self.good, self.bad = MODE_HOLDOVER, 0, 0
                self.hold_extra, self.hold_epochs, holdover_event = cfg.growth, 0, True
            else:
                self.bad += 1
        if self.force:
            self.force = False
            self.mode, self.good, self.bad, self.hold_extra = MODE_ACQUIRE, 0, 0, 0
            lock_event = holdover_event = False
        status = (self.mode | int(valid) << 2 | int(found) << 3 | int(corr_found) << 4
                  | int(gate_ok and found) << 5 | int(lock_ok and found) << 6 | window_mode << 8
                  | tag << 16 | self.hold_epochs << 32 | self.good << 48 | self.bad << 56)
        decision = {
            "status": status,
            "offset": (corrected if found else 0) & MASK64,
            "residual": (residual if found else 0) & MASK64,
            "innovation": (innovation if found else 0) & MASK64,
            "ref": None,
            "lock_event": lock_event,
            "holdover_event": holdover_event,
            "start_cycle": self.start_cycle,
            "close_cycle": self.close_cycle,
        }
        if valid:
            decision["ref"] = (cand["coarse"], (cand["fine"] + cand["latency"] - corr) & ((1 << 26) - 1),
                               to_time(cand["time"] + corr))
        self.tick_seen_from = None
        self.prune_heads(self.prune)
        self.decisions.append(decision)
        return decision


class GrefBench:
    def __init__(self, dut, interval_us=10, coarse_start=0, tod_start_ns=4_999_950_000):
        self.dut = dut
        self.interval_us = interval_us
        self.interval_fine = interval_us * 1000 * FINE_PER_NS
        self.coarse_start = coarse_start
        self.tod_start3 = tod_start_ns * FINE_PER_NS * 3
        self.model = GrefModel(interval_us)
        self.cycle = 0
        self.records = {}
        self.reg_ops = {}
        self.ls_ops = {}
        self.reg_results = []
        self.ls_results = []
        self.refs = []
        self.starts = []
        self.events = []
        self.next_grid = -(-self.tod_start3 // (3 * self.interval_fine)) * self.interval_fine
        self.grid = 0
        self.tag = 0
        self.ls_pending = {}
        self.reg_pending = {}
        self.lost = set()  # arrival cycles of records that find the queue full
        self.mode_seen = MODE_ACQUIRE
        self.mode_changes = []  # (cycle, old, new) of gnss_mode

    # TIME
    def tod3(self, cycle):
        return self.tod_start3 + cycle * THIRDS_PER_CYCLE

    def cycle_of_time(self, fine):
        # First cycle whose time of day is at or past the given fine time.
        return max(0, -(-(3 * fine - self.tod_start3) // THIRDS_PER_CYCLE))

    async def start(self):
        dut = self.dut
        start_clock(dut.clk)
        for name in ("s_gnss_valid", "s_gnss_coarse", "s_gnss_fine", "s_gnss_latency", "s_gnss_time",
                     "coarse_count", "tod_time", "epoch_tick", "grid_time", "epoch_tag", "s_reg_req",
                     "s_reg_write", "s_reg_addr", "s_reg_wdata", "s_ls_rd", "s_ls_wr", "s_ls_addr",
                     "s_ls_wdata"):
            getattr(dut, name).value = 0
        dut.interval_us.value = self.interval_us
        dut.rst.value = 1
        for _ in range(4):
            await FallingEdge(dut.clk)

    # STIMULUS
    def pulse(self, time_fine, latency=None, delay=None, reported=None):
        # A record can report a time other than that of its pulse, as a
        # receiver does whose time the time of day has drifted away from.
        latency = random.randrange(1000, 400000) if latency is None else latency
        edge = self.cycle_of_time(time_fine + latency)
        fine = self.tod3(edge) // 3 - latency - time_fine
        arrival = edge + 3 + (random.randrange(60, 150) if delay is None else delay)
        self.records.setdefault(arrival, []).append(
            ((self.coarse_start + edge) & MASK32, fine, latency,
             time_fine if reported is None else reported))
        return arrival

    def reg(self, cycle, write, addr, data=0):
        # One access at a time, as the host interface issues them.
        while any(c in self.reg_ops for c in range(cycle - 3, cycle + 4)):
            cycle += 1
        self.reg_ops[cycle] = (write, addr, data)

    def ls(self, cycle, write, addr, data=0):
        self.ls_ops[cycle] = (write, addr, data)

    def grid_after(self, count):
        return self.next_grid + count * self.interval_fine

    def tick_cycle(self, grid):
        return self.cycle_of_time(grid)

    # CYCLE LOOP
    async def run(self, cycles, check=True):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            n = self.cycle
            self.sample(n, check)
            dut.rst.value = 0
            dut.coarse_count.value = (self.coarse_start + n) & MASK32
            tick = self.tod3(n) >= 3 * self.next_grid
            if tick:
                self.grid = self.next_grid
                self.tag = (self.grid // self.interval_fine) & 0xFF
                self.next_grid += self.interval_fine
                if n >= 1:
                    self.model.on_tick(n, self.grid, self.tag, (self.coarse_start + n) & MASK32)
            dut.epoch_tick.value = int(tick)
            dut.grid_time.value = to_time(self.grid)
            dut.epoch_tag.value = self.tag
            recs = self.records.pop(n, [])
            dut.s_gnss_valid.value = int(bool(recs))
            if recs:
                coarse, fine, latency, time_fine = recs[0]
                dut.s_gnss_coarse.value = coarse
                dut.s_gnss_fine.value = fine
                dut.s_gnss_latency.value = latency
                dut.s_gnss_time.value = to_time(time_fine)
                if n >= 1 and n in self.lost:
                    self.model.counters["lost"] += 1
                elif n >= 1:
                    self.model.record(n, coarse, fine, latency, time_fine)
            op = self.reg_ops.pop(n, None)
            dut.s_reg_req.value = int(op is not None)
            if op:
                write, addr, data = op
                dut.s_reg_write.value = int(write)
                dut.s_reg_addr.value = addr
                dut.s_reg_wdata.value = data
                if n >= 1:
                    self.reg_pending[n + 2] = (write, addr)
                    if write:
                        self.model_reg_write(n, addr, data)
            op = self.ls_ops.pop(n, None)
            dut.s_ls_rd.value = int(op is not None and not op[0])
            dut.s_ls_wr.value = int(op is not None and op[0])
            if op:
                write, addr, data = op
                dut.s_ls_addr.value = addr
                dut.s_ls_wdata.value = data & MASK64
                if n >= 1:
                    if write and addr == LS_PREDICTED:
                        self.model.predicted = data & MASK64
                    if not write:
                        self.ls_pending[n + 2] = addr
            self.model.apply_counts(n)
            if self.model.close_cycle == n and self.model.tick is not None:
                self.model.close()
                self.model.close_cycle = None
            self.cycle += 1

    def model_reg_write(self, n, addr, data):
        m = self.model
        if addr == REG_CORRECTION:
            m.write_correction(n, data)
        elif addr == REG_CTRL and data & 1:
            m.force = True
        elif addr == REG_STATUS:
            if data & (1 << 8):
                m.full_error = False
            if data & (1 << 9):
                m.config_error = False
        elif REG_COUNTER_BASE <= addr < REG_COUNTER_BASE + 32:
            m.counters[COUNTER_NAMES[(addr - REG_COUNTER_BASE) // 4]] = 0
        elif REG_WINDOW <= addr <= REG_COUNTS:
            key = {REG_WINDOW: "window", REG_GATE: "gate", REG_GROWTH: "growth",
                   REG_DEADLINE: "deadline", REG_LATENCY: "latency"}.get(addr)
            if key:
                m.write_config(**{key: data})
            else:
                m.write_config(hold=data & 0xFF, lock=(data >> 8) & 0xFF)

    def sample(self, n, check):
        dut = self.dut
        if int(dut.m_ref_valid.value):
            self.refs.append((n, int(dut.m_ref_coarse.value), int(dut.m_ref_offset.value),
                              int(dut.m_ref_time.value)))
        if int(dut.program_start.value):
            self.starts.append(n)
        if int(dut.lock_event.value):
            self.events.append((n, "lock"))
        if int(dut.holdover_event.value):
            self.events.append((n, "holdover"))
        mode = int(dut.gnss_mode.value)
        if n >= 1 and mode != self.mode_seen:
            self.mode_changes.append((n, self.mode_seen, mode))
        self.mode_seen = mode
        if n in self.reg_pending:
            write, addr = self.reg_pending.pop(n)
            assert int(dut.s_reg_ack.value) == 1, f"no register ack at cycle {n}"
            self.reg_results.append((addr, write, int(dut.s_reg_rdata.value), int(dut.s_reg_err.value)))
        elif check:
            assert int(dut.s_reg_ack.value) == 0, f"unexpected ack at cycle {n}"
        if n in self.ls_pending:
            self.ls_results.append((self.ls_pending.pop(n), int(dut.s_ls_rdata.value)))
        elif check:
            assert int(dut.s_ls_rdata.value) == 0, f"load/store data outside a read at cycle {n}"

    # EPOCH CHECK
    async def read_ls(self, addr):
        self.ls(self.cycle, False, addr)
        await self.run(3)
        got_addr, value = self.ls_results.pop(0)
        assert got_addr == addr
        return value

    async def read_reg(self, addr):
        # Acknowledges of earlier writes (corrections of a plan) are dropped.
        self.reg_results.clear()
        self.reg(self.cycle, False, addr)
        while self.reg_results == []:
            await self.run(1)
        got_addr, _, value, err = self.reg_results.pop(0)
        assert got_addr == addr
        return value, err

    async def write_reg(self, addr, data):
        self.reg_results.clear()
        self.reg(self.cycle, True, addr, data)
        while self.reg_results == []:
            await self.run(1)
        self.reg_results.pop(0)

    async def check_epoch(self, label=""):
        m = self.model
        decision = m.decisions[-1]
        status = await self.read_ls(LS_STATUS)
        assert status == decision["status"], f"{label} status {status:#x}, expected {decision['status']:#x}"
        for addr, key in ((LS_OFFSET, "offset"), (LS_RESIDUAL, "residual"), (LS_INNOVATION, "innovation")):
            value = await self.read_ls(addr)
            assert value == decision[key], f"{label} {key} {signed(value, 64)}, expected {signed(decision[key], 64)}"
        for index, name in enumerate(COUNTER_NAMES):
            value = await self.read_ls(LS_COUNTER_BASE + index)
            assert value == m.counters[name], f"{label} counter {name} {value}, expected {m.counters[name]}"
        refs = [r for r in self.refs if decision["close_cycle"] < r[0] < decision["start_cycle"]]
        if decision["ref"] is None:
            assert not refs, f"{label} unexpected reference {refs}"
        else:
            assert len(refs) == 1, f"{label} references {refs}"
            assert refs[0][1:] == decision["ref"], f"{label} reference {refs[0][1:]}, expected {decision['ref']}"
        assert decision["start_cycle"] in self.starts, f"{label} no program start at {decision['start_cycle']}"
        # gnss_mode holds the mode left by the decision, and it moved only
        # between this epoch's close and its program start.
        assert self.mode_seen == m.mode, f"{label} gnss_mode {self.mode_seen}, expected {m.mode}"
        for cycle, old, new in self.mode_changes:
            assert decision["close_cycle"] < cycle <= decision["start_cycle"], \
                f"{label} gnss_mode moved {old} to {new} at cycle {cycle} outside the decision"
        self.mode_changes.clear()

    async def run_epoch(self, plan, label=""):
        """Run one epoch from just after a program start to just after the next one."""
        m = self.model
        grid = self.next_grid
        tag = (grid // self.interval_fine) & 0xFF
        tick = self.tick_cycle(grid)
        for action in plan:
            kind = action[0]
            if kind == "pulse":
                self.pulse(grid + action[1], delay=action[2] if len(action) > 2 else None)
            elif kind == "corr":
                rel = action[3] if len(action) > 3 else 0
                self.reg(max(tick + action[2], self.cycle + 1), True, REG_CORRECTION,
                         (((tag + rel) & 0xFF) << 24) | (action[1] & 0xFFFFFF))
            elif kind == "predict":
                self.ls(self.cycle + 1, True, LS_PREDICTED, action[1])
        await self.run(tick + 1 - self.cycle)
        await self.run(m.start_cycle + 2 - self.cycle)
        await self.check_epoch(label)
        return m.decisions[-1]


async def open_bench(dut, **kwargs):
    bench = GrefBench(dut, **kwargs)
    await bench.start()
    await bench.run(1)
    return bench


def saw():
    return random.randrange(-600000, 600000)


@cocotb.test()
async def tracking_cases(dut):
    """Lock, then every case of the epoch table, holdover and the return to lock."""
    start_watchdog(dut.clk, 400000)
    random.seed(11)
    bench = await open_bench(dut)
    m = bench.model
    await bench.write_reg(REG_DEADLINE, 700)
    await bench.write_reg(REG_COUNTS, (3 << 8) | 3)
    await bench.write_reg(REG_GROWTH, 20 * FINE_PER_NS)
    phase = 40 * FINE_PER_NS
    bench.ls(bench.cycle + 1, True, LS_PREDICTED, phase)
    await bench.run(4)

    async def good_epoch(label, offset=phase, corr_at=-200, predict=phase):
        noise = saw()
        plan = [("pulse", offset + noise), ("corr", -noise, corr_at)]
        if predict is not None:
            plan.append(("predict", predict))
        return await bench.run_epoch(plan, label)

    # ACQUISITION TO TRACKING
    for index in range(6):
        await good_epoch(f"acquire {index}")
    assert m.mode == MODE_TRACK, "no lock after six good epochs"
    assert any(kind == "lock" for _, kind in bench.events)

    # TRACKING CASES
    await good_epoch("track", predict=phase)
    noise = saw()
    await bench.run_epoch([("pulse", -3000 * FINE_PER_NS), ("pulse", phase + noise), ("corr", -noise, 100),
                           ("predict", phase)], "early")
    noise = saw()
    await bench.run_epoch([("pulse", phase + noise), ("pulse", phase + 20 * FINE_PER_NS),
                           ("corr", -noise, -50)], "duplicate")
    noise = saw()
    await bench.run_epoch([("pulse", phase + noise), ("corr", -noise, 650)], "correction after its pulse")
    await good_epoch("track 2")
    await bench.run_epoch([("corr", 0, 10)], "missing pulse")
    await good_epoch("track 3")
    noise = saw()
    await bench.run_epoch([("pulse", phase + noise)], "missing correction")
    await good_epoch("track 4")
    noise = saw()
    await bench.run_epoch([("pulse", phase + noise), ("corr", -noise, 900)], "correction after the deadline")
    await good_epoch("track 5")
    assert m.mode == MODE_TRACK
    noise = saw()
    await bench.run_epoch([("pulse", phase + 45 * FINE_PER_NS + noise), ("corr", -noise, 0)], "outlier")
    await good_epoch("track 6")
    assert m.mode == MODE_TRACK

    # STALE TAG AND FULL FIFO
    await bench.run_epoch([("corr", 5, 200, -3)], "stale tag")
    assert m.counters["stale"] >= 1
    for index in range(17):
        bench.reg(bench.cycle + 1 + 4 * index, True, REG_CORRECTION, ((m.tick[2] + 1) & 0xFF) << 24)
    await bench.run(80)
    bench.reg_results.clear()
    value, _ = await bench.read_reg(REG_STATUS)
    assert value >> 8 & 1 == 1, "full error not reported"
    assert m.counters["full"] == 1
    await bench.write_reg(REG_STATUS, 1 << 8)

    # HOLDOVER AFTER H INVALID EPOCHS
    for index in range(4):
        await bench.run_epoch([], f"outage {index}")
    assert m.mode == MODE_HOLDOVER
    assert any(kind == "holdover" for _, kind in bench.events)

    # RETURN THROUGH ACQUISITION
    drift = 130 * FINE_PER_NS
    for index in range(12):
        await good_epoch(f"return {index}", offset=drift if m.mode != MODE_TRACK else phase, predict=drift)
        drift = phase if m.mode == MODE_ACQUIRE else drift
        extra = await bench.read_ls(LS_HOLD_EXTRA)
        assert extra == m.hold_extra, f"holdover widening {extra}, expected {m.hold_extra}"
    assert m.mode == MODE_TRACK
    assert sum(1 for _, kind in bench.events if kind == "lock") == 2


@cocotb.test()
async def acquisition_phases(dut):
    """Pulses at phases spread over the whole interval, including just before S."""
    start_watchdog(dut.clk, 600000)
    random.seed(12)
    bench = await open_bench(dut)
    m = bench.model
    await bench.write_reg(REG_DEADLINE, 400)
    await bench.write_reg(REG_COUNTS, (200 << 8) | 4)
    await bench.run_epoch([], "settle")
    cfg = m.active
    interval_cycles = m.interval_cycles
    period_ns = 25 / 12
    boundary = (cfg.start - (cfg.latency + DECIDE_CYCLES)) * period_ns
    phases_ns = [boundary - 6, boundary - 1.5, boundary + 1.5, boundary + 6]
    phases_ns += [random.uniform(-interval_cycles * period_ns / 2, interval_cycles * period_ns / 2) for _ in range(14)]
    found = 0
    for index, phase_ns in enumerate(phases_ns):
        phase = int(phase_ns * FINE_PER_NS)
        for repeat in range(3):
            noise = saw()
            grid_offset = phase + noise
            plan = [("pulse", grid_offset, 40), ("corr", -noise, 100)]
            decision = await bench.run_epoch(plan, f"phase {phase_ns:.1f} ns")
            found += decision["status"] >> 3 & 1
    assert found >= len(phases_ns) * 3 - 6, f"only {found} epochs found their pulse"


@cocotb.test()
async def config_check(dut):
    """A configuration with S + 3200 above the interval is refused and the old one kept."""
    start_watchdog(dut.clk, 100000)
    bench = await open_bench(dut)
    m = bench.model
    await bench.write_reg(REG_DEADLINE, 1500)
    await bench.run_epoch([], "apply")
    start, _ = await bench.read_reg(REG_START)
    assert start == 1500 + DECIDE_CYCLES and m.active.start == start
    await bench.write_reg(REG_DEADLINE, 1505)
    await bench.run_epoch([], "refuse")
    start, _ = await bench.read_reg(REG_START)
    assert start == 1500 + DECIDE_CYCLES, "refused configuration was applied"
    status, _ = await bench.read_reg(REG_STATUS)
    assert status >> 9 & 1 == 1, "refusal not reported"
    deadline, _ = await bench.read_reg(REG_DEADLINE)
    assert deadline == 1505
    await bench.write_reg(REG_STATUS, 1 << 9)
    status, _ = await bench.read_reg(REG_STATUS)
    assert status >> 9 & 1 == 0
    _, err = await bench.read_reg(0x3F0)
    assert err == 1, "unmapped offset answered without error"


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in the middle of an epoch, then an access in the first cycles after it."""
    start_watchdog(dut.clk, 200000)
    random.seed(13)
    bench = await open_bench(dut)
    phase = 30 * FINE_PER_NS
    for index in range(3):
        noise = saw()
        await bench.run_epoch([("pulse", phase + noise), ("corr", -noise, 0)], f"before {index}")
    noise = saw()
    bench.pulse(bench.next_grid + phase + noise)
    bench.reg(bench.cycle + 5, True, REG_CORRECTION, 0x12000000)
    await bench.run(bench.tick_cycle(bench.next_grid) + 80 - bench.cycle)

    # RESET
    dut.rst.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk)
    bench2 = GrefBench(dut, coarse_start=0x1234, tod_start_ns=7_000_000_000 - 33_000)
    bench2.reg_ops[0] = (False, REG_START, 0)
    bench2.reg_ops[1] = (False, REG_START, 0)
    await bench2.run(5, check=False)
    assert len(bench2.reg_results) == 1, "access in the first cycle after reset was answered"
    assert bench2.reg_results.pop(0)[2] == 1096
    for index in range(7):
        noise = saw()
        await bench2.run_epoch([("pulse", phase + noise), ("corr", -noise, 0)], f"after {index}")
    assert bench2.model.mode == MODE_TRACK


async def lock(bench, phase, epochs=3):
    for index in range(epochs):
        noise = saw()
        await bench.run_epoch([("pulse", phase + noise), ("corr", -noise, -200), ("predict", phase)],
                              f"lock {index}")
    assert bench.model.mode == MODE_TRACK, "no lock"


@cocotb.test()
async def correction_deadline(dut):
    """Corrections at and just after the deadline while the window is still open."""
    start_watchdog(dut.clk, 200000)
    random.seed(14)
    bench = await open_bench(dut)
    m = bench.model
    await bench.write_reg(REG_DEADLINE, 150)
    await bench.write_reg(REG_COUNTS, (2 << 8) | 3)
    phase = 40 * FINE_PER_NS
    await bench.run_epoch([], "apply")
    assert m.active.close > m.active.deadline + 50
    await lock(bench, phase)

    noise = saw()
    decision = await bench.run_epoch([("pulse", phase + noise), ("corr", -noise, 150)], "at the deadline")
    assert decision["status"] >> 4 & 1 == 1, "correction at the deadline not taken"
    noise = saw()
    decision = await bench.run_epoch([("pulse", phase + noise, 40), ("corr", -noise, 151)],
                                     "one cycle after the deadline")
    assert decision["status"] >> 4 & 1 == 0, "correction after the deadline taken"
    assert m.counters["no_corr"] == 1 and m.counters["stale"] == 1
    noise = saw()
    await bench.run_epoch([("pulse", phase + noise), ("corr", -noise, 100)], "after the late one")
    assert m.mode == MODE_TRACK


@cocotb.test()
async def force_acquire(dut):
    """CTRL.ACQUIRE from tracking and from holdover, then a new lock."""
    start_watchdog(dut.clk, 300000)
    random.seed(15)
    bench = await open_bench(dut)
    m = bench.model
    await bench.write_reg(REG_COUNTS, (2 << 8) | 2)
    await bench.write_reg(REG_GROWTH, 5 * FINE_PER_NS)
    phase = 25 * FINE_PER_NS
    await bench.run_epoch([], "apply")
    await lock(bench, phase)

    # FROM TRACKING
    await bench.write_reg(REG_CTRL, 1)
    value, _ = await bench.read_reg(REG_CTRL)
    assert value == 1, "ACQUIRE not pending"
    events_before = len(bench.events)
    noise = saw()
    await bench.run_epoch([("pulse", phase + noise), ("corr", -noise, -100)], "forced from tracking")
    assert m.mode == MODE_ACQUIRE
    assert len(bench.events) == events_before, "forced acquisition raised an event"
    value, _ = await bench.read_reg(REG_CTRL)
    assert value == 0, "ACQUIRE still pending after the decision"
    await lock(bench, phase, epochs=2)

    # FROM HOLDOVER
    for index in range(3):
        await bench.run_epoch([], f"outage {index}")
    assert m.mode == MODE_HOLDOVER and m.hold_extra > 0
    await bench.write_reg(REG_CTRL, 1)
    await bench.run_epoch([], "forced from holdover")
    assert m.mode == MODE_ACQUIRE and m.hold_extra == 0
    extra = await bench.read_ls(LS_HOLD_EXTRA)
    assert extra == 0, f"holdover widening {extra} after a forced acquisition"
    await lock(bench, phase, epochs=2)


@cocotb.test()
async def counter_clear_meets_event(dut):
    """A counter clear one cycle before, in and after the cycle of an EARLY event."""
    start_watchdog(dut.clk, 200000)
    random.seed(16)
    bench = await open_bench(dut)
    m = bench.model
    await bench.write_reg(REG_COUNTS, (2 << 8) | 2)
    phase = 20 * FINE_PER_NS
    await bench.run_epoch([], "apply")
    await lock(bench, phase, epochs=2)
    for delta in (-1, 0, 1, 0, 2, -2):
        grid = bench.next_grid
        arrival = bench.pulse(grid - 3000 * FINE_PER_NS, delay=80)
        bench.reg(arrival + CLASSIFY_CYCLES + delta, True, REG_COUNTER_BASE, 0)
        noise = saw()
        await bench.run_epoch([("pulse", grid + phase + noise), ("corr", -noise, 50)], f"clear at {delta:+d}")
        assert m.counters["early"] == (1 if delta <= 0 else 0)
        value, _ = await bench.read_reg(REG_COUNTER_BASE)
        assert value == m.counters["early"], f"EARLY {value} after a clear at {delta:+d}"


@cocotb.test()
async def queue_overflow(dut):
    """A burst of records while a decision holds the input queue: seven wait and the rest are lost."""
    start_watchdog(dut.clk, 200000)
    random.seed(17)
    bench = await open_bench(dut)
    m = bench.model
    await bench.write_reg(REG_COUNTS, (2 << 8) | 2)
    phase = 20 * FINE_PER_NS
    await bench.run_epoch([], "apply")
    await lock(bench, phase, epochs=2)
    grid = bench.next_grid
    tick = bench.tick_cycle(grid)
    close = tick + m.active.close
    for index in range(12):
        arrival = close + 2 + index
        time_fine = grid + 500 * FINE_PER_NS + index * 64
        edge = bench.cycle_of_time(time_fine + 1000)
        bench.pulse(time_fine, latency=1000, delay=arrival - edge - 3)
        if index >= 7:
            bench.lost.add(arrival)
    noise = saw()
    await bench.run_epoch([("pulse", grid + phase + noise), ("corr", -noise, 50)], "burst after the close")
    noise = saw()
    await bench.run_epoch([("pulse", bench.next_grid + phase + noise), ("corr", -noise, 50)], "after the burst")
    assert m.counters["lost"] == 5 and m.counters["early"] >= 7
    value, _ = await bench.read_reg(REG_COUNTER_BASE + 28)
    assert value == 5, f"LOST {value}"


async def enter_holdover(bench, extra, epochs):
    """One missing pulse in tracking with H = 1, then the widening and the
    holdover count of a holdover already that long."""
    m = bench.model
    await bench.run_epoch([], "outage")
    assert m.mode == MODE_HOLDOVER
    # Testbench action, not a feature of the unit: the widening needs some
    # 16,000 epochs at the largest GROWTH to reach its limit, so the state of
    # a long holdover is written into the decision's registers and into the
    # bench model. Each widening written is a sum of GROWTH values that the
    # holdover count written with it allows.
    bench.dut.u_decide.hold_extra_reg.value = extra
    bench.dut.u_decide.hold_epochs_reg.value = epochs
    m.hold_extra, m.hold_epochs = extra, epochs
    value = await bench.read_ls(LS_HOLD_EXTRA)
    assert value == extra, f"holdover widening {value} after the write, expected {extra}"


async def widening_epoch(bench, gate_sign, outside, label):
    """A record just outside the window and one on its edge, the candidate,
    whose innovation lies on the gate's edge or one fine unit beyond it."""
    m = bench.model
    cfg = m.active
    extra = m.hold_extra
    reach = cfg.window + extra
    grid = bench.next_grid
    bench.pulse(grid + 20 * FINE_PER_NS, delay=40, reported=grid + reach + 1)
    bench.pulse(grid + 400 * FINE_PER_NS, delay=40, reported=grid - reach)
    correction = saw()
    innovation = gate_sign * (cfg.gate + extra + int(outside))
    predicted = -reach + correction - innovation
    early = m.counters["early"]
    decision = await bench.run_epoch([("corr", correction, -200), ("predict", predicted)],
                                     f"{label}, widening {extra}")
    assert m.counters["early"] == early + 1
    assert decision["status"] >> 5 & 1 == int(not outside)
    value = await bench.read_ls(LS_HOLD_EXTRA)
    assert value == m.hold_extra, f"{label}: holdover widening {value}, expected {m.hold_extra}"


@cocotb.test()
async def holdover_widening_limit(dut):
    """The widening grows while below 2^46 and is held from there, at the largest GROWTH."""
    start_watchdog(dut.clk, 150000)
    random.seed(18)
    # With grid times half a second past a whole second, a record about a
    # second off the grid either way still has seconds within one of the
    # grid's.
    bench = await open_bench(dut, tod_start_ns=5_499_950_000)
    m = bench.model
    growth = MASK32
    await bench.write_reg(REG_COUNTS, (2 << 8) | 1)
    await bench.write_reg(REG_GROWTH, growth)
    phase = 30 * FINE_PER_NS
    await bench.run_epoch([], "apply")
    await lock(bench, phase)

    # UP TO THE LARGEST WIDENING
    await enter_holdover(bench, HOLD_EXTRA_LIMIT - 1 - 2 * growth, 0xFFFE)
    await widening_epoch(bench, -1, False, "below the limit")
    assert m.hold_extra == HOLD_EXTRA_LIMIT - growth - 1
    await widening_epoch(bench, 1, True, "to one below the limit")
    assert m.hold_extra == HOLD_EXTRA_LIMIT - 1
    await widening_epoch(bench, 1, False, "across the limit")
    assert m.hold_extra == HOLD_EXTRA_LIMIT + growth - 1
    await widening_epoch(bench, -1, True, "held above the limit")
    assert m.hold_extra == HOLD_EXTRA_LIMIT + growth - 1 and m.hold_epochs == 0xFFFF

    # EXACTLY AT THE LIMIT
    await bench.write_reg(REG_CTRL, 1)
    await bench.run_epoch([], "forced acquisition")
    await lock(bench, phase)
    await enter_holdover(bench, HOLD_EXTRA_LIMIT - growth, 20000)
    await widening_epoch(bench, 1, False, "onto the limit")
    assert m.hold_extra == HOLD_EXTRA_LIMIT
    await widening_epoch(bench, -1, True, "held at the limit")
    assert m.hold_extra == HOLD_EXTRA_LIMIT and m.mode == MODE_HOLDOVER
