from fractions import Fraction

from timebase import P_FINE, signed

B_PERIOD_FINE = 6_553_600
HALF_B = B_PERIOD_FINE // 2


def b_phase(coarse_since_reset, fine, latency):
    m = coarse_since_reset % 48
    return (m * 136533 + round(Fraction(m, 3)) - fine - latency) % B_PERIOD_FINE


class PhaseModel:
    """x_AG, x_AB, x_BG and e_T of one epoch after another."""

    def __init__(self):
        self.x_ab = None
        self.last_u = None
        self.ab_steps = 0
        self.phi = None
        self.offset_origin = None
        self.last_coarse = None
        self.cycles_since_ref = 0
        self.interval_us = None
        self.ag_restarts = 0

    def b_sample(self, coarse, fine, latency):
        u = b_phase(coarse, fine, latency)
        origin = self.x_ab is None
        valid = True
        if origin:
            self.x_ab = u
        else:
            change = (u - self.last_u + HALF_B) % B_PERIOD_FINE - HALF_B
            if change == -HALF_B:
                self.ab_steps += 1
                valid = False
            else:
                self.x_ab += change
        self.last_u = u
        return valid, origin, self.x_ab

    def tick(self, interval_us):
        # N grows by 480 x interval_us at every tick since the last reference.
        changed = self.interval_us is not None and interval_us != self.interval_us
        self.interval_us = interval_us
        self.cycles_since_ref += 480 * interval_us
        if changed:
            self.phi = None

    def reference(self, coarse, offset):
        origin = self.phi is None
        if not origin:
            deviation = signed(coarse - self.last_coarse - self.cycles_since_ref, 32)
            if abs(deviation) > 32767:
                self.ag_restarts += 1
                origin = True
            else:
                self.phi += deviation * P_FINE
        if origin:
            self.phi = Fraction(offset)
        self.last_coarse = coarse
        self.cycles_since_ref = 0
        x_ag = round_half_up(self.phi) - offset
        return origin, x_ag


def round_half_up(value):
    return (value + Fraction(1, 2)).__floor__()
