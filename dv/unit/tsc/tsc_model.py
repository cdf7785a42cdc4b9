"""Reference model of skd_tsc, written from doc/units/tsc.rst."""

from fractions import Fraction

FINE_PER_NS = 1 << 16
NS_PER_SEC = 10**9
PERIOD_FINE = 136533                      # P_f, the table span
PERIOD_EXACT = Fraction(25 * FINE_PER_NS, 12)
CODE_DEPTH = 4
CAPTURE_DELAY = 3
EMIT_DELAY = 5                            # strobe cycle to the cycle its code leaves
TIME_WRAP = (1 << 48) * NS_PER_SEC * FINE_PER_NS   # seconds wrap, fine units
SAMPLE, COLLIDE, MISSING = 0, 1, 2
FLAG_UNCAL, FLAG_COLLIDE, FLAG_LAT_RANGE = 1 << 0, 1 << 1, 1 << 3


def tod(t0, n):
    """Time of day of coarse count n in fine units (2^-16 ns)."""
    return t0 + (n * PERIOD_EXACT.numerator) // PERIOD_EXACT.denominator


STEP_DELAY = 7                            # step pulse in cycle C, first stepped time T(C+7)


def tod_stepped(t0, n, steps):
    """Time of day of coarse count n after the forward steps (cycle, amount)."""
    return tod(t0, n) + sum(amount for cycle, amount in steps if n >= cycle + STEP_DELAY)


def pack(total):
    """Fine units since the epoch to the 94-bit {sec, ns, frac} format, with
    the seconds modulo 2^48."""
    ns_total, frac = divmod(total % TIME_WRAP, FINE_PER_NS)
    sec, ns = divmod(ns_total, NS_PER_SEC)
    return (sec << 46) | (ns << 16) | frac


def unpack(word):
    sec = word >> 46
    ns = (word >> 16) & ((1 << 30) - 1)
    frac = word & 0xFFFF
    return (sec * NS_PER_SEC + ns) * FINE_PER_NS + frac


KEY_MOD = 1 << 32
GEN_MOD = 4


def sort_key(total):
    """32-bit sort key of a time: nanoseconds modulo 2^16 and the fraction,
    continuous across a second boundary."""
    ns_total, frac = divmod(total, FINE_PER_NS)
    sec, ns = divmod(ns_total, NS_PER_SEC)
    return ((ns + 512 * ((sec * 101) % 128)) % (1 << 16)) * FINE_PER_NS + frac


def generation(coarse, steps):
    """Step generation of a coarse count: the steps whose first stepped time
    it is at or after."""
    return sum(1 for cycle, _ in steps if coarse >= cycle + STEP_DELAY) % GEN_MOD


def order_before(a, b):
    """True when the order pair a = (generation, key) lies strictly before b."""
    gen_ahead = (b[0] - a[0]) % GEN_MOD
    if gen_ahead == 0:
        return 0 < (b[1] - a[1]) % KEY_MOD < KEY_MOD // 2
    return gen_ahead < GEN_MOD // 2


def linear_fine(code):
    return (code * PERIOD_FINE) // 256


class Record:
    __slots__ = ("strobe", "channel", "code", "cal", "coarse", "stamp",
                 "fine", "latency", "time", "uncal", "lat_range", "gate",
                 "emit", "order")

    def __repr__(self):
        return (f"Record(ch={self.channel} C={self.coarse} code={self.code} "
                f"cal={self.cal} time={self.time})")


class TscModel:
    """Predicts what skd_tsc sends where, from the events offered to it.

    Strobes, channel enables and calibration flags are given per cycle of the
    coarse count after reset. The dnl and lbk stages of the testbench are
    linear tables and fixed latencies, as in doc/units/tsc.rst.
    """

    def __init__(self, n_in, n_fib, t0, steps=()):
        self.steps = steps
        self.n_in = n_in
        self.n_fib = n_fib
        self.fib0 = n_in + 2
        self.n_ch = n_in + 2 + n_fib
        self.gnss = n_in
        self.b = n_in + 1
        self.t0 = t0
        self.accepted = []
        self.drops = [0] * self.n_ch
        self.drop_cycles = set()
        self._last_emit = -1

    def strobe(self, cycle, channel, code, armed, cal):
        """Offer one strobe; returns the record or None."""
        if cycle < CAPTURE_DELAY or not armed:
            return None
        held = sum(1 for r in self.accepted
                   if r.channel == channel and r.strobe <= cycle - 1
                   and r.emit >= cycle + 1)
        if held >= CODE_DEPTH:
            self.drops[channel] += 1
            self.drop_cycles.add(cycle)
            return None
        record = Record()
        record.strobe = cycle
        record.channel = channel
        record.code = code
        record.cal = cal
        record.coarse = (cycle - CAPTURE_DELAY) & 0xFFFFFFFF
        record.stamp = tod_stepped(self.t0, cycle - CAPTURE_DELAY, self.steps)
        record.emit = max(cycle + EMIT_DELAY, self._last_emit + 1)
        record.order = len(self.accepted)
        self._last_emit = record.emit
        self.accepted.append(record)
        return record

    @staticmethod
    def correct(record, latency, uncal=False, lat_range=False):
        record.fine = linear_fine(record.code)
        record.latency = latency
        record.time = record.stamp - record.fine - latency
        record.uncal = uncal
        record.lat_range = lat_range
        record.gate = False

    def decide(self, tagged):
        """Decision of one injection from the records tagged in its gate."""
        if not tagged:
            return MISSING
        return SAMPLE if len(tagged) == 1 else COLLIDE

    def route(self, records, injections, epochs, gnss_stream, fiber_stream=0):
        """Expected outputs.

        injections: list of lists of tagged records, one list per injection.
        epochs: grid times (fine units) in order of their ticks, each with the
        grid time of the next tick (or None).
        """
        sample_ids = set()
        collide_ids = set()
        decisions = []
        for tagged in injections:
            kind = self.decide(tagged)
            decisions.append((kind, tagged[0] if kind == SAMPLE else None))
            if kind == SAMPLE:
                sample_ids.add(id(tagged[0]))
            elif kind == COLLIDE:
                collide_ids.update(id(r) for r in tagged)

        stream, hits, gnss, bedge, fib = [], [], [], [], []
        for r in records:
            if id(r) in sample_ids:
                continue
            collide = id(r) in collide_ids
            flags = ((FLAG_UNCAL if r.uncal else 0)
                     | (FLAG_COLLIDE if collide else 0)
                     | (FLAG_LAT_RANGE if r.lat_range else 0))
            if r.cal:
                hits.append((r.channel, r.code))
            elif r.channel == self.gnss:
                gnss.append((r.coarse, r.fine, r.latency, r.time))
                if gnss_stream:
                    stream.append((r.channel, r.time, flags))
            elif r.channel < self.n_in:
                stream.append((r.channel, r.time, flags))
            elif self.fib0 <= r.channel < self.n_ch:
                port = r.channel - self.fib0
                fib.append((port, r.time, generation(r.coarse, self.steps)))
                if (fiber_stream >> port) & 1:
                    stream.append((r.channel, r.time, flags))

        b_live = sorted((r for r in records
                         if r.channel == self.b and id(r) not in sample_ids
                         and id(r) not in collide_ids),
                        key=lambda r: (r.time, r.order))
        for grid, next_grid in epochs:
            for r in b_live:
                if r.time >= grid and (next_grid is None or r.time < next_grid):
                    bedge.append((r.coarse, r.fine, r.latency, r.time))
                    break
        return {"stream": stream, "hits": hits, "gnss": gnss,
                "bedge": bedge, "fib": fib, "decisions": decisions}
