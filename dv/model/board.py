import bisect
import math

import numpy as np

from timebase import CODES, P_PS


# OSCILLATORS
class Oscillator:
    """Edges of an oscillator in true time (ps), with frequency offset, aging,
    white and random-walk FM noise and a steering term.

    The fractional frequency is constant over pieces of `segment` edges and
    changes at steering breakpoints. Noise is drawn per segment from a fixed
    seed, so a run with the same seed sees the same noise whatever the
    steering did."""

    def __init__(self, period_ps, offset=0.0, aging_per_s=0.0, white_fm=0.0,
                 random_walk_fm=0.0, segment=4800, seed=0, start_ps=0.0):
        self.period = float(period_ps)
        self.offset = offset
        self.aging = aging_per_s
        self.white_fm = white_fm
        self.random_walk_fm = random_walk_fm
        self.segment = segment
        self.rng = np.random.default_rng(seed)
        self.noise = []
        self.walk = 0.0
        self.steps = []                      # (edge, fractional step)
        self.steer = [(0, 0.0)]              # (edge, fractional steering)
        self.starts = [0]                    # first edge of each piece
        self.times = [float(start_ps)]       # true time of that edge
        self.periods = []                    # period inside the piece

    def _segment_noise(self, index):
        while len(self.noise) <= index:
            self.walk += self.random_walk_fm * self.rng.standard_normal()
            self.noise.append(self.white_fm * self.rng.standard_normal() + self.walk)
        return self.noise[index]

    def _value_at(self, table, edge):
        position = bisect.bisect_right([item[0] for item in table], edge) - 1
        return table[position][1] if position >= 0 else 0.0

    def frequency(self, edge):
        segment = edge // self.segment
        time_s = self.times[0] * 1e-12 + edge * self.period * 1e-12
        step = sum(value for at, value in self.steps if at <= edge)
        return (self.offset + self.aging * time_s + self._segment_noise(segment)
                + step + self._value_at(self.steer, edge))

    def _breaks_after(self, edge):
        candidates = [(edge // self.segment + 1) * self.segment]
        candidates += [at for at, _ in self.steer if at > edge]
        candidates += [at for at, _ in self.steps if at > edge]
        return min(candidates)

    def _extend(self, edge):
        while self.starts[-1] <= edge or len(self.periods) < len(self.starts):
            if len(self.periods) < len(self.starts):
                start = self.starts[-1]
                self.periods.append(self.period / (1.0 + self.frequency(start)))
            if self.starts[-1] > edge:
                break
            start = self.starts[-1]
            end = self._breaks_after(start)
            self.times.append(self.times[-1] + (end - start) * self.periods[-1])
            self.starts.append(end)

    def _truncate(self, edge):
        # Drop pieces from the first one that starts after edge and split the
        # piece that holds it, so that a change lands exactly at edge.
        self._extend(edge)
        piece = bisect.bisect_right(self.starts, edge) - 1
        del self.starts[piece + 1:]
        del self.times[piece + 1:]
        del self.periods[piece + 1:]
        if self.starts[piece] != edge:
            self.times.append(self.times[piece] + (edge - self.starts[piece]) * self.periods[piece])
            self.starts.append(edge)
        del self.periods[len(self.starts) - 1:]

    def set_steering(self, edge, fraction):
        self._truncate(edge)
        self.steer = [item for item in self.steer if item[0] < edge] + [(edge, fraction)]

    def add_step(self, edge, fraction):
        self._truncate(edge)
        self.steps.append((edge, fraction))

    def edge_time(self, edge):
        self._extend(edge + 1)
        piece = bisect.bisect_right(self.starts, edge) - 1
        return self.times[piece] + (edge - self.starts[piece]) * self.periods[piece]

    def first_edge_at_or_after(self, time_ps):
        # Bracket by the nominal period, then settle on the exact edge.
        guess = max(0, int(math.floor((time_ps - self.times[0]) / self.period)))
        while self.edge_time(guess) < time_ps:
            guess += max(1, int((time_ps - self.edge_time(guess)) / self.period))
        while guess > 0 and self.edge_time(guess - 1) >= time_ps:
            guess -= 1
        return guess

    def fractional_period_error(self, edge):
        return self.period / self.periods_at(edge) - 1.0

    def periods_at(self, edge):
        self._extend(edge + 1)
        return self.periods[bisect.bisect_right(self.starts, edge) - 1]


class OscillatorA(Oscillator):
    """Oscillator A seen through the PLL: edge n is clock edge e_n. The EFC
    DAC code steers it by `efc_gain` per LSB away from `dac_base`."""

    def __init__(self, efc_gain=1e-13, dac_base=0x80000, **options):
        super().__init__(P_PS, **options)
        self.efc_gain = efc_gain
        self.dac_base = dac_base
        self.dac_code = dac_base

    def set_dac(self, edge, code):
        self.dac_code = code
        self.set_steering(edge, self.efc_gain * (code - self.dac_base))


class OscillatorB(Oscillator):
    def __init__(self, **options):
        options.setdefault("segment", 100)
        super().__init__(100000.0, **options)

    def edges_between(self, start_ps, end_ps):
        first = self.first_edge_at_or_after(start_ps)
        edges = []
        while self.edge_time(first) < end_ps:
            edges.append((first, self.edge_time(first)))
            first += 1
        return edges


# INTERPOLATOR
class Interpolator:
    """Tapped delay line with 256 bins whose widths vary by +/-spread around
    8.14 ps and add up to one coarse period."""

    def __init__(self, seed=0, spread=0.5, period_ps=P_PS):
        rng = np.random.default_rng(seed)
        widths = (period_ps / CODES) * (1.0 + spread * rng.uniform(-1.0, 1.0, CODES))
        self.widths = widths * (period_ps / widths.sum())
        self.edges = np.concatenate(([0.0], np.cumsum(self.widths)))
        self.edges[-1] = period_ps
        self.period = period_ps

    def code(self, delay_ps):
        if not 0.0 <= delay_ps < self.period:
            raise ValueError(f"delay {delay_ps} ps outside one period")
        return int(min(CODES - 1, np.searchsorted(self.edges, delay_ps, side="right") - 1))

    def centre_ps(self, code):
        return 0.5 * (self.edges[code] + self.edges[code + 1])

    def ideal_table(self):
        # Bin centres in fine units, the table that an infinite histogram builds.
        return [int(round(self.centre_ps(code) * 65.536)) for code in range(CODES)]

    @property
    def widest_ps(self):
        return float(self.widths.max())


# FRONT END
class FrontEnd:
    """Latency from the pin to the interpolator: fixed part, linear drift and
    Gaussian jitter per event."""

    def __init__(self, latency_ps=0.0, drift_ps_per_s=0.0, jitter_ps=0.0, seed=0):
        self.latency = latency_ps
        self.drift = drift_ps_per_s
        self.jitter = jitter_ps
        self.rng = np.random.default_rng(seed)

    def mean_latency(self, time_ps):
        return self.latency + self.drift * time_ps * 1e-12

    def delay(self, time_ps):
        jitter = self.jitter * self.rng.standard_normal() if self.jitter else 0.0
        return self.mean_latency(time_ps) + jitter


# FINE DELAY LINES
def delay_line_time(clock, cycle, code):
    return clock.edge_time(cycle) + code * P_PS / CODES


# GNSS RECEIVER
class GnssReceiver:
    """Reference pulse on every grid time of true time, with receiver noise,
    quantized to the receiver's own clock. The sawtooth correction is the
    quantization error that the receiver reports for its pulse."""

    def __init__(self, interval_ps, noise_ps=0.0, quantum_ps=8000.0, phase_ps=0.0,
                 grid_origin_ps=0.0, seed=0):
        self.interval = interval_ps
        self.noise = noise_ps
        self.quantum = quantum_ps
        self.phase = phase_ps
        self.origin = grid_origin_ps
        self.rng = np.random.default_rng(seed)

    def grid_time(self, index):
        return self.origin + index * self.interval

    def pulse(self, index):
        ideal = self.grid_time(index)
        noisy = ideal + (self.noise * self.rng.standard_normal() if self.noise else 0.0)
        quantized = math.ceil((noisy - self.phase) / self.quantum) * self.quantum + self.phase
        correction_fine = int(round((noisy - quantized) * 65.536))
        return quantized, correction_fine


# EFC DAC
def dac_frame_code(bits):
    if len(bits) != 24:
        raise ValueError(f"DAC frame of {len(bits)} bits")
    word = 0
    for bit in bits:
        word = (word << 1) | bit
    return word >> 20, word & 0xFFFFF
