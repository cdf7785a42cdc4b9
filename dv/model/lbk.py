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
