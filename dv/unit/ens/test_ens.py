import os
import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from ens_bench import (CONFIG, LS_CHECK, LS_DAC_LAST, LS_PHASE, LS_SCRATCH0, LS_SCRATCH1,
                       LS_STATUS, R_CHECK_SUM, R_DEFAULT, R_DROPS, R_MEMBER, R_PHASE_HI,
                       R_PHASE_LO, R_STATUS, R_WEIGHT_ERRORS, W_DEFAULT, W_DROP,
                       W_DROP_EVENT, W_FLAGS, W_WEIGHT, WEIGHT_ONE, EnsBench, member_word)
from testbench import start_watchdog

# The injection build keeps every checker property except the exact weight
# sum, so that the unit's own flag can be shown to catch bad weights.
INJECT = os.environ.get("ENS_SUITE_VARIANT") == "inject"


def legal_weights(rng, members, inactive):
    active = [j for j in range(members) if j not in inactive]
    weights = [0] * members
    if not active:
        return weights
    left = WEIGHT_ONE
    for j in active[:-1]:
        weights[j] = rng.randrange(left + 1)
        left -= weights[j]
    weights[active[-1]] = left
    return weights


async def write_members(bench, rng, inactive):
    for j in range(bench.members):
        drop = rng.randrange(1, 5) if j in inactive else 0
        if drop and rng.random() < 0.5:
            await bench.ls_write(member_word(j, W_DROP_EVENT), rng.getrandbits(64))
        await bench.ls_write(member_word(j, W_DROP), drop)
        await bench.ls_write(member_word(j, W_FLAGS), rng.randrange(4))
    for j, weight in enumerate(legal_weights(rng, bench.members, inactive)):
        await bench.ls_write(member_word(j, W_WEIGHT), weight)


if not INJECT:

    @cocotb.test()
    async def state_words(dut):
        """Every program word reads back, drops raise one event, and checks pass."""
        start_watchdog(dut.clk, 300000)
        bench = EnsBench(dut)
        rng = random.Random(21)
        await bench.start()
        await bench.ls_read(LS_CHECK)
        for epoch in range(40):
            await bench.tick()
            for addr in (LS_PHASE, LS_DAC_LAST, LS_STATUS, LS_SCRATCH0, LS_SCRATCH1):
                await bench.ls_write(addr, rng.getrandbits(64))
                await bench.ls_read(addr)
            for j in range(bench.members):
                for word in range(W_WEIGHT + 1, W_FLAGS + 1):
                    if word != W_DROP:
                        await bench.ls_write(member_word(j, word), rng.getrandbits(64))
                for word in range(W_DEFAULT + 1):
                    await bench.ls_read(member_word(j, word))
            inactive = {j for j in range(bench.members) if rng.random() < 0.3}
            await write_members(bench, rng, inactive)
            assert await bench.ls_write(LS_CHECK, 0) is False
            await bench.ls_read(LS_CHECK)
            await bench.reg(R_STATUS)
            await bench.reg(R_CHECK_SUM)
        assert bench.model.drop_events > 5
        for j in range(bench.members):
            await bench.reg(R_DROPS + 4 * j)
            for index in range(7):
                await bench.reg(R_MEMBER + 32 * j + 4 * index)
        await bench.reg(R_PHASE_LO)
        await bench.reg(R_PHASE_HI)
        await bench.reg(R_WEIGHT_ERRORS)
        # unused and write-only words read zero
        for addr in (0x20C, 0x20F, member_word(0, W_DROP_EVENT), member_word(bench.members, 0),
                     0x2FF):
            await bench.ls_read(addr)

    @cocotb.test()
    async def config_shadow_and_host(dut):
        """Configuration waits for the tick; registers, counters and errors."""
        start_watchdog(dut.clk, 200000)
        bench = EnsBench(dut)
        rng = random.Random(9)
        await bench.start()
        for offset, (word, _, _) in CONFIG.items():
            await bench.reg(offset)
            await bench.ls_read(word)
            await bench.reg(offset, rng.getrandbits(32) | 1 << 31)
            await bench.reg(offset)
            await bench.ls_read(word)
        for j in range(bench.members):
            await bench.reg(R_DEFAULT + 4 * j)
            await bench.reg(R_DEFAULT + 4 * j, rng.getrandbits(32))
            await bench.ls_read(member_word(j, W_DEFAULT))
        await bench.tick()
        for offset, (word, _, _) in CONFIG.items():
            await bench.ls_read(word)
        for j in range(bench.members):
            await bench.ls_read(member_word(j, W_DEFAULT))
        # drop counters count event writes of any value, never count writes,
        # and clear on any write
        for count in (4, 1, 1, 0):
            await bench.ls_write(member_word(0, W_DROP), count)
            await bench.ls_write(member_word(0, W_DROP_EVENT), count)
        await bench.reg(R_DROPS)
        await bench.reg(R_DROPS, 1234)
        await bench.reg(R_DROPS)
        # errors
        for offset in (0x02C, 0x03C, 0x002, R_DEFAULT + 4 * bench.members,
                       R_DROPS + 4 * bench.members, R_MEMBER + 28,
                       R_MEMBER + 32 * bench.members, 0x3FC):
            _, err = await bench.reg(offset)
            assert err
        for offset in (R_STATUS, R_CHECK_SUM, R_PHASE_LO, R_MEMBER):
            _, err = await bench.reg(offset, 1)
            assert err

    @cocotb.test()
    async def reset_in_traffic(dut):
        """Reset between program writes, then accesses in the first cycle after it."""
        start_watchdog(dut.clk, 200000)
        bench = EnsBench(dut)
        rng = random.Random(4)
        await bench.start()
        await bench.reg(0x000, 12345)
        await bench.ls_write(LS_PHASE, 77)
        await write_members(bench, rng, {1})
        dut.rst.value = 1
        for _ in range(2):
            await FallingEdge(dut.clk)
        dut.rst.value = 0
        bench.model.reset()
        dut.s_ls_wr.value = 1
        dut.s_ls_addr.value = LS_PHASE
        dut.s_ls_wdata.value = 99
        dut.s_reg_req.value = 1
        dut.s_reg_write.value = 1
        dut.s_reg_addr.value = 0x000
        dut.s_reg_wdata.value = 5
        await FallingEdge(dut.clk)
        dut.s_ls_wr.value = 0
        dut.s_reg_req.value = 0
        for _ in range(18):
            await ReadOnly()
            assert not int(dut.s_reg_ack.value), "request accepted in the cycle after reset"
            assert not int(dut.member_drop.value)
            await FallingEdge(dut.clk)
        await bench.ls_read(LS_PHASE)
        await bench.reg(0x000)
        for j in range(bench.members):
            await bench.ls_read(member_word(j, W_WEIGHT))
        assert await bench.ls_write(LS_CHECK, 0) is False
        await bench.reg(R_STATUS)

else:

    @cocotb.test()
    async def weight_sum_flag(dut):
        """Bad weights raise the unit's flag and count, good ones do not."""
        start_watchdog(dut.clk, 200000)
        bench = EnsBench(dut)
        rng = random.Random(2)
        await bench.start()
        members = bench.members
        cases = [
            ([WEIGHT_ONE - 1] + [0] * (members - 1), set(), True),
            ([WEIGHT_ONE >> 1] * 2 + [0] * (members - 2), {1}, True),  # dropped with weight
            ([1] + [0] * (members - 1), set(range(members)), True),  # coast with weight
            ([0] * members, set(range(members)), False),  # coast
            ([WEIGHT_ONE] + [0] * (members - 1), {1}, False),
            ([WEIGHT_ONE + 1] + [0] * (members - 1), set(), True),
        ]
        for weights, inactive, bad in cases:
            for j in range(members):
                await bench.ls_write(member_word(j, W_DROP), 3 if j in inactive else 0)
                await bench.ls_write(member_word(j, W_WEIGHT), weights[j])
            assert await bench.ls_write(LS_CHECK, 0) is bad
            await bench.ls_read(LS_CHECK)
            await bench.reg(R_STATUS)
            await bench.reg(R_WEIGHT_ERRORS)
            await bench.reg(R_CHECK_SUM)
        await bench.reg(R_WEIGHT_ERRORS, 0)
        await bench.reg(R_STATUS)
        for _ in range(20):
            inactive = {j for j in range(members) if rng.random() < 0.4}
            await write_members(bench, rng, inactive)
            assert await bench.ls_write(LS_CHECK, 0) is False
        await bench.reg(R_WEIGHT_ERRORS)
