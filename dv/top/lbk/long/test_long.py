import cocotb

from loopback_bench import BLoopbackRun
from top_bench import TopBench

EPOCHS = 500
TARGET_PS = 4.0


@cocotb.test()
async def test_loopback_residual_500_epochs(dut):
    # The specification's loopback case: 2 ps of drift an epoch, 3 ps rms
    # of jitter, residual latency error at most 4 ps rms over 500 epochs.
    bench = TopBench(dut, seed=41, watchdog=(EPOCHS + 5) * 4800)
    run = BLoopbackRun(bench, seed=41)
    await run.start()
    await run.run(EPOCHS)
    counts = await run.counters()
    rms = run.residual_rms()
    dut._log.info(f"{run.injections} injections, counters {counts}, "
                  f"residual {rms:.2f} ps rms over {len(run.residuals)} epochs (target {TARGET_PS})")
    failures = run.failures + run.loopback.errors
    if counts != run.model.counts:
        failures.append(f"counters {counts}, model {run.model.counts}")
    if not rms <= TARGET_PS:
        failures.append(f"residual {rms:.2f} ps rms above {TARGET_PS} ps")
    assert not failures, "\n".join(failures[:20])
