import math

ONE = 1 << 30
V_LSB = 2.0**-48  # ns^2
V_MAX = 2.0**15  # ns^2
V_FLOOR = 1553445925  # floor(2^48 q^2 / 12), q = 1 / 122.88 ns, in V_LSB


def weights(active, variances, cap):
    """Integer weights of the active members, summing to exactly 2^30."""
    n = sum(active)
    members = len(active)
    w = [0] * members
    if n == 0:
        return w
    total = sum(1.0 / variances[j] for j in range(members) if active[j])
    for j in range(members):
        if active[j]:
            w[j] = int(math.floor(ONE * (1.0 / variances[j]) / total))
    limit = max(cap, -(-ONE // n))
    capped = [False] * members
    while True:
        over = [j for j in range(members) if active[j] and w[j] > limit]
        if not over:
            break
        excess = sum(w[j] - limit for j in over)
        for j in over:
            w[j] = limit
            capped[j] = True
        free = [j for j in range(members) if active[j] and not capped[j]]
        base = sum(w[j] for j in free)
        for j in free:
            w[j] += excess * w[j] // base if base else excess // len(free)
    left = ONE - sum(w)
    while left > 0:
        below = [j for j in range(members) if active[j] and w[j] < limit]
        j = max(below, key=lambda i: (w[i], -i))
        step = min(left, limit - w[j])
        w[j] += step
        left -= step
    return w


class EnsembleReference:
    """Float64 model of the AT1 ensemble of members A (0) and B (1).

    Phases are in ns and frequencies are fractions. Variances are the
    members' Allan variances at the epoch interval."""

    def __init__(self, interval_us, cap=ONE, ksigma2=6400, kf=6, kr=2, drop_epochs=64,
                 min_pairs=32, efc_gain=0, dac_base=0, default_avar=(1e-12, 1e-12)):
        self.interval_us = interval_us
        self.tau_old = None
        self.cap = cap
        self.k2 = ksigma2 / 256.0
        self.kf = kf
        self.kr = kr
        self.drop_epochs = drop_epochs
        self.min_pairs = min_pairs
        self.efc_gain = efc_gain  # fractional frequency per DAC LSB, 2^-64
        self.dac_last = dac_base
        self.default_avar = list(default_avar)
        self.x0 = 0.0
        self.freq = [0.0, 0.0]
        self.freq_gnss = [0.0, 0.0]
        self.ref_last = None
        self.gnss_last = [None, None]
        self.drop = [0, 0]
        self.w = [ONE, 0]
        self.var = [0.0, 0.0]
        self.drops = [0, 0]
        self.coast = False

    def epoch(self, x_ag, x_bg, x_ab, validity, avar, pairs, dac_prev=0, interval_us=None):
        valid_ag, valid_bg, valid_ab = (validity & 1, validity >> 1 & 1, validity >> 2 & 1)
        origin = validity >> 5 & 1
        if interval_us is not None:
            self.interval_us = interval_us
        tau_new = max(self.interval_us, 1) * 1000.0
        tau = self.tau_old if self.tau_old is not None else tau_new

        # close the old epoch with its own length
        self.drop = [max(d - 1, 0) for d in self.drop]
        predicted = [f * tau for f in self.freq]
        predicted_gnss = [f * tau for f in self.freq_gnss]

        x_b = -x_ab
        avail = [True, bool(valid_ab) and self.ref_last is not None]
        delta_b = x_b - self.ref_last if avail[1] else 0.0
        g = [predicted[0], predicted[1] - delta_b]

        measured = pairs >= max(self.min_pairs, 1)
        sigma2 = list(avar) if measured else self.default_avar
        var = []
        for s in sigma2:
            v = math.floor(s * tau * tau / V_LSB) * V_LSB
            var.append(min(max(v, V_FLOOR * V_LSB), V_MAX))
        self.var = var

        active = [avail[j] and self.drop[j] == 0 for j in range(2)]
        w = weights(active, var, self.cap)
        stepped = [False, False]
        last = [None if origin else x for x in self.gnss_last]
        if sum(active) == 2:
            mean = sum(w[j] * g[j] for j in range(2)) / ONE
            cand = [(g[j] - mean) ** 2 > self.k2 * var[j] for j in range(2)]
            if (g[0] - g[1]) ** 2 <= self.k2 * (var[0] + var[1]):
                cand = [False, False]
            if any(cand):
                if valid_ag and valid_bg and last[0] is not None and last[1] is not None:
                    eta = [abs((x_ag - last[0]) - predicted_gnss[0]),
                           abs((x_bg - last[1]) - predicted_gnss[1])]
                    stepped = [eta[1] <= eta[0], eta[1] > eta[0]]
                else:
                    stepped = cand
                for j in range(2):
                    if stepped[j]:
                        if self.drop_epochs:
                            self.drops[j] += 1
                        self.drop[j] = self.drop_epochs
                        active[j] = False
                w = weights(active, var, self.cap)
        self.w = w
        self.coast = not any(active)

        delta0 = sum(w[j] * g[j] for j in range(2)) / ONE if any(active) else predicted[0]
        self.x0 += delta0

        shift = [self.kr if self.drop[j] else self.kf for j in range(2)]
        self.freq[0] += (delta0 - predicted[0]) / (tau * 2**shift[0])
        if avail[1]:
            self.freq[1] += (delta_b + delta0 - predicted[1]) / (tau * 2**shift[1])
        for j, (x, ok) in enumerate(((x_ag, valid_ag), (x_bg, valid_bg))):
            if ok and last[j] is not None:
                self.freq_gnss[j] += ((x - last[j]) - predicted_gnss[j]) / (tau * 2**shift[j])
            self.gnss_last[j] = x if ok else None
        if valid_ab:
            self.ref_last = x_b
        elif self.ref_last is not None:
            self.ref_last += predicted[1] - delta0

        # the new interval and the terms of the new epoch
        self.tau_old = tau_new
        step = (dac_prev - self.dac_last) * self.efc_gain * 2.0**-64
        self.dac_last = dac_prev
        self.freq[0] += step
        self.freq_gnss[0] += step
        return x_ag - self.x0, stepped

    def frequency_fraction(self):
        """f_A as a fractional frequency in 2^-64 units, as handed to the servo."""
        return self.freq[0] * 2.0**64
