import math

ONE = 1 << 30
MEMBERS = ("A", "B")
V_MIN = 2.0 ** -48                   # one LSB of V_j, ns^2
V_LIMIT = 1 << 63                    # V_j saturates at 2^15 ns^2, in LSB
V_FLOOR = 1_553_445_925              # q^2 / 12 in LSB, q the nominal bin of 8.138 ps


class EnsembleConfig:
    def __init__(self, cap=ONE, ksigma2=6400, kf=6, kr=2, drop_epochs=64, min_pairs=32,
                 default_avar=(1e-12, 1e-12), efc_gain=1844674 / 2.0 ** 64,
                 dac_base=0x80000):
        self.cap = cap
        self.ksigma2 = ksigma2
        self.kf = kf
        self.kr = kr
        self.drop_epochs = drop_epochs
        self.min_pairs = min_pairs
        self.default_avar = list(default_avar)
        self.efc_gain = efc_gain
        self.dac_base = dac_base


# WEIGHTS
def weights(variances, active, cap):
    """Integer weights in 2^-30 of the active members: raw inverse-variance
    weights, the cap with the excess shared by proportion, then the
    remainder to the largest weight below the cap."""
    count = sum(active)
    result = [0] * len(variances)
    if count == 0:
        return result
    inverse = [1.0 / v if on else 0.0 for v, on in zip(variances, active)]
    total = sum(inverse)
    for j, on in enumerate(active):
        if on:
            result[j] = int(math.floor(ONE * inverse[j] / total))
    limit = max(cap, -(-ONE // count))

    capped = [False] * len(result)
    while True:
        over = [j for j, on in enumerate(active) if on and result[j] > limit]
        if not over:
            break
        for j in over:
            excess = result[j] - limit
            result[j] = limit
            capped[j] = True
            others = [i for i, on in enumerate(active) if on and not capped[i]]
            share_total = sum(result[i] for i in others)
            if not others:
                break
            if share_total == 0:
                for i in others:
                    result[i] += excess // len(others)
            else:
                for i in others:
                    result[i] += excess * result[i] // share_total

    remainder = ONE - sum(result)
    while remainder > 0:
        below = [j for j, on in enumerate(active) if on and result[j] < limit]
        if not below:
            break
        j = max(below, key=lambda i: (result[i], -i))
        given = min(remainder, limit - result[j])
        result[j] += given
        remainder -= given
    return result


# ENSEMBLE
class Ensemble:
    """AT1 ensemble of A and B against A's clock, one call per program run.
    Phases in ns, frequencies as plain fractions. The run closes the epoch
    that its tick ended with the interval of the last run (E_old), then
    takes the interval in force from the tick (E_new) and applies the terms
    of the new epoch."""

    def __init__(self, config=None, interval_us=10):
        self.config = config or EnsembleConfig()
        self.interval = interval_us * 1000.0     # E_new of the last run, ns
        self.e_old = None                        # none before the first run
        self.x0 = 0.0
        self.freq = [0.0, 0.0]
        self.freq_gnss = [0.0, 0.0]
        self.b_last = None
        self.gnss_last = [(0.0, False), (0.0, False)]
        self.drop = [0, 0]
        self.dac_last = self.config.dac_base
        self.w = [ONE, 0]
        self.variances = [0.0, 0.0]
        self.drops = [0, 0]
        self.status = {}

    def frequency_words(self):
        """f_A and f_B as the program holds them, in 2^-64."""
        return [value * 2.0 ** 64 for value in self.freq]

    def epoch(self, x_ag, x_bg, x_ab, valid, avar_a, avar_b, pairs0, dac, interval_us=None):
        """x_* in ns, valid as r35 (bit 0 x_AG, bit 1 x_BG, bit 2 x_AB, bit 5
        x_AG took an origin), avar_* the level-0 hat results and pairs0 its
        pair count, dac the code in force from this tick and interval_us the
        interval in force from this tick (unchanged when None). Returns x_EG
        (ns) and f_A (fraction)."""
        config = self.config
        if interval_us is not None:
            self.interval = interval_us * 1000.0
        if self.e_old is None:
            self.e_old = self.interval
        tau = self.e_old
        ag_valid = bool(valid & 1)
        bg_valid = bool(valid & 2)
        ab_valid = bool(valid & 4)
        origin = bool(valid & 32)

        # DROP COUNTDOWN
        self.drop = [max(0, count - 1) for count in self.drop]

        # PREDICTIONS AND MEASUREMENTS
        predicted = [self.freq[0] * tau, self.freq[1] * tau]
        b_available = ab_valid and self.b_last is not None
        x_b = -x_ab
        change_b = x_b - self.b_last if b_available else 0.0
        terms = [predicted[0], predicted[1] - change_b]

        # VARIANCES
        measured = pairs0 >= max(config.min_pairs, 1)
        sigma2 = [avar_a, avar_b] if measured else list(config.default_avar)
        variances = [min(max(math.floor(value * tau ** 2 / V_MIN), V_FLOOR), V_LIMIT) * V_MIN
                     for value in sigma2]
        self.variances = variances

        # ACTIVE MEMBERS AND WEIGHTS
        available = [True, b_available]
        active = [available[j] and self.drop[j] == 0 for j in range(2)]
        w = weights(variances, active, config.cap)

        # STEP TEST
        gnss_now = [(x_ag, ag_valid), (x_bg, bg_valid)]
        gnss_pairs = [not origin and now[1] and last[1]
                      for now, last in zip(gnss_now, self.gnss_last)]
        stepped = False
        gnss_decided = False
        if all(active):
            mean = sum(w[j] * terms[j] for j in range(2)) / ONE
            k2 = config.ksigma2 / 256.0
            candidates = [j for j in range(2) if (terms[j] - mean) ** 2 > k2 * variances[j]]
            if (terms[0] - terms[1]) ** 2 <= k2 * (variances[0] + variances[1]):
                candidates = []
            if candidates:
                stepped = True
                gnss_decided = all(gnss_pairs)
                if gnss_decided:
                    eta = [abs(gnss_now[j][0] - self.gnss_last[j][0] - self.freq_gnss[j] * tau)
                           for j in range(2)]
                    dropped = [0] if eta[0] >= eta[1] else [1]
                else:
                    dropped = candidates
                for j in dropped:
                    self.drop[j] = config.drop_epochs
                    self.drops[j] += 1
                    active[j] = False
                w = weights(variances, active, config.cap)
        self.w = w

        # ENSEMBLE PHASE
        if any(active):
            step_x0 = sum(w[j] * terms[j] for j in range(2)) / ONE
        else:
            step_x0 = predicted[0]
        self.x0 += step_x0

        # FREQUENCIES
        shifts = [config.kr if self.drop[j] else config.kf for j in range(2)]
        self.freq[0] += (step_x0 - predicted[0]) / (tau * 2.0 ** shifts[0])
        if b_available:
            self.freq[1] += (change_b + step_x0 - predicted[1]) / (tau * 2.0 ** shifts[1])
        for j in range(2):
            if gnss_pairs[j]:
                change = gnss_now[j][0] - self.gnss_last[j][0]
                self.freq_gnss[j] += ((change - self.freq_gnss[j] * tau)
                                      / (tau * 2.0 ** shifts[j]))

        # READINGS
        if ab_valid:
            self.b_last = x_b
        elif self.b_last is not None:
            self.b_last += predicted[1] - step_x0
        self.gnss_last = gnss_now

        # NEW INTERVAL AND FEED-FORWARD
        self.e_old = self.interval
        forward = config.efc_gain * (dac - self.dac_last)
        self.freq[0] += forward
        self.freq_gnss[0] += forward
        self.dac_last = dac

        self.status = {"coast": not any(active), "default": not measured,
                       "gnss_decided": gnss_decided, "stepped": stepped,
                       "available": available, "active": active}
        return x_ag - self.x0, self.freq[0]
