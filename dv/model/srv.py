import math

TRACKING = 0
ACQUISITION = 1
HOLDOVER = 2
TWO_64 = 2.0 ** 64


class Servo:
    """The servo of the epoch program in float64: proportional and integral
    terms, DAC code, rate word, aging fit and acquisition requests.
    Fractions are real numbers here (a word V in 2^-64 is V / 2^64)."""

    def __init__(self, tc_log2=6, fit_log2=6, efc_gain=1844674, dac_min=0, dac_max=0xFFFFF,
                 dac_base=0x80000, slew_bound=1 << 36, acq_threshold=65536):
        self.m = tc_log2
        self.h = fit_log2
        self.g = efc_gain / TWO_64
        self.dac_min = dac_min
        self.dac_max = dac_max
        self.dac_base = dac_base
        self.bound = slew_bound
        self.threshold = acq_threshold
        self.integrator = 0.0
        self.dac = dac_base
        self.slope = 0.0
        self.block = []
        self.skip = 0

    def fit(self, frequency_word):
        # Least-squares slope of F over a block of 2^h tracking epochs.
        self.block.append(math.floor(frequency_word / 2 ** 8))
        n = 1 << self.h
        if len(self.block) == n:
            total = sum(self.block)
            running = sum(sum(self.block[:index + 1]) for index in range(n))
            self.slope = 2 ** 8 * 6 * ((n + 1) * total - 2 * running) / (n ** 3 - n) / TWO_64
            self.block = []

    def epoch(self, mode, interval_us, e_t=None, residual=None, slewing=False, f_a=None):
        """One run. e_t and residual in fine units (None when invalid), f_a
        A's frequency against the ensemble (fraction). Returns the DAC code,
        the rate word and an acquisition request."""
        interval_ns = interval_us * 1000.0
        previous = self.dac
        proportional = 0.0
        proposed = self.integrator
        updates = False
        if mode == TRACKING and e_t is not None and not slewing:
            u = max(-2 ** 31, min(2 ** 31 - 1, e_t))
            v = u / (2 ** 16 * interval_ns)
            proportional = v / 2 ** (self.m - 1)
            proposed = self.integrator + v / 2 ** (2 * self.m)
            updates = True
        elif mode == HOLDOVER:
            proposed = self.integrator + self.slope
        code = self.dac_base + math.floor(-proposed / self.g)
        clamped = min(self.dac_max, max(self.dac_min, code))
        if clamped != code:
            proposed = self.integrator
            updates = False
        self.integrator = proposed
        self.dac = clamped
        if updates:
            self.fit(self.integrator * TWO_64)
        else:
            self.block = []
        if f_a is None:
            f_a = self.g * (previous - self.dac_base)
        steering = -proportional - self.integrator
        frequency = f_a + self.g * (self.dac - previous)
        rate = math.floor((steering - frequency) * 2 ** 48 + 0.5)
        rate = max(-2 ** 31, min(2 ** 31 - 1, rate))
        request = None
        if self.skip:
            self.skip -= 1
        elif (mode == ACQUISITION and residual is not None and not slewing
              and abs(residual) > self.threshold):
            request = self.acquisition(residual)
            self.skip = 2
        return self.dac, rate, request

    def acquisition(self, residual):
        if residual < 0:
            return ("step", -residual)
        slew = min(residual, 1 << 27) * 12 * (1 << 32)
        if slew // (1 << 32) >= self.bound:
            return ("slew", (1 << 32) - 1, 0)
        count = slew // self.bound
        return ("slew", count, slew - count * self.bound)
