import cocotb
import numpy as np

from cal_bench import (BUILDING, CAL_CONFIG, CAL_START, CALIBRATED, CALIBRATING, UNCAL, accuracy,
                       hit_count, model_table)
from dnl import table_is_monotonic
from dnl_host import read_table
from records import check_stream
from stamp_bench import StampBench
from top_bench import CSR, DNL, TopBench

K = 16
TARGET_RMS_PS = 5.0
TARGET_MAX_BINS = 1.5
CYCLES = (1 << K) * 48 + 20_000


@cocotb.test()
async def test_calibration_2_16_hits(dut):
    # Channel 0 calibrates on 2^16 of B's edges with bins varying by
    # +/-50% around 8.14 ps. The built table is compared with the table the
    # model builds from the same hits, and its error against true time
    # with the specification's targets.
    bench = TopBench(dut, seed=81, watchdog=CYCLES + 40_000)
    # B runs 3e-3 fast, so its edges step 300 ps against the clock and
    # spread uniformly over the period, as the calibration assumes.
    stamp = StampBench(bench, seed=81, b_offset=3e-3)
    await stamp.start()
    await bench.write(CAL_CONFIG, K | 1 << 16)
    await bench.write(CAL_START, 1)
    start = bench.cycles.now()
    failures = []
    while (await bench.read(CALIBRATING)) & 1 and bench.cycles.now() < start + CYCLES:
        await bench.cycles.wait(20_000)
    await bench.cycles.wait(2000)
    status = await bench.read(CSR + 0x010)
    calibrated = await bench.read(CALIBRATED)
    counted = await bench.read(hit_count(0))
    table, incomplete = await read_table(bench, 0)
    spans = stamp.cal_select.high_cycles(0)
    dut._log.info(f"irq_status {status:#x}, CALIBRATED {calibrated:#x}, HIT_COUNT {counted}, "
                  f"select spans {spans}")
    if not status & 0x2 or not calibrated & 1 or (await bench.read(UNCAL)) & 1:
        failures.append("no good build on channel 0")
    if counted != 1 << K:
        failures.append(f"HIT_COUNT {counted}")
    if incomplete or not table_is_monotonic(table):
        failures.append(f"table not monotonic or read incomplete ({incomplete})")

    expected, hits = model_table(stamp.driver.driven, 0, K, 1, spans[0][0], spans[0][1] or 10**9)
    if expected is None:
        failures.append(f"the board delivered only {hits} hits while the channel counted")
    else:
        worst = max(abs(a - b) for a, b in zip(table, expected))
        dut._log.info(f"table against the model's table: {worst} fine units at most")
        if worst > 64:
            failures.append(f"table differs from the model's by {worst} fine units")

    rng = np.random.default_rng(82)
    interpolator = stamp.interpolators[0]
    rms, worst_ps = accuracy(table, interpolator, rng)
    widest = interpolator.widest_ps
    dut._log.info(f"calibrated error {rms:.2f} ps rms, {worst_ps:.2f} ps max, widest bin "
                  f"{widest:.2f} ps ({worst_ps / widest:.2f} of it)")
    if rms > TARGET_RMS_PS or worst_ps > TARGET_MAX_BINS * widest:
        failures.append(f"calibrated error {rms:.2f} ps rms, {worst_ps:.2f} ps max")

    # Live events on the calibrated channel use the new table.
    stamp.model.tables[0] = table
    stamp.model.uncal[0] = False
    first = bench.cycles.now() + 50
    stamp.user_events(first, first + 3 * 4800, channels=[0])
    await bench.cycles.fall(first + 3 * 4800 + 500)
    stamp.expect_driven()
    stream_failures, summary = check_stream(stamp.model, stamp.stream.records,
                                            await stamp.stream_drops())
    failures += stream_failures
    errors = np.asarray(stamp.true_errors_ps())
    dut._log.info(f"{summary}; live error against true time {np.sqrt(np.mean(errors ** 2)):.2f} "
                  f"ps rms, {abs(errors).max():.2f} ps max")
    assert not failures, "\n".join(failures[:20])
