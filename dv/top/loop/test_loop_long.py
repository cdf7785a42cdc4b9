import math

import cocotb

from change_case import ChangeRun
from gref import HOLDOVER, TRACKING
from loop_bench import IRQ_HOLDOVER, IRQ_LOCK, IRQ_MEMBER_DROP, LoopRun, locked_epoch
from loop import rms
from top_bench import ENS

TOLERANCE_PS = 12.0
CODE_RMS_PS = 25 / 12 * 1e3 / 256 / math.sqrt(12)     # output fine-code quantization


def steady_rms(run, first):
    compared = run.compare_pulses(first, float("inf"))
    design = rms([error for _, error, _ in compared])
    model = rms([expected for _, _, expected in compared])
    return design, math.hypot(model, CODE_RMS_PS), len(compared)


@cocotb.test()
async def test_steady_state(dut):
    # 500 epochs after a 300 ns lag: acquisition, lock, then tracking with
    # tau = 256 epochs and 30 ps of receiver noise. The rms time error of
    # the output pulses over the last 300 epochs is compared with the model,
    # with the output code quantization added to the model in quadrature.
    run = LoopRun(dut, 401, -300e3, 504)
    await run.start()
    await run.run(500)
    first = run.first + 200
    design, model, count = steady_rms(run, first)
    dut._log.info(f"steady-state rms over {count} pulses: design {design:.3f} ps, "
                  f"model {model:.3f} ps")
    if not count or abs(design / model - 1.0) > 0.10:
        run.failures.append(f"rms time error {design:.3f} ps, model {model:.3f} ps "
                            f"over {count} pulses")
    assert not run.failures, "\n".join(run.failures[:20])


@cocotb.test()
async def test_outage_holdover_return(dut):
    # Lock, 150 tracking epochs so that the aging fit has a slope, a GNSS
    # outage of 100 epochs (holdover after four missing pulses) and the
    # return through acquisition. The time error at the end of the outage
    # must be within 1.2 times the model's.
    run = LoopRun(dut, 402, -300e3, 304, a_offset=1e-9)
    await run.start()
    outage = set(range(run.first + 150, run.first + 250))
    await run.run(300, missing=outage)
    last = run.first + 249
    errors = run.pulse_errors()
    expected = {index: -record["x_t"] * 1e3 for index, _, record in run.records}
    if last not in errors:
        run.failures.append(f"no output pulse at the end of the outage (epoch {last})")
    else:
        dut._log.info(f"error at the end of the outage: design {errors[last]:.2f} ps, "
                      f"model {expected[last]:.2f} ps")
        if abs(errors[last]) > 1.2 * abs(expected[last]) + CODE_RMS_PS * 2:
            run.failures.append(f"holdover error {errors[last]:.2f} ps, model "
                                f"{expected[last]:.2f} ps")
    modes = [seen["mode"] for _, seen, _ in run.records]
    if HOLDOVER not in modes:
        run.failures.append("the reference never entered holdover")
    if modes[-1] != TRACKING:
        run.failures.append(f"the reference did not return to tracking: {modes[-20:]}")
    status = await run.irq_status()
    if not status & IRQ_HOLDOVER or not status & IRQ_LOCK:
        run.failures.append(f"irq_status {status:#x}")
    run.compare_pulses(run.first + 250 + 20, TOLERANCE_PS)
    assert not run.failures, "\n".join(run.failures[:20])


@cocotb.test()
async def test_b_step_with_cap(dut):
    # A's default variance is nine times below B's, so its raw weight of 0.9
    # is held at a cap of 0.7. B steps by 2e-5 at pulse 150 of the run. The
    # GNSS innovations must pin the step on B, so only B is dropped, and
    # the output follows the model through it.
    cap = int(0.7 * (1 << 30))
    run = LoopRun(dut, 403, -300e3, 304, cap=cap, default_avar=(1e-13, 9e-13),
                  b_steps=[(150, 2e-5)])
    await run.start()
    await run.run(300)
    drops = [await run.bench.read(ENS + 0x060 + 4 * j) for j in range(2)]
    model_drops = run.model.ensemble.drops
    dut._log.info(f"drops {drops}, model {model_drops}")
    if drops != [0, 1] or model_drops != [0, 1]:
        run.failures.append(f"DROPS {drops}, model {model_drops}, expected [0, 1]")
    if not await run.irq_status() & IRQ_MEMBER_DROP:
        run.failures.append("no member_drop interrupt")
    locked = locked_epoch(run.records)
    run.compare_pulses(locked or 0, TOLERANCE_PS)
    dut._log.info(f"e_T (epoch, design ps, model ps) {run.measured(140)}")
    dut._log.info(f"weight of A (epoch, design, model) {run.weights(140)}")
    dut._log.info(f"f_A, f_B (epoch, design 1e-12, model 1e-12) {run.frequencies(140)}")
    assert not run.failures, "\n".join(run.failures[:20])


@cocotb.test()
async def test_holdover_across_change(dut):
    # 10 us to 20 us at the first second, a fit completed at 20 us, and back
    # to 10 us at the next second with a block part full. Six tracking
    # epochs later the pulses stop, and after 500 epochs of holdover at
    # 10 us the output's time error must be within 1.2 times the model's.
    # Every DAC frame and rate in force is compared with the servo model.
    case = ChangeRun(dut, 411, second_epoch=30, holdover=500, back=True)
    await case.run_case()
    errors = case.compare_holdover()
    dut._log.info(f"changes (tick, block epochs, slope per us) {case.changes}, "
                  f"holdover error (design ps, model ps) {errors}")
    assert not case.failures, "\n".join(case.failures[:20])
