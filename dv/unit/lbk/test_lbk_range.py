import cocotb

import lbk_model as lm
from test_lbk import setup_loop, start

HALF = 1 << 16
WORD = 1 << 32

# Record distances from the injection, in coarse periods, around the range
# limit of 512 and around the halves of the 32-bit difference.
DISTANCES = (0, 1, 255, 256, 510, 511, 512, 513, 0x3FF, HALF - 1, HALF, HALF + 5, HALF + 511,
             0x1FFFF, 0x10200, 0x7FFF_FFFF, 0x8000_0000, WORD - HALF + 5, WORD - 511, WORD - 1)


async def distance_sweep(dut, first_cycle, seed):
    # Each pulse gets a made-up SAMPLE, and the estimate and drift are read
    # back before the next, so a step that coasts instead of measuring (or
    # the reverse) shows in the register values.
    bench = await start(dut, seed=seed, watchdog=40000, first_cycle=first_cycle)
    setup_loop(bench, [0], 120)
    bench.bedge_delay = None
    bench.decide_delay = 45
    bench.write(lm.GAIN, 2 | (5 << 8))
    await bench.settle()
    in_range = 0
    borrowed = 0
    for index in range(3 * len(DISTANCES)):
        count = len(bench.pulses)
        while len(bench.pulses) == count:
            await bench.run(1)
        pulse = bench.pulses[-1][0] % WORD
        to_half = -pulse % HALF
        if to_half < 512:
            # the pulse is close below a 2^16 boundary, so the record's low
            # half wraps while the distance can stay in range
            distance = (to_half, 511, 512, to_half + HALF)[borrowed % 4]
            borrowed += 1
        else:
            distance = DISTANCES[index % len(DISTANCES)]
        in_range += distance < 512
        bench.fabricate = (distance, 0)
        await bench.run(bench.decide_delay + 20)
        bench.read(lm.ESTIMATE)
        bench.read(lm.DRIFT)
        bench.read(lm.LAT_USE)
        await bench.settle()
    samples = sum(1 for _, _, kind, _ in bench.decided if kind == lm.SAMPLE)
    assert samples >= 3 * len(DISTANCES), f"{samples} samples"
    assert borrowed >= 4, f"only {borrowed} pulses close below a 2^16 boundary"
    assert in_range >= 12, f"only {in_range} distances in range"


@cocotb.test()
async def distance_across_low_half(dut):
    """Record distances at the range limit, with injections just below a 2^16 boundary."""
    await distance_sweep(dut, 0x0001_F400, 31)


@cocotb.test()
async def distance_across_word(dut):
    """Record distances at the range limit, with injections just below the 2^32 wrap."""
    await distance_sweep(dut, WORD - 0xC00, 32)


# Ages of B's record when it is taken, around the limit of 4,096 periods.
B_AGES = (3, 12, 47, 1000, 4095, 4096, 4097, 5000, HALF, WORD - 0x1000, 0x8000_0000, 200)
AGE_LIMIT = 4096
B_EPOCH = 4096
B_RECORD_DELAY = 30


@cocotb.test()
async def b_record_age(dut):
    """B records of ages at the limit, taken just past a 4,096 boundary and across the 2^32 wrap."""
    # The epoch is 4,096 periods and the tick is placed so that every record
    # is taken 10 periods past a 4,096 boundary. Every age above 10 then
    # borrows from the high part of the age.
    bench = await start(dut, seed=33, watchdog=80000, first_cycle=WORD - 5 * B_EPOCH)
    setup_loop(bench, [bench.ch_b], B_EPOCH)
    bench.bedge_delay = None
    bench.bedge_at = {}
    first = bench.cycle + 10
    bench.tick_phase = first + (10 - B_RECORD_DELAY - first) % B_EPOCH
    await bench.settle()
    await bench.run(bench.tick_phase - bench.cycle)
    for index, age in enumerate(B_AGES):
        tick = bench.tick_phase + index * B_EPOCH
        record = tick + B_RECORD_DELAY
        assert record % B_EPOCH == 10
        bench.bedge_at[record] = (record - age) % WORD
        await bench.run(tick + B_EPOCH - bench.cycle)
        pulses = [p for p in bench.pulses if p[1] == bench.ch_b and tick < p[0] <= tick + B_EPOCH]
        known = age < AGE_LIMIT
        assert len(pulses) == int(known), f"age {age}: {len(pulses)} B pulses"
