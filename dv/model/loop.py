import math

from allan import AllanEstimator, binary32_value
from ensemble import Ensemble, EnsembleConfig
from gref import GnssReference
from servo import Servo, ServoConfig

FINE = 65536.0
INTERVAL_US = 10
INTERVAL_NS = INTERVAL_US * 1000.0
CYCLES = 4800
DAC_LAG = 198                        # cycles from the tick to the end of the DAC frame
RATE_LAG = 31                        # cycles from the tick to the new increment
SLEWING_TAIL = 16                    # whole slew cycles left when tod_slewing falls


class LoopModel:
    """Epoch-level model of the whole loop at a 10 us interval: the GNSS
    reference decisions, the phase measurements, the Allan, ensemble and
    servo models, and oscillators A and B in free run plus the EFC steering.

    Epoch k is the epoch of the UTC grid time k. x_T is the ToD against UTC
    at that grid time in ns, the value the output pulse of that grid time
    shows against true time."""

    def __init__(self, lead_ns, noise_ns, a_offset=0.0, b_offset=0.0, efc_gain=1e-13,
                 servo=None, ensemble=None, n_tau=11, b_steps=()):
        self.servo = Servo(servo or ServoConfig())
        config = ensemble or EnsembleConfig()
        self.ensemble = Ensemble(config, INTERVAL_US)
        self.allan = AllanEstimator(n_tau, INTERVAL_US, floor=binary32_value(0x0D800000))
        self.reference = GnssReference()
        self.noise = noise_ns
        self.a_offset = a_offset
        self.b_offset = b_offset
        self.b_steps = list(b_steps)             # (epoch, fractional step)
        self.efc_gain = efc_gain
        self.x_t = lead_ns
        self.phase_a = 0.0                       # A's raw time against UTC, ns
        self.phase_b = 0.0
        self.in_force = (self.servo.config.dac_base, 0, 0.0, 0.0)
        self.previous = self.in_force
        self.slew_left = 0.0
        self.slew_flagged = False                # tod_slewing high in the last interval
        self.bound_ns = self.servo.config.slew_bound / (12 << 32) / FINE
        self.predicted = 0
        self.history = []
        self.epoch_index = 0

    def _b_frequency(self, epoch):
        return self.b_offset + sum(size for at, size in self.b_steps if epoch >= at)

    def advance(self):
        """Move from grid time k to k + 1. The outputs of run k - 1 act from
        tick k, the DAC a frame and the rate a few cycles after it, so the
        first cycles still run on those of run k - 2. A step of run k - 1
        is in every pulse from k + 1 on, and a slew moves the ToD at the
        bound until it is done."""
        base = self.servo.config.dac_base
        dac_old, rate_old, _, _ = self.previous
        dac_new, rate_new, step, slew = self.in_force
        steer_old = self.efc_gain * (dac_old - base)
        steer_new = self.efc_gain * (dac_new - base)
        steer = (steer_old * DAC_LAG + steer_new * (CYCLES - DAC_LAG)) / CYCLES
        rate = (rate_old * RATE_LAG + rate_new * (CYCLES - RATE_LAG)) / CYCLES * 2.0 ** -48
        frequency_a = self.a_offset + steer
        # A slew starts RATE_LAG cycles after its tick and then runs on
        # across the ticks until it is done.
        slew_cycles = CYCLES
        self.slew_flagged = bool(slew) or abs(self.slew_left) >= SLEWING_TAIL * self.bound_ns
        if slew:
            self.slew_left = slew
            slew_cycles = CYCLES - RATE_LAG
        slewed = 0.0
        if self.slew_left:
            room = self.bound_ns * slew_cycles
            slewed = math.copysign(min(abs(self.slew_left), room), self.slew_left)
            self.slew_left -= slewed
        self.phase_a += INTERVAL_NS * frequency_a
        self.phase_b += INTERVAL_NS * self._b_frequency(self.epoch_index)
        self.x_t += INTERVAL_NS * (frequency_a + rate) + step + slewed
        self.previous = self.in_force
        self.epoch_index += 1

    def epoch(self, noise_ns, pulse=True, measured_ab=None, measured_gnss=None):
        """One epoch with the receiver noise of its pulse (ns), or none.
        measured_ab, when given, is the measured A-B phase as (valid, fine
        units), used in place of the model's own, which has no quantization.
        measured_gnss, when given, is the measured (x_AG, x_BG) in fine units,
        used in the same way for the statistics. Returns the record of the
        epoch."""
        offset = int(round((self.x_t + noise_ns) * FINE)) if pulse else None
        decision = self.reference.epoch(offset, 0 if pulse else None, self.predicted)
        valid = decision["valid"]
        if valid:
            self.predicted = decision["oc"]
        mode = decision["mode"]

        # PHASES
        x_ag = int(round((self.phase_a + noise_ns) * FINE)) if valid else 0
        if measured_ab is None:
            ab_valid, x_ab = True, int(round((self.phase_a - self.phase_b) * FINE))
        else:
            ab_valid, x_ab = measured_ab
        flags = (0b001 if valid else 0) | (0b110 if ab_valid else 0)
        if not (valid and ab_valid):
            flags &= 0b101
        x_bg = x_ag - x_ab if flags & 0b010 else 0
        if measured_gnss is not None:
            x_ag = measured_gnss[0] if flags & 0b001 else 0
            x_bg = measured_gnss[1] if flags & 0b010 else 0

        # STATISTICS
        self.allan.epoch(x_ag, x_bg, x_ab, flags)
        level0 = self.allan.results[0]
        _, freq_a = self.ensemble.epoch(x_ag / FINE, x_bg / FINE, x_ab / FINE, flags,
                                        level0["A"], level0["B"], level0["N"],
                                        self.servo.dac_prev)

        # SERVO
        error = decision["oc"] if valid else 0
        residual = decision["residual"] if valid else 0
        # The program counts a slew flagged at any cycle since the previous
        # tick, which includes a request of the last run.
        slewing = self.slew_flagged or bool(self.in_force[3])
        result = self.servo.epoch(mode, error, valid, residual, valid, slewing, INTERVAL_NS,
                                  freq_a)
        step = (result.step or 0) / FINE
        slew = 0.0
        if result.slew:
            negative, count, remainder = result.slew
            slew = (count * self.servo.config.slew_bound + remainder) / (12 << 32) / FINE
            slew = -slew if negative else slew
        record = {"epoch": self.epoch_index, "x_t": self.x_t, "mode": mode, "error": error,
                  "valid": valid, "slewing": slewing, "dac": result.dac, "rate": result.rate,
                  "step": result.step, "slew": result.slew, "residual": residual,
                  "weights": list(self.ensemble.w), "drops": list(self.ensemble.drops),
                  "frequencies": list(self.ensemble.freq),
                  "pairs": level0["N"], "hats": (level0["A"], level0["B"]),
                  "status": dict(self.ensemble.status), "countdown": list(self.ensemble.drop)}
        self.history.append(record)
        self.advance()
        self.in_force = (result.dac, result.rate, step, slew)
        return record


def rms(values):
    return math.sqrt(sum(value * value for value in values) / len(values)) if values else 0.0

