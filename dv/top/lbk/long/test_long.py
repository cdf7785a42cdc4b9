import cocotb

from loopback_bench import INTERVAL_CYCLES, BLoopbackRun
from records import check_stream
from top_bench import TopBench

EPOCHS = 500
TARGET_PS = 4.0
LIVE_SPACING = 96                     # cycles between live events of a user channel


@cocotb.test()
async def test_loopback_residual_500_epochs(dut):
    # The specification's loopback case: 2 ps of drift an epoch, 3 ps rms
    # of jitter, residual latency error at most 4 ps rms over 500 epochs.
    # Live events on every user channel, at a third of the rated load, run
    # through the reorder buffer beside it and must each leave once.
    bench = TopBench(dut, seed=41, watchdog=(EPOCHS + 5) * 4800)
    run = BLoopbackRun(bench, seed=41)
    await run.start()
    first = bench.cycles.now() + 50
    offered = run.stamp.user_events(first, EPOCHS * INTERVAL_CYCLES, spacing=LIVE_SPACING)
    await run.run(EPOCHS)
    counts = await run.counters()
    rms = run.residual_rms()
    run.stamp.expect_driven()
    drops = await run.stamp.stream_drops()
    stream_failures, summary = check_stream(run.stamp.model, run.stamp.stream.records, drops)
    dut._log.info(f"{run.injections} injections, counters {counts}, "
                  f"residual {rms:.2f} ps rms over {len(run.residuals)} epochs (target {TARGET_PS})")
    dut._log.info(f"live events offered {offered}, driven {len(run.stamp.model.expected)}, "
                  f"delivered {len(run.stamp.stream.records)}; {summary}")
    failures = run.failures + run.loopback.errors + stream_failures + run.stamp.stream.errors
    if counts != run.model.counts:
        failures.append(f"counters {counts}, model {run.model.counts}")
    if not rms <= TARGET_PS:
        failures.append(f"residual {rms:.2f} ps rms above {TARGET_PS} ps")
    if drops:
        failures.append(f"{drops} records dropped at the stream")
    assert not failures, "\n".join(failures[:20])
