import math

TWO64 = 2.0 ** 64
TWO96 = 2.0 ** 96
FINE = 1 << 16
RATE_MIN = -(1 << 31)
RATE_MAX = (1 << 31) - 1
SLEW_LIMIT = 1 << 27
SLEW_SCALE = 12 << 32                # u per fine unit

TRACKING = 0
ACQUISITION = 1
HOLDOVER = 2


class ServoConfig:
    def __init__(self, tc_log2=6, fit_log2=6, efc_gain=1844674, dac_min=0, dac_max=0xFFFFF,
                 dac_base=0x80000, slew_bound=1 << 36, acq_threshold=65536):
        self.tc_log2 = tc_log2
        self.fit_log2 = fit_log2
        self.efc_gain = efc_gain                 # 2^-64 per LSB
        self.dac_min = dac_min
        self.dac_max = dac_max
        self.dac_base = dac_base
        self.slew_bound = slew_bound
        self.acq_threshold = acq_threshold

    @property
    def gain(self):
        return self.efc_gain / TWO64


class ServoResult:
    __slots__ = ("dac", "rate", "step", "slew", "updated", "clamped", "mode", "quotient",
                 "steering", "frequency_a", "dac_prev", "interval_changed", "interval_next")

    def __init__(self):
        self.step = None                         # fine units
        self.slew = None                         # (negative, count, remainder)
        self.updated = False
        self.clamped = False


class Servo:
    """Type-II servo of the epoch program in float64: F as a fraction, the
    aging slope a as a fraction per microsecond, the time error in fine
    units, the DAC code and the rate as integers."""

    def __init__(self, config=None):
        self.config = config or ServoConfig()
        self.integrator = 0.0
        self.dac_prev = self.config.dac_base
        self.fit_sum = 0
        self.fit_running = 0
        self.fit_count = 0
        self.fit_log2 = None                     # h of the block in progress
        self.slope = 0.0                         # per us
        self.skip = 0
        self.interval_us = 0                     # sampled at the last tick, 0 after reset

    # AGING FIT
    def _fit_restart(self):
        self.fit_sum = 0
        self.fit_running = 0
        self.fit_count = 0

    def _fit_add(self, interval_us):
        # A block is of one h, and an empty one takes the h of its first
        # epoch. The h in force is compared only here, in an epoch that adds.
        h = self.config.fit_log2
        if self.fit_count and h != self.fit_log2:
            self._fit_restart()
        self.fit_log2 = h
        self.fit_sum += math.floor(self.integrator * TWO64 / 256.0)
        self.fit_running += self.fit_sum
        self.fit_count += 1
        n = 1 << h
        if self.fit_count == n:
            slope = (2.0 ** 40 * 6.0 * ((n + 1) * self.fit_sum - 2 * self.fit_running)
                     / ((n ** 3 - n) * interval_us))
            slope = max(-2.0 ** 63, min(2.0 ** 63 - 1, slope))
            self.slope = slope / TWO96
            self._fit_restart()

    # ACQUISITION
    def _acquire(self, residual, residual_valid, slewing, result):
        if self.skip:
            self.skip -= 1
            return
        if not residual_valid or slewing or abs(residual) <= self.config.acq_threshold:
            return
        if residual < 0:
            result.step = -residual
        else:
            amount = min(residual, SLEW_LIMIT) * SLEW_SCALE
            bound = self.config.slew_bound
            if amount >> 32 >= bound:
                result.slew = (True, (1 << 32) - 1, 0)
            else:
                count = amount // bound
                result.slew = (True, count, amount - count * bound)
        self.skip = 2

    def rate(self, result, dac):
        frequency = result.frequency_a + self.config.gain * (dac - result.dac_prev)
        rate = math.floor((result.steering - frequency) * 2.0 ** 48 + 0.5)
        return max(RATE_MIN, min(RATE_MAX, rate))

    def near_boundary(self, result, interval_ns=None, time_ns=5e-6):
        # The program tracks this model to a few fs of time per interval, so
        # its integrator may differ by time_ns / I, and a quotient that close
        # to an integer may floor either way. I is the run's next interval.
        if interval_ns is None:
            interval_ns = result.interval_next
        margin = time_ns / interval_ns / self.config.gain
        return abs(result.quotient - round(result.quotient)) <= margin

    # EPOCH
    def idle(self, interval_ns):
        """An epoch with the servo disabled: the state is left as it is, but a
        change of the interval still restarts the fit block."""
        interval_us = int(round(interval_ns / 1000.0))
        if interval_us != self.interval_us:
            self._fit_restart()
        self.interval_us = interval_us

    def epoch(self, mode, error, error_valid, residual, residual_valid, slewing,
              interval_ns, freq_a=None, interval_next_ns=None):
        """mode: GNSS reference mode, error: e_T (fine), residual: e (fine),
        interval_ns: the interval in force at this epoch's tick, freq_a: A
        against the ensemble (fraction), by default the single-member
        ensemble's g (D_prev - D_base), interval_next_ns: the interval that
        the next tick puts in force, by default the one in force. The rate
        and code of this run apply over the next epoch, so v, P and both
        integrator steps are formed with interval_next_ns, and only the fit
        uses interval_ns."""
        config = self.config
        g = config.gain
        m = config.tc_log2
        result = ServoResult()
        result.mode = mode
        if freq_a is None:
            freq_a = g * (self.dac_prev - config.dac_base)

        # Restart the fit block before this epoch adds to it when the tick
        # changed the interval, so that a fit never spans two intervals.
        interval_us = int(round(interval_ns / 1000.0))
        result.interval_changed = interval_us != self.interval_us
        self.idle(interval_ns)
        if interval_next_ns is None:
            interval_next_ns = interval_ns
        next_us = int(round(interval_next_ns / 1000.0))
        result.interval_next = interval_next_ns

        proportional = 0.0
        tracking = mode == TRACKING and error_valid and not slewing
        if tracking:
            u = max(-(1 << 31), min((1 << 31) - 1, error))
            v = u / (FINE * interval_next_ns)
            proportional = v / 2.0 ** (m - 1)
            proposed = self.integrator + v / 2.0 ** (2 * m)
        elif mode == HOLDOVER:
            proposed = self.integrator + self.slope * next_us
        else:
            proposed = self.integrator

        result.quotient = -proposed / g
        steps = math.floor(result.quotient)
        dac = max(config.dac_min, min(config.dac_max, config.dac_base + steps))
        result.clamped = dac != config.dac_base + steps
        if not result.clamped:
            self.integrator = proposed
        result.updated = tracking and not result.clamped

        result.steering = -proportional - self.integrator
        result.frequency_a = freq_a
        result.dac_prev = self.dac_prev
        result.dac = dac
        result.rate = self.rate(result, dac)
        self.dac_prev = dac

        if result.updated:
            self._fit_add(interval_us)
        else:
            self._fit_restart()

        if mode == ACQUISITION:
            self._acquire(residual, residual_valid, slewing, result)
        else:
            self.skip = max(0, self.skip - 1)
        return result
