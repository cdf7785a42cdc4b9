import numpy as np

SERIES = ("AG", "BG", "AB")
HAT = ("A", "B", "G")
RING = 16
D_CLAMP = (1 << 32) - 1
FINE_PER_NS = 1 << 16
F32_MIN_NORMAL = float(np.finfo(np.float32).tiny)
F32_MAX = float(np.finfo(np.float32).max)


def level_spacing(level):
    return max(1, 1 << max(0, level - 3))


def level_lag(level):
    return min(1 << level, 8)


def first_pair_epoch(level):
    return 2 * level_lag(level) * level_spacing(level)


def due(level, epoch):
    return level <= 3 or epoch % (1 << (level - 3)) == 0


def to_binary32(value):
    """Truncation of a float64 toward zero to binary32, with zero below the
    smallest normal and the largest finite value above the range."""
    magnitude = abs(value)
    if magnitude < F32_MIN_NORMAL:
        return 0.0
    if magnitude >= F32_MAX:
        return float(np.copysign(F32_MAX, value))
    nearest = np.float32(value)
    if abs(float(nearest)) > magnitude:
        nearest = np.nextafter(nearest, np.float32(0.0))
    return float(nearest)


def binary32_bits(value):
    return int(np.array(to_binary32(value), dtype=np.float32).view(np.uint32))


def binary32_value(bits):
    return float(np.array(bits & 0xFFFFFFFF, dtype=np.uint32).view(np.float32))


# FORMULAS
def pair_variances(sums, pairs, tau_ns):
    """Pair and hat variances from the integer sums (2^-32 ns^2) of AG, BG
    and AB over `pairs` pairs, before the floor and the binary32 format."""
    if pairs == 0:
        return dict.fromkeys(SERIES + HAT, 0.0)
    scale = 2.0 ** -32 / (pairs * tau_ns * tau_ns)
    ag, bg, ab = sums
    return {
        "AG": ag * scale / 2.0, "BG": bg * scale / 2.0, "AB": ab * scale / 2.0,
        "A": float(ag + ab - bg) * scale / 4.0,
        "B": float(bg + ab - ag) * scale / 4.0,
        "G": float(ag + bg - ab) * scale / 4.0,
    }


def apply_floor(values, floor):
    result = dict(values)
    for name in HAT:
        if result[name] <= floor:
            result[name] = floor
    return result


# ESTIMATOR
class Level:
    def __init__(self, index):
        self.index = index
        self.spacing = level_spacing(index)
        self.lag = level_lag(index)
        self.samples = [[0, 0, 0] for _ in range(RING)]
        self.valid = [False] * RING
        self.slot = 0
        self.sums = [0, 0, 0]
        self.pairs = 0

    def clear(self):
        self.valid = [False] * RING
        self.slot = 0
        self.sums = [0, 0, 0]
        self.pairs = 0

    def add(self, phases, valid):
        back = (self.slot - self.lag) % RING
        back2 = (self.slot - 2 * self.lag) % RING
        counted = valid and self.valid[back] and self.valid[back2]
        if counted:
            for series in range(3):
                second = (phases[series] - 2 * self.samples[back][series]
                          + self.samples[back2][series])
                second = min(abs(second), D_CLAMP)
                self.sums[series] += second * second
            self.pairs += 1
        self.samples[self.slot] = list(phases)
        self.valid[self.slot] = valid
        self.slot = (self.slot + 1) % RING
        return counted


class AllanEstimator:
    """Decimated overlapping Allan variance of x_AG, x_BG and x_AB (fine
    units) with the three-cornered hat, one call per epoch tick.

    Sums are exact integers. `results` holds what the host reads: the values
    of each level's last finalize, floored and in binary32. `current` gives
    the float64 values of the sums as they stand."""

    def __init__(self, n_tau=11, interval_us=10, floor=0.0):
        self.n_tau = n_tau
        self.interval_us = interval_us
        self.floor = floor
        self.levels = [Level(index) for index in range(n_tau)]
        self.ticks = 0
        self.epoch_count = 0
        self.rotation = 1
        self.missed = 0
        self.invalid = 0
        self.validity = 0
        self.unreached = False
        self.results = [self._empty() for _ in range(n_tau)]
        self.finalized = [None] * n_tau
        self.pending_restart = True

    @staticmethod
    def _empty():
        values = dict.fromkeys(SERIES + HAT, 0.0)
        values["N"] = 0
        return values

    def tau_ns(self, level):
        return float(1 << level) * self.interval_us * 1000.0

    def restart(self):
        self.pending_restart = True

    def _restart_now(self):
        self.epoch_count = 0
        for level in self.levels:
            level.clear()
        self.results = [self._empty() for _ in range(self.n_tau)]
        self.finalized = [None] * self.n_tau

    def epoch(self, x_ag, x_bg, x_ab, valid_bits, interval_us=None, ran=True,
              interval_changed=False):
        """One tick and the program run that follows it. valid_bits as r35
        (bit 0 x_AG, bit 1 x_BG, bit 2 x_AB). ran=False models an epoch the
        program did not reach, which the unit closes with invalid samples.
        interval_changed is the pulse of that name with the tick. A new
        interval_us restarts as well, because a change always pulses it.
        Returns the list of levels that were due."""
        # The tick ends the previous epoch, whose validity word is cleared
        # at reset, so the first tick after reset counts as invalid. An
        # unreached epoch counts as missed here too, even when this tick
        # restarts.
        self.ticks += 1
        if self.validity & 7 != 7:
            self.invalid += 1
        if self.unreached:
            self.missed += 1
        self.validity = valid_bits if ran else 0
        self.unreached = not ran
        if interval_us is not None and interval_us != self.interval_us:
            self.interval_us = interval_us
            interval_changed = True
        if interval_changed:
            self.pending_restart = True
        if self.ticks > 1:
            self.rotation = self.rotation % (self.n_tau - 1) + 1
        else:
            self.rotation = 2 if self.n_tau > 2 else 1
        if self.pending_restart:
            self._restart_now()
            self.pending_restart = False
        else:
            self.epoch_count += 1

        levels_due = [k for k in range(self.n_tau) if due(k, self.epoch_count)]
        valid = ran and (valid_bits & 0x7) == 0x7
        for k in levels_due:
            self.levels[k].add((x_ag, x_bg, x_ab), valid)
        if ran:
            self.finalize(0)
            self.finalize(self.rotation)
        return levels_due

    def finalize(self, k):
        level = self.levels[k]
        values = pair_variances(level.sums, level.pairs, self.tau_ns(k))
        values = apply_floor(values, self.floor) if level.pairs else values
        stored = {name: to_binary32(value) for name, value in values.items()}
        stored["N"] = level.pairs
        self.results[k] = stored
        self.finalized[k] = self.ticks

    def current(self, k):
        level = self.levels[k]
        values = pair_variances(level.sums, level.pairs, self.tau_ns(k))
        values["N"] = level.pairs
        return values


# WHOLE-SERIES FORM
def decimated_avar(phase_fine, level, interval_us, valid=None):
    """Allan variance of one series at one level over a whole record of
    epochs, sampled from epoch 0 on, as a cross-check of the epoch model."""
    phase = np.asarray(phase_fine, dtype=np.float64)[::level_spacing(level)]
    flags = (np.ones(len(phase), dtype=bool) if valid is None
             else np.asarray(valid, dtype=bool)[::level_spacing(level)])
    lag = level_lag(level)
    if len(phase) <= 2 * lag:
        return 0.0, 0
    second = phase[2 * lag:] - 2.0 * phase[lag:-lag] + phase[:-2 * lag]
    keep = flags[2 * lag:] & flags[lag:-lag] & flags[:-2 * lag]
    pairs = int(keep.sum())
    if pairs == 0:
        return 0.0, 0
    tau_ns = float(1 << level) * interval_us * 1000.0
    second_ns = np.minimum(np.abs(second[keep]), D_CLAMP) / FINE_PER_NS
    return float(np.sum(second_ns ** 2) / (2.0 * pairs * tau_ns ** 2)), pairs
