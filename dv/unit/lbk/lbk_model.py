from collections import deque

from timebase import fine_difference

P_F = 136533
LAT_SPAN = 16 * P_F
GATE_HALF_MAX = 273066
HALF_PERIOD = 68266
NS_PER_SEC = 10**9
FRAC_ONE = 1 << 16
SEC_MOD = 1 << 48
WORD_MAX = (1 << 31) - 1
WORD_MIN = -(1 << 31)
COUNT_MAX = (1 << 32) - 1
B_SPACING = 48
PREP_CYCLES = 6
B_CALC_CYCLES = 18
TRACK_CYCLES = 12
CORR_LATENCY = 6
GATE_DELAY = 4
RISE_SLACK = 4 * P_F

SAMPLE, COLLIDE, MISSING = 0, 1, 2

# Register map (byte offsets in the window)
ENABLE, GAIN, GATE_HALF, GUARD, STATUS, LAT_MAX = 0x00, 0x04, 0x08, 0x0C, 0x10, 0x14
SAMPLES, COLLISIONS, MISSING_COUNT, SKIPPED = 0x20, 0x24, 0x28, 0x2C
PATH, START, LENGTH, INIT, ESTIMATE, DRIFT, LAT_USE = 0x080, 0x100, 0x180, 0x200, 0x280, 0x300, 0x380


def bitrev8(value):
    return int(f"{value & 0xFF:08b}"[::-1], 2)


def time_to_fine(word):
    frac = word & 0xFFFF
    ns = (word >> 16) & ((1 << 30) - 1)
    sec = word >> 46
    return (sec * NS_PER_SEC + ns) * FRAC_ONE + frac


def fine_to_time(fine):
    ns_total, frac = divmod(fine, FRAC_ONE)
    sec, ns = divmod(ns_total, NS_PER_SEC)
    return ((sec % SEC_MOD) << 46) | (ns << 16) | frac


def rnd(value, shift):
    return value if shift == 0 else (value + (1 << (shift - 1))) >> shift


def sat32(value):
    return max(WORD_MIN, min(WORD_MAX, value))


def to_signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def tracker_step(estimate, drift, measure, alpha_shift, beta_shift):
    """One alpha-beta step; measure None coasts. Returns the new state."""
    predict = sat32(estimate + rnd(drift, beta_shift))
    if measure is None:
        new_estimate, new_drift = predict, drift
    else:
        residual = sat32(measure - predict)
        new_estimate = sat32(predict + rnd(residual, alpha_shift))
        new_drift = sat32(drift + residual)
    live = new_estimate + rnd(new_drift, beta_shift + 1)
    lat = min(max(live, 0), LAT_SPAN)
    return new_estimate, new_drift, lat, live != lat


def slot_offset(code):
    return (code * P_F + 128) >> 8


class LbkModel:
    """Cycle model of skd_lbk written from the unit notes."""

    def __init__(self, n_in, n_fib):
        self.n_in = n_in
        self.n_fib = n_fib
        self.n_ch = n_in + 2 + n_fib
        self.ch_b = n_in + 1
        self.rise_hold = 4 * self.n_ch + 50
        self.cycle = 0
        self.prev_rst = 1
        self.reset()

    # STATE
    def reset(self):
        n = self.n_ch
        self.enable_shadow = 0
        self.gain_shadow = (2, 5)
        self.gate_half_shadow = 136533
        self.guard_shadow = 64
        self.path_shadow = [0] * n
        self.start_shadow = [0] * n
        self.length_shadow = [0] * n
        self.gains = (2, 5)
        self.gate_half = 136533
        self.guard = 64
        self.path = [0] * n
        self.start = [0] * n
        self.length = [0] * n
        self.init = [0] * n
        self.counters = {SAMPLES: 0, COLLISIONS: 0, MISSING_COUNT: 0, SKIPPED: 0}
        self.counter_events = deque()  # (cycle, register, amount)
        self.estimate = [0] * n
        self.drift = [0] * n
        self.lat_use = [0] * n
        self.lat_range = [False] * n
        # latency writes: announced at once, in use once within the slack of
        # the smallest latency announced over the last rounds
        self.announce = [0] * n
        self.announce_range = [False] * n
        self.rise_pending = [False] * n
        self.recent = [RISE_SLACK] * n      # floors of the current and the last round
        self.older = [RISE_SLACK] * n
        self.round = 0
        self.last_write = None              # (channel, written latency plus the slack)
        # record path
        self.records = deque()  # (output cycle, fields)
        self.gate_history = {}
        # schedule
        self.tick_cycle = None
        self.pending = set()
        self.candidate = None
        self.search_from = None
        self.b_wait = False
        self.inject_count = [0] * n
        self.pulse_at = None  # (cycle, channel, code)
        self.open = False
        self.open_channel = 0
        self.gate_valid = False
        self.gate_from = None
        self.gate_low = 0
        self.gate_high = 0
        self.inject = None
        self.guard_end = [0] * n  # first decision cycle clear of every live record's guard
        self.b_seen = False
        self.b_fine = 0
        self.phase = 0
        self.phase_known = False
        self.fault_at = set()
        # tracker
        self.sample_queue = deque()  # (ready cycle, channel, value)
        self.coast_queue = []  # (ready cycle, channel)
        self.op = None
        # registers
        self.reg_pending = None
        self.reg_response = None
        self.lat_max_floor = deque()

    # INPUTS ARE A DICT OF PORT VALUES; RETURNS THE EXPECTED OUTPUTS OF THIS CYCLE
    def step(self, inp):
        c = self.cycle
        rst = inp["rst"]
        accept = not rst and not self.prev_rst
        out = self.outputs(c, rst)
        if rst:
            self.reset()
        else:
            self.advance(c, inp, accept)
        self.prev_rst = rst
        self.cycle += 1
        return out

    def outputs(self, c, rst):
        out = {"lbk_pulse": 0, "lbk_sel": 0, "lbk_fine": 0, "m_corr": None,
               "lbk_fault": 0, "ack": None}
        # the pulse outputs are registers and keep a pulse decided before reset
        if self.pulse_at and self.pulse_at[0] == c:
            out["lbk_pulse"] = 1
            out["lbk_sel"] = 1 << self.pulse_at[1]
            out["lbk_fine"] = self.pulse_at[2]
        if not rst:
            if self.records and self.records[0][0] == c:
                out["m_corr"] = self.records[0][1]
            out["lbk_fault"] = int(c in self.fault_at)
            if self.reg_response and self.reg_response[0] == c:
                out["ack"] = self.reg_response[1:]
        out["gate_active"] = int(self.gate_valid)
        out["gate_end_time"] = self.gate_high if self.gate_valid else None
        out["lat_use"] = list(self.lat_use)
        out["lat_announce"] = list(self.announce)
        return out

    def advance(self, c, inp, accept):
        tick = bool(accept and inp["epoch_tick"])
        self.open_now = self.open
        self.b_seen_now = self.b_seen
        self.phase_now = self.phase
        self.phase_known_now = self.phase_known
        self.load = None
        self.track_write = None
        self.load_now = None
        self.clear_now = None
        snapshot = None
        if tick:
            snapshot = (self.enable_shadow, self.gain_shadow, self.gate_half_shadow,
                        self.guard_shadow, list(self.path_shadow), list(self.start_shadow),
                        list(self.length_shadow))

        live_now = None
        if self.records and self.records[0][0] == c:
            record = self.records.popleft()[1]
            if not record["gate"] and not record["cal"] and record["channel"] < self.n_ch:
                live_now = record["channel"]
        if self.pulse_at and self.pulse_at[0] == c:
            base = time_to_fine(inp["tod_time"])
            self.inject["coarse"] = inp["coarse_count"]
            self.gate_low = fine_to_time(base + self.inject["low"])
            self.gate_high = fine_to_time(base + self.inject["high"])
        self.fault_at.discard(c)

        # gate state as seen by a record in stage 5 this cycle
        self.gate_history[c] = (self.gate_valid, self.open_channel, self.gate_low, self.gate_high)
        self.gate_history.pop(c - 8, None)

        self.advance_registers(c, inp, accept)
        self.advance_records(c, inp, accept)
        self.advance_schedule(c, inp, accept, tick, snapshot)
        self.advance_tracker(c)
        self.advance_counters(c)

        # writes at the edge that ends this cycle
        write = None
        if self.load is not None:
            index, value = self.load
            self.estimate[index] = value
            self.drift[index] = 0
            write = (index, min(value, LAT_SPAN), value > LAT_SPAN, value)
        elif self.track_write is not None:
            index, estimate, drift, lat, rng = self.track_write
            self.estimate[index] = estimate
            self.drift[index] = drift
            write = (index, lat, rng, lat)
        self.advance_latency(write)
        if live_now is not None:
            self.guard_end[live_now] = max(self.guard_end[live_now], c + 1 + self.guard)
        if snapshot is not None:
            (_, self.gains, self.gate_half, self.guard, self.path, self.start,
             self.length) = snapshot

    # RECORD PATH
    def advance_records(self, c, inp, accept):
        # records whose stage-5 compare is in this cycle take the gate seen now
        for out_cycle, record in self.records:
            if out_cycle == c + 2 and "gate" not in record:
                valid, channel, low, high = self.gate_history[c]
                t = time_to_fine(record["time"])
                inside = (fine_difference(t, time_to_fine(low)) >= 0
                          and fine_difference(time_to_fine(high), t) >= 0)
                record["gate"] = int(valid and channel == record["channel"] and not record["cal"]
                                     and inside)
        if accept and inp["s_fine_valid"]:
            ch = inp["s_fine_channel"]
            lat = self.lat_use[ch] if ch < self.n_ch else 0
            rng = self.lat_range[ch] if ch < self.n_ch else False
            record = {
                "channel": ch, "code": inp["s_fine_code"], "cal": inp["s_fine_cal"],
                "coarse": inp["s_fine_coarse"], "fine": inp["s_fine_fine"],
                "uncal": inp["s_fine_uncal"], "latency": lat, "lat_range": int(rng),
                "time": fine_to_time(time_to_fine(inp["s_fine_time"]) - lat),
            }
            self.records.append((c + CORR_LATENCY, record))

    # SCHEDULE
    def window_hit(self, ch, slot_cycle):
        k = slot_cycle - self.tick_cycle
        return self.start[ch] <= k < self.start[ch] + self.length[ch]

    def guard_free(self, ch, c):
        return c >= self.guard_end[ch]

    def advance_schedule(self, c, inp, accept, tick, snapshot):
        n = self.n_ch
        # B's phase count
        if accept and inp["s_bedge_valid"]:
            age = (inp["coarse_count"] - inp["s_bedge_coarse"]) & 0xFFFFFFFF
            self.b_seen = True
            self.b_fine = inp["s_bedge_fine"]
            self.phase = age & 0xFFF
            self.phase_known = age < 4096
            b_event = True
        else:
            b_event = False
            self.phase = self.phase - 47 if self.phase >= 47 else self.phase + 1

        # decision
        decision = accept and inp["s_decision_valid"] and self.open
        if decision:
            kind = inp["s_decision_kind"]
            ch = self.open_channel
            self.open = False
            self.gate_valid = False
            self.gate_from = None
            if kind != SAMPLE:
                self.fault_at.add(c + 1)
            if kind == SAMPLE:
                self.counter_events.append((c + 1, SAMPLES, 1))
                delta = (inp["s_decision_coarse"] - self.inject["coarse"]) & 0xFFFFFFFF
                if delta < 512:
                    value = delta * P_F - inp["s_decision_fine"] - self.inject["offset"]
                    self.sample_queue.append((c + 6, ch, to_signed32(value)))
                else:
                    self.coast_queue.append((c + 6, ch))
            else:
                self.counter_events.append((c + 1, COLLISIONS if kind == COLLIDE else MISSING_COUNT, 1))
                self.coast_queue.append((c + 2, ch))
        elif self.gate_from == c:
            self.gate_valid = self.open
            self.gate_from = None

        if tick:
            skipped = set(self.pending)
            if self.candidate is not None:
                skipped.add(self.candidate)
            if skipped:
                self.fault_at.add(c + 1)
                self.counter_events.append((c + 1, SKIPPED, len(skipped)))
                for ch in skipped:
                    self.coast_queue.append((c + 2, ch))
            self.pending = {ch for ch in range(n) if (snapshot[0] >> ch) & 1}
            self.candidate = None
            self.tick_cycle = c
            if not b_event:
                self.b_seen = False
            return

        if self.candidate is None:
            if self.pending and not self.open_now:
                ch = min(self.pending)
                self.pending.discard(ch)
                if (inp["cal_active"] >> ch) & 1:
                    self.coast_queue.append((c + 2, ch))
                else:
                    self.candidate = ch
                    self.search_from = c + PREP_CYCLES
                    self.b_wait = ch == self.ch_b
                    self.code = bitrev8(self.inject_count[ch])
                    self.offset = slot_offset(self.code) + self.path[ch]
            return

        ch = self.candidate
        if self.b_wait:
            # B waits for this epoch's record, then computes its target phase
            if c >= self.search_from and self.b_seen_now:
                self.b_wait = False
                self.search_from = c + B_CALC_CYCLES
                self.b_calc_start = c + 1
            return
        if ch == self.ch_b and c == self.b_calc_start + 1:
            total = self.offset + self.b_fine + self.lat_use[self.ch_b] + HALF_PERIOD
            k = total // P_F
            self.b_target = (22 - k) % B_SPACING
        if c < self.search_from:
            return
        slot = c + 1
        if self.window_hit(ch, slot):
            return
        if ch == self.ch_b:
            settled = self.phase_known_now and self.phase_now < 48
            if not (settled and self.phase_now % 64 == self.b_target):
                return
        elif not self.guard_free(ch, c):
            return
        # fire
        self.pulse_at = (slot, ch, self.code)
        self.inject_count[ch] = (self.inject_count[ch] + 1) & 0xFF
        self.open = True
        self.open_channel = ch
        self.candidate = None
        gate_half = self.gate_half
        self.inject = {"offset": self.offset, "low": self.offset - gate_half, "high": self.offset + gate_half}
        self.gate_from = slot + GATE_DELAY - 1

    # TRACKER
    def advance_tracker(self, c):
        op = self.op
        if op is not None and op["write"] <= c:
            if self.load_now == c:
                op["write"] = c + 1
            else:
                if not op["killed"]:
                    self.track_write = (op["channel"],) + tuple(op["result"])
                self.op = None
            return
        if op is not None:
            return
        ready_samples = [s for s in self.sample_queue if s[0] <= c]
        ready_coasts = sorted({ch for ready, ch in self.coast_queue if ready <= c})
        if ready_samples:
            _, ch, value = ready_samples[0]
            self.sample_queue.remove(ready_samples[0])
        elif ready_coasts:
            ch, value = ready_coasts[0], None
            self.coast_queue = [q for q in self.coast_queue if not (q[1] == ch and q[0] <= c)]
        else:
            return
        alpha, beta = self.gains
        result = tracker_step(self.estimate[ch], self.drift[ch], value, alpha, beta)
        self.op = {"channel": ch, "write": c + TRACK_CYCLES, "result": result,
                   "killed": self.load_now == c and self.load_channel == ch}

    def advance_latency(self, write):
        """Announced latency, latency in use and floors at the end of a cycle."""
        last = self.last_write
        folded = list(self.recent)
        settled = [True] * self.n_ch
        if last is not None:
            ch, floor = last
            folded[ch] = min(folded[ch], floor)
            settled[ch] = False
        written = None
        if write is not None:
            written, lat, rng, test = write
            at_once = settled[written] and test <= self.recent[written] and test <= self.older[written]
        for ch in range(self.n_ch):
            announced = self.announce[ch]
            if ch == written:
                self.announce[ch] = lat
                self.announce_range[ch] = rng
                self.rise_pending[ch] = not at_once
                if at_once:
                    self.lat_use[ch] = lat
                    self.lat_range[ch] = rng
            elif (self.rise_pending[ch] and settled[ch] and announced <= self.recent[ch]
                  and announced <= self.older[ch]):
                self.lat_use[ch] = announced
                self.lat_range[ch] = self.announce_range[ch]
                self.rise_pending[ch] = False
            if self.round == self.rise_hold - 1:
                self.older[ch] = folded[ch]
                self.recent[ch] = announced + RISE_SLACK
            else:
                self.recent[ch] = folded[ch]
        self.round = 0 if self.round == self.rise_hold - 1 else self.round + 1
        self.last_write = None if write is None else (written, test + RISE_SLACK)

    def advance_counters(self, c):
        keep = deque()
        for when, reg, amount in self.counter_events:
            if when == c:
                if self.clear_now == reg:
                    continue
                self.counters[reg] = min(COUNT_MAX, self.counters[reg] + amount)
            else:
                keep.append((when, reg, amount))
        self.counter_events = keep

    # REGISTERS
    def advance_registers(self, c, inp, accept):
        if self.reg_pending is not None:
            write, addr, data = self.reg_pending
            self.reg_response = (c + 1,) + self.access(c, write, addr, data)
            self.reg_pending = None
        if accept and inp["s_reg_req"]:
            self.reg_pending = (inp["s_reg_write"], inp["s_reg_addr"], inp["s_reg_wdata"])

    def access(self, c, write, addr, data):
        n = self.n_ch
        if addr & 3:
            return (0, 1)
        block, index = addr >> 7, (addr >> 2) & 31
        if block == 0:
            reg = addr
            readable = {ENABLE, GAIN, GATE_HALF, GUARD, STATUS, LAT_MAX, SAMPLES, COLLISIONS,
                        MISSING_COUNT, SKIPPED}
            if reg not in readable:
                return (0, 1)
            if write:
                if reg in (STATUS, LAT_MAX):
                    return (0, 1)
                if reg == ENABLE:
                    self.enable_shadow = data & ((1 << n) - 1)
                elif reg == GAIN:
                    self.gain_shadow = (data & 15, (data >> 8) & 15)
                elif reg == GATE_HALF:
                    self.gate_half_shadow = min(data, GATE_HALF_MAX)
                elif reg == GUARD:
                    self.guard_shadow = data & 0xFFFF
                else:
                    self.counters[reg] = 0
                    self.clear_now = reg
                return (0, 0)
            if reg == ENABLE:
                value = self.enable_shadow
            elif reg == GAIN:
                value = self.gain_shadow[0] | (self.gain_shadow[1] << 8)
            elif reg == GATE_HALF:
                value = self.gate_half_shadow
            elif reg == GUARD:
                value = self.guard_shadow
            elif reg == STATUS:
                value = int(self.gate_valid) | (int(self.open) << 1) | (self.open_channel << 8)
            elif reg == LAT_MAX:
                return ("lat_max", 0)
            else:
                value = self.counters[reg]
            return (value, 0)
        if index >= n:
            return (0, 1)
        base = block << 7
        if write:
            if base == PATH:
                self.path_shadow[index] = data & 0xFFFFFF
            elif base == START:
                self.start_shadow[index] = data
            elif base == LENGTH:
                self.length_shadow[index] = data
            elif base == INIT:
                value = data & 0xFFFFFF
                self.init[index] = value
                self.load = (index, value)
                self.load_now = c
                self.load_channel = index
                if self.op is not None and self.op["channel"] == index:
                    self.op["killed"] = True
            else:
                return (0, 1)
            return (0, 0)
        if base == PATH:
            value = self.path_shadow[index]
        elif base == START:
            value = self.start_shadow[index]
        elif base == LENGTH:
            value = self.length_shadow[index]
        elif base == INIT:
            value = self.init[index]
        elif base == ESTIMATE:
            value = self.estimate[index] & 0xFFFFFFFF
        elif base == DRIFT:
            value = self.drift[index] & 0xFFFFFFFF
        else:
            value = self.lat_use[index] | (int(self.lat_range[index]) << 31)
        return (value, 0)
