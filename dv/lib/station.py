import bisect
import zlib

import numpy as np

from timebase import FINE_PER_NS, NS_PER_S, SEC_MASK, signed

# FRAMES
MASTER_TYPE = 0x4D
REPLY_TYPE = 0x52
MASTER_LENGTH = 40
REPLY_LENGTH = 45
FINE_PER_PS = FINE_PER_NS / 1000.0
FIBER_PS_PER_M = 1.4682 / 299792458.0 * 1e12   # group delay of fibre at 1310 nm

STATUS_TRACKING = 1 << 0
STATUS_HOLDOVER = 1 << 1
STATUS_CALIBRATED = 1 << 2
STATUS_LINK_UP = 1 << 3
REPLY_USABLE = 1 << 0
REPLY_STEPPED = 1 << 1

FAULTS = ("crc", "lose_mark", "lose_frame", "duplicate", "late", "step", "phy_error",
          "length", "type", "restart")


def time_bytes(fine):
    total_ns, frac = divmod(int(fine), FINE_PER_NS)
    sec, ns = divmod(total_ns, NS_PER_S)
    return ((sec & SEC_MASK).to_bytes(6, "big") + ns.to_bytes(4, "big")
            + frac.to_bytes(2, "big"))


def time_of_bytes(data):
    sec = int.from_bytes(data[0:6], "big")
    ns = int.from_bytes(data[6:10], "big")
    frac = int.from_bytes(data[10:12], "big")
    return (sec * NS_PER_S + ns) * FINE_PER_NS + frac


def signed_bytes(value, length):
    return (int(value) & ((1 << (8 * length)) - 1)).to_bytes(length, "big")


def signed_of_bytes(data):
    return signed(int.from_bytes(data, "big"), 8 * len(data))


def with_crc(body):
    return bytes(body) + zlib.crc32(bytes(body)).to_bytes(4, "little")


def crc_good(frame):
    return zlib.crc32(bytes(frame[:-4])).to_bytes(4, "little") == bytes(frame[-4:])


def master_frame(status, tag, t1, generation, result_tag=0, result_flags=0, theta=0, delay=0):
    body = (bytes([MASTER_TYPE, status & 0xFF]) + (tag & 0xFFFF).to_bytes(2, "big")
            + time_bytes(t1) + bytes([generation & 0xFF]) + (result_tag & 0xFFFF).to_bytes(2, "big")
            + bytes([result_flags & 0xFF]) + signed_bytes(theta, 8) + signed_bytes(delay, 8))
    return with_crc(body)


def parse_master(frame):
    """Fields of a master frame, or None when its length, type or CRC is wrong."""
    frame = bytes(frame)
    if len(frame) != MASTER_LENGTH or frame[0] != MASTER_TYPE or not crc_good(frame):
        return None
    return {
        "status": frame[1],
        "tag": int.from_bytes(frame[2:4], "big"),
        "t1": time_of_bytes(frame[4:16]),
        "generation": frame[16],
        "result_tag": int.from_bytes(frame[17:19], "big"),
        "result_flags": frame[19],
        "theta": signed_of_bytes(frame[20:28]),
        "delay": signed_of_bytes(frame[28:36]),
    }


def reply_frame(status, tag, t2, t3, generation, reading_tag, reading_flags,
                reading_generation, reading_value):
    body = (bytes([REPLY_TYPE, status & 0xFF]) + (tag & 0xFFFF).to_bytes(2, "big")
            + time_bytes(t2) + time_bytes(t3) + bytes([generation & 0xFF])
            + (reading_tag & 0xFFFF).to_bytes(2, "big") + bytes([reading_flags & 0xFF])
            + bytes([reading_generation & 0xFF]) + signed_bytes(reading_value, 8))
    return with_crc(body)


def parse_reply(frame):
    frame = bytes(frame)
    if len(frame) != REPLY_LENGTH or frame[0] != REPLY_TYPE or not crc_good(frame):
        return None
    return {
        "status": frame[1],
        "tag": int.from_bytes(frame[2:4], "big"),
        "t2": time_of_bytes(frame[4:16]),
        "t3": time_of_bytes(frame[16:28]),
        "generation": frame[28],
        "reading_tag": int.from_bytes(frame[29:31], "big"),
        "reading_flags": frame[31],
        "reading_generation": frame[32],
        "reading_value": signed_of_bytes(frame[33:41]),
    }


# FIBRE
class Fiber:
    """Group delays of one fibre pair in true time. The forward delay
    (block to station) follows the length, which drifts linearly, and the
    reverse delay is the forward one times (1 + alpha), the ratio of the
    group indices at the two wavelengths. A fixed asymmetry of the
    station's own paths, which the station does not correct, adds half to
    the forward delay and takes half from the reverse one."""

    def __init__(self, length_m, alpha=0.0, drift_m_per_s=0.0, asymmetry_ps=0.0):
        self.length = float(length_m)
        self.alpha = float(alpha)
        self.drift = float(drift_m_per_s)
        self.asymmetry = float(asymmetry_ps)

    def fiber_ps(self, time_ps):
        return (self.length + self.drift * time_ps * 1e-12) * FIBER_PS_PER_M

    def forward_ps(self, time_ps):
        return self.fiber_ps(time_ps) + 0.5 * self.asymmetry

    def reverse_ps(self, time_ps):
        return self.fiber_ps(time_ps) * (1.0 + self.alpha) - 0.5 * self.asymmetry

    def drift_for_round_trip(self, rtt_change_ps, span_ps):
        # Length drift that moves the round trip by rtt_change_ps over span_ps.
        self.drift = rtt_change_ps / ((2.0 + self.alpha) * FIBER_PS_PER_M) / (span_ps * 1e-12)

    @property
    def ratio(self):
        # Asymmetry d_ms - d_sm over the round trip, the R of the fibre.
        return -self.alpha / (2.0 + self.alpha)


# STATION CLOCK
class StationClock:
    """Station time against true time: an offset and a rate, steps at given
    true times and linear slews. Every step and slew counts one generation."""

    def __init__(self, offset_ps=0.0, rate=0.0):
        self.offset = float(offset_ps)
        self.rate = float(rate)
        self.changes = []       # (true start, true end, amount), sorted by start

    def add_step(self, at_ps, amount_ps):
        self._add(at_ps, at_ps, amount_ps)

    def add_slew(self, at_ps, amount_ps, duration_ps):
        self._add(at_ps, at_ps + duration_ps, amount_ps)

    def _add(self, start, end, amount):
        bisect.insort(self.changes, (float(start), float(end), float(amount)))

    def offset_ps(self, time_ps):
        # Station time minus true time.
        value = self.offset + self.rate * time_ps
        for start, end, amount in self.changes:
            if time_ps >= end:
                value += amount
            elif time_ps > start:
                value += amount * (time_ps - start) / (end - start)
        return value

    def time_ps(self, time_ps):
        return time_ps + self.offset_ps(time_ps)

    def generation(self, time_ps):
        # A step counts from its time, a slew from its start.
        return sum(1 for start, _, _ in self.changes if start <= time_ps) & 0xFF

    def changed_between(self, first_ps, last_ps):
        return any(first_ps < end and start <= last_ps for start, end, _ in self.changes)


class Exchange:
    """What the station did for one master frame, with the true values."""

    __slots__ = ("tag", "t1", "mark_in_ps", "t2", "t3", "mark_out_ps", "mark_back_ps",
                 "first_byte_ps", "frames", "lose_mark", "status", "generation",
                 "reading", "true_theta_ps", "true_forward_ps", "true_reverse_ps",
                 "faults", "master")

    def __repr__(self):
        return f"Exchange(tag={self.tag} t2={self.t2} t3={self.t3} faults={self.faults})"


class Station:
    """End station of one fibre port. Times are true times in ps from the
    bench's origin, and station stamps are fine counts of station time.

    The bench calls receive_mark when our link mark reaches the station's end
    of the fibre, receive_master with the bytes of a master frame when its
    last byte has arrived there, and gnss_pulse at every GNSS pulse. The
    answer to a master frame is an Exchange, which holds the true time at
    which the station's mark reaches our end of the fibre and the reply
    frames with the true arrival time of each first byte."""

    def __init__(self, fiber, clock=None, seed=0, stamp_noise_ps=0.0, gnss_noise_ps=0.0,
                 turnaround_ps=300_000.0, reply_gap_ps=200_000.0, reading_delay_ps=50_000.0,
                 our_offset_ps=None):
        self.fiber = fiber
        self.clock = clock or StationClock()
        self.rng = np.random.default_rng(seed)
        self.stamp_noise = stamp_noise_ps
        self.gnss_noise = gnss_noise_ps
        self.turnaround = turnaround_ps
        self.reply_gap = reply_gap_ps
        self.reading_delay = reading_delay_ps
        # Our time minus true time, given by the bench, for the true offset.
        self.our_offset = our_offset_ps or (lambda time_ps: 0.0)
        self.gnss_usable = True
        self.marks = []                 # (true arrival, t2, generation)
        self.readings = []              # (available from, tag, generation, usable, value)
        self.faults = []                # faults of the next exchanges, one list each
        self.exchanges = []
        self.masters = []
        self.bad_masters = 0
        self.unanswered_marks = 0

    # STAMPS
    def stamp(self, time_ps):
        noise = self.stamp_noise * self.rng.standard_normal() if self.stamp_noise else 0.0
        return int(np.floor((self.clock.time_ps(time_ps) + noise) * FINE_PER_PS))

    def true_offset_ps(self, time_ps):
        # Station time minus our time: what theta measures.
        return self.clock.offset_ps(time_ps) - self.our_offset(time_ps)

    def step(self, at_ps, amount_ps):
        self.clock.add_step(at_ps, amount_ps)

    def slew(self, at_ps, amount_ps, duration_ps):
        self.clock.add_slew(at_ps, amount_ps, duration_ps)

    def inject(self, *faults, count=1):
        # Faults for the next `count` master frames.
        for fault in faults:
            if fault not in FAULTS:
                raise ValueError(f"unknown fault {fault}")
        for _ in range(count):
            self.faults.append(list(faults))

    # GNSS
    def gnss_pulse(self, tag, time_ps):
        # Reading of one epoch: station time minus GNSS at the pulse.
        noise = self.gnss_noise * self.rng.standard_normal() if self.gnss_noise else 0.0
        value = int(np.floor((self.clock.offset_ps(time_ps) + noise) * FINE_PER_PS))
        self.readings.append((time_ps + self.reading_delay, tag & 0xFFFF,
                              self.clock.generation(time_ps), self.gnss_usable, value))

    def latest_reading(self, time_ps):
        # Flags bit 0 says that there is a reading. Whether GNSS is usable
        # goes in the reply's status byte.
        for available, tag, generation, usable, value in reversed(self.readings):
            if available <= time_ps:
                return tag, 1, generation, value
        return 0, 0, 0, 0

    # PROTOCOL
    def receive_mark(self, time_ps):
        self.marks.append((time_ps, self.stamp(time_ps), self.clock.generation(time_ps)))

    def receive_master(self, frame, time_ps):
        """Answer a master frame whose last byte arrived at time_ps. Returns
        the Exchange, or None when the station cannot answer it."""
        fields = parse_master(frame)
        if fields is None:
            self.bad_masters += 1
            return None
        self.masters.append((time_ps, fields))
        marks = [mark for mark in self.marks if mark[0] <= time_ps]
        self.marks = [mark for mark in self.marks if mark[0] > time_ps]
        faults = self.faults.pop(0) if self.faults else []
        if not marks:
            return None
        # The frame follows its mark, so the latest mark before it is ours.
        self.unanswered_marks += len(marks) - 1
        mark_in, t2, generation_t2 = marks[-1]

        exchange = Exchange()
        exchange.master = fields
        exchange.faults = faults
        exchange.tag = fields["tag"]
        exchange.t1 = fields["t1"]
        exchange.mark_in_ps = mark_in
        exchange.t2 = t2
        mark_out = max(mark_in, time_ps) + self.turnaround
        if "step" in faults:
            self.clock.add_step(0.5 * (mark_in + mark_out), 1000.0)
        exchange.mark_out_ps = mark_out
        exchange.t3 = self.stamp(mark_out)
        generation = self.clock.generation(mark_out)
        stepped = generation != generation_t2 or self.clock.changed_between(mark_in, mark_out)
        exchange.generation = generation
        exchange.mark_back_ps = mark_out + self.fiber.reverse_ps(mark_out)
        exchange.lose_mark = "lose_mark" in faults
        exchange.true_forward_ps = self.fiber.forward_ps(mark_in)
        exchange.true_reverse_ps = self.fiber.reverse_ps(mark_out)
        exchange.true_theta_ps = self.true_offset_ps(0.5 * (mark_in + mark_out))

        reading = self.latest_reading(mark_out)
        exchange.reading = reading
        status = (REPLY_USABLE if self.gnss_usable else 0) | (REPLY_STEPPED if stepped else 0)
        exchange.status = status
        frame = bytearray(reply_frame(status, exchange.tag, exchange.t2, exchange.t3,
                                      generation, reading[0], reading[1], reading[2], reading[3]))
        if "crc" in faults:
            frame[-1] ^= 0x5A
        if "type" in faults:
            frame = bytearray(with_crc(bytes([0x53]) + frame[1:-4]))
        if "length" in faults:
            frame = bytearray(with_crc(frame[:-5]))
        first_byte = exchange.mark_back_ps + self.reply_gap
        if "late" in faults:
            first_byte += 3_000_000.0
        errors = []
        if "phy_error" in faults:
            errors.append(len(frame) // 2)
        exchange.first_byte_ps = first_byte
        exchange.frames = []
        if "restart" in faults:
            # A frame cut short by the next first byte, then the whole frame.
            exchange.frames.append((first_byte, bytes(frame[:20]), [], False))
            first_byte += 20 * 2084.0
        if "lose_frame" not in faults:
            exchange.frames.append((first_byte, bytes(frame), errors, True))
        if "duplicate" in faults:
            exchange.frames.append((first_byte + 200_000.0, bytes(frame), [], True))
        self.exchanges.append(exchange)
        return exchange

    # TRUTH
    def true_asymmetry_ps(self, time_ps):
        return self.fiber.forward_ps(time_ps) - self.fiber.reverse_ps(time_ps)

    def true_round_trip_ps(self, time_ps):
        return self.fiber.forward_ps(time_ps) + self.fiber.reverse_ps(time_ps)
