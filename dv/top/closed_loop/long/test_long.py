import cocotb
import numpy as np

from closed_loop_bench import INTERVAL_CYCLES, LoopRun
from top_bench import CSR, ENS, GREF, TopBench

HOLDOVER_TARGET = 1.2


@cocotb.test()
async def test_holdover_500_epochs(dut):
    # Lock, then a GNSS outage of 500 epochs with A aging. The output's
    # error against UTC at the end of the outage must lie within 1.2 times
    # the model's under the same noise.
    lock_epochs, outage_epochs = 60, 500
    total = lock_epochs + outage_epochs + 10
    first_missing = lock_epochs
    bench = TopBench(dut, seed=111, watchdog=(total + 6) * INTERVAL_CYCLES)
    run = LoopRun(bench, 111, tc_log2=8, a_offset=1e-9, b_offset=-5e-10, gnss_noise_ps=30.0,
                  a_aging=1e-6, outage=range(first_missing, first_missing + outage_epochs))
    await run.start(total + 2)
    await bench.cycles.fall(INTERVAL_CYCLES * total + 2000)
    run.model.run(total - 2)
    status = await bench.read(CSR + 0x010)
    design, model = run.errors()
    count = min(len(design), len(model))
    end = first_missing + outage_epochs - 3
    dut._log.info(f"model modes {run.model.modes}")
    dut._log.info(f"errors at the end of the outage, design {design[end - 5:end].round(1)}, "
                  f"model {model[end - 5:end].round(1)}")
    failures = []
    if count <= end:
        failures.append(f"{len(design)} output pulses, model {len(model)}")
    elif not abs(design[end]) <= HOLDOVER_TARGET * abs(model[end]):
        failures.append(f"error after {outage_epochs} epochs of holdover {design[end]:.1f} ps, "
                        f"model {model[end]:.1f} ps")
    if not status & 1 << 4:
        failures.append(f"irq_status {status:#x} without holdover")
    assert not failures, "\n".join(failures)


@cocotb.test()
async def test_b_frequency_step_with_cap(dut):
    # B steps by 2e-9 in mid-run with the ensemble cap at 0.7 x 2^30. The
    # ensemble drops B, the weights keep their sum, and the output follows
    # the model.
    epochs = 120
    bench = TopBench(dut, seed=112, watchdog=(epochs + 6) * INTERVAL_CYCLES)
    cap = int(0.7 * (1 << 30))
    run = LoopRun(bench, 112, tc_log2=8, a_offset=1e-9, b_offset=-5e-10, gnss_noise_ps=30.0,
                  a_white=1e-12, b_white=1e-12, cap=cap, b_step=(80 * 100, 2e-9))
    await run.start(epochs + 2)
    await bench.cycles.fall(INTERVAL_CYCLES * epochs + 2000)
    run.model.run(epochs - 2)
    drops = [await bench.read(ENS + 0x060 + 4 * member) for member in (0, 1)]
    status = await bench.read(ENS + 0x018)
    design, model = run.errors()
    count = min(len(design), len(model))
    difference = float(np.max(np.abs(design[:count] - model[:count]))) if count else float("nan")
    dut._log.info(f"drops of A and B {drops}, ens status {status:#x}, model drops "
                  f"{run.model.ensemble.dropped} (counts left {run.model.ensemble.drops}), "
                  f"largest design-model difference {difference:.1f} ps")
    failures = []
    if drops != run.model.ensemble.dropped or not drops[1]:
        failures.append(f"drops of A and B {drops}, model {run.model.ensemble.dropped}")
    if status & 1 << 16:
        failures.append("weight-sum error")
    if not count or not difference <= 10.0:
        failures.append(f"output differs from the model by {difference:.1f} ps")
    assert not failures, "\n".join(failures)
