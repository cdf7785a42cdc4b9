import cocotb
from cocotb.triggers import Event

from allan import AllanEstimator
from axil import RESP_OKAY, RESP_SLVERR, TransferAborted
from testbench import reset
from tod import TimeOfDay
from top_bench import AVAR, CSR, DNL, ENS, GREF, LBK, SRV, TOD, TWT, TopBench, tod_snapshot

INTERVAL_CYCLES = 4800
FINE_PER_S = 10**9 * 65_536


def plain_registers(bench):
    # Registers that read back what was written, with their field masks
    # and reset values. Writes stay inside the masks and the documented
    # ranges, so that no write is refused.
    registers = {
        CSR + 0x00C: (0xFFFFFFFF, 0),
        CSR + 0x014: (0x1FFFF, 0),
        DNL + 0x028: (0xFF, 0),
        LBK + 0x00C: (0xFFFF, 64),
        TOD + 0x050: (0xFFFFFFFF, 0),
        TOD + 0x05C: (0x3FFFFFFF, 0),
        TOD + 0x060: (0xFFFF, 0),
        TOD + 0x068: (0xFFFFFFFF, 0),
        TOD + 0x06C: (0xFFFFFFFF, 0),
        SRV + 0x008: (0xFFFFFFFF, 1844674),
        SRV + 0x020: (0xFFFFFFFF, 65536),
        SRV + 0x024: (0xFF, 4),
        ENS + 0x004: (0xFFFFFFFF, 6400),
        ENS + 0x00C: (0xFFFF, 64),
    }
    for channel in range(bench.n_ch):
        registers[LBK + 0x080 + 4 * channel] = (0xFFFFFF, 0)
        registers[LBK + 0x100 + 4 * channel] = (0xFFFFFFFF, 0)
        registers[LBK + 0x180 + 4 * channel] = (0xFFFFFFFF, 0)
    for output in range(bench.n_out):
        registers[TOD + 0x104 + 32 * output] = (0x1FFFFFFF, 0)
        registers[TOD + 0x108 + 32 * output] = (0xFFFF, 0)
    return registers


def unmapped_addresses(bench):
    # The output block and the fiber port after the last ones are outside
    # the build.
    return [0x3000, 0x7FFC, 0xFC00, CSR + 0x1C, SRV + 0x4C, TOD + 0x104 + 32 * bench.n_out,
            TWT + 0x100 * bench.n_fib]


class RegisterModel:
    def __init__(self, registers):
        self.registers = registers
        self.values = {address: reset for address, (_, reset) in registers.items()}

    def reset(self):
        self.values = {address: reset for address, (_, reset) in self.registers.items()}


async def traffic(bench, model, count, failures, stop=None):
    # Random reads and writes, one of each in flight at once.
    rng = bench.rng
    addresses = sorted(model.registers)
    unmapped = unmapped_addresses(bench)
    pending_write = {}

    async def writer():
        try:
            await write_all()
        except TransferAborted:
            pending_write.clear()

    async def reader():
        try:
            await read_all()
        except TransferAborted:
            pass

    async def write_all():
        for _ in range(count):
            address = rng.choice(addresses)
            value = rng.getrandbits(32) & model.registers[address][0]
            pending_write[address] = value
            response = await bench.host.write(address, value)
            if response != RESP_OKAY:
                failures.append(f"write {value:#x} to {address:#06x}: response {response}")
            model.values[address] = value
            del pending_write[address]

    async def read_all():
        for _ in range(count):
            if rng.random() < 0.1:
                address = rng.choice(unmapped)
                data, response = await bench.host.read(address)
                if response != RESP_SLVERR:
                    failures.append(f"unmapped {address:#06x}: response {response}")
                continue
            address = rng.choice(addresses)
            data, response = await bench.host.read(address)
            allowed = {model.values[address]}
            if address in pending_write:
                allowed.add(pending_write[address])
            if response != RESP_OKAY or data not in allowed:
                failures.append(f"read {address:#06x}: {data:#x} resp {response}, "
                                f"model {[hex(value) for value in allowed]}")

    write_task = cocotb.start_soon(writer())
    read_task = cocotb.start_soon(reader())
    await write_task
    await read_task


@cocotb.test()
async def test_random_register_traffic(dut):
    bench = TopBench(dut, seed=91, watchdog=200_000)
    await bench.reset()
    model = RegisterModel(plain_registers(bench))
    failures = []
    await traffic(bench, model, 300, failures)
    assert not failures, "\n".join(failures[:20])


@cocotb.test()
async def test_reset_mid_traffic_then_first_access(dut):
    # Reset lands while a read and a write are in flight. Afterwards every
    # register is back at its reset value, no stale response appears, and
    # an access issued in the cycle after reset completes.
    bench = TopBench(dut, seed=92, watchdog=200_000)
    await bench.reset()
    model = RegisterModel(plain_registers(bench))
    failures = []
    for round_number in range(3):
        task = cocotb.start_soon(traffic(bench, model, 1000, failures))
        await bench.cycles.wait(bench.rng.randint(200, 900))
        bench.host.abort()
        await bench.cycles.reset(cycles=bench.rng.randint(1, 4))
        task.cancel()
        bench.host.aborted = False
        model.reset()
        data, response = await bench.host.read(CSR + 0x000, first_cycle=1)
        if (data, response) != (0x534B4430, RESP_OKAY):
            failures.append(f"round {round_number}: first read {data:#x} resp {response}")
        for address in sorted(model.registers):
            data = await bench.read(address)
            if data != model.values[address]:
                failures.append(f"round {round_number}: {address:#06x} reads {data:#x} "
                                f"after reset, reset value {model.values[address]:#x}")
        await traffic(bench, model, 40, failures)
    assert not failures, "\n".join(failures[:20])


@cocotb.test()
async def test_shadow_registers_apply_at_tick(dut):
    # DEADLINE is shadowed: START follows it only from the first tick at
    # least 8 cycles after the write. RATE is shadowed: RATE_ACTIVE and the
    # time follow it from the tick, against the ToD model.
    bench = TopBench(dut, seed=93, watchdog=100_000)
    await bench.reset()
    failures = []
    await bench.cycles.fall(INTERVAL_CYCLES + 100)
    await bench.write(GREF + 0x01C, 1400)
    if await bench.read(GREF + 0x01C) != 1400:
        failures.append("DEADLINE does not read back the written value")
    if await bench.read(GREF + 0x00C) != 1096:
        failures.append("START moved before the tick")
    await bench.cycles.fall(2 * INTERVAL_CYCLES + 40)
    start = await bench.read(GREF + 0x00C)
    if start != 1496:
        failures.append(f"START {start} after the tick, model 1496")

    # S + 3,200 above the interval in cycles is refused at the tick.
    await bench.write(GREF + 0x01C, 2000)
    await bench.cycles.fall(3 * INTERVAL_CYCLES + 40)
    start = await bench.read(GREF + 0x00C)
    status = await bench.read(GREF + 0x004)
    if start != 1496 or not status & 1 << 9:
        failures.append(f"DEADLINE 2000: START {start}, STATUS {status:#x}, model 1496 and "
                        "CONFIG_ERROR")

    tod = TimeOfDay()
    rate = 123_456_789
    await bench.cycles.fall(3 * INTERVAL_CYCLES + 200)
    await bench.write(TOD + 0x038, rate)
    if await bench.read(TOD + 0x03C) != 0:
        failures.append("RATE_ACTIVE changed before the tick")
    tod.set_rate(4 * INTERVAL_CYCLES, rate)
    await bench.cycles.fall(4 * INTERVAL_CYCLES + 100)
    if await bench.read(TOD + 0x03C) != rate:
        failures.append("RATE_ACTIVE not taken at the tick")
    for _ in range(4):
        await bench.cycles.wait(bench.rng.randint(100, 2000))
        coarse, time = await tod_snapshot(bench)
        if time != tod.fine(coarse):
            failures.append(f"time {time} at cycle {coarse}, model {tod.fine(coarse)}")
    assert not failures, "\n".join(failures)


@cocotb.test()
async def test_snapshot_atomic_across_second(dut):
    # Snapshots taken around a whole second are read in pieces with random
    # delays while time runs on. Every piece belongs to the latched cycle.
    bench = TopBench(dut, seed=94, watchdog=100_000)
    await bench.reset()
    tod = TimeOfDay()
    await bench.cycles.fall(INTERVAL_CYCLES + 100)
    seconds = (1 << 32) - 1
    for offset, value in ((0x050, seconds), (0x054, 0), (0x058, 99_999), (0x05C, 9_999), (0x060, 0)):
        await bench.write(TOD + offset, value)
    await bench.write(TOD + 0x000, 2)
    tod.step(2 * INTERVAL_CYCLES, seconds, 99_999, 9_999 * 65_536)
    second_cycle = tod.tick_cycles([(seconds + 1) * FINE_PER_S], start=2 * INTERVAL_CYCLES)[0]
    failures = []
    await bench.cycles.fall(second_cycle - 60)
    while bench.cycles.now() < second_cycle + 60:
        coarse, time = await tod_snapshot(bench)
        if time != tod.fine(coarse):
            failures.append(f"snapshot of cycle {coarse}: {time}, model {tod.fine(coarse)}")
    assert not failures, "\n".join(failures)


@cocotb.test()
async def test_interrupt_set_and_clear_same_cycle(dut):
    # The epoch interrupt is cleared by writes that land at every cycle
    # around the tick. A clear that takes effect after the bit was set
    # drops irq, and its delay is measured there. A clear that lands in
    # the event's own cycle or earlier must leave the bit set.
    bench = TopBench(dut, seed=95, watchdog=20 * INTERVAL_CYCLES, max_delay=0)
    await bench.reset()
    await bench.write(CSR + 0x014, 1)
    outcomes = []
    for epoch, lead in enumerate(range(-6, 6), start=2):
        tick = epoch * INTERVAL_CYCLES
        await bench.cycles.fall(tick - 200)
        await bench.write(CSR + 0x010, 0xFFFF)
        if int(dut.irq.value):
            outcomes.append((lead, None, None, "irq high before the tick"))
            continue
        falls = []
        rises = []

        async def watch():
            while True:
                await dut.irq.value_change
                (rises if int(dut.irq.value) else falls).append(bench.cycles.now())

        watcher = cocotb.start_soon(watch())
        await bench.host.write(CSR + 0x010, 1, first_cycle=tick + lead)
        issued = bench.host.handshakes["aw"]
        await bench.cycles.fall(tick + 60)
        watcher.cancel()
        outcomes.append((lead, issued, rises[:1], falls[:1]))
    failures = []
    # irq is registered: a clear requested in cycle w changes the bit from
    # w + 1 and drops irq in w + 2, and an event in cycle e raises irq in
    # e + 2.
    delays = {falls[0] - 2 - issued for lead, issued, rises, falls in outcomes
              if issued is not None and falls}
    dut._log.info(f"outcomes {outcomes}, clear request delays {delays}")
    if len(delays) != 1:
        failures.append(f"clear requests land {sorted(delays)} cycles after the address")
    else:
        delay = delays.pop()
        same_cycle = 0
        for lead, issued, rises, falls in outcomes:
            if issued is None:
                failures.append(f"lead {lead}: {falls}")
                continue
            request = issued + delay
            event = rises[0] - 2 if rises else None
            if event is None:
                failures.append(f"lead {lead}: irq never rose")
            elif request <= event and falls:
                failures.append(f"lead {lead}: clear in cycle {request}, event in {event}, "
                                f"irq fell in {falls[0]}")
            elif request > event and not falls:
                failures.append(f"lead {lead}: clear in cycle {request} after the event in "
                                f"{event}, irq stayed high")
            same_cycle += request == event
        if not same_cycle:
            failures.append("no clear landed in the cycle of the event")
    assert not failures, "\n".join(failures)


@cocotb.test()
async def test_allan_rotation_and_counts_across_restart(dut):
    # Without GNSS and B every epoch is invalid, so every level keeps N = 0.
    # The level in rotation starts at 1, steps at every tick and runs on
    # across a host restart. INVALID_EPOCHS counts the first tick after
    # reset, and the results of a level finalized with N = 0 read zero.
    bench = TopBench(dut, seed=96, watchdog=30 * INTERVAL_CYCLES)
    await bench.reset()
    model = AllanEstimator(bench.n_tau)
    epochs = bench.n_tau + 4
    restart_after = 5
    failures = []
    status = await bench.read(AVAR + 0x004)
    if status != 1:
        failures.append(f"STATUS {status:#x} after reset, model 0x1")
    for epoch in range(1, epochs + 1):
        restarting = model.pending_restart
        levels_due = model.epoch(0, 0, 0, 0)
        await bench.cycles.fall(epoch * INTERVAL_CYCLES + 3000)
        expected = (model.rotation | max(levels_due) << 8 | int(restarting) << 17)
        status = await bench.read(AVAR + 0x004)
        if status != expected:
            failures.append(f"epoch {epoch}: STATUS {status:#x}, model {expected:#x}")
        due = await bench.read(AVAR + 0x018)
        if due != sum(1 << level for level in levels_due):
            failures.append(f"epoch {epoch}: DUE {due:#x}, model levels {levels_due}")
        counts = (await bench.read(AVAR + 0x010), await bench.read(AVAR + 0x014))
        if counts != (model.invalid, model.missed):
            failures.append(f"epoch {epoch}: INVALID_EPOCHS and MISSED_EPOCHS {counts}, "
                            f"model {(model.invalid, model.missed)}")
        for level in sorted({0, model.rotation}):
            words = [await bench.read(AVAR + 0x100 + 32 * level + 4 * word) for word in range(8)]
            if any(words):
                failures.append(f"epoch {epoch}: level {level} finalized with N = 0 reads "
                                f"{[hex(word) for word in words]}")
        if epoch == restart_after:
            await bench.write(AVAR + 0x000, 1)
            model.restart()
            pending = (await bench.read(AVAR + 0x000), await bench.read(AVAR + 0x004) >> 16 & 1)
            if pending != (1, 1):
                failures.append(f"restart requested: CONTROL and STATUS[16] {pending}")
    assert not failures, "\n".join(failures[:20])
