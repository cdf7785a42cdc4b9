import numpy as np

from servo import ACQUISITION, HOLDOVER, TRACKING, Servo, ServoConfig

FINE = 65536.0


class Plant:
    """Oscillator A steered by the EFC DAC and read against a noisy GNSS
    pulse, at one sample per epoch. x is the ToD error against true time
    in ns at each grid time. Noise is drawn up front from the seed, so a
    design run and a model run see the same samples."""

    def __init__(self, epochs, interval_ns=1e9, offset=2e-10, aging=4e-14, white_fm=1e-12,
                 gnss_ns=2.0, gain_error=0.05, config=None, start_ns=0.0, seed=1):
        rng = np.random.default_rng(seed)
        self.config = config or ServoConfig()
        self.interval = interval_ns
        self.free = offset + aging * np.arange(epochs) + white_fm * rng.standard_normal(epochs)
        self.gnss = gnss_ns * rng.standard_normal(epochs)
        self.gain = self.config.gain * (1.0 + gain_error)
        self.x = [start_ns]

    def measured(self, epoch):
        return int(round((self.x[epoch] + self.gnss[epoch]) * FINE))

    def advance(self, dac, rate, step_ns=0.0):
        """Close the interval from the last grid time to the next one with
        the DAC code, rate and time step in force over it, which are the
        outputs of the run one epoch earlier."""
        epoch = len(self.x) - 1
        frequency = (self.free[epoch] + self.gain * (dac - self.config.dac_base)
                     + rate * 2.0 ** -48)
        self.x.append(self.x[-1] + self.interval * frequency + step_ns)


def schedule(tracking, holdover):
    return [TRACKING] * tracking + [HOLDOVER] * holdover


def run_model(plant, modes, config=None):
    """Closed loop of the float64 servo on the plant. Returns the plant
    and the list of servo results."""
    servo = Servo(config or plant.config)
    results = []
    in_force = (plant.config.dac_base, 0, 0.0)
    for epoch, mode in enumerate(modes):
        if epoch:
            plant.advance(*in_force)
        valid = mode != HOLDOVER
        error = plant.measured(epoch)
        result = servo.epoch(mode, error, valid, error, valid and mode == ACQUISITION,
                             False, plant.interval)
        in_force = (result.dac, result.rate, time_change(result, servo.config))
        results.append(result)
    return plant, results


def time_change(result, config):
    """Time moved by a step or slew request, in ns."""
    change = (result.step or 0) / FINE
    if result.slew:
        negative, count, remainder = result.slew
        amount = (count * config.slew_bound + remainder) / (12 << 32) / FINE
        change += -amount if negative else amount
    return change


def rms(values):
    values = np.asarray(values, dtype=np.float64)
    return float(np.sqrt(np.mean(values ** 2)))
