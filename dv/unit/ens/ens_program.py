#!/usr/bin/env python3
"""Ensemble section against its float64 model across interval changes.

Runs the Allan and ensemble sections on the sequencer's instruction-level
model with the load/store models of skd_avar and skd_ens, and compares the
ensemble time with the model of the notes in every epoch. The RTL runs of
make unit-ens cover the same program for fewer epochs.
"""
import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.join(HERE, "..", "..", "..")
sys.path.insert(0, os.path.join(ROOT, "dv", "unit", "avar"))
sys.path.insert(0, os.path.join(ROOT, "dv", "lib"))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
from avar_bench import AvarStateModel  # noqa: E402
from avar_math import FINE_PER_NS, AluModel, UnitMemory, assemble, f32, to_fine, white_fm, \
    white_pm  # noqa: E402
from ens_bench import EnsStateModel  # noqa: E402
from ensemble import Ensemble, EnsembleConfig  # noqa: E402

GAIN = int(1e-12 * 2**64)
DAC_BASE = 500000
DRIVER = "main:\n        call avar_epoch\n        call ens_epoch\n        end\n"


class ServoWords:
    """The servo words that the ensemble section reads."""

    def __init__(self, gain, dac_base):
        self.words = {0x101: gain, 0x104: dac_base, 0x141: dac_base}

    def read(self, address):
        return self.words.get(address, 0)

    def write(self, address, value):
        pass


class EnsProgram:
    """The Allan and ensemble sections on the instruction-level model."""

    def __init__(self, interval_us, gain=GAIN, dac_base=DAC_BASE):
        self.avar = AvarStateModel(17)
        self.avar.interval_us = interval_us
        self.ens = EnsStateModel(2)
        self.servo = ServoWords(gain, dac_base)
        self.alu = AluModel(assemble(("ens.s",), DRIVER))
        self.memory = UnitMemory((self.servo, 0x100, 0x1FF), (self.ens, 0x200, 0x2FF),
                                 (self.avar, 0x300, 0x7FF))
        self.cycles = []

    def epoch(self, phases_fine, validity, dac_prev, interval_us, interval_changed=False):
        self.avar.interval_us = interval_us
        self.avar.tick(interval_changed)
        self.ens.tick()
        self.servo.words[0x141] = dac_prev
        regs = self.alu.regs
        for index, value in enumerate(phases_fine):
            regs[32 + index] = value & ((1 << 64) - 1)
        regs[35] = validity
        _, cycles, ended = self.alu.run(self.memory)
        assert ended, "program did not end"
        self.cycles.append(cycles)

    def level0(self):
        """Hat variances of A and B and the pair count of level 0."""
        high = self.memory.get(0x309)
        low = self.memory.get(0x30A)
        return [f32(high >> 32), f32(low)], self.memory.get(0x406)

    def phase(self):
        value = self.ens.globals[0x200]
        return (value - (1 << 64) if value >> 63 else value) / 2**32


def sources(rng, epochs, intervals_ns, offset_b):
    """Phases of A, B and GNSS over epochs of the given lengths: white FM on
    A and B, B a fixed fraction off A, white PM on GNSS."""
    tau = np.asarray(intervals_ns, dtype=float)
    a = np.cumsum(rng.normal(0.0, 1e-11, epochs) * tau)
    b = np.cumsum((rng.normal(0.0, 2e-11, epochs) + offset_b) * tau)
    gnss = rng.normal(0.0, 0.05, epochs)
    return a, b, gnss


def run(epochs_before, epochs_after, before_us, after_us, offset_b=1e-7, seed=21,
        log=print):
    """Change the interval after epochs_before epochs. Returns the worst
    ensemble time error (ns), the same after the change, the worst program
    cycles, the epochs whose drop counts differ from the model and the
    model's drops per member."""
    rng = np.random.default_rng(seed)
    epochs = epochs_before + epochs_after
    interval = [before_us] * epochs_before + [after_us] * epochs_after
    # The reading at tick n closes the epoch that began at tick n - 1.
    lengths = [0.0] + [1000.0 * interval[n - 1] for n in range(1, epochs)]
    a, b, gnss = sources(rng, epochs, lengths, offset_b)
    program = EnsProgram(before_us)
    reference = Ensemble(EnsembleConfig(efc_gain=GAIN * 2.0**-64, dac_base=DAC_BASE), before_us)
    dac = DAC_BASE
    worst = 0.0
    worst_after = 0.0
    mismatches = 0
    origin_at = epochs_before + 1  # first reference after the change
    offset = 0.0
    steer = 0.0
    for n in range(epochs):
        if n == origin_at:
            offset = a[n] + steer - gnss[n]
        if n % 29 == 7:
            dac += int(rng.integers(-50, 50))
        phases = [a[n] + steer - gnss[n] - offset, b[n] - gnss[n] - offset, a[n] + steer - b[n]]
        fine = to_fine(phases)
        validity = 7 | (0x20 if n == origin_at else 0)
        changed = n == epochs_before
        program.epoch(fine, validity, dac, interval[n], changed)
        hats, pairs = program.level0()
        reference.epoch(*[f / FINE_PER_NS for f in fine], validity, *hats, pairs, dac, interval[n])
        error = abs(program.phase() - reference.x0)
        worst = max(worst, error)
        if n >= epochs_before:
            worst_after = max(worst_after, error)
        drops = [program.ens.state[j][6] for j in range(2)]
        if drops != reference.drop:
            log(f"epoch {n}: drop counts {drops}, model {reference.drop}")
            mismatches += 1
        # the code in force from this tick steers A over the coming interval
        steer += (dac - DAC_BASE) * GAIN * 2.0**-64 * 1000.0 * interval[n]
    return worst, worst_after, max(program.cycles), mismatches, reference.drops


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--before", type=int, default=100)
    parser.add_argument("--after", type=int, default=2000)
    parser.add_argument("--from-us", type=int, default=10)
    parser.add_argument("--to-us", type=int, default=1000000)
    parser.add_argument("--seed", type=int, default=21)
    options = parser.parse_args()
    worst, worst_after, cycles, mismatches, drops = run(
        options.before, options.after, options.from_us, options.to_us, seed=options.seed)
    print(f"worst ensemble time error {worst * 1e3:.4g} ps, after the change "
          f"{worst_after * 1e3:.4g} ps, worst program {cycles} cycles, drops {drops}, "
          f"{mismatches} epochs with drop counts unlike the model")
    return 0 if worst < 1e-3 and not mismatches else 1


if __name__ == "__main__":
    sys.exit(main())
