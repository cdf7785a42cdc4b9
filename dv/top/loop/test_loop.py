import cocotb

from change_case import ChangeRun
from gref import ACQUISITION, TRACKING
from loop_bench import IRQ_LOCK, LoopRun, locked_epoch

TOLERANCE_PS = 12.0                  # output code and record quantization, 4 ps each, and margin


async def acquire(dut, seed, lead_ps, epochs):
    run = LoopRun(dut, seed, lead_ps, epochs + 4)
    await run.start()
    await run.run(epochs)
    return run


def summary(run):
    modes = [seen["mode"] for _, seen, _ in run.records]
    model_modes = [record["mode"] for _, _, record in run.records]
    return f"modes {modes}, model {model_modes}; e_T (epoch, design ps, model ps) {run.measured()}"


@cocotb.test()
async def test_lock_after_lag(dut):
    # The ToD lags UTC by 300 ns after the host step. The loop steps it
    # forward once from the residual, the reference locks after four good
    # epochs, and the output pulses then follow UTC as the model does.
    run = await acquire(dut, 301, -300e3, 26)
    dut._log.info(summary(run))
    _, seen, _ = run.records[-1]
    steps = sum(1 for _, _, record in run.records if record["step"])
    if seen["steps"] != steps:
        run.failures.append(f"STEP_COUNT {seen['steps']}, model requests {steps}")
    if seen["slews"]:
        run.failures.append(f"SLEW_COUNT {seen['slews']} for a lagging ToD")
    locked = locked_epoch(run.records)
    if locked is None:
        run.failures.append("the reference never reached tracking")
    if not await run.irq_status() & IRQ_LOCK:
        run.failures.append("no lock interrupt")
    compared = run.compare_pulses(locked or 0, TOLERANCE_PS, range(run.bench.n_out))
    dut._log.info(f"output pulses (epoch, error ps, model ps): "
                  f"{[(i, round(e, 2), round(m, 2)) for i, e, m in compared]}")
    if not compared:
        run.failures.append("no output pulse after lock to compare")
    assert not run.failures, "\n".join(run.failures[:20])


@cocotb.test()
async def test_lock_after_lead(dut):
    # The ToD leads UTC by 20 ns. The loop slews it back at the bound cap
    # over about eight epochs while the reference locks, and the servo holds
    # until the slew is done.
    run = await acquire(dut, 302, 20e3, 26)
    dut._log.info(summary(run))
    _, seen, _ = run.records[-1]
    slews = sum(1 for _, _, record in run.records if record["slew"])
    if seen["slews"] != slews:
        run.failures.append(f"SLEW_COUNT {seen['slews']}, model requests {slews}")
    if seen["steps"]:
        run.failures.append(f"STEP_COUNT {seen['steps']} for a leading ToD")
    modes = [record["mode"] for _, _, record in run.records]
    if ACQUISITION not in modes or TRACKING not in modes:
        run.failures.append("the model did not pass from acquisition to tracking")
    locked = locked_epoch(run.records)
    compared = run.compare_pulses(locked or 0, TOLERANCE_PS, range(run.bench.n_out))
    dut._log.info(f"output pulses (epoch, error ps, model ps): "
                  f"{[(i, round(e, 2), round(m, 2)) for i, e, m in compared]}")
    if not compared:
        run.failures.append("no output pulse after lock to compare")
    assert not run.failures, "\n".join(run.failures[:20])


@cocotb.test()
async def test_servo_across_change(dut):
    # The servo tracks from lock at 10 us and the interval changes to 20 us
    # at the first second with its fit block part full. Every DAC frame and
    # rate in force is compared with the servo model, and so are the
    # reference's modes, up to four tracking epochs after the change.
    case = ChangeRun(dut, 311, second_epoch=20, holdover=0, tracking_after=4, fitted=False)
    await case.run_case()
    dut._log.info(f"changes (tick, block epochs, slope per us) {case.changes}")
    for line in case.around_changes():
        dut._log.info(line)
    assert not case.failures, "\n".join(case.failures[:20])
