import numpy as np

from dnl import build_table, calibration_error, counted_hits, histogram
from timebase import P_PS
from top_bench import DNL

CAL_CONFIG = DNL + 0x000
CAL_START = DNL + 0x004
CAL_ABORT = DNL + 0x008
ERROR = DNL + 0x00C
CALIBRATING = DNL + 0x010
BUILDING = DNL + 0x014
CALIBRATED = DNL + 0x018
UNCAL = DNL + 0x01C
BANK = DNL + 0x020


def hit_count(channel):
    return DNL + 0x040 + 4 * channel


def accuracy(table, interpolator, rng, count=20_000):
    # Calibrated error of a table against true delays, uniform over a period.
    delays = rng.uniform(0.0, P_PS, count)
    errors = calibration_error(table, interpolator, delays)
    return float(np.sqrt(np.mean(errors ** 2))), float(np.abs(errors).max())


def model_table(strobes, channel, k, m, first_cycle, last_cycle):
    # The table the model builds from the hits that the board delivered
    # while the channel counted.
    codes = [strobe.code for strobe in strobes
             if strobe.channel == channel and strobe.kind in ("cal", "bedge")
             and first_cycle <= strobe.driven <= last_cycle]
    hits = counted_hits(codes, k, m)
    if len(hits) < 1 << k:
        return None, len(hits)
    return build_table(histogram(hits), k), len(hits)
