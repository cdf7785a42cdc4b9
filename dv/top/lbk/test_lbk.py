import cocotb

from board_bench import LoopbackPath
from lbk import LoopbackModel
from loopback_bench import BLoopbackRun
from stamp_bench import StampBench
from timebase import FLAG_COLLIDE, P_PS, signed
from top_bench import CSR, LBK, TopBench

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


@cocotb.test()
async def test_collision_live_event_before_inside_after_gate(dut):
    # Loopback on user channel 0 with a gate of two periods each side. A
    # live event is placed 3 periods before the return, 1.5 periods after
    # it (inside the gate) and 6 periods after it, one case per epoch.
    # Outside the gate the return is the sample and the live record goes on
    # alone. Inside, both records go to the stream flagged COLLIDE and the
    # tracker coasts.
    bench = TopBench(dut, seed=32, watchdog=8 * 4800)
    stamp = StampBench(bench, seed=32, ready=1.0)
    await stamp.start()
    channel = 0
    path_ps = 20_000.0
    path_fine = int(round(path_ps * 65.536)) - 6554
    model = LoopbackModel(bench.n_ch)
    model.path[channel] = path_fine
    model.gate_half = 2 * 136533
    cases = [None, -3.0, 1.5, 6.0]
    live = []

    class Path(LoopbackPath):
        def on_pulse(self, strobe):
            index = len(self.pulses) - 1
            shift = cases[index] if index < len(cases) else None
            if shift is not None:
                live.append((index, stamp.driver.pin_event(channel, strobe.pin_time + shift * P_PS)))

    path = Path(dut, bench.cycles, stamp.clock, stamp.driver, path_ps).start()
    await bench.write(LBK + 0x008, 2 * 136533)
    await bench.write(LBK + 0x080 + 4 * channel, path_fine)
    await bench.write(LBK + 0x000, 1 << channel)
    await bench.cycles.fall(6 * 4800)

    failures = list(path.errors)
    table = stamp.model.tables[channel]
    tracker = model.trackers[channel]
    latencies = []
    for index, (cycle, pulse_channel, code, strobe) in enumerate(path.pulses):
        latencies.append(tracker.in_use)
        mates = [item for number, item in live if number == index]
        low, high = model.gate(channel, stamp.tod.fine(cycle), code)
        returns = [(strobe.coarse, strobe.code)]
        for mate in mates:
            corrected = stamp.tod.fine(mate.coarse) - table[mate.code] - tracker.in_use
            if low <= corrected <= high:
                returns.append((mate.coarse, mate.code))
        kind, _ = model.injection(channel, code, cycle, returns, table)
        dut._log.info(f"injection {index} at cycle {cycle}: {kind}, live {mates}")
    counts = {name: await bench.read(LBK + 0x020 + 4 * number)
              for number, name in enumerate(("samples", "collisions", "missing", "skipped"))}
    estimate = signed(await bench.read(LBK + 0x280 + 4 * channel), 32)
    if counts != {**model.counts, "skipped": counts["skipped"]}:
        failures.append(f"counters {counts}, model {model.counts}")
    if estimate != tracker.estimate:
        failures.append(f"estimate {estimate}, model {tracker.estimate}")

    # Stream: every live event once, and both records of the collision
    # flagged COLLIDE.
    collide = [number for number, (_, _, _, _) in enumerate(path.pulses)
               if number < len(cases) and cases[number] == 1.5]
    flagged = [record for record in stamp.stream.records if record.flags & FLAG_COLLIDE]
    plain = [record for record in stamp.stream.records if not record.flags & FLAG_COLLIDE]
    if collide and len(flagged) != 2:
        failures.append(f"{len(flagged)} records flagged COLLIDE, model 2")
    if len(plain) != len(live) - len(collide):
        failures.append(f"{len(plain)} plain live records, model {len(live) - len(collide)}")
    status = await bench.read(CSR + 0x010)
    if collide and not status & 1 << 13:
        failures.append(f"irq_status {status:#x} without lbk_fault")
    assert not failures, "\n".join(failures)
