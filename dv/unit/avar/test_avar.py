import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from avar_bench import (LS_DUE, LS_FLOOR, LS_INTERVAL, LS_SCRATCH, LS_STATE, LS_TAU0,
                        LS_VALID, R_BUILD, R_CONTROL, R_DUE, R_FLOOR, R_INVALID,
                        R_MISSED, R_RESULTS, R_STATUS, W_COMMIT, W_LAG1, W_LAG2, W_NEW,
                        W_PAIRS, W_RESULT, AvarBench, level_word)
from testbench import reset, start_watchdog


async def level_update(bench, k, rng, full=True):
    """One program-style update of a due level, every read checked."""
    for series in range(3):
        await bench.ls_read(level_word(k, W_LAG1 + series))
        await bench.ls_read(level_word(k, W_LAG2 + series))
    await bench.ls_read(level_word(k, W_COMMIT))
    for word in range(W_PAIRS + 1):
        await bench.ls_read(level_word(k, word))
    for series in range(3):
        await bench.ls_write(level_word(k, W_NEW + series), rng.getrandbits(64))
    if full:
        for word in range(W_PAIRS + 1):
            await bench.ls_write(level_word(k, word), rng.getrandbits(64))
    await bench.ls_write(level_word(k, W_COMMIT), 0)


async def run_epochs(bench, epochs, rng, skip_chance=0.05):
    for _ in range(epochs):
        restart = rng.random() < 0.01
        await bench.tick(interval_changed=restart)
        await bench.ls_read(LS_DUE)
        await bench.ls_read(LS_STATE)
        valid = 7 if rng.random() < 0.85 else rng.randrange(7)
        await bench.ls_write(LS_VALID, valid)
        await bench.ls_read(LS_VALID)
        due = bench.model.due
        for k in range(bench.levels):
            if due >> k & 1 and rng.random() >= skip_chance:
                await level_update(bench, k, rng)
        # a stray write into a level that is no longer open is ignored
        k = rng.randrange(bench.levels)
        await bench.ls_write(level_word(k, rng.choice([0, W_PAIRS, W_NEW])), rng.getrandbits(64))
        await bench.ls_write(level_word(k, W_COMMIT), 0)


@cocotb.test()
async def ring_and_gating(dut):
    """Random epochs: due mask, lags, pair gating, sums and auto-commit."""
    start_watchdog(dut.clk, 400000)
    bench = AvarBench(dut)
    rng = random.Random(11)
    await bench.start()
    await run_epochs(bench, 140, rng)
    assert bench.model.missed_count > 0, "no epoch exercised the auto-commit"
    sums_seen = sum(1 for k in range(bench.levels) for w in bench.model.sums[k] if w)
    assert sums_seen > 0, "no sum word was ever accepted"


@cocotb.test()
async def invalid_sample_blocks_three_pairs(dut):
    """A sample from an invalid epoch stops every pair that would use it."""
    start_watchdog(dut.clk, 200000)
    bench = AvarBench(dut)
    rng = random.Random(5)
    await bench.start()
    pair_history = []
    for epoch in range(24):
        await bench.tick()
        await bench.ls_write(LS_VALID, 0 if epoch == 6 else 7)
        pair = await bench.ls_read(level_word(0, W_COMMIT))
        pair_history.append(pair)
        await level_update(bench, 0, rng)
    # level 0 uses samples n, n-1 and n-2, so epochs 6, 7 and 8 count no pair
    assert pair_history[:2] == [0, 0]
    assert pair_history[2:6] == [1] * 4
    assert pair_history[6:9] == [0, 0, 0]
    assert pair_history[9:] == [1] * 15


@cocotb.test()
async def results_and_host_window(dut):
    """Program result words, their host view, registers and errors."""
    start_watchdog(dut.clk, 200000)
    bench = AvarBench(dut)
    rng = random.Random(7)
    await bench.start()
    await bench.tick()
    for offset in (R_CONTROL, R_STATUS, R_FLOOR, R_BUILD, R_INVALID, R_MISSED, R_DUE):
        await bench.reg(offset)
    # results read zero until written
    for k in range(bench.levels):
        await bench.reg(R_RESULTS + 32 * k + 4 * rng.randrange(8))
    for _ in range(60):
        k = rng.randrange(bench.levels)
        await bench.ls_write(level_word(k, W_RESULT + rng.randrange(4)), rng.getrandbits(64))
        await bench.reg(R_RESULTS + 32 * rng.randrange(bench.levels) + 4 * rng.randrange(8))
    for word in range(4):
        await bench.ls_read(LS_TAU0 + word)
    # errors: unmapped, misaligned, past the last level, writes to read-only words
    for offset in (0x01C, 0x0F0, 0x102, R_RESULTS + 32 * bench.levels, 0x3FC):
        _, err = await bench.reg(offset)
        assert err
    for offset in (R_STATUS, R_BUILD, R_DUE, R_RESULTS):
        _, err = await bench.reg(offset, 5)
        assert err
    # floor is shadowed until the tick
    await bench.reg(R_FLOOR, 0x1234_5678)
    await bench.ls_read(LS_FLOOR)
    await bench.tick()
    await bench.ls_read(LS_FLOOR)
    await bench.reg(R_FLOOR)
    # scratch words and the interval
    for word in range(3):
        await bench.ls_write(LS_SCRATCH + word, rng.getrandbits(64))
        await bench.ls_read(LS_SCRATCH + word)
    assert await bench.ls_read(LS_INTERVAL, check=False) == bench.interval
    # counters count, saturate never here, and clear on any write
    await bench.tick()
    await bench.tick()
    await bench.reg(R_INVALID)
    await bench.reg(R_MISSED)
    await bench.reg(R_INVALID, 99)
    await bench.reg(R_MISSED, 0)
    await bench.reg(R_INVALID)
    await bench.reg(R_MISSED)
    # a host restart waits for the tick and clears the results
    await bench.reg(R_CONTROL, 1)
    await bench.reg(R_CONTROL)
    await bench.reg(R_STATUS)
    await bench.tick()
    await bench.reg(R_STATUS)
    for k in range(bench.levels):
        await bench.reg(R_RESULTS + 32 * k)


async def watch_acks(dut, acks):
    while True:
        await FallingEdge(dut.clk)
        await ReadOnly()
        if int(dut.s_reg_ack.value):
            acks.append(int(dut.s_reg_rdata.value))


@cocotb.test()
async def result_read_meets_program_write(dut):
    """A host read of the word that the program writes around that cycle."""
    start_watchdog(dut.clk, 100000)
    bench = AvarBench(dut)
    await bench.start()
    await bench.tick()
    await bench.ls_write(level_word(2, W_RESULT + 1), 0x1111_2222_3333_4444)
    acks = []
    cocotb.start_soon(watch_acks(dut, acks))
    for gap in range(4):
        value = 0xA5A5_0000_0000_0000 | gap << 32 | (gap + 7)
        old = bench.model.results[2][1]
        dut.s_reg_req.value = 1
        dut.s_reg_write.value = 0
        dut.s_reg_addr.value = R_RESULTS + 32 * 2 + 8
        await FallingEdge(dut.clk)
        dut.s_reg_req.value = 0
        for _ in range(gap):
            await FallingEdge(dut.clk)
        await bench.ls_write(level_word(2, W_RESULT + 1), value)
        for _ in range(20):
            await FallingEdge(dut.clk)
        assert len(acks) == gap + 1, "missing or extra acknowledge"
        got = acks[-1]
        assert got in (old & 0xFFFFFFFF, value & 0xFFFFFFFF), f"torn result read {got:#x}"


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in the middle of an epoch, and accesses in the first cycle after it."""
    start_watchdog(dut.clk, 300000)
    bench = AvarBench(dut)
    rng = random.Random(3)
    await bench.start()
    await run_epochs(bench, 12, rng, skip_chance=0.0)
    dut = bench.dut
    await bench.ls_write(LS_SCRATCH, 0x55)
    dut.rst.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst.value = 0
    bench.model.reset()
    # first cycle after reset: nothing is accepted
    dut.s_ls_wr.value = 1
    dut.s_ls_addr.value = LS_SCRATCH
    dut.s_ls_wdata.value = 0xDEAD
    dut.s_reg_req.value = 1
    dut.s_reg_write.value = 1
    dut.s_reg_addr.value = R_FLOOR
    dut.s_reg_wdata.value = 0x77
    await FallingEdge(dut.clk)
    dut.s_ls_wr.value = 0
    dut.s_reg_req.value = 0
    for _ in range(18):
        await ReadOnly()
        assert not int(dut.s_reg_ack.value), "request accepted in the cycle after reset"
        await FallingEdge(dut.clk)
    await bench.ls_read(LS_SCRATCH)
    await bench.reg(R_FLOOR)
    # before the first tick nothing is due and a commit does nothing
    await bench.ls_read(LS_DUE)
    await bench.ls_write(level_word(0, W_COMMIT), 0)
    await run_epochs(bench, 30, rng)
    for k in range(bench.levels):
        for word in range(W_PAIRS + 1):
            await bench.ls_read(level_word(k, word))


@cocotb.test()
async def missed_epoch_at_every_closing_tick(dut):
    """An epoch left open counts as missed at a plain tick and at both restart ticks."""
    start_watchdog(dut.clk, 100000)
    bench = AvarBench(dut)
    rng = random.Random(17)
    await bench.start()
    failures = []
    for closing in ("plain", "interval change", "host restart"):
        await reset(dut.clk, dut.rst)
        bench.model.reset()
        await FallingEdge(dut.clk)

        # two whole epochs, then one that the program never reaches
        for _ in range(2):
            await bench.tick()
            await bench.reg(R_MISSED)
            await bench.ls_write(LS_VALID, 7)
            for k in range(bench.levels):
                if bench.model.due >> k & 1:
                    await level_update(bench, k, rng)
        await bench.tick()

        if closing == "host restart":
            await bench.reg(R_CONTROL, 1)
        await bench.tick(interval_changed=closing == "interval change")
        counts = (bench.model.invalid_count, bench.model.missed_count)
        assert counts == (2, 1), f"{closing}: model counts {counts}"
        try:
            await bench.reg(R_STATUS)
            await bench.reg(R_INVALID)
            await bench.reg(R_MISSED)
        except AssertionError as error:
            failures.append(f"{closing}: {error}")
    assert not failures, "\n".join(failures)
