import numpy as np

from timebase import CODES, P_F


def linear_table():
    return [(code * P_F) // CODES for code in range(CODES)]


def build_table(histogram, k):
    # Bin centres from the running sum, clamped to one period.
    total = 1 << k
    if sum(histogram) != total:
        return None
    table = []
    below = 0
    for hits in histogram:
        table.append(min(P_F, ((2 * below + hits) * P_F) // (2 * total)))
        below += hits
    return table


def histogram(codes):
    counts = [0] * CODES
    for code in codes:
        counts[code] += 1
    return counts


def counted_hits(codes, k, m):
    # Every M-th hit taken goes to the histogram, up to 2^K of them.
    return codes[m - 1::m][: 1 << k]


def fine_time(table, code):
    return table[code]


def calibration_error(table, interpolator, delays_ps):
    """Error of T_event against true time for events at the given delays from
    their sampling edges, in ps."""
    errors = []
    for delay in delays_ps:
        code = interpolator.code(delay)
        errors.append(table[code] / 65.536 - delay)
    errors = np.asarray(errors)
    return errors


def table_is_monotonic(table):
    return all(b >= a for a, b in zip(table, table[1:])) and 0 <= table[0] and table[-1] <= P_F
