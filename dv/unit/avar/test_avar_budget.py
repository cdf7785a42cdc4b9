import os
import sys

import cocotb
import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "stat"))
import stat_bench  # noqa: E402
from stat_bench import WINDOW_SRV, StatBench  # noqa: E402

WINDOW_ENS = 3
from testbench import start_watchdog  # noqa: E402

BOUND = 3000
ALL_DUE = 8192  # epoch at which level 16, and so every level, is due
RUN_BEFORE = 24  # program runs that lead up to it, so the finalizes have pairs
NEXT_INTERVAL_WORD = 0xFFF  # stand-in for the grid's announced interval


def words(x_ag, x_bg):
    return {
        stat_bench.LS_PM_VALID: 0xF,
        stat_bench.LS_PM_X_AG: x_ag,
        stat_bench.LS_PM_X_AB: x_ag - x_bg,
        stat_bench.LS_PM_X_BG: x_bg,
        stat_bench.LS_PM_E_T: x_ag,
        stat_bench.LS_GREF_STATUS: 1 << 2,
        stat_bench.LS_GREF_RESIDUAL: x_ag,
        stat_bench.LS_GREF_OFFSET: x_ag,
    }


@cocotb.test()
async def worst_epoch_within_budget(dut):
    """The whole program where all 17 levels are due, B steps and a change of the
    interval is announced, within 3,000 cycles."""
    start_watchdog(dut.clk, 600000)
    bench = StatBench(dut)
    await bench.start(interval_us=10)
    await bench.write(WINDOW_SRV, 0x04, 4 | (5 << 8))
    await bench.write(WINDOW_SRV, 0x00, 1)
    # A drop lasts one epoch, so that B is active at the worst epoch whatever
    # happened before it.
    await bench.write(WINDOW_ENS, 0x00C, 1)
    rng = np.random.default_rng(8)
    phase_a = phase_b = 0.0
    worst = 0
    levels_due = 0
    for epoch in range(ALL_DUE + 1):
        if epoch < ALL_DUE - RUN_BEFORE and epoch >= RUN_BEFORE:
            # Ticks alone move the epoch count, and the unit closes the due
            # levels itself, so the run reaches epoch 8192 quickly.
            await bench.tick()
            continue
        gnss = rng.normal(0.0, 0.5)
        phase_a += 0.3 + rng.normal(0.0, 0.002)
        phase_b += -0.2 + rng.normal(0.0, 0.002)
        if epoch == ALL_DUE:
            phase_b += 50.0  # B steps: a drop decided by GNSS and a second weighting
            # The tick announces 20 us, so the servo takes a new reciprocal.
            await bench.put({NEXT_INTERVAL_WORD: 20})
        x_ag = round((phase_a - gnss) * 65536)
        x_bg = round((phase_b - gnss) * 65536)
        _, cycles = await bench.epoch(words(x_ag, x_bg))
        worst = max(worst, cycles)
        if epoch == ALL_DUE:
            levels_due = int(dut.u_avar.due.value)
            stepped = int(dut.u_ens.g_member[1].flags_reg.value) >> 3 & 1
            dut._log.info("epoch %d: all levels due (mask %#x), program %d cycles, "
                          "B stepped %d", epoch, levels_due, cycles, stepped)
            assert stepped, "B did not step at the worst epoch"
    dut._log.info("worst program %d cycles against the bound of %d", worst, BOUND)
    assert levels_due == (1 << int(dut.N_TAU.value)) - 1
    assert worst <= BOUND
