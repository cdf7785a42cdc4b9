from timebase import NS_PER_S

U_PER_FINE = 12 << 32                # u = 2^-48/12 ns
P_U = 25 << 48
FINE_PER_S = NS_PER_S << 16
BOUND_CAP = 1_717_986_918_400


def interval_valid(interval_us):
    return 10 <= interval_us <= 1_000_000 and 1_000_000 % interval_us == 0


class TimeOfDay:
    """Time of day of the block in units of u, as a function of the cycle.

    The rate part and the slew term of INC(n) are kept apart, each as the
    cycles where it changes, so a rate taken during a slew keeps the slew.
    T is rebuilt from them and the steps as pieces of constant increment,
    so T(n) is exact and the port value is its fine count rounded down."""

    def __init__(self, interval_us=10):
        self.rates = {0: P_U}                # first cycle: P (1 + r 2^-48)
        self.slews = {0: 0}                  # first cycle: slew term s
        self.jumps = {}                      # cycle: step amount in u
        self.pieces = [(0, 0, P_U)]          # (first cycle, T there, increment)
        self.interval_us = interval_us
        self.rate = 0
        self.ticks = []

    # TIME
    def _increment(self, rate):
        return P_U + (P_U * rate >> 48) if rate >= 0 else P_U - (P_U * -rate >> 48)

    def t_u(self, cycle):
        first, value, increment = self.pieces[0]
        for piece in self.pieces:
            if piece[0] <= cycle:
                first, value, increment = piece
            else:
                break
        return value + (cycle - first) * increment

    def fine(self, cycle):
        return self.t_u(cycle) // U_PER_FINE

    def _rebuild(self, since):
        # The pieces before the first changed cycle stand.
        pieces = [piece for piece in self.pieces if piece[0] < since]
        rate = self.rates[max(first for first in self.rates if first < since)]
        slew = self.slews[max(first for first in self.slews if first < since)]
        changes = set(self.rates) | set(self.slews) | set(self.jumps)
        for cycle in sorted(first for first in changes if first >= since):
            first, base, increment = pieces[-1]
            value = base + (cycle - first) * increment + self.jumps.get(cycle, 0)
            rate = self.rates.get(cycle, rate)
            slew = self.slews.get(cycle, slew)
            pieces.append((cycle, value, rate + slew))
        self.pieces = pieces

    @staticmethod
    def _replace_from(changes, cycle):
        for first in [first for first in changes if first >= cycle]:
            del changes[first]

    # ACTUATION
    def set_rate(self, tick_cycle, rate):
        # INC(n) changes from n = C + 31, so T(C + 32) is the first value moved.
        self.rate = rate
        self._replace_from(self.rates, tick_cycle + 31)
        self.rates[tick_cycle + 31] = self._increment(rate)
        self._rebuild(tick_cycle + 31)

    def slew(self, tick_cycle, negative, count, remainder, bound):
        # A newer slew replaces the rest of a running one. Only the slew term
        # changes, so a rate taken later adds to it.
        sign = -1 if negative else 1
        start = tick_cycle + 31
        self._replace_from(self.slews, start)
        self.slews[start] = sign * bound
        self.slews[start + count] = sign * remainder
        self.slews[start + count + 1] = 0
        self._rebuild(start)

    def step(self, tick_cycle, seconds, intervals, remainder_fine):
        amount = (seconds * FINE_PER_S + intervals * self.interval_us * 1000 * 65536
                  + remainder_fine) * U_PER_FINE
        cycle = tick_cycle + 7
        self.jumps[cycle] = self.jumps.get(cycle, 0) + amount
        self._rebuild(cycle)

    # GRID
    def tick_cycles(self, grid_times_fine, start=0):
        # First cycle at or past each grid time, by bisection on T.
        result = []
        low = start
        for grid in grid_times_fine:
            high = max(low, 1)
            while self.fine(high) < grid:
                high = high * 2 + 1
            while low < high:
                middle = (low + high) // 2
                if self.fine(middle) >= grid:
                    high = middle
                else:
                    low = middle + 1
            result.append(low)
        return result

    # PULSE OUTPUTS
    def pulse(self, target_fine, first_cycle):
        """Cycle and code of the pulse for a target: the cycle n with
        T(n) <= target + P/512 < T(n+1), code round((target - T(n)) 256 / P_f),
        or None when T has passed the target by the first examined cycle."""
        def passed(cycle):
            return 512 * (target_fine - self.fine(cycle)) + 136533 < 0

        if passed(first_cycle):
            return None
        low, high = first_cycle, first_cycle + 1
        while not passed(high):
            low, high = high, high + 2 * (high - first_cycle)
        while high - low > 1:
            middle = (low + high) // 2
            if passed(middle):
                high = middle
            else:
                low = middle
        code = (512 * (target_fine - self.fine(low)) + 136533) // 273066
        return low, min(255, code)
