import cocotb

from pm import PhaseModel
from stamp_bench import StampBench
from timebase import signed
from top_bench import PM, TopBench

INTERVAL_CYCLES = 4800
INTERVAL_FINE = 10_000 * 65_536


def epoch_b_records(stamp, tick_cycle):
    # B's epoch record: the first B record at or after the grid time.
    grid = stamp.tod.fine(tick_cycle)
    best = None
    for strobe in stamp.driver.driven:
        if strobe.kind != "bedge" or strobe.coarse < tick_cycle - 4:
            continue
        time = stamp.tod.fine(strobe.coarse) - stamp.model.tables[strobe.channel][strobe.code]
        if time >= grid and (best is None or strobe.coarse < best.coarse):
            best = strobe
    return best


async def read_published(bench):
    status = await bench.read(PM + 0x000)
    values = {}
    for name, offset in (("x_ag", 0x010), ("x_ab", 0x018), ("x_bg", 0x020), ("e_t", 0x028)):
        values[name] = signed(await bench.host.read64(PM + offset), 64)
    return status, values


async def run_b_epochs(dut, seed, b_offset, epochs, step_at=None, step=0.0):
    bench = TopBench(dut, seed=seed, watchdog=(epochs + 3) * INTERVAL_CYCLES)
    stamp = StampBench(bench, seed=seed, b_offset=b_offset)
    if step_at is not None:
        stamp.oscillator_b.add_step(step_at, step)
    await stamp.start()
    model = PhaseModel()
    failures = []
    count = 0
    for epoch in range(1, epochs + 1):
        tick = epoch * INTERVAL_CYCLES
        await bench.cycles.fall(tick + 2500)
        status, values = await read_published(bench)
        count += 1
        record = epoch_b_records(stamp, tick)
        model.tick(10)
        if record is None:
            failures.append(f"epoch {epoch}: the board sent no B record")
            continue
        valid, origin, x_ab = model.b_sample(record.coarse, stamp.model.tables[record.channel][record.code], 0)
        flags = status & 0x3F
        expected_flags = (0x2 if valid else 0) | (0x20 if origin else 0)
        if flags != expected_flags:
            failures.append(f"epoch {epoch}: flags {flags:#x}, model {expected_flags:#x}")
        if (status >> 8) & 0xFF != count & 0xFF:
            failures.append(f"epoch {epoch}: set count {(status >> 8) & 0xFF}, model {count}")
        if valid and values["x_ab"] != x_ab:
            failures.append(f"epoch {epoch}: x_AB {values['x_ab']}, model {x_ab} "
                            f"(B record at C={record.coarse} code {record.code})")
        for name in ("x_ag", "x_bg", "e_t"):
            if values[name]:
                failures.append(f"epoch {epoch}: {name} {values[name]} without its input")
    steps = await bench.read(PM + 0x004)
    if steps != model.ab_steps:
        failures.append(f"AB_STEP {steps}, model {model.ab_steps}")
    return failures


@cocotb.test()
async def test_b_phase_unwrap(dut):
    # B runs 3e-3 fast, so its epoch edge moves 30 ns an epoch and the
    # phase wraps past 100 ns every few epochs.
    failures = await run_b_epochs(dut, 21, 3e-3, 10)
    assert not failures, "\n".join(failures)


@cocotb.test()
async def test_b_frequency_step(dut):
    # A frequency step of B in mid-run, 2e-3 up after about five epochs.
    failures = await run_b_epochs(dut, 22, -1e-3, 10, step_at=250, step=2e-3)
    assert not failures, "\n".join(failures)
