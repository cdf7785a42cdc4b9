from fractions import Fraction

P = Fraction(25, 12)                 # coarse period, ns
UNIT = Fraction(1, 12 * 2**48)       # counter fraction unit, ns
FINE = Fraction(1, 2**16)            # port fraction unit, ns
NS_PER_SEC = 10**9
P_FINE = 136533
BOUND_CAP = 25 * 2**36
SEC_WRAP = 2**48

# Latencies, in cycles, as given in the unit specification
TAKE_LEAD = 6          # rate, bound and slews are taken 6 cycles before epoch_tick
INC_DELAY = 31         # a new increment applies from index C + 31
JOB_GAP = 20           # a tick less than 20 cycles after a taking tick takes nothing
STEP_DELAY = 7         # a step shows in tod_time from index C + 7
STEP_READY = 37        # a step applies at the first tick at or after request + 37
STEP_GAP = 1024        # ... and at or after the last applied step + 1024
INTERVAL_LEAD = 8      # an interval acked at a is announced by ticks at a + 8 on
SLEW_LEAD = 8          # a slew or bound acked at a is pending for ticks at a + 8 on
SLEW_FALL = 15        # tod_slewing falls at C + 15 + n for a slew taken at C
ENABLE_FIRST = 12      # an output enabled at ack a is examined from index a + 12
DECIDE_GAP = 6         # after a decision at m the next target is examined from m + 6
MARK_LOAD = 7          # a mark staged at tick N can be loaded from cycle N + 7
MARK_FREE = 2          # ... and from m - 2 after the port's decision at m
MARK_EXAMINE = 9       # a mark loaded in cycle L is examined from index L + 9
MARK_DELAY = 7         # mark_valid follows the cycle of its pulse by 7 cycles


def to_fine(t):
    """Time in ns (Fraction) to whole fine units (floor)."""
    return (t.numerator * 2**16) // t.denominator


def fine_to_port(fine):
    # The model counts seconds without bound, and the port holds them modulo 2^48.
    ns_total, frac = divmod(fine, 2**16)
    sec, ns = divmod(ns_total, NS_PER_SEC)
    return ((sec % SEC_WRAP) << 46) | (ns << 16) | frac


def port_to_fine(value):
    sec = value >> 46
    ns = (value >> 16) & ((1 << 30) - 1)
    frac = value & 0xFFFF
    return ((sec * NS_PER_SEC + ns) << 16) | frac


def interval_decode(us):
    """Epochs per second for a valid interval in us, or None."""
    if us < 10 or us > 10**6 or 10**6 % us:
        return None
    return 10**6 // us


def fine_code(e):
    """Code of the fine delay for E = 512 (target - T) + P_f, in 1/512 fine units."""
    return min(255, e // (2 * P_FINE))


class Output:
    def __init__(self):
        self.period = NS_PER_SEC
        self.phase_ns = 0
        self.phase_frac = 0
        self.width = 1
        self.enabled = False
        self.target = None          # grid frame, fine units
        self.examine_from = None
        self.skipped = 0
        self.pulse_until = -1
        self.code = 0
        self.pulses = []
        self.skip_log = []


class Link:
    def __init__(self):
        self.enable = False
        self.phase = 0
        self.stages = []            # (target, staged at tick)
        self.target = None          # (target, staged at tick, examined from)
        self.free_from = 0          # first cycle in which a mark can be loaded
        self.marks = []             # (cycle, code, tag, generation, slewing, time)


class TodModel:
    """Cycle model of skd_tod, driven by the input events of a run."""

    def __init__(self, n_out, n_fib=0):
        self.n_out = n_out
        self.n_fib = n_fib
        self.events = {}

    # INPUT EVENTS (cycle of the ack, or of the loop strobe)
    def add(self, cycle, kind, *args):
        self.events.setdefault(cycle, []).append((kind, args))

    def run(self, cycles, loop_rate=None):
        """Returns a list of per-cycle output dicts for cycles 0 .. cycles-1."""
        loop_rate = loop_rate or (lambda n: (0, 0))
        out = []
        self.free = Fraction(0)
        self.off_grid = 0              # fine units
        self.off_shift = 0             # fine units, whole seconds and intervals
        self.pending_offsets = {}      # index -> (grid, shift, stepped)
        self.interval = 10
        self.eps = 100000
        self.pend_interval = None      # (us, eps, from_tick_cycle)
        self.announced = None          # (us, eps), in force from the next tick
        self.g_cur = 0                 # T frame, ns
        self.g_next = 10000
        self.idx_cur = 0
        self.idx_next = 1
        self.grid_out = 0
        self.tag_out = 0
        self.iv_out = 10
        self.next_out = 10
        self.host_rate = 0
        self.rate_writes = []          # (ack, value)
        self.rate = 0
        self.bound = 0
        self.bound_pend = None         # (value, ack)
        self.slew_host = None          # (n, rem, neg, ack)
        self.slew_loop = None
        self.inc_sched = {}            # index -> (rate, bound, slew or None)
        self.inc_rate = 0
        self.inc_bound = 0
        self.slew_state = None         # [phase, count, neg, rem]
        self.slew_rem_keep = (0, False)
        self.last_take = -10**9
        self.step_host = None          # dict
        self.step_loop = None
        self.step_ready_at = None
        self.last_step = None          # tick of the last applied step
        self.shift_at = {}
        self.counts = {"step_done": [], "step_refused": [], "config_error": [], "interval_changed": [],
                       "ticks": []}
        self.outputs = [Output() for _ in range(self.n_out)]
        self.links = [Link() for _ in range(self.n_fib)]
        self.generation = 0
        self.inc_slewed = False        # the increment of the previous index was slewed
        self.tag16_out = 0
        self.exact = []                # T(n) in ns, exact
        self.slewing_busy = False
        self.slewing_until = -1        # last cycle of a taken slew
        self.slew_requests = []        # cycles from which a request is pending
        visible = []
        stepped_index = set()

        def take_events(n):
            for kind, args in self.events.get(n, []):
                getattr(self, "ev_" + kind)(n, *args)

        for n in range(cycles + 1):
            take_events(n)
            # offsets switching at this index
            if n in self.pending_offsets:
                self.off_grid, self.off_shift = self.pending_offsets.pop(n)
                stepped_index.add(n)
            if n in self.shift_at:
                shift_ns, shift_q = self.shift_at.pop(n)
                self.g_cur += shift_ns
                self.g_next += shift_ns
                self.idx_cur = (self.idx_cur + shift_q) % self.eps
                self.idx_next = (self.idx_next + shift_q) % self.eps
                self.grid_out = self.g_cur
                self.tag_out = self.tag_of(self.g_cur, self.idx_cur, self.eps)
                self.tag16_out = self.tag16_of(self.g_cur, self.idx_cur, self.eps)
            slew_started = False
            if n in self.inc_sched:
                self.inc_rate, self.inc_bound, slew = self.inc_sched.pop(n)
                if slew is not None:
                    count, rem, neg = slew
                    self.slew_state = ["bound" if count else "rem", count, neg, rem]
                    self.slew_rem_keep = (rem, neg)
                    slew_started = True
            # generation: a step showing, a slew's first and first unslewed increment
            slewed = self.slew_state is not None
            self.generation += int(n in stepped_index) + int(slew_started)
            self.generation += int(self.inc_slewed and not slewed)
            self.inc_slewed = slewed
            free_fine = to_fine(self.free)
            grid_frame = free_fine + self.off_grid
            t_fine = grid_frame + self.off_shift
            visible.append((t_fine, grid_frame))
            self.exact.append(self.free + Fraction(self.off_grid + self.off_shift, 2**16))
            row = {"time": fine_to_port(t_fine), "tick": 0, "changed": 0}
            # tick
            if t_fine >= self.g_next * 2**16:
                row["tick"] = 1
                self.counts["ticks"].append(n)
                self.on_tick(n, loop_rate)
                row["changed"] = self.changed_now
                self.stage_marks(n)
            row["generation"] = self.generation & 0xFF
            row["tick_tag"] = self.tag16_out
            row["next_tag"] = self.next_tag16()
            row["mark"] = [0] * self.n_fib
            row["grid"] = self.grid_out
            row["tag"] = self.tag_out
            row["interval"] = self.iv_out
            row["next"] = self.next_out
            row["slewing"] = int(n <= self.slewing_until or
                                 any(start <= n for start in self.slew_requests))
            row["pulse"] = [0] * self.n_out
            row["fine"] = [0] * self.n_out
            out.append(row)
            self.visible = visible
            if n >= 1:
                self.step_outputs(n - 1, visible, stepped_index, out)
                self.step_marks(n - 1, visible, stepped_index, out)
            # increment of index n
            inc = P * (1 + Fraction(self.inc_rate, 2**48))
            if self.slew_state is not None:
                phase, count, neg, rem = self.slew_state
                sign = -1 if neg else 1
                if phase == "bound":
                    inc += sign * self.inc_bound * UNIT
                    count -= 1
                    self.slew_state = ["bound" if count else "rem", count, neg, rem]
                else:
                    inc += sign * rem * UNIT
                    self.slew_state = None
            self.free += inc

        return out[:cycles]

    @staticmethod
    def tag16_of(grid_ns, idx, eps):
        sec = grid_ns // NS_PER_SEC
        return (sec * eps + idx) & 0xFFFF

    def next_tag16(self):
        eps = self.announced[1] if self.announced is not None and self.idx_next == 0 else self.eps
        return self.tag16_of(self.g_next, self.idx_next, eps)

    # LINK MARKS
    def ev_link(self, n, index, enable, phase):
        self.links[index].enable = enable
        self.links[index].phase = phase

    def stage_marks(self, n):
        # At tick N, the mark of the next tick: next grid time + phase, if
        # the port is enabled and the phase is below the next interval.
        for link in self.links:
            if link.enable and link.phase < self.next_out * 1000:
                target = ((self.g_next + link.phase) << 16) - self.off_shift
                link.stages.append((target, n))

    def step_marks(self, m, visible, stepped_index, out):
        for index, link in enumerate(self.links):
            # The stage holds the latest mark staged by cycle L - 1 of its load
            # L, and a later tick's mark replaces one not yet loaded.
            if link.target is None and link.stages:
                load = max(link.free_from, link.stages[0][1] + MARK_LOAD)
                if load <= m + MARK_LOAD + 1:
                    ready = [stage for stage in link.stages if stage[1] + MARK_LOAD <= load]
                    target, staged = ready[-1]
                    link.stages = [stage for stage in link.stages if stage[1] + MARK_LOAD > load]
                    link.target = (target, staged, load + MARK_EXAMINE)
            if link.target is None or m < link.target[2]:
                continue
            target, staged, _ = link.target
            e_m = 512 * (target - visible[m][1]) + P_FINE
            e_n = 512 * (target - visible[m + 1][1]) + P_FINE
            if e_m < 0 or (e_n < 0 and (m + 1) in stepped_index):
                link.target = None
                link.free_from = m - MARK_FREE
            elif e_n < 0:
                code = fine_code(e_m)
                seen = any(staged < tick <= m for tick in self.counts["ticks"])
                tag = out[m]["tick_tag"] if seen else out[m]["next_tag"]
                exact = self.exact[m] + code * P / 256
                realized = to_fine(exact)
                link.marks.append((m, code, tag, out[m]["generation"], out[m]["slewing"], realized))
                out[m]["mark"][index] = 1
                link.target = None
                link.free_from = m - MARK_FREE

    @staticmethod
    def tag_of(grid_ns, idx, eps):
        sec = grid_ns // NS_PER_SEC
        return ((sec & 0xFF) * (eps & 0xFF) + idx) & 0xFF

    def on_tick(self, n, loop_rate):
        self.changed_now = 0
        switch = False
        # interval change at a whole second, announced by the tick before
        if self.announced is not None and self.idx_next == 0:
            switch = True
        self.g_cur = self.g_next
        self.idx_cur = self.idx_next
        if switch:
            us, eps = self.announced
            self.announced = None
            self.interval, self.eps = us, eps
            self.changed_now = 1
            self.counts["interval_changed"].append(n)
            self.idx_next = 1 % eps
            self.g_next = self.g_cur + us * 1000
        else:
            self.idx_next = (self.idx_next + 1) % self.eps
            self.g_next = self.g_cur + self.interval * 1000
        self.grid_out = self.g_cur
        self.tag_out = self.tag_of(self.g_cur, self.idx_cur, self.eps)
        self.tag16_out = self.tag16_of(self.g_cur, self.idx_cur, self.eps)
        self.iv_out = self.interval
        announce = (self.pend_interval is not None and n >= self.pend_interval[2]
                    and self.idx_next == 0)
        if announce:
            self.announced = self.pend_interval[:2]
            self.pend_interval = None
        self.next_out = self.announced[0] if self.announced is not None else self.interval
        # step
        if not switch and not announce:
            self.apply_step(n)
        # rate, bound and slews
        if n - self.last_take >= JOB_GAP:
            self.last_take = n
            lead = n - TAKE_LEAD
            rate_value, rate_enable = loop_rate(lead)
            host = 0
            for ack, value in self.rate_writes:
                if ack <= lead:
                    host = value
            self.host_rate = host
            self.rate = rate_value if rate_enable else host
            slew = None
            if self.slew_host is not None and self.slew_host[3] <= lead:
                slew = self.slew_host[:3]
                self.slew_requests = [start for start in self.slew_requests if start > lead]
                self.slew_host = None
                if self.slew_loop is not None and self.slew_loop[3] <= lead:
                    self.slew_loop = None
                    self.counts["config_error"].append(n)
            elif self.slew_loop is not None and self.slew_loop[3] <= lead:
                slew = self.slew_loop[:3]
                self.slew_loop = None
                self.slew_requests = [start for start in self.slew_requests if start > lead]
            if slew is not None:
                self.slewing_until = n + SLEW_FALL + slew[0] - 1
            busy = (self.slew_state is not None or self.slewing_busy or
                    (self.slew_host is not None and self.slew_host[3] <= lead) or
                    (self.slew_loop is not None and self.slew_loop[3] <= lead) or slew is not None)
            if self.bound_pend is not None and self.bound_pend[1] <= lead and not busy:
                self.bound = self.bound_pend[0]
                self.bound_pend = None
            self.inc_sched[n + INC_DELAY] = (self.rate, self.bound, slew)

    def apply_step(self, n):
        chosen = None
        if self.step_host is not None and n >= self.step_host["ready"]:
            chosen = self.step_host
        elif self.step_host is None and self.step_loop is not None and n >= self.step_loop["ready"]:
            chosen = self.step_loop
        if chosen is None:
            return
        if self.last_step is not None and n < self.last_step + STEP_GAP:
            return
        self.last_step = n
        if chosen is self.step_host:
            self.step_host = None
            if self.step_loop is not None:
                self.step_loop = None
                self.counts["step_refused"].append(n)
        else:
            self.step_loop = None
        whole_ns = chosen["sec"] * NS_PER_SEC + chosen["q"] * self.interval * 1000
        rem_fine = (chosen["ns"] << 16) + chosen["frac"]
        new_grid = self.off_grid + rem_fine
        new_shift = self.off_shift + (whole_ns << 16)
        self.pending_offsets[n + STEP_DELAY] = (new_grid, new_shift)
        self.shift_at[n + STEP_DELAY] = (whole_ns, chosen["q"])
        self.counts["step_done"].append(n)

    # EVENTS
    def ev_rate(self, n, value):
        self.rate_writes.append((n, value))

    def ev_bound(self, n, value):
        if value > BOUND_CAP:
            self.counts["config_error"].append(n)
        else:
            self.bound_pend = (value, n + SLEW_LEAD - TAKE_LEAD)

    def ev_interval(self, n, us):
        eps = interval_decode(us)
        if eps is None:
            self.counts["config_error"].append(n)
        else:
            self.pend_interval = (us, eps, n + INTERVAL_LEAD)

    def ev_host_slew(self, n, count, rem, neg):
        if rem >= self.bound:
            self.counts["config_error"].append(n)
        else:
            self.slew_host = (count, rem, neg, n + SLEW_LEAD - TAKE_LEAD)
            self.slew_requests.append(n + SLEW_LEAD - TAKE_LEAD)

    def ev_loop_slew(self, n, count, rem, neg):
        if rem >= self.bound:
            self.counts["config_error"].append(n)
        else:
            self.slew_loop = (count, rem, neg, n + SLEW_LEAD - TAKE_LEAD)
            self.slew_requests.append(n + SLEW_LEAD - TAKE_LEAD)

    def _step_check(self, step):
        if step["loop"]:
            return step["sec"] == 0 and step["ns"] < self.interval * 1000
        return (step["sec"] >= 0 and step["q"] < self.eps and step["ns"] < self.interval * 1000)

    def ev_host_step(self, n, sec, q, ns, frac):
        step = {"sec": sec, "q": q, "ns": ns, "frac": frac, "loop": False}
        if not self._step_check(step):
            self.counts["step_refused"].append(n)
            return
        step["ready"] = n + STEP_READY
        self.step_host = step
        if self.step_loop is not None:
            self.step_loop["ready"] = n + STEP_READY

    def ev_loop_step(self, n, amount):
        sec = amount >> 46
        ns = (amount >> 16) & ((1 << 30) - 1)
        step = {"sec": sec, "q": 0, "ns": ns, "frac": amount & 0xFFFF, "loop": True}
        if not self._step_check(step):
            self.counts["step_refused"].append(n)
            return
        step["ready"] = n + STEP_READY
        self.step_loop = step
        if self.step_host is not None:
            self.step_host["ready"] = n + STEP_READY

    def ev_out_config(self, n, index, field, value):
        output = self.outputs[index]
        if field == "period":
            ok = 1000 <= value <= NS_PER_SEC and NS_PER_SEC % value == 0
            if ok:
                output.period = value
        elif field == "phase_ns":
            ok = value < NS_PER_SEC
            if ok:
                output.phase_ns = value
        elif field == "phase_frac":
            ok = True
            output.phase_frac = value & 0xFFFF
        elif field == "width":
            ok = 1 <= value <= 0xFFFF
            if ok:
                output.width = value
        else:
            ok = True
        if not ok:
            self.counts["config_error"].append(n)

    def ev_out_enable(self, n, index, enable):
        output = self.outputs[index]
        output.enabled = enable
        output.target = None
        output.examine_from = None
        if enable:
            tod_sec = self.visible[n - 1][0] // (NS_PER_SEC << 16)
            shift = self.off_shift
            first = (((tod_sec + 1) * NS_PER_SEC + output.phase_ns) << 16) + output.phase_frac
            output.target = first - shift
            output.examine_from = n + ENABLE_FIRST

    def step_outputs(self, m, visible, stepped_index, out):
        for index, output in enumerate(self.outputs):
            if output.enabled and output.target is not None and m >= output.examine_from:
                e_m = 512 * (output.target - visible[m][1]) + P_FINE
                e_n = 512 * (output.target - visible[m + 1][1]) + P_FINE
                decided = False
                if e_m < 0 or (e_n < 0 and (m + 1) in stepped_index):
                    output.skipped += 1
                    output.skip_log.append(m)
                    decided = True
                elif e_n < 0:
                    output.code = fine_code(e_m)
                    output.pulse_until = m + output.width - 1
                    output.pulses.append((m, output.code))
                    decided = True
                if decided:
                    output.target += output.period << 16
                    output.examine_from = m + DECIDE_GAP
            if m <= output.pulse_until:
                out[m]["pulse"][index] = 1
            out[m]["fine"][index] = output.code
