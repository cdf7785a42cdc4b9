import math

from avar import AllanLevels
from board import FrontEnd, GnssReceiver, Interpolator, OscillatorA, OscillatorB
from dnl import linear_table
from ens import Ensemble
from gref import ACQUISITION, HOLDOVER, TRACKING, GnssReference
from pm import PhaseModel
from srv import Servo
from timebase import P_PS
from tod import TimeOfDay

INTERVAL_CYCLES = 4800
INTERVAL_FINE = 10_000 * 65_536
FINE_PER_S = 10**9 * 65_536
FRAME_CYCLES = 49 * 4


class LoopModel:
    """The whole block at epoch level in float64, closed around its own
    copies of the board: A steered by the model's DAC codes, B, the GNSS
    receiver and the interpolators, all drawn from the same seeds as the
    testbench's board so that the noise is identical."""

    def __init__(self, board, utc_seconds, utc_fraction_ps, step_tick, n_tau, gnss_channel,
                 b_channel, gnss_latency_fine, servo_options=None, outage=()):
        self.a = OscillatorA(**board["a"])
        self.b = OscillatorB(**board["b"])
        self.receiver = GnssReceiver(**board["receiver"])
        self.gnss_interpolator = Interpolator(**board["gnss_interpolator"])
        self.b_interpolator = Interpolator(**board["b_interpolator"])
        self.gnss_front = FrontEnd(**board["gnss_front"])
        self.b_front = FrontEnd(**board["b_front"])
        self.table = linear_table()
        self.latency = gnss_latency_fine
        self.tod = TimeOfDay()
        self.utc_seconds = utc_seconds
        self.utc_fraction = utc_fraction_ps
        self.reference = GnssReference()
        self.phase = PhaseModel()
        self.servo = Servo(**(servo_options or {}))
        self.ensemble = Ensemble(10, self.servo.g, self.servo.dac_base)
        self.allan = AllanLevels(n_tau, 10, floor=2.0 ** -100)
        self.outage = set(outage)
        self.step_tick = step_tick
        self.predicted = 0
        self.modes = []
        self.rates = []
        self.codes = []

    def run_first(self):
        # The epoch of the first tick, before the host's UTC step.
        self.grid = INTERVAL_FINE
        self.tick = INTERVAL_CYCLES
        self.epoch(0)

    def utc_step_amount(self, tick, seconds, intervals, remainder):
        # The host's step, as the testbench wrote it, applied at this tick,
        # whose own epoch then runs.
        self.tod.step(tick, seconds, intervals, remainder)
        self.grid = 2 * INTERVAL_FINE + seconds * FINE_PER_S + intervals * INTERVAL_FINE
        self.tick = tick
        self.epoch(INTERVAL_CYCLES)

    def _record(self, pin_ps, interpolator, front):
        arrival = pin_ps + front.delay(pin_ps)
        coarse = self.a.first_edge_at_or_after(arrival)
        delay = min(max(self.a.edge_time(coarse) - arrival, 0.0), P_PS * (1 - 1e-12))
        code = interpolator.code(delay)
        return coarse, code

    def run(self, epochs):
        for _ in range(epochs):
            self.grid += INTERVAL_FINE
            previous = self.tick
            self.tick = self.tod.tick_cycles([self.grid], start=self.tick + 1)[0]
            self.epoch(previous)

    def epoch(self, previous_tick):
        tick = self.tick
        grid = self.grid

        # GNSS pulse of the UTC grid time nearest this tick. Receiver times
        # are true times from edge e_0.
        index = round((self.a.edge_time(tick) - self.receiver.origin) / self.receiver.interval)
        pulse_ps, correction = self.receiver.pulse(index)
        offset = None
        if index not in self.outage:
            gnss_coarse, gnss_code = self._record(pulse_ps, self.gnss_interpolator, self.gnss_front)
            time = self.tod.fine(gnss_coarse) - self.table[gnss_code] - self.latency
            offset = time - grid
        # The host's correction carries the UTC epoch of its pulse, and it
        # is taken only when that is the tag of the candidate's grid time.
        epochs_per_s = 100_000
        pulse_tag = (self.utc_seconds * epochs_per_s + math.ceil(self.utc_fraction / 1e7)
                     + index) & 0xFF
        taken = None
        if offset is not None and index >= 1:
            shift = self.reference.index(offset) if self.reference.mode == ACQUISITION else 0
            if ((grid // INTERVAL_FINE) + shift) & 0xFF == pulse_tag:
                taken = correction
        decision = self.reference.epoch(offset, taken, self.predicted)
        valid = decision["valid"]
        if valid:
            self.predicted = decision["oc"]
        e_t = decision["oc"] if valid else None

        # Phases of A, B and GNSS.
        for _ in range(self.ticks_since(previous_tick)):
            self.phase.tick(10)
        b_edge = self.b.first_edge_at_or_after(self.a.edge_time(tick))
        b_coarse, b_code = self._record(self.b.edge_time(b_edge), self.b_interpolator, self.b_front)
        _, _, x_ab = self.phase.b_sample(b_coarse, self.table[b_code], 0)
        x_ag = None
        if valid:
            _, x_ag = self.phase.reference(
                gnss_coarse, self.table[gnss_code] + self.latency - taken)
        x_ag_ns = x_ag / 65536.0 if x_ag is not None else None
        x_ab_ns = x_ab / 65536.0
        x_bg_ns = x_ag_ns - x_ab_ns if x_ag_ns is not None else None
        self.allan.add(x_ag_ns or 0.0, x_bg_ns or 0.0, x_ab_ns, x_ag_ns is not None)
        level = self.allan.results(0)
        _, f_a = self.ensemble.epoch(x_ag_ns, x_bg_ns, x_ab_ns, self.servo.dac,
                                     (level["A"], level["B"]), int(self.allan.pairs[0]))

        # Servo words, in force from the next tick.
        residual = decision["residual"] if valid else None
        code, rate, request = self.servo.epoch(self.reference.mode, 10, e_t, residual, False, f_a)
        next_tick = self.tod.tick_cycles([grid + INTERVAL_FINE], start=tick + 1)[0]
        self.tod.set_rate(next_tick, rate)
        self.a.set_dac(next_tick + 1 + FRAME_CYCLES, code)
        if request and request[0] == "step":
            self.tod.step(next_tick, 0, 0, request[1])
        self.modes.append(self.reference.mode)
        self.rates.append(rate)
        self.codes.append(code)

    def ticks_since(self, previous_tick):
        return 1

    def pulse_error_ps(self, target_fine, start_cycle):
        # Output pulse against the UTC instant of its target.
        cycle, code = self.tod.pulse(target_fine, start_cycle)
        leave = self.a.edge_time(cycle) + code * P_PS / 256
        utc = (target_fine - self.utc_seconds * FINE_PER_S) / 65.536 - self.utc_fraction
        return leave - utc
