import math


class Ensemble:
    """AT1 ensemble of A and B in float64 (ns and ns per epoch), as the
    ensemble notes give it."""

    def __init__(self, interval_us, efc_gain, dac_base, cap=1 << 30, ksigma2=6400, kf=6, kr=2,
                 drop_epochs=64, min_pairs=32, default_avar=(1e-20, 1e-20)):
        self.tau0 = interval_us * 1000.0
        self.g = efc_gain
        self.dac_last = dac_base
        self.cap = cap
        self.k2 = ksigma2 / 256.0
        self.kf = kf
        self.kr = kr
        self.drop_epochs = drop_epochs
        self.min_pairs = min_pairs
        self.default = list(default_avar)
        self.x0 = 0.0
        self.f = [0.0, 0.0]
        self.f_gnss = [0.0, 0.0]
        self.x_b_last = None
        self.x_gnss_last = [None, None]
        self.drops = [0, 0]
        self.dropped = [0, 0]
        self.weights = [1 << 30, 0]

    def _weights(self, active, variances):
        members = [j for j in (0, 1) if active[j]]
        weights = [0, 0]
        if not members:
            return weights
        inverse = sum(1.0 / variances[j] for j in members)
        for j in members:
            weights[j] = math.floor(2 ** 30 * (1.0 / variances[j]) / inverse)
        cap = max(self.cap, math.ceil(2 ** 30 / len(members)))
        for j in members:
            if weights[j] > cap:
                weights[j] = cap
                for other in members:
                    if other != j:
                        weights[other] = 2 ** 30 - cap
        remainder = 2 ** 30 - sum(weights)
        for j in sorted(members, key=lambda index: (-weights[index], index)):
            if remainder <= 0:
                break
            if weights[j] < cap:
                share = min(remainder, cap - weights[j])
                weights[j] += share
                remainder -= share
        return weights

    def epoch(self, x_ag, x_bg, x_ab, dac, avar=None, pairs=0):
        """Phases in ns (None when invalid), avar the level-0 variances of A
        and B. Returns x_EG in ns and f_A as a fractional frequency."""
        feed = self.g * (dac - self.dac_last) * self.tau0
        self.f[0] += feed
        self.f_gnss[0] += feed
        self.dac_last = dac
        self.drops = [max(0, count - 1) for count in self.drops]

        available_b = x_ab is not None and self.x_b_last is not None
        x_b = -x_ab if x_ab is not None else None
        d_xb = x_b - self.x_b_last if available_b else 0.0
        predictions = [self.f[0], self.f[1] - d_xb]
        sigma2 = list(avar) if avar is not None and pairs >= max(self.min_pairs, 1) else self.default
        variances = [max(value * self.tau0 ** 2, 2.0 ** -48) for value in sigma2]
        active = [self.drops[0] == 0, available_b and self.drops[1] == 0]
        weights = self._weights(active, variances)

        if all(active):
            mu = sum(weights[j] * predictions[j] for j in (0, 1)) / 2 ** 30
            candidates = [j for j in (0, 1) if (predictions[j] - mu) ** 2 > self.k2 * variances[j]]
            if candidates:
                readings = (x_ag, x_bg)
                decides = all(value is not None for value in readings) and all(
                    value is not None for value in self.x_gnss_last)
                if decides:
                    eta = [abs(readings[j] - self.x_gnss_last[j] - self.f_gnss[j]) for j in (0, 1)]
                    candidates = [0 if eta[0] >= eta[1] else 1]
                for j in candidates:
                    self.drops[j] = self.drop_epochs
                    self.dropped[j] += 1
                    active[j] = False
                weights = self._weights(active, variances)

        if any(active):
            dx0 = sum(weights[j] * predictions[j] for j in (0, 1)) / 2 ** 30
        else:
            dx0 = self.f[0]
        self.x0 += dx0
        f_b_before = self.f[1]
        for j in (0, 1):
            shift = self.kr if self.drops[j] else self.kf
            if j == 0:
                self.f[0] += (dx0 - self.f[0]) / 2 ** shift
            elif available_b:
                self.f[1] += (d_xb + dx0 - self.f[1]) / 2 ** shift
        for j, reading in enumerate((x_ag, x_bg)):
            last = self.x_gnss_last[j]
            if reading is not None and last is not None:
                shift = self.kr if self.drops[j] else self.kf
                self.f_gnss[j] += ((reading - last) - self.f_gnss[j]) / 2 ** shift
        if x_b is not None:
            self.x_b_last = x_b
        elif self.x_b_last is not None:
            self.x_b_last += f_b_before - dx0
        self.x_gnss_last = [x_ag, x_bg]
        self.weights = weights
        x_eg = x_ag - self.x0 if x_ag is not None else None
        return x_eg, self.f[0] / self.tau0
