import cocotb

from loopback_bench import BLoopbackRun
from top_bench import TopBench

EPOCHS_SMALL = 15
EPOCHS_LARGE = 8


@cocotb.test()
async def test_loopback_b_channel_tracking(dut):
    # Loopback on B's channel with 2 ps of drift an epoch and 3 ps rms of
    # jitter. Estimate, drift and latency in use follow the model exactly,
    # and B's epoch edge keeps reaching the phase unit.
    bench = TopBench(dut, seed=31, watchdog=60 * 4800)
    epochs = EPOCHS_SMALL if bench.n_in == 4 else EPOCHS_LARGE
    run = BLoopbackRun(bench, seed=31)
    await run.start()
    await run.run(epochs)
    counts = await run.counters()
    dut._log.info(f"{run.injections} injections, counters {counts}, model {run.model.counts}, "
                  f"residual {run.residual_rms():.2f} ps rms over {len(run.residuals)} epochs")
    failures = run.failures + run.loopback.errors
    if counts != run.model.counts:
        failures.append(f"counters {counts}, model {run.model.counts}")
    if run.injections < epochs - 2:
        failures.append(f"{run.injections} injections in {epochs} epochs")
    assert not failures, "\n".join(failures[:20])
