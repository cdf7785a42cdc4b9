import numpy as np

SERIES = ("AG", "BG", "AB")
CLAMP_NS = ((1 << 32) - 1) / 65536.0


class AllanLevels:
    """Decimated overlapping Allan variance of the three phase series at
    octave taus, with per-sample validity, and the three-cornered hat.
    Phases in fine units, results in the binary32 value's real number."""

    def __init__(self, n_tau, interval_us, floor=0.0):
        self.n_tau = n_tau
        self.tau0_ns = interval_us * 1000.0
        self.floor = floor
        self.epoch = 0
        self.rings = [[] for _ in range(n_tau)]
        self.sums = np.zeros((n_tau, 3))
        self.pairs = np.zeros(n_tau, dtype=np.int64)

    @staticmethod
    def spacing(level):
        return max(1, 1 << max(0, level - 3)), min(1 << level, 8)

    def due(self, level):
        return level <= 3 or self.epoch % (1 << (level - 3)) == 0

    def add(self, x_ag, x_bg, x_ab, valid):
        # Called once per epoch after the restart epoch E = 0.
        sample = (np.array([x_ag, x_bg, x_ab], dtype=float) / 65536.0, valid)
        for level in range(self.n_tau):
            if not self.due(level):
                continue
            _, lag = self.spacing(level)
            ring = self.rings[level]
            if len(ring) >= 2 * lag:
                newest, older, oldest = sample, ring[-lag], ring[-2 * lag]
                if newest[1] and older[1] and oldest[1]:
                    second = newest[0] - 2 * older[0] + oldest[0]
                    second = np.clip(second, -CLAMP_NS, CLAMP_NS)
                    self.sums[level] += second ** 2
                    self.pairs[level] += 1
            ring.append(sample)
            del ring[:-16]
        self.epoch += 1

    def results(self, level):
        n = self.pairs[level]
        if n == 0:
            return dict.fromkeys(("AG", "BG", "AB", "A", "B", "G"), 0.0)
        tau = self.tau0_ns * (1 << level)
        s_ag, s_bg, s_ab = self.sums[level]
        scale = 2 * n * tau ** 2
        hat = {"A": (s_ag + s_ab - s_bg) / (2 * scale), "B": (s_bg + s_ab - s_ag) / (2 * scale),
               "G": (s_ag + s_bg - s_ab) / (2 * scale)}
        result = {"AG": s_ag / scale, "BG": s_bg / scale, "AB": s_ab / scale}
        for name, value in hat.items():
            result[name] = value if value > self.floor else self.floor
        return result
