import numpy as np

PERIOD_FINE = 136533
PERIOD_PS = 25000.0 / 12.0
FINE_PS = 1000.0 / 65536.0
CODES = 256
NS_PER_SEC = 1_000_000_000
LATENCY = 6


def linear_table():
    return [(code * PERIOD_FINE) >> 8 for code in range(CODES)]


def build_table(bins, k):
    """Bin-centre table from exactly 2^k hits, or None when the check fails."""
    if sum(bins) != 1 << k:
        return None
    table = []
    below = 0
    for count in bins:
        value = ((2 * below + count) * PERIOD_FINE) >> (k + 1)
        table.append(min(value, PERIOD_FINE))
        below += count
    return table


def split_time(sec, ns, frac):
    return (sec << 46) | (ns << 16) | frac


def join_time(word):
    return word >> 46, (word >> 16) & ((1 << 30) - 1), word & 0xFFFF


def subtract_fine(word, fine):
    sec, ns, frac = join_time(word)
    total = (ns << 16) + frac - fine
    if total < 0:
        total += NS_PER_SEC << 16
        sec = (sec - 1) % (1 << 48)
    return split_time(sec, total >> 16, total & 0xFFFF)


def time_units(word):
    sec, ns, frac = join_time(word)
    return (sec * NS_PER_SEC + ns) * 65536 + frac


class Interpolator:
    """Tapped delay line whose 256 bins vary +/-50% around their mean."""

    def __init__(self, seed):
        rng = np.random.default_rng(seed)
        widths = 1.0 + rng.uniform(-0.5, 0.5, CODES)
        self.widths = widths * PERIOD_PS / widths.sum()
        self.edges = np.concatenate(([0.0], np.cumsum(self.widths)))
        self.edges[-1] = PERIOD_PS

    def code(self, delay_ps):
        return int(np.searchsorted(self.edges, delay_ps, side="right") - 1)

    def codes(self, delays_ps):
        codes = np.searchsorted(self.edges, delays_ps, side="right") - 1
        return np.clip(codes, 0, CODES - 1)
