import cocotb
import numpy as np

from cal_bench import (BANK, CAL_ABORT, CAL_CONFIG, CAL_START, CALIBRATED, CALIBRATING, ERROR,
                       UNCAL, accuracy, hit_count)
from dnl import build_table, histogram, table_is_monotonic
from dnl_host import load_table, read_table
from pm import PhaseModel
from records import check_stream
from stamp_bench import StampBench
from timebase import FLAG_UNCAL, P_PS
from top_bench import CSR, PM, TopBench

TARGET_RMS_PS = 5.0
TARGET_MAX_BINS = 1.5


@cocotb.test()
async def test_table_load_swap_and_fine_time(dut):
    # Tables built by the model from 2^16 uniform hits are loaded into the
    # first and the last input and swapped in, one after the other, while
    # every input sees events. Records of those two channels then use their
    # tables, lose the UNCAL flag, and their error against true time meets
    # the specification's calibration targets.
    bench = TopBench(dut, seed=71, watchdog=240_000)
    stamp = StampBench(bench, seed=71, ready=0.9)
    await stamp.start()
    rng = np.random.default_rng(71)
    loaded = [0, bench.n_in - 1]
    failures = []
    uncal_expected = (1 << bench.n_ch) - 1
    for channel in loaded:
        interpolator = stamp.interpolators[channel]
        codes = [interpolator.code(delay) for delay in rng.uniform(0.0, P_PS, 1 << 16)]
        table = build_table(histogram(codes), 16)
        await load_table(bench, channel, table)
        stamp.model.tables[channel] = table
        stamp.model.uncal[channel] = False
        uncal_expected &= ~(1 << channel)

        readback, incomplete = await read_table(bench, channel)
        if incomplete or readback != table:
            wrong = sum(1 for a, b in zip(readback, table) if a != b)
            failures.append(f"channel {channel}: table read back with {wrong} wrong entries, "
                            f"{incomplete} incomplete")
        uncal = await bench.read(UNCAL)
        if uncal != uncal_expected:
            failures.append(f"UNCAL {uncal:#x} after the swap of channel {channel}, "
                            f"model {uncal_expected:#x}")
        if (await bench.read(BANK) >> channel) & 1 != 1:
            failures.append(f"BANK of channel {channel} not switched")

    first = bench.cycles.now() + 50
    stamp.user_events(first, first + 4 * 4800, spacing=32)
    await bench.cycles.fall(first + 4 * 4800 + 300)
    stamp.stream.ready = 1.0
    await bench.cycles.wait(400)
    stamp.expect_driven()
    stream_failures, summary = check_stream(stamp.model, stamp.stream.records,
                                            await stamp.stream_drops())
    failures += stream_failures
    for channel in loaded:
        errors = np.asarray([time / 65.536 - strobe.pin_time
                             for ch, time, _, strobe in stamp.model.expected if ch == channel])
        rms, worst = float(np.sqrt(np.mean(errors ** 2))), float(abs(errors).max())
        widest = stamp.interpolators[channel].widest_ps
        dut._log.info(f"{summary}; channel {channel} calibrated error {rms:.2f} ps rms, "
                      f"{worst:.2f} ps max, widest bin {widest:.2f} ps "
                      f"({worst / widest:.2f} of it)")
        if rms > TARGET_RMS_PS or worst > TARGET_MAX_BINS * widest:
            failures.append(f"channel {channel}: calibrated error {rms:.2f} ps rms, "
                            f"{worst:.2f} ps max")
    uncal_flags = {record.channel: bool(record.flags & FLAG_UNCAL) for record in stamp.stream.records}
    expected_flags = {channel: channel not in loaded for channel in range(bench.n_in)}
    if uncal_flags != expected_flags:
        failures.append(f"UNCAL flags per channel {uncal_flags}, model {expected_flags}")
    assert not failures, "\n".join(failures[:20])


@cocotb.test()
async def test_b_calibration_keeps_epoch_edge_then_abort(dut):
    # B's channel calibrates while its epoch edge must still reach the
    # phase unit in every epoch. An abort then leaves the channel idle on
    # its old (linear) table without cal_done.
    bench = TopBench(dut, seed=72, watchdog=12 * 4800)
    stamp = StampBench(bench, seed=72, b_offset=3e-3)
    await stamp.start()
    channel = bench.b_channel
    await bench.write(CAL_CONFIG, 16 | 1 << 16)
    await bench.write(CAL_START, 1 << channel)
    phase = PhaseModel()
    failures = []
    for epoch in range(1, 5):
        tick = epoch * 4800
        await bench.cycles.fall(tick + 2500)
        phase.tick(10)
        grid = stamp.tod.fine(tick)
        record = next((strobe for strobe in sorted(stamp.driver.driven, key=lambda s: s.coarse)
                       if strobe.kind == "bedge" and strobe.coarse >= tick - 4
                       and stamp.tod.fine(strobe.coarse) - stamp.model.tables[channel][strobe.code]
                       >= grid), None)
        _, _, x_ab = phase.b_sample(record.coarse, stamp.model.tables[channel][record.code], 0)
        status = await bench.read(PM + 0x000)
        published = await bench.host.read64(PM + 0x018)
        published -= (published >> 63) << 64
        if not status & 0x2 or published != x_ab:
            failures.append(f"epoch {epoch}: pm status {status:#x}, x_AB {published}, model {x_ab}")
    calibrating = await bench.read(CALIBRATING)
    counted = await bench.read(hit_count(channel))
    selected = [span for span in stamp.cal_select.high_cycles(channel)]
    edges = [strobe for strobe in stamp.driver.driven if strobe.kind == "bedge"
             and selected and strobe.driven >= selected[0][0]]
    dut._log.info(f"CALIBRATING {calibrating:#x}, HIT_COUNT {counted}, B edges since select "
                  f"{len(edges)}, select spans {selected}")
    if not calibrating >> channel & 1:
        failures.append(f"CALIBRATING {calibrating:#x} while B counts")
    if abs(counted - len(edges)) > 4:
        failures.append(f"HIT_COUNT {counted}, board delivered {len(edges)} B edges")
    await bench.write(CAL_ABORT, 1 << channel)
    await bench.cycles.wait(20)
    if (await bench.read(CALIBRATING)) >> channel & 1:
        failures.append("channel still calibrating after the abort")
    if not (await bench.read(UNCAL)) >> channel & 1:
        failures.append("UNCAL cleared by an aborted calibration")
    await bench.cycles.wait(600)
    status = await bench.read(CSR + 0x010)
    if status & 0x6:
        failures.append(f"irq_status {status:#x}: an aborted calibration raised cal_done or cal_error")
    if int(dut.fe_cal_sel.value) >> channel & 1:
        failures.append("fe_cal_sel still high after the abort")
    assert not failures, "\n".join(failures[:20])


@cocotb.test()
async def test_calibration_refusals(dut):
    bench = TopBench(dut, seed=73, watchdog=40_000)
    stamp = StampBench(bench, seed=73)
    await stamp.start()
    failures = []
    for config in (15, 21, 16 | 0 << 16, 16 | 257 << 16):
        await bench.write(ERROR, 0x7F)
        await bench.write(CAL_CONFIG, config)
        error = await bench.read(ERROR)
        if not error & 1 << 5 or await bench.read(CAL_CONFIG) != 0x00010010:
            failures.append(f"CAL_CONFIG {config:#x}: ERROR {error:#x}, config kept?")
    await bench.write(CAL_START, 1)
    await bench.write(ERROR, 0x7F)
    await bench.write(CAL_START, 3)
    if not await bench.read(ERROR) & 1 << 2:
        failures.append("CAL_START with a busy channel not refused")
    if (await bench.read(CALIBRATING)) & 3 != 1:
        failures.append("refused CAL_START changed CALIBRATING")
    await load_table(bench, 0, [0] * 256, swap=False)
    await bench.write(0x0C00 + 0x030, 1)
    error = await bench.read(ERROR)
    if not error & 1 << 3 or not error & 1 << 4:
        failures.append(f"load and swap on a busy channel: ERROR {error:#x}")
    await bench.write(CAL_ABORT, 1)
    assert not failures, "\n".join(failures)
