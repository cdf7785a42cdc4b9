from fractions import Fraction

# CLOCK AND UNITS
P_NS = Fraction(25, 12)              # coarse period, ns
P_PS = float(P_NS) * 1e3
FINE_PER_NS = 1 << 16
P_FINE = Fraction(409600, 3)         # coarse period in fine units, exact
P_F = 136533                         # interpolator table full scale
FINE_PS = 1e3 / FINE_PER_NS
NS_PER_S = 10**9
CYCLES_PER_US = 480
CODES = 256

# TIME OF DAY FORMAT
TOD_W = 94
FRAC_MASK = (1 << 16) - 1
NS_MASK = (1 << 30) - 1
SEC_MASK = (1 << 48) - 1
TIME_WRAP = (1 << 48) * NS_PER_S * FINE_PER_NS   # seconds wrap, fine units


def tod_pack(sec, ns, frac):
    return ((sec & SEC_MASK) << 46) | ((ns & NS_MASK) << 16) | (frac & FRAC_MASK)


def tod_unpack(word):
    return (word >> 46) & SEC_MASK, (word >> 16) & NS_MASK, word & FRAC_MASK


def tod_to_fine(word):
    sec, ns, frac = tod_unpack(word)
    return (sec * NS_PER_S + ns) * FINE_PER_NS + frac


def fine_to_tod(count):
    count %= TIME_WRAP
    total_ns, frac = divmod(count, FINE_PER_NS)
    sec, ns = divmod(total_ns, NS_PER_S)
    return tod_pack(sec, ns, frac)


def fine_difference(a, b):
    # a - b of two fine counts whose seconds wrap, read within half the wrap.
    return (a - b + TIME_WRAP // 2) % TIME_WRAP - TIME_WRAP // 2


def tod_of_cycle(cycle, start_fine=0):
    # ToD at nominal rate, no step or slew, truncated to the 2^-16 ns port.
    return start_fine + (cycle * 409600) // 3


def bitreverse8(value):
    return int(f"{value & 0xFF:08b}"[::-1], 2)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# RECORD FORMAT
FLAG_UNCAL = 1 << 0
FLAG_COLLIDE = 1 << 1
FLAG_LOSS = 1 << 2
FLAG_LAT = 1 << 3


class Record:
    __slots__ = ("time", "channel", "flags", "seq", "word")

    def __init__(self, word):
        self.word = word
        self.time = tod_to_fine(word & ((1 << TOD_W) - 1))
        self.channel = (word >> 96) & 0x1F
        self.flags = (word >> 104) & 0xF
        self.seq = (word >> 112) & 0xFFFF

    @property
    def reserved(self):
        return (word_bits(self.word, 95, 94) | word_bits(self.word, 103, 101)
                | word_bits(self.word, 111, 108))

    def __repr__(self):
        return (f"Record(ch={self.channel} time={self.time} flags={self.flags:#x} "
                f"seq={self.seq})")


def word_bits(word, high, low):
    return (word >> low) & ((1 << (high - low + 1)) - 1)
