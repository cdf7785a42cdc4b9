import numpy as np

from servo import ACQUISITION, HOLDOVER, Servo
from servo_plant import FINE, time_change


class ChangePlant:
    """Oscillator A with aging per second of elapsed time, steered by the
    EFC DAC and read against a noisy GNSS pulse, on an interval that
    changes. intervals_us[k] is the interval in force from the tick of epoch
    k. As in the fixed-interval plant, the outputs of run k close the step
    to grid time k + 1, which lasts the interval in force at that tick, so
    the run before a change is applied over one interval of the new length."""

    def __init__(self, intervals_us, offset=2e-10, aging_per_s=4e-14, white_fm=1e-13,
                 gnss_ns=0.5, gain_error=0.05, config=None, start_ns=0.0, seed=1):
        rng = np.random.default_rng(seed)
        self.config = config
        self.intervals_us = list(intervals_us)
        epochs = len(self.intervals_us)
        lengths = np.asarray(self.intervals_us, dtype=np.float64) * 1e-6
        elapsed = np.concatenate(([0.0], np.cumsum(lengths[1:])))
        self.free = offset + aging_per_s * elapsed + white_fm * rng.standard_normal(epochs)
        self.gnss = gnss_ns * rng.standard_normal(epochs)
        self.gain = config.gain * (1.0 + gain_error)
        self.x = [start_ns]

    def interval_ns(self, epoch):
        return self.intervals_us[epoch] * 1000.0

    def interval_next_ns(self, epoch):
        return self.interval_ns(min(epoch + 1, len(self.intervals_us) - 1))

    def measured(self, epoch):
        return int(round((self.x[epoch] + self.gnss[epoch]) * FINE))

    def advance(self, dac, rate, step_ns=0.0):
        epoch = len(self.x) - 1
        frequency = (self.free[epoch] + self.gain * (dac - self.config.dac_base)
                     + rate * 2.0 ** -48)
        self.x.append(self.x[-1] + self.interval_ns(epoch + 1) * frequency + step_ns)


def run_change_model(plant, modes, config, servo_class=Servo):
    """Closed loop of the float64 servo on the plant. Each run forms its
    terms with the interval of the epoch after it, over which its rate and
    code apply, and its fit with the interval in force at its tick."""
    servo = servo_class(config)
    results = []
    in_force = (config.dac_base, 0, 0.0)
    for epoch, mode in enumerate(modes):
        if epoch:
            plant.advance(*in_force)
        valid = mode != HOLDOVER
        error = plant.measured(epoch)
        result = servo.epoch(mode, error, valid, error, valid and mode == ACQUISITION,
                             False, plant.interval_ns(epoch),
                             interval_next_ns=plant.interval_next_ns(epoch))
        in_force = (result.dac, result.rate, time_change(result, config))
        results.append(result)
    return plant, results
