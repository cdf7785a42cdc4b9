import numpy as np
import cocotb

import stat_bench
from stat_bench import WINDOW_ALU, WINDOW_SRV, StatBench
from testbench import start_watchdog

REG_ALU_WORST = 0x14
REG_ALU_SAT = 0x04
EPOCHS = 72


@cocotb.test()
async def test_epoch_budget(dut):
    """The whole program, Allan and ensemble sections included, within 3,000 cycles."""
    bench = StatBench(dut)
    start_watchdog(dut.clk, 2_000_000)
    await bench.start()
    await bench.write(WINDOW_SRV, 0x04, 4 | (5 << 8))
    await bench.write(WINDOW_SRV, 0x00, 1)
    rng = np.random.default_rng(7)
    phase_a = phase_b = 0.0
    worst = 0
    for epoch in range(EPOCHS):
        gnss = rng.normal(0.0, 2.0)
        phase_a += 0.3 + rng.normal(0.0, 0.05)
        phase_b += -0.2 + rng.normal(0.0, 0.05)
        x_ag = round((phase_a - gnss) * 65536)
        x_bg = round((phase_b - gnss) * 65536)
        words = {
            stat_bench.LS_PM_VALID: 0xF,
            stat_bench.LS_PM_X_AG: x_ag,
            stat_bench.LS_PM_X_AB: x_ag - x_bg,
            stat_bench.LS_PM_X_BG: x_bg,
            stat_bench.LS_PM_E_T: x_ag,
            stat_bench.LS_GREF_STATUS: 1 << 2,
            stat_bench.LS_GREF_RESIDUAL: x_ag,
            stat_bench.LS_GREF_OFFSET: x_ag,
        }
        _, cycles = await bench.epoch(words)
        worst = max(worst, cycles)
    register = await bench.read(WINDOW_ALU, REG_ALU_WORST)
    dut._log.info("%d epochs with every section: worst run %d cycles (register %d), bound 3000",
                  EPOCHS, worst, register)
    assert register == worst
    assert worst <= 3000
