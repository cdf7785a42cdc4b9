import cocotb
import numpy as np

from closed_loop_bench import INTERVAL_CYCLES, LoopRun
from top_bench import CSR, GREF, TopBench

EPOCHS = 60
STEADY = 25
TARGET_RATIO = 1.10


@cocotb.test()
async def test_loop_lock_and_steady_state(dut):
    # Servo enabled from reset, a UTC step with 150 ns of lag that the
    # servo steps out, lock, and steady state with 30 ps of receiver noise
    # and tau = 256 epochs.
    # The output's rms error against UTC must lie within 10% of the
    # model's under the same noise.
    bench = TopBench(dut, seed=101, watchdog=(EPOCHS + 6) * INTERVAL_CYCLES)
    run = LoopRun(bench, 101, lead_ps=-150e3, tc_log2=8, a_offset=1e-9, b_offset=-5e-10,
                  gnss_noise_ps=30.0)
    await run.start(EPOCHS + 4)
    await bench.cycles.fall(INTERVAL_CYCLES * (EPOCHS + 2) + 2000)
    run.model.run(EPOCHS - 1)
    status = await bench.read(CSR + 0x010)
    mode = await bench.read(GREF + 0x004) & 0x3
    design, model = run.errors()
    count = min(len(design), len(model))
    frames = [code for _, _, code in run.dac.frames]
    dut._log.info(f"model modes {run.model.modes}")
    dut._log.info(f"design DAC codes {frames[:14]}, model {run.model.codes[:14]}")
    dut._log.info(f"pulse errors, design {np.round(design[:count], 1).tolist()}")
    dut._log.info(f"pulse errors, model {np.round(model[:count], 1).tolist()}")
    failures = run.dac.errors[:]

    # Frame k carries the code of the program run of epoch k, and the
    # first ones carry D_base.
    common = min(len(frames), len(run.model.codes))
    if common < EPOCHS - 4 or frames[:common] != run.model.codes[:common]:
        first = next((index for index in range(common) if frames[index] != run.model.codes[index]),
                     common)
        failures.append(f"{len(frames)} DAC frames, first difference at frame {first} of {common}")
    if count < STEADY:
        failures.append(f"{len(design)} output pulses, model {len(model)}")
    else:
        design_rms = float(np.sqrt(np.mean(design[count - STEADY:count] ** 2)))
        model_rms = float(np.sqrt(np.mean(model[count - STEADY:count] ** 2)))
        dut._log.info(f"steady-state rms over the last {STEADY} pulses: design {design_rms:.1f} ps, "
                      f"model {model_rms:.1f} ps, ratio {design_rms / model_rms:.3f}")
        if not design_rms <= TARGET_RATIO * model_rms:
            failures.append(f"steady-state rms {design_rms:.1f} ps, model {model_rms:.1f} ps")
    if not status & 1 << 3 or mode != 0:
        failures.append(f"no lock: irq_status {status:#x}, mode {mode}")
    assert not failures, "\n".join(failures)
