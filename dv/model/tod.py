from timebase import NS_PER_S

U_PER_FINE = 12 << 32                # u = 2^-48/12 ns
P_U = 25 << 48
FINE_PER_S = NS_PER_S << 16
BOUND_CAP = 1_717_986_918_400


def interval_valid(interval_us):
    return 10 <= interval_us <= 1_000_000 and 1_000_000 % interval_us == 0


class TimeOfDay:
    """Time of day of the block in units of u, as a function of the cycle.

    T is held as pieces of constant increment. Rates, slews and steps are
    placed on the cycles where the specification says they act, so T(n) is
    exact and the port value is its fine count rounded down."""

    def __init__(self, interval_us=10):
        self.pieces = [(0, 0, P_U)]          # (first cycle, T there, increment)
        self.jumps = []                      # (cycle, amount in u)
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
        result = value + (cycle - first) * increment
        return result + sum(amount for at, amount in self.jumps if first < at <= cycle)

    def fine(self, cycle):
        return self.t_u(cycle) // U_PER_FINE

    def _set_increment(self, cycle, increment):
        base = self.t_u(cycle)
        self.pieces = [piece for piece in self.pieces if piece[0] < cycle]
        self.pieces.append((cycle, base, increment))

    # ACTUATION
    def set_rate(self, tick_cycle, rate):
        # INC(n) changes from n = C + 31, so T(C + 32) is the first value moved.
        self.rate = rate
        self._set_increment(tick_cycle + 31, self._increment(rate))

    def slew(self, tick_cycle, negative, count, remainder, bound):
        sign = -1 if negative else 1
        base = self._increment(self.rate)
        start = tick_cycle + 31
        self._set_increment(start, base + sign * bound)
        self._set_increment(start + count, base + sign * remainder)
        self._set_increment(start + count + 1, base)

    def step(self, tick_cycle, seconds, intervals, remainder_fine):
        amount = (seconds * FINE_PER_S + intervals * self.interval_us * 1000 * 65536
                  + remainder_fine) * U_PER_FINE
        self._jump(tick_cycle + 7, amount)

    def _jump(self, cycle, amount):
        base = self.t_u(cycle) + amount
        # The increment in force at the jump, not that of a later rate or
        # slew piece.
        increment = [piece for piece in self.pieces if piece[0] <= cycle][-1][2]
        later = [piece for piece in self.pieces if piece[0] > cycle]
        self.pieces = [piece for piece in self.pieces if piece[0] < cycle]
        self.pieces.append((cycle, base, increment))
        for first, value, inc in later:
            self.pieces.append((first, value + amount, inc))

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
