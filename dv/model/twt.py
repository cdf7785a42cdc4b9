import zlib

import numpy as np

from timebase import FINE_PER_NS, NS_PER_S, fine_to_tod, signed, tod_pack, tod_to_fine, tod_unpack

# FORMATS
D_MAX = (1 << 31) * NS_PER_S
PROD_LIMIT = 1 << 47
SAMPLE_LIMIT = 1 << 47
MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1
TABLE_SIZE = 16
SLOTS = 16
REPLY_QUEUE = 2
MARK_QUEUE = 4
GATE_RUN = 16

MASTER_TYPE = 0x4D
REPLY_TYPE = 0x52
MASTER_LEN = 40
REPLY_LEN = 45

FLAG_VALID, FLAG_SAT, FLAG_CAL = 1, 2, 4
IRQ_LINK_UP, IRQ_LINK_DOWN, IRQ_CAL_DONE, IRQ_CAL_RESTART = 1, 2, 4, 8

# REGISTERS
REG_CONTROL, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE = 0x000, 0x004, 0x008, 0x00C
REG_PHASE, REG_TX_DELAY, REG_R, REG_GNSS_BIAS = 0x010, 0x014, 0x018, 0x01C
REG_A0_LO, REG_A0_HI = 0x020, 0x024
REG_WIN_BEFORE, REG_WIN_AFTER, REG_RTT_GATE, REG_CAL_GATE = 0x028, 0x02C, 0x030, 0x034
REG_LINK_TIMEOUT = 0x038
REG_RESULT_TAG = 0x040
RESULT_WORDS = {0x044: ("theta", 0), 0x048: ("theta", 32), 0x04C: ("d_ms", 0),
                0x050: ("d_ms", 32), 0x054: ("rtt", 0), 0x058: ("rtt", 32),
                0x05C: ("a", 0), 0x060: ("a", 32)}
COUNTERS = ("TX_FRAMES", "TX_SKIP", "RX_FRAMES", "RX_CRC", "RX_LENGTH", "RX_TYPE", "RX_PHY",
            "RX_RESTART", "QUEUE_FULL", "STALE", "DUPLICATE", "NO_MARK", "MULTI_MARK",
            "MARK_UNPAIR", "STEPPED", "OUTLIER", "ACCEPTED", "SAMPLES", "CAL_REJECT")
COUNTER_BASE = 0x080
COUNTER_OFFSET = {name: COUNTER_BASE + 4 * index for index, name in enumerate(COUNTERS)}
PORT_STRIDE = 0x100

SETTING_RESET = {"win_before": 2000, "win_after": 500, "rtt_gate": 65536,
                 "cal_gate": 6553600, "link_timeout": 4}


# TIME ARITHMETIC
def time_difference(a, b):
    """a - b of two 94-bit time words, exact, in fine units."""
    sec_a, ns_a, frac_a = tod_unpack(a)
    sec_b, ns_b, frac_b = tod_unpack(b)
    return (signed(sec_a - sec_b, 48) * NS_PER_S + ns_a - ns_b) * FINE_PER_NS + frac_a - frac_b


def time_add(word, fine):
    return fine_to_tod(tod_to_fine(word) + fine)


def saturate(value):
    if value > D_MAX:
        return D_MAX, True
    if value < -D_MAX:
        return -D_MAX, True
    return value, False


def sort_key(word):
    sec, ns, frac = tod_unpack(word)
    return (((ns + 512 * ((sec * 101) % 128)) % (1 << 16)) << 16) | frac


def bound_passed(bound, generation, time, reference):
    """The delivery bound {generation, key} has passed the time word of the
    given step generation. With equal generations the key alone is ambiguous
    2^31 fine units apart, so the time of day of the bound's generation
    (reference) decides first."""
    bound_generation, bound_key = bound >> 32, bound & MASK32
    if bound_generation != generation:
        return (bound_generation - generation) % 4 in (1, 2)
    ahead = time_difference(reference, time)
    if ahead <= 0:
        return False
    return ahead >= 1 << 31 or signed(bound_key - sort_key(time), 32) > 0


def time_bytes(word):
    sec, ns, frac = tod_unpack(word)
    return sec.to_bytes(6, "big") + ns.to_bytes(4, "big") + frac.to_bytes(2, "big")


def bytes_time(data):
    return tod_pack(int.from_bytes(data[0:6], "big"), int.from_bytes(data[6:10], "big"),
                    int.from_bytes(data[10:12], "big"))


def with_crc(body):
    return bytes(body) + zlib.crc32(bytes(body)).to_bytes(4, "little")


def crc_ok(frame):
    return zlib.crc32(bytes(frame[:-4])) == int.from_bytes(bytes(frame[-4:]), "little")


def floor_half(value):
    return value >> 1


# ENGINE
def exchange(t1, t2, t3, t4, r, a0):
    """Result of one exchange from its four time words, R and A0."""
    sat = False
    fwd, flag = saturate(time_difference(t2, t1))
    sat |= flag
    rev, flag = saturate(time_difference(t4, t3))
    sat |= flag
    rtt, flag = saturate(fwd + rev)
    sat |= flag
    diff, flag = saturate(fwd - rev)
    sat |= flag
    if abs(rtt) < PROD_LIMIT:
        prod = (r * rtt + (1 << 39)) >> 40
    else:
        prod = 0
        sat = True
    a, flag = saturate(a0 + prod)
    sat |= flag
    return {"fwd": fwd, "rev": rev, "rtt": rtt, "diff": diff, "prod": prod, "a": a,
            "theta": floor_half(diff - a), "d_ms": floor_half(rtt + a), "sat": sat,
            "x": diff - prod}


def master_frame(status, tag, t1, generation, result):
    body = bytes([MASTER_TYPE, status & 0xFF]) + (tag & 0xFFFF).to_bytes(2, "big")
    body += time_bytes(t1) + bytes([generation & 0xFF])
    body += (result["tag"] & 0xFFFF).to_bytes(2, "big") + bytes([result["flags"] & 0xFF])
    body += (result["theta"] & MASK64).to_bytes(8, "big")
    body += (result["d_ms"] & MASK64).to_bytes(8, "big")
    return with_crc(body)


def reply_frame(status, tag, t2, t3, generation, reading_tag, reading_flags,
                reading_generation, reading_value):
    body = bytes([REPLY_TYPE, status & 0xFF]) + (tag & 0xFFFF).to_bytes(2, "big")
    body += time_bytes(t2) + time_bytes(t3) + bytes([generation & 0xFF])
    body += (reading_tag & 0xFFFF).to_bytes(2, "big")
    body += bytes([reading_flags & 0xFF, reading_generation & 0xFF])
    body += (reading_value & MASK64).to_bytes(8, "big")
    return with_crc(body)


def parse_reply(frame):
    return {"status": frame[1], "tag": int.from_bytes(frame[2:4], "big"),
            "t2": bytes_time(frame[4:16]), "t3": bytes_time(frame[16:28]),
            "generation": frame[28], "reading_tag": int.from_bytes(frame[29:31], "big"),
            "reading_flags": frame[31], "reading_generation": frame[32],
            "reading_value": signed(int.from_bytes(frame[33:41], "big"), 64)}


def empty_result():
    return {"tag": 0, "flags": 0, "theta": 0, "d_ms": 0, "rtt": 0, "a": 0}


class Now:
    """Inputs of the unit in one cycle, as far as the model needs them."""

    __slots__ = ("cycle", "time", "generation", "slewing", "step_generation", "bound", "gnss_mode")

    def __init__(self, cycle, time, generation, slewing, step_generation, bound, gnss_mode):
        self.cycle = cycle
        self.time = time
        self.generation = generation
        self.slewing = slewing
        self.step_generation = step_generation
        self.bound = bound
        self.gnss_mode = gnss_mode


class Port:
    """One fiber port: front end, link, last result and calibration."""

    def __init__(self, unit, index):
        self.unit = unit
        self.index = index
        self.counters = dict.fromkeys(COUNTERS, 0)
        self.control = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.shadow = {"phase": 0, "tx_delay": 0, "r": 0, "gnss_bias": 0, "a0": 0}
        self.pending = {}
        self.a0_low_held = 0
        self.settings = dict(SETTING_RESET)
        self.last_mark_tag = 0
        self.result = empty_result()
        self.copy = empty_result()
        self.calibrated = False
        self.sum_phase = False
        self.k = 0
        self.samples_summed = 0
        self.sum = 0
        self.gate_run = 0
        self.clear_traffic()

    # STATE
    def clear_traffic(self):
        self.table = [None] * TABLE_SIZE
        self.frames = []           # master frames not yet sent: [tag, bytes, skipped]
        self.rx = None              # frame being received
        self.replies = []          # frames waiting for their decision
        self.marks = []            # receive marks: [time word, generation, aged]
        self.slots = [None] * SLOTS
        self.link_up = False
        self.memory = None         # (tag, rtt) of the last accepted exchange
        self.ticks_since_accepted = 0

    @property
    def enabled(self):
        return bool(self.control & 1)

    @property
    def cal(self):
        return bool(self.control & 2)

    @property
    def k_field(self):
        return min((self.control >> 8) & 0x1F, 16)

    def count(self, name, amount=1):
        self.counters[name] = min(self.counters[name] + amount, MASK32)
        self.unit.events[name] = self.unit.events.get(name, 0) + amount

    def raise_irq(self, bit):
        self.irq_status |= bit
        if self.irq_enable & bit:
            self.unit.irq_events.append((self.index, bit))

    def status_byte(self, gnss_mode):
        return (int(gnss_mode == 0) | int(gnss_mode == 2) << 1 | int(self.calibrated) << 2
                | int(self.link_up) << 3)

    def set_link(self, up):
        if up != self.link_up:
            self.link_up = up
            self.raise_irq(IRQ_LINK_UP if up else IRQ_LINK_DOWN)
            if not up:
                self.memory = None

    # TICK
    def tick(self):
        for name, value in self.pending.items():
            self.shadow[name] = value
        self.pending = {}
        if not self.enabled:
            return
        kept = []
        for mark in self.marks:
            if mark[2]:
                self.count("MARK_UNPAIR")
            else:
                mark[2] = True
                kept.append(mark)
        self.marks = kept
        self.ticks_since_accepted += 1
        if self.ticks_since_accepted >= self.settings["link_timeout"]:
            # While down, the exchange before is forgotten after the timeout
            # too (time-transfer notes, "Link").
            self.set_link(False)
            self.memory = None

    # TRANSMIT
    def mark(self, now, tag, generation, slewing, time):
        if not self.enabled:
            return
        self.last_mark_tag = tag
        kept = []
        for index, frame in enumerate(self.frames):
            if not frame[2]:
                frame[2] = True
                self.count("TX_SKIP")
                entry = self.table[frame[0] % TABLE_SIZE]
                if entry is not None and entry["tag"] == frame[0]:
                    entry["valid"] = False
            # only the oldest frame can have offered its first byte
            if index == 0:
                kept.append(frame)
        self.frames = kept
        t1 = time_add(time, self.shadow["tx_delay"])
        self.table[tag % TABLE_SIZE] = {"tag": tag, "t1": t1, "generation": generation,
                                        "slewing": bool(slewing), "valid": True,
                                        "answered": False}
        frame = master_frame(self.status_byte(now.gnss_mode), tag, t1, generation, self.result)
        self.frames.append([tag, frame, False])

    def frame_sent(self):
        """The last byte of the oldest master frame was taken; returns its bytes."""
        tag, frame, skipped = self.frames.pop(0)
        self.count("TX_FRAMES")
        return frame

    # RECEIVE
    def rx_byte(self, now, data, first, last, error):
        if not self.enabled:
            return
        if first:
            if self.rx is not None:
                self.count("RX_PHY" if self.rx["error"] else "RX_RESTART")
            self.rx = {"bytes": [], "error": False, "t_sof": now.time,
                       "sof_generation": now.step_generation}
        if self.rx is None:
            return
        self.rx["bytes"].append(data)
        self.rx["error"] |= bool(error)
        if last:
            frame, self.rx = self.rx, None
            self.frame_end(frame, now.cycle)

    def frame_end(self, frame, cycle):
        data = frame["bytes"]
        if frame["error"]:
            self.count("RX_PHY")
        elif len(data) != REPLY_LEN:
            self.count("RX_LENGTH")
        elif data[0] != REPLY_TYPE:
            self.count("RX_TYPE")
        elif not crc_ok(data):
            self.count("RX_CRC")
        else:
            self.count("RX_FRAMES")
            if len(self.replies) >= REPLY_QUEUE:
                self.count("QUEUE_FULL")
                return
            reply = parse_reply(data)
            reply["t_sof"] = frame["t_sof"]
            reply["sof_generation"] = frame["sof_generation"]
            reply["win_before"] = self.settings["win_before"]
            reply["win_after"] = self.settings["win_after"]
            entry = self.table[reply["tag"] % TABLE_SIZE]
            if entry is None or not entry["valid"] or entry["tag"] != reply["tag"]:
                self.count("STALE")
                self.unit.decisions.append((self.index, reply["tag"], "STALE"))
                self.station_reading(reply)
                return
            if entry["answered"]:
                self.count("DUPLICATE")
                self.unit.decisions.append((self.index, reply["tag"], "DUPLICATE"))
                self.station_reading(reply)
                return
            entry["answered"] = True
            reply["entry"] = dict(entry)
            # checked in the cycle after the last byte, at the head from the cycle after that
            reply["checked"] = cycle + 1
            reply["head"] = cycle + 2
            reply["passed"] = None
            self.replies.append(reply)

    def receive_mark(self, time, generation):
        if not self.enabled:
            return
        if len(self.marks) >= MARK_QUEUE:
            self.count("MARK_UNPAIR")
            return
        self.marks.append([time, generation, False])

    # DECISION
    def decision_due(self, now, reference):
        """The front end decides in the first cycle d in which the reply has
        been at the head since d - 2 and a bound of cycle d - 3 or earlier,
        from the cycle of its checks on, has passed T_sof + WIN_AFTER."""
        for reply in self.replies:
            if reply["passed"] is None and now.cycle >= reply["checked"]:
                end = time_add(reply["t_sof"], reply["win_after"] * FINE_PER_NS)
                if bound_passed(now.bound, reply["sof_generation"], end, reference):
                    reply["passed"] = now.cycle
        if not self.replies:
            return False
        reply = self.replies[0]
        return (reply["passed"] is not None and now.cycle >= reply["passed"] + 3
                and now.cycle >= reply["head"] + 2)

    def decide(self, now):
        reply = self.replies.pop(0)
        if self.replies:
            self.replies[0]["head"] = max(self.replies[0]["head"], now.cycle + 1)
        outcome = self.checks(now, reply)
        self.unit.decisions.append((self.index, reply["tag"], outcome))
        return reply, outcome

    def checks(self, now, reply):
        # R, A0 and CALIBRATED of the decision cycle, before a sample that
        # this reply's station reading completes
        entry = reply["entry"]
        in_force = (self.shadow["r"], self.shadow["a0"], self.calibrated)
        self.station_reading(reply)
        start = -reply["win_before"] * FINE_PER_NS
        end = reply["win_after"] * FINE_PER_NS
        generation = reply["sof_generation"]
        kept, inside = [], []
        for mark in self.marks:
            # offset from T_sof, exact across the seconds wrap
            offset = time_difference(mark[0], reply["t_sof"])
            older = ((generation - mark[1]) % 4 == 1
                     or (mark[1] == generation and offset < start))
            if older:
                self.count("MARK_UNPAIR")
            elif mark[1] == generation and start <= offset <= end:
                inside.append(mark)
            else:
                kept.append(mark)
        self.marks = kept
        if not inside:
            self.count("NO_MARK")
            return "NO_MARK"
        if len(inside) > 1:
            self.count("MULTI_MARK")
            self.count("MARK_UNPAIR", len(inside))
            return "MULTI_MARK"
        if (now.generation != entry["generation"] or entry["slewing"] or now.slewing
                or reply["status"] & 2):
            self.count("STEPPED")
            return "STEPPED"
        self.exchange(reply, entry, inside[0][0], in_force)
        return "EXCHANGE"

    def exchange(self, reply, entry, t4, in_force):
        r, a0, calibrated = in_force
        result = exchange(entry["t1"], reply["t2"], reply["t3"], t4, r, a0)
        valid = self.link_up
        memory = self.memory
        if self.link_up:
            if abs(result["rtt"] - memory[1]) > self.settings["rtt_gate"]:
                self.count("OUTLIER")
                return
        elif (memory is not None and (reply["tag"] - memory[0]) % (1 << 16) == 1
                and abs(result["rtt"] - memory[1]) <= self.settings["rtt_gate"]):
            self.set_link(True)
            valid = True
        self.memory = (reply["tag"], result["rtt"])
        self.count("ACCEPTED")
        self.ticks_since_accepted = 0
        flags = int(valid) * FLAG_VALID | int(result["sat"]) * FLAG_SAT
        flags |= int(calibrated) * FLAG_CAL
        self.result = {"tag": reply["tag"], "flags": flags, "theta": result["theta"],
                       "d_ms": result["d_ms"], "rtt": result["rtt"], "a": result["a"]}
        self.unit.published.append((self.index, dict(self.result)))
        if valid and not result["sat"]:
            self.part(reply["tag"], "x", (result["x"], entry["generation"], reply["generation"]))

    def station_reading(self, reply):
        if reply["reading_flags"] & 1:
            self.part(reply["reading_tag"], "gs",
                      (reply["reading_value"], reply["reading_generation"],
                       bool(reply["status"] & 1)))

    # CALIBRATION
    def our_reading(self, tag, value, generation, usable):
        if self.enabled:
            self.part(tag, "gm", (value, generation, bool(usable)))

    def part(self, tag, kind, value):
        index = tag % SLOTS
        slot = self.slots[index]
        if slot is None or slot["tag"] != tag:
            slot = {"tag": tag, "gm": None, "gs": None, "x": None, "done": False}
            self.slots[index] = slot
        slot[kind] = value
        if slot["done"] or None in (slot["gm"], slot["gs"], slot["x"]):
            return
        slot["done"] = True
        if not (self.cal and self.enabled):
            return
        x, our_generation, station_generation = slot["x"]
        gm, gm_generation, gm_usable = slot["gm"]
        gs, gs_generation, gs_usable = slot["gs"]
        if not (gm_usable and gs_usable and gm_generation == our_generation
                and gs_generation == station_generation):
            return
        self.sample(x - 2 * (gs - gm - self.shadow["gnss_bias"]))

    def begin_sum(self):
        self.sum_phase = True
        self.k = self.k_field
        self.samples_summed = 0
        self.sum = 0
        self.gate_run = 0

    def sample(self, value):
        self.count("SAMPLES")
        self.unit.samples.append((self.index, value))
        if abs(value) >= SAMPLE_LIMIT:
            self.count("CAL_REJECT")
            return
        if self.sum_phase:
            self.sum += value
            self.samples_summed += 1
            if self.samples_summed == 1 << self.k:
                self.shadow["a0"] = self.sum >> self.k
                self.sum_phase = False
                self.calibrated = True
                self.raise_irq(IRQ_CAL_DONE)
            return
        a0 = self.shadow["a0"]
        if abs(value - a0) > self.settings["cal_gate"]:
            self.count("CAL_REJECT")
            self.gate_run += 1
            if self.gate_run == GATE_RUN:
                self.begin_sum()
                self.raise_irq(IRQ_CAL_RESTART)
            return
        self.gate_run = 0
        self.shadow["a0"] = a0 + ((value - a0) >> self.k)

    # HOST
    def disable(self):
        # A frame already offered is sent to its end, and skipped by no later mark.
        was_up = self.link_up
        frames = [[tag, frame, True] for tag, frame, skipped in self.frames[:1]]
        self.clear_traffic()
        self.frames = frames
        self.sum_phase = False
        if was_up:
            self.raise_irq(IRQ_LINK_DOWN)

    def write(self, offset, data):
        data &= MASK32
        if offset == REG_CONTROL:
            old = self.control
            self.control = (data & 0x3) | min((data >> 8) & 0x1F, 16) << 8
            if old & 1 and not data & 1:
                self.disable()
            if data & 3 == 3 and old & 3 != 3:
                self.begin_sum()
            if data & 3 != 3:
                self.sum_phase = False
        elif offset == REG_IRQ_STATUS:
            self.irq_status &= ~data & 0xF
        elif offset == REG_IRQ_ENABLE:
            self.irq_enable = data & 0xF
        elif offset == REG_PHASE:
            self.pending["phase"] = data & 0x3FFFFFFF
        elif offset == REG_TX_DELAY:
            self.pending["tx_delay"] = signed(data, 32)
        elif offset == REG_R:
            self.pending["r"] = signed(data, 32)
        elif offset == REG_GNSS_BIAS:
            self.pending["gnss_bias"] = signed(data, 32)
        elif offset == REG_A0_LO:
            self.a0_low_held = data
        elif offset == REG_A0_HI:
            self.pending["a0"] = signed(data << 32 | self.a0_low_held, 64)
        elif offset == REG_WIN_BEFORE:
            self.settings["win_before"] = data & 0xFFFF
        elif offset == REG_WIN_AFTER:
            self.settings["win_after"] = data & 0xFFFF
        elif offset == REG_RTT_GATE:
            self.settings["rtt_gate"] = data
        elif offset == REG_CAL_GATE:
            self.settings["cal_gate"] = data
        elif offset == REG_LINK_TIMEOUT:
            self.settings["link_timeout"] = max(data & 0xFF, 1)
        elif offset in COUNTER_OFFSET.values():
            name = COUNTERS[(offset - COUNTER_BASE) // 4]
            self.counters[name] = 0
        elif offset in readable_offsets():
            pass
        else:
            return False
        return True

    def read(self, offset):
        if offset == REG_CONTROL:
            return self.control
        if offset == REG_STATUS:
            return (int(self.link_up) | int(self.calibrated) << 1 | int(self.sum_phase) << 2
                    | (self.samples_summed & 0xFF) << 8 | self.last_mark_tag << 16)
        if offset == REG_IRQ_STATUS:
            return self.irq_status
        if offset == REG_IRQ_ENABLE:
            return self.irq_enable
        if offset == REG_PHASE:
            return self.shadow["phase"]
        if offset == REG_TX_DELAY:
            return self.shadow["tx_delay"] & MASK32
        if offset == REG_R:
            return self.shadow["r"] & MASK32
        if offset == REG_GNSS_BIAS:
            return self.shadow["gnss_bias"] & MASK32
        if offset == REG_A0_LO:
            return self.shadow["a0"] & MASK32
        if offset == REG_A0_HI:
            return (self.shadow["a0"] >> 32) & MASK32
        if offset == REG_WIN_BEFORE:
            return self.settings["win_before"]
        if offset == REG_WIN_AFTER:
            return self.settings["win_after"]
        if offset == REG_RTT_GATE:
            return self.settings["rtt_gate"]
        if offset == REG_CAL_GATE:
            return self.settings["cal_gate"]
        if offset == REG_LINK_TIMEOUT:
            return self.settings["link_timeout"]
        if offset == REG_RESULT_TAG:
            self.copy = dict(self.result)
            return self.copy["tag"] | (self.copy["flags"] & 7) << 16
        if offset in RESULT_WORDS:
            name, shift = RESULT_WORDS[offset]
            return (self.copy[name] >> shift) & MASK32
        if offset in COUNTER_OFFSET.values():
            return self.counters[COUNTERS[(offset - COUNTER_BASE) // 4]]
        return None


def readable_offsets():
    return ({REG_CONTROL, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_PHASE, REG_TX_DELAY,
             REG_R, REG_GNSS_BIAS, REG_A0_LO, REG_A0_HI, REG_WIN_BEFORE, REG_WIN_AFTER,
             REG_RTT_GATE, REG_CAL_GATE, REG_LINK_TIMEOUT, REG_RESULT_TAG}
            | set(RESULT_WORDS) | set(COUNTER_OFFSET.values()))


class TwtModel:
    """The fiber ports of skd_twt, fed in cycle order by a testbench."""

    def __init__(self, n_fib):
        self.n_fib = n_fib
        self.reset()

    def reset(self):
        self.events = {}
        self.irq_events = []
        self.decisions = []
        self.published = []
        self.samples = []
        self.last = None
        self.before_change = None
        self.ports = [Port(self, index) for index in range(self.n_fib)]

    # INPUTS, ONE CALL PER EVENT
    def tick(self):
        for port in self.ports:
            port.tick()

    def mark(self, now, index, tag, generation, slewing, time):
        self.ports[index].mark(now, tag, generation, slewing, time)

    def frame_sent(self, index):
        return self.ports[index].frame_sent()

    def rx_byte(self, now, index, data, first, last, error):
        self.ports[index].rx_byte(now, data, first, last, error)

    def receive_mark(self, index, time, generation):
        self.ports[index].receive_mark(time, generation)

    def reading(self, tag, value, generation, usable):
        for port in self.ports:
            port.our_reading(tag, value, generation, usable)

    def decide(self, now):
        """Every port whose oldest reply has reached its decision decides.
        Called in every cycle, because it keeps the time of day of the last
        cycle before each change of the step generation."""
        if self.last is not None and self.last[1] != now.step_generation:
            self.before_change = self.last[0]
        self.last = (now.time, now.step_generation)
        reference = now.time if now.bound >> 32 == now.step_generation else self.before_change
        decided = []
        for port in self.ports:
            if port.enabled and port.decision_due(now, reference):
                reply, outcome = port.decide(now)
                decided.append((port.index, outcome))
        return decided

    # LINK OUTPUTS
    def link_enable(self):
        return [port.enabled for port in self.ports]

    def link_phase(self):
        return [port.pending.get("phase", port.shadow["phase"]) for port in self.ports]

    # HOST WINDOW
    def split(self, addr):
        return (addr >> 8) & 3, addr & 0xFF

    def host_write(self, addr, data):
        index, offset = self.split(addr)
        if index >= self.n_fib or not self.ports[index].write(offset, data):
            return 1
        return 0

    def host_read(self, addr):
        index, offset = self.split(addr)
        if index >= self.n_fib:
            return 0, 1
        value = self.ports[index].read(offset)
        if value is None:
            return 0, 1
        return value & MASK32, 0


# STATISTICS
def sample_mean(samples):
    return float(np.mean(np.asarray(samples, dtype=np.float64)))


def expected_offset(samples, k):
    """A0 after the sum phase and every later update, as float64 bounds of the
    exact fixed-point recursion: the first 2^K samples averaged, then each
    later sample pulled in with weight 2^-K."""
    values = np.asarray(samples, dtype=np.float64)
    count = 1 << k
    a0 = float(np.mean(values[:count]))
    for value in values[count:]:
        a0 += (value - a0) / count
    return a0
