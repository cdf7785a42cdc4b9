import math

import numpy as np

FINE = 65536.0  # fine units per ns
TRACK, ACQUIRE, HOLDOVER = 0, 1, 2
RATE_MAX = 2**31 - 1
SLEW_UNITS_PER_NS = 12 * 2.0**48
SLEW_MAX_FINE = 2**27


class ServoModel:
    """Float64 model of the servo, written from its notes."""

    def __init__(self, tc_log2=6, fit_log2=6, gain=1844674, dac_min=0, dac_max=0xFFFFF,
                 dac_base=0x80000, slew_bound=1 << 36, acq_threshold=65536, interval_us=1000000):
        self.m = tc_log2
        self.h = fit_log2
        self.g = gain * 2.0**-64
        self.dac_min = dac_min
        self.dac_max = dac_max
        self.dac_base = dac_base
        self.bound = slew_bound
        self.threshold = acq_threshold
        self.interval_us = interval_us
        self.integrator = 0.0
        self.dac_prev = dac_base
        self.fit_values = []
        self.fit_h = None  # h of the block in progress
        self.slope = 0.0  # fraction per us
        self.epochs = 0  # enabled epochs, of any mode
        self.last_request = None  # epoch of the last acquisition request
        self.limited = False
        self.updated = False  # the last epoch updated the integrator from e_T

    def set_interval(self, interval_us):
        """The interval in force from this epoch's tick. A change restarts the fit."""
        if interval_us != self.interval_us:
            self.fit_values = []
        self.interval_us = interval_us

    def epoch(self, mode, e_t=None, residual=None, slewing=False, next_interval_us=None):
        """One epoch with the servo enabled. e_t and residual are in fine units
        (None when invalid), and next_interval_us is the interval over which
        this epoch's rate and code apply (the one in force when None). An epoch
        with ENABLE clear leaves the state as it is, so it is not run here.
        Returns (rate, dac, step, slew) with step in fine units and slew as (n, rem)."""
        self.epochs += 1
        step = slew = None
        next_us = self.interval_us if next_interval_us is None else next_interval_us
        interval_ns = next_us * 1000.0
        proportional = 0.0
        integrator = self.integrator
        updated = False
        if mode == TRACK and e_t is not None and not slewing:
            u = min(max(e_t, -2.0**31), 2.0**31 - 1)
            v = u / (interval_ns * FINE)
            proportional = v / 2.0 ** (self.m - 1)
            integrator = self.integrator + v / 2.0 ** (2 * self.m)
            updated = True
        elif mode == HOLDOVER:
            integrator = self.integrator + self.slope * next_us
        elif mode == ACQUIRE:
            step, slew = self.acquire(residual, slewing)

        # DAC and rate
        code = self.dac_base + math.floor(-integrator / self.g)
        clamped = min(max(code, self.dac_min), self.dac_max)
        self.limited = clamped != code
        if self.limited:
            integrator = self.integrator
            updated = False
        self.integrator = integrator
        self.updated = updated
        frequency_a = self.g * (clamped - self.dac_base)
        steering = -proportional - integrator
        rate = round((steering - frequency_a) * 2.0**48)
        rate = min(max(rate, -RATE_MAX - 1), RATE_MAX)
        self.dac_prev = clamped

        if updated:
            self.fit(integrator)
        else:
            self.fit_values = []
        return rate, clamped, step, slew

    def fit(self, value):
        # a block is of one h, and an empty one takes the h of its first epoch
        if self.fit_values and self.h != self.fit_h:
            self.fit_values = []
        if not self.fit_values:
            self.fit_h = self.h
        self.fit_values.append(value)
        n = 2**self.h
        if len(self.fit_values) == n:
            index = np.arange(n)
            per_epoch = float(np.polyfit(index, np.array(self.fit_values), 1)[0])
            self.slope = per_epoch / self.interval_us
            self.fit_values = []

    def acquire(self, residual, slewing):
        # no request in the last two epochs, whatever their mode
        if self.last_request is not None and self.epochs - self.last_request <= 2:
            return None, None
        if residual is None or slewing or abs(residual) <= self.threshold:
            return None, None
        self.last_request = self.epochs
        if residual < 0:
            return -residual, None
        total = min(residual, SLEW_MAX_FINE) * 12 * 2**32
        if total >> 32 >= self.bound:
            return None, (2**32 - 1, 0)
        count = total // self.bound
        return None, (count, total - count * self.bound)


class Plant:
    """Oscillator A, the ToD built on it and a noisy GNSS reference, in ns."""

    def __init__(self, rng_seed, interval_s=1.0, offset=2e-10, aging=0.0, white_fm=1e-11,
                 gnss_noise=2.0, gain_true=1.05e-13, dac_base=0x80000):
        self.rng = np.random.default_rng(rng_seed)
        self.interval_ns = interval_s * 1e9
        self.offset = offset
        self.aging = aging
        self.white_fm = white_fm
        self.gnss_noise = gnss_noise
        self.gain = gain_true
        self.dac_base = dac_base

    def noise(self, count):
        """Draws the noise of count epochs up front, so two loops see the same."""
        return (self.rng.normal(0.0, self.white_fm, count),
                self.rng.normal(0.0, self.gnss_noise, count))


class PlantState:
    def __init__(self, plant, tod_offset=0.0):
        self.plant = plant
        self.phase_a = 0.0
        self.tod = tod_offset
        self.rate = 0
        self.dac = plant.dac_base
        self.interval_ns = plant.interval_ns
        self.elapsed_s = 0.0

    def measure(self, gnss_error):
        return (round((self.phase_a - gnss_error) * FINE), round((self.tod - gnss_error) * FINE))

    def apply(self, rate, dac, step, slew, bound):
        self.rate = rate
        if dac is not None:
            self.dac = dac
        if step is not None:
            self.tod += step / FINE
        if slew is not None:
            count, rem = slew
            self.tod -= (count * bound + rem) / SLEW_UNITS_PER_NS

    def advance(self, white_fm):
        plant = self.plant
        frequency = (plant.offset + plant.aging * self.elapsed_s + white_fm
                     + plant.gain * (self.dac - plant.dac_base))
        self.phase_a += frequency * self.interval_ns
        self.tod += (frequency + self.rate * 2.0**-48) * self.interval_ns
        self.elapsed_s += self.interval_ns * 1e-9
