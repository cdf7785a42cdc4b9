import math
import os
import struct
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.join(HERE, "..", "..", "..")
sys.path.insert(0, os.path.join(ROOT, "ucode"))
sys.path.insert(0, os.path.join(ROOT, "dv", "unit", "alu"))
import skd_asm  # noqa: E402
from alu_model import AluModel  # noqa: E402

FINE_PER_NS = 65536.0
D_LIMIT = (2**32 - 1) / FINE_PER_NS  # clamp of |d| in ns
SERIES = ("AG", "BG", "AB")
SOURCES = ("A", "B", "G")


def f32(bits):
    return struct.unpack("<f", struct.pack("<I", bits & 0xFFFFFFFF))[0]


def f32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


class AllanReference:
    """Float64 model of the decimated overlapping Allan variance and the hat."""

    def __init__(self, levels, interval_us, floor=f32(0x0D800000)):
        self.levels = levels
        self.tau0 = interval_us * 1000.0
        self.floor = floor
        self.restart()

    def restart(self):
        self.epoch = 0
        self.samples = [[] for _ in range(self.levels)]
        self.pairs = [0] * self.levels
        self.sums = [[0.0, 0.0, 0.0] for _ in range(self.levels)]

    def add_epoch(self, phases_ns, valid):
        """phases_ns: (x_AG, x_BG, x_AB) in ns; valid: all three valid."""
        for k in range(self.levels):
            if k > 3 and self.epoch % (1 << (k - 3)):
                continue
            ring = self.samples[k]
            ring.append((tuple(phases_ns), valid))
            m = min(1 << k, 8)
            if len(ring) > 2 * m:
                (x0, v0), (x1, v1), (x2, v2) = ring[-1], ring[-1 - m], ring[-1 - 2 * m]
                if v0 and v1 and v2:
                    self.pairs[k] += 1
                    for s in range(3):
                        d = x0[s] - 2.0 * x1[s] + x2[s]
                        d = min(abs(d), D_LIMIT)
                        self.sums[k][s] += d * d
                del ring[:-2 * m]
        self.epoch += 1

    def result(self, k):
        """Pair variances (AG, BG, AB) and hat variances (A, B, G)."""
        n = self.pairs[k]
        if n == 0:
            return None
        tau = (1 << k) * self.tau0
        scale = 1.0 / (2.0 * n * tau * tau)
        ag, bg, ab = self.sums[k]
        pair = [ag * scale, bg * scale, ab * scale]
        hat = [(ag + ab - bg) * scale / 2, (bg + ab - ag) * scale / 2,
               (ag + bg - ab) * scale / 2]
        hat = [max(h, self.floor) for h in hat]
        return pair + hat


def assemble(extra_files=(), driver="main:\n        call avar_epoch\n        end\n"):
    assembler = skd_asm.Assembler()
    assembler.parse_text(driver, "driver")
    for name in ("lib.s", "avar.s") + tuple(extra_files):
        assembler.parse_file(os.path.join(ROOT, "ucode", name))
    assembler.link()
    assembler.check()
    return assembler


class UnitMemory:
    """Load/store space of the units, as seen by the instruction-level model."""

    def __init__(self, *units):
        self.units = units

    def get(self, address, default=0):
        for unit, low, high in self.units:
            if low <= address <= high:
                return unit.read(address)
        return default

    def __setitem__(self, address, value):
        for unit, low, high in self.units:
            if low <= address <= high:
                unit.write(address, value)


class AvarProgram:
    """Runs the Allan section on the instruction-level model of the sequencer."""

    def __init__(self, state, program=None):
        self.state = state
        self.alu = AluModel(program or assemble())
        self.memory = UnitMemory((state, 0x300, 0x7FF))
        self.worst_cycles = 0

    def epoch(self, phases_fine, validity, interval_changed=False):
        self.state.tick(interval_changed)
        regs = self.alu.regs
        for index, value in enumerate(phases_fine):
            regs[32 + index] = value & ((1 << 64) - 1)
        regs[35] = validity
        _, cycles, ended = self.alu.run(self.memory)
        assert ended, "program did not end"
        self.worst_cycles = max(self.worst_cycles, cycles)
        return cycles

    def result(self, k):
        words = self.state.results[k]
        if any(w is None for w in words):
            return None
        values = []
        for j in range(6):
            values.append(f32(words[j >> 1] >> (32 * (j & 1))))
        return values, words[3]


# NOISE SOURCES
def white_pm(rng, epochs, sigma_ns):
    return rng.normal(0.0, sigma_ns, epochs)


def white_fm(rng, epochs, tau0_ns, sigma_y):
    return np.cumsum(rng.normal(0.0, sigma_y, epochs)) * tau0_ns


def random_walk_fm(rng, epochs, tau0_ns, sigma_step):
    return np.cumsum(np.cumsum(rng.normal(0.0, sigma_step, epochs))) * tau0_ns


def aging(epochs, tau0_ns, drift_per_epoch, offset=0.0):
    n = np.arange(epochs, dtype=float)
    return (offset * n + 0.5 * drift_per_epoch * n * n) * tau0_ns


def to_fine(phase_ns):
    return [int(round(v * FINE_PER_NS)) for v in phase_ns]


# THEORY
def avar_white_fm(sigma_y, m):
    """Allan variance at tau = m tau0 of white FM with per-epoch sigma_y."""
    return sigma_y * sigma_y / m


def avar_rw_fm(sigma_step, m):
    """Allan variance at tau = m tau0 of a random walk of y with step sigma."""
    return sigma_step * sigma_step * (2.0 * m * m + 1.0) / (6.0 * m)


def edf(noise, samples, m):
    """Equivalent degrees of freedom of the overlapping estimator."""
    n = samples
    if noise == "wfm":
        return (3.0 * (n - 1) / (2.0 * m) - 2.0 * (n - 2) / n) * 4.0 * m * m / (4.0 * m * m + 5.0)
    return (n - 2) / m * ((n - 1) ** 2 - 3.0 * m * (n - 1) + 4.0 * m * m) / ((n - 3) ** 2)


def chi2_quantile(p, dof):
    z = {0.025: -1.959964, 0.975: 1.959964}[p]
    h = 2.0 / (9.0 * dof)
    return dof * (1.0 - h + z * math.sqrt(h)) ** 3


def confidence(estimate, dof):
    return estimate * dof / chi2_quantile(0.975, dof), estimate * dof / chi2_quantile(0.025, dof)
