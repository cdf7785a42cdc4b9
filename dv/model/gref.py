TRACKING = 0
ACQUISITION = 1
HOLDOVER = 2

HOLD_EXTRA_LIMIT = 1 << 46
HOLDOVER_EPOCHS_MAX = 0xFFFF


class GnssReference:
    """Epoch decisions, counters and modes of the GNSS reference, one call
    per epoch close. Offsets are signed fine units."""

    def __init__(self, window=6_553_600, gate=1_310_720, growth=65_536, hold=4, lock=4,
                 interval_us=10):
        self.window = window
        self.gate = gate
        self.growth = growth
        self.hold = hold or 1
        self.lock = lock or 1
        self.interval = interval_us * 65_536_000
        self.mode = ACQUISITION
        self.good = 0
        self.bad = 0
        self.extra = 0
        self.holdover_epochs = 0
        self.counts = {"missing": 0, "no_correction": 0, "outlier": 0}
        self.events = []

    def index(self, offset):
        if offset <= -self.interval // 2:
            return -1
        if offset > self.interval // 2:
            return 1
        return 0

    def in_tracking_window(self, offset):
        return abs(offset) <= self.window + self.extra

    def _enter(self, mode):
        self.mode = mode
        self.good = 0
        self.bad = 0

    def epoch(self, offset=None, correction=None, predicted=0, index=None):
        """offset: measured o = T - G of the candidate (None when no pulse),
        correction: c when one was taken. Returns the decision."""
        window_mode = self.mode
        pulse = offset is not None
        found = correction is not None
        c = correction or 0
        result = {"window_mode": window_mode, "pulse": pulse, "correction": found}
        if pulse:
            n = index if index is not None else (self.index(offset)
                                                 if window_mode == ACQUISITION else 0)
            oc = offset + c
            residual = oc - n * self.interval
            innovation = oc - predicted
            gate_ok = abs(innovation) <= self.gate + self.extra
            lock_ok = abs(residual) <= self.window
        else:
            oc = residual = innovation = 0
            gate_ok = lock_ok = False
        valid = pulse and found and (window_mode == ACQUISITION or gate_ok)
        if not pulse:
            self.counts["missing"] += 1
        elif not found:
            self.counts["no_correction"] += 1
        elif window_mode != ACQUISITION and not gate_ok:
            self.counts["outlier"] += 1
        result.update(oc=oc, residual=residual, innovation=innovation, gate_ok=gate_ok,
                      lock_ok=lock_ok, valid=valid)

        # MODES
        if self.mode == ACQUISITION:
            if valid and lock_ok:
                self.good += 1
                if self.good >= self.lock:
                    self._enter(TRACKING)
                    self.events.append("lock")
            else:
                self.good = 0
        elif self.mode == TRACKING:
            if valid:
                self.bad = 0
            else:
                self.bad += 1
                if self.bad >= self.hold:
                    self._enter(HOLDOVER)
                    self.extra = self.growth
                    self.holdover_epochs = 0
                    self.events.append("holdover")
        else:
            if self.extra < HOLD_EXTRA_LIMIT:
                self.extra += self.growth
            self.holdover_epochs = min(self.holdover_epochs + 1, HOLDOVER_EPOCHS_MAX)
            if valid:
                self.good += 1
                if self.good >= self.lock:
                    self._enter(ACQUISITION)
                    self.extra = 0
            else:
                self.good = 0
        result["mode"] = self.mode
        return result
