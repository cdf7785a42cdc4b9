#!/usr/bin/env python3
"""Allan section against the float64 model at every level of the large build.

Runs the assembled section on the sequencer's instruction-level model with
the load/store model of skd_avar, at a 1 s interval with aging and white FM,
for long enough that level 16 gets its 32 pairs (393,216 epochs plus the
rotation). The RTL suites cannot run that long, so this covers the long taus
of the program, not of the RTL. It takes about ten minutes.
"""
import argparse
import sys

import numpy as np

from avar_bench import AvarStateModel
from avar_math import FINE_PER_NS, AllanReference, AvarProgram, aging, to_fine, white_fm, \
    white_pm

LEVELS = 17
MIN_PAIRS = 32
TOLERANCE = 1e-3


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--epochs", type=int, default=48 * 8192 + 64)
    parser.add_argument("--seed", type=int, default=505)
    options = parser.parse_args()
    epochs = options.epochs
    rng = np.random.default_rng(options.seed)
    tau0 = 1e9
    gnss = white_pm(rng, epochs, 0.5)
    a = white_fm(rng, epochs, tau0, 2e-12) + aging(epochs, tau0, 1e-14, 3e-8)
    b = white_fm(rng, epochs, tau0, 5e-12) + aging(epochs, tau0, -2e-15, -1e-8)
    state = AvarStateModel(LEVELS)
    state.interval_us = 1000000
    program = AvarProgram(state)
    reference = AllanReference(LEVELS, 1000000)
    worst = {}
    for epoch in range(epochs):
        fine = to_fine([a[epoch] - gnss[epoch], b[epoch] - gnss[epoch], a[epoch] - b[epoch]])
        reference.add_epoch([f / FINE_PER_NS for f in fine], True)
        program.epoch(fine, 7)
        for level in (0, state.rotate):
            result = program.result(level)
            if result is None or reference.pairs[level] < MIN_PAIRS:
                continue
            values, pairs = result
            assert pairs == reference.pairs[level], (epoch, level, pairs)
            for got, want in zip(values, reference.result(level)):
                error = abs(got - want) / abs(want)
                worst[level] = max(worst.get(level, 0.0), error)
                if error > TOLERANCE:
                    print(f"epoch {epoch} level {level}: {got:.6g}, model {want:.6g}")
                    return 1
    for level in range(LEVELS):
        print(f"level {level:2d}: {reference.pairs[level]:7d} pairs, "
              f"worst relative error {worst.get(level, float('nan')):.2e}")
    print(f"worst program {program.worst_cycles} cycles")
    missing = [k for k in range(LEVELS) if k not in worst]
    if missing:
        print(f"levels never compared: {missing}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
