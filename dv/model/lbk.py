from timebase import P_F, bitreverse8

SPAN = 16 * P_F
INT32_MIN = -(1 << 31)
INT32_MAX = (1 << 31) - 1


def sat32(value):
    return max(INT32_MIN, min(INT32_MAX, value))


def rnd(value, shift):
    if shift <= 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def pulse_code(count):
    return bitreverse8(count & 0xFF)


def code_delay(code):
    return (code * 136533 + 128) // 256


def measurement(delta_coarse, fine, k_total):
    return (delta_coarse % (1 << 32)) * 136533 - fine - k_total


class Tracker:
    """Alpha-beta latency tracker of one channel."""

    def __init__(self, ka=2, kb=5):
        self.ka = ka
        self.kb = kb
        self.estimate = 0
        self.drift = 0
        self.live = 0

    def load(self, value):
        self.estimate = value
        self.drift = 0
        self.live = value

    def _finish(self):
        self.live = self.estimate + rnd(self.drift, self.kb + 1)

    def update(self, measured):
        predicted = sat32(self.estimate + rnd(self.drift, self.kb))
        residual = sat32(measured - predicted)
        self.estimate = sat32(predicted + rnd(residual, self.ka))
        self.drift = sat32(self.drift + residual)
        self._finish()

    def coast(self):
        self.estimate = sat32(self.estimate + rnd(self.drift, self.kb))
        self._finish()

    @property
    def in_use(self):
        return min(max(self.live, 0), SPAN)

    @property
    def out_of_range(self):
        return self.live != self.in_use

    @property
    def register(self):
        return self.in_use | (1 << 31 if self.out_of_range else 0)


class LoopbackModel:
    """Injections of the loopback unit and the tracker of each channel,
    from the pulses seen on lbk_pulse and the returns the board produced."""

    def __init__(self, n_ch, ka=2, kb=5):
        self.trackers = [Tracker(ka, kb) for _ in range(n_ch)]
        self.pulses = [0] * n_ch
        self.path = [0] * n_ch
        self.gate_half = P_F
        self.counts = {"samples": 0, "collisions": 0, "missing": 0, "skipped": 0}

    def expected_code(self, channel):
        return pulse_code(self.pulses[channel])

    def injection(self, channel, code, pulse_cycle, returns, table):
        """returns: the records of the channel that landed in the gate, as
        (coarse, code) pairs. Gives the kind and the measurement."""
        self.pulses[channel] += 1
        total = code_delay(code) + self.path[channel]
        if not returns:
            self.counts["missing"] += 1
            self.trackers[channel].coast()
            return "missing", None
        if len(returns) > 1:
            self.counts["collisions"] += 1
            self.trackers[channel].coast()
            return "collide", None
        coarse, return_code = returns[0]
        delta = (coarse - pulse_cycle) % (1 << 32)
        measured = measurement(delta, table[return_code], total)
        self.counts["samples"] += 1
        if delta >= 512:
            self.trackers[channel].coast()
        else:
            self.trackers[channel].update(measured)
        return "sample", measured

    def skip(self, channel):
        self.counts["skipped"] += 1
        self.trackers[channel].coast()

    def gate(self, channel, pulse_time_fine, code):
        centre = pulse_time_fine + code_delay(code) + self.path[channel]
        return centre - self.gate_half, centre + self.gate_half
