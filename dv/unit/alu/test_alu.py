import os
import random
import sys
from fractions import Fraction

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

import alu_programs
from alu_model import AluModel, MASK, MAX, MIN, RUN_LIMIT, SAT_RECIP
from testbench import reset, start_clock, start_watchdog

REG_STATUS = 0x00
REG_SAT_FLAGS = 0x04
REG_OVERRUN_COUNT = 0x08
REG_RUN_COUNT = 0x0C
REG_LAST_CYCLES = 0x10
REG_WORST_CYCLES = 0x14
REG_TIMEOUT_COUNT = 0x18

(SELECT_OPS, SELECT_FLOW, SELECT_RECIP, SELECT_LOOP, SELECT_ADDER, SELECT_SATURATE,
 SELECT_SPIN) = range(7)

PROGRAM = alu_programs.assemble()
NOTES = alu_programs.notes()
ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..")
sys.path.insert(0, os.path.join(ROOT, "ucode"))
import skd_asm  # noqa: E402
import skd_seed  # noqa: E402

EDGES = [0, 1, MASK, 1 << 63, (1 << 63) - 1, 0xFFFFFFFF, 0x80000000, 0x7FFFFFFF,
         1 << 32, (1 << 32) - 1 << 32, 2, 3]


def operand(rng):
    choice = rng.random()
    if choice < 0.3:
        return rng.choice(EDGES)
    if choice < 0.5:
        return rng.getrandbits(rng.randint(1, 40))
    if choice < 0.6:
        return (-rng.getrandbits(rng.randint(1, 40))) & MASK
    return rng.getrandbits(64)


# ADDER OPERANDS
BOUNDARIES = list(range(8, 64, 8))
BLOCKS = [0x00, 0xFF, 0x80, 0x7F, 0x01, 0xFE]
EXTREMES = [MIN & MASK, (MIN + 1) & MASK, MASK, 0, 1, MAX - 1, MAX, 1 << 32]


def ones(low, high):
    return ((1 << high) - 1) ^ ((1 << low) - 1)


def carry_run(rng, low, high):
    """a + b carries from bit low up into bit high, with random bits elsewhere."""
    below = rng.getrandbits(low) if low else 0
    above_a = rng.getrandbits(64) & ~ones(0, high + 1) & MASK
    above_b = rng.getrandbits(64) & ~ones(0, high + 1) & MASK
    return above_a | ones(low, high) | below, above_b | (1 << low)


def borrow_run(rng, low, high):
    """a - b borrows from bit low up into bit high, with random bits elsewhere."""
    below = rng.getrandbits(low) if low else 0
    above_a = rng.getrandbits(64) & ~ones(0, high + 1) & MASK
    above_b = rng.getrandbits(64) & ~ones(0, high + 1) & MASK
    return (above_a | (1 << high) | below) & MASK, above_b | (1 << low)


def block_operand(rng):
    value = 0
    for index in range(8):
        block = rng.choice(BLOCKS) if rng.random() < 0.75 else rng.getrandbits(8)
        value |= block << (8 * index)
    return value


def block_pair(rng):
    a = block_operand(rng)
    kind = rng.randrange(5)
    if kind == 0:
        b = ~a & MASK
    elif kind == 1:
        b = (-a) & MASK
    elif kind == 2:
        b = a
    elif kind == 3:
        b = block_operand(rng)
    else:
        b = a ^ (0xFF << (8 * rng.randrange(8)))
    # change a block or two of b, so runs stop in the middle
    for _ in range(rng.randrange(3)):
        b ^= rng.getrandbits(8) << (8 * rng.randrange(8))
    return a, b


def equal_half_pair(rng, high_equal):
    halves = [0, 0xFFFFFFFF, 0x80000000, 0x7FFFFFFF, 1, 0xFFFFFFFE]
    shared = rng.choice(halves) if rng.random() < 0.6 else rng.getrandbits(32)
    first, second = (rng.choice(halves) if rng.random() < 0.5 else rng.getrandbits(32)
                     for _ in range(2))
    if high_equal:
        return shared << 32 | first, shared << 32 | second
    return first << 32 | shared, second << 32 | shared


def chain_word(rng, kind, add):
    """One word pair of a multiword chain: generates, propagates or kills C."""
    if kind == "propagate":
        a = rng.choice([MASK, 0, rng.getrandbits(64)])
        return (a, ~a & MASK) if add else (a, a)
    if kind == "random":
        return rng.getrandbits(64), rng.getrandbits(64)
    a = rng.getrandbits(64) | 1
    if add:
        room = (1 << 64) - a
        b = room + rng.randrange(a) if kind == "generate" else rng.randrange(room - 1)
        return a, b
    b = rng.getrandbits(64)
    while a == b:
        b = rng.getrandbits(64)
    low, high = sorted((a, b))
    return (low, high) if kind == "generate" else (high, low)


class AluBench:
    def __init__(self, dut):
        self.dut = dut
        self.memory = {}
        self.stores = []
        self.pending = []
        self.in_reset_transfers = 0
        self.saturation_pulses = 0
        self.overrun_pulses = 0
        self.model = AluModel(PROGRAM)

    async def start(self):
        dut = self.dut
        start_clock(dut.clk)
        dut.program_start.value = 0
        dut.m_ls_rdata.value = 0
        dut.s_reg_req.value = 0
        dut.s_reg_write.value = 0
        dut.s_reg_addr.value = 0
        dut.s_reg_wdata.value = 0
        await reset(dut.clk, dut.rst)
        cocotb.start_soon(self.serve())

    async def serve(self):
        # Stand-in for the units: read data is driven in the second cycle
        # after m_ls_rd and is zero otherwise.
        dut = self.dut
        after_reset = False
        while True:
            await FallingEdge(dut.clk)
            in_reset = int(dut.rst.value)
            rd = int(dut.m_ls_rd.value)
            wr = int(dut.m_ls_wr.value)
            if (in_reset or after_reset) and (rd or wr):
                self.in_reset_transfers += 1
            after_reset = bool(in_reset)
            address = int(dut.m_ls_addr.value)
            self.pending.append(self.memory.get(address, 0) if rd else None)
            if wr:
                data = int(dut.m_ls_wdata.value)
                self.memory[address] = data
                self.stores.append((address, data))
            value = self.pending.pop(0) if len(self.pending) > 2 else None
            dut.m_ls_rdata.value = 0 if value is None else value
            self.saturation_pulses += int(dut.saturation.value)
            self.overrun_pulses += int(dut.overrun.value)

    async def access(self, address, write=False, data=0):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.s_reg_req.value = 1
        dut.s_reg_write.value = int(write)
        dut.s_reg_addr.value = address
        dut.s_reg_wdata.value = data
        await FallingEdge(dut.clk)
        dut.s_reg_req.value = 0
        for _ in range(16):
            if int(dut.s_reg_ack.value):
                return int(dut.s_reg_rdata.value), int(dut.s_reg_err.value)
            await FallingEdge(dut.clk)
        raise AssertionError(f"no acknowledge for register {address:#x}")

    async def read(self, address):
        value, error = await self.access(address)
        assert not error, f"error reading {address:#x}"
        return value

    async def write(self, address, data):
        _, error = await self.access(address, True, data)
        assert not error, f"error writing {address:#x}"

    async def pulse_start(self):
        await FallingEdge(self.dut.clk)
        self.dut.program_start.value = 1
        await FallingEdge(self.dut.clk)
        self.dut.program_start.value = 0

    async def run(self, select, operands, check=True):
        """One run: returns the model's stores and cycles after checking the design."""
        self.memory[alu_programs.SELECT] = select
        for index, value in enumerate(operands):
            self.memory[alu_programs.OPERANDS + index] = value
        expected_stores, cycles, ended = self.model.run(dict(self.memory))
        self.stores = []
        await self.pulse_start()
        await ClockCycles(self.dut.clk, cycles + 6)
        if check:
            assert self.stores == expected_stores, self.describe(expected_stores, select, operands)
            status = await self.read(REG_STATUS)
            assert status & 1 == 0, "still running"
            assert await self.read(REG_LAST_CYCLES) == cycles
        return expected_stores, cycles

    def describe(self, expected, select, operands):
        notes = {}
        if select < len(alu_programs.SECTIONS):
            notes = NOTES.get(alu_programs.SECTIONS[select], {})
        for index, (got, want) in enumerate(zip(self.stores, expected)):
            if got != want:
                where = f" ({notes[want[0]]})" if want[0] in notes else ""
                values = ", ".join(f"r{number + 1}={value:#x}" for number, value in enumerate(operands))
                return (f"store {index}{where}: got {got[0]:#x}={got[1]:#x}, "
                        f"expected {want[0]:#x}={want[1]:#x}, with {values}")
        return f"{len(self.stores)} stores, expected {len(expected)}"

    async def checked_run(self, select, operands, exact_events=False):
        """A run from clear flags, then the flags and events against the model."""
        self.model.flags = 0
        pulses = self.saturation_pulses
        await self.run(select, operands)
        flags = await self.read(REG_SAT_FLAGS)
        values = ", ".join(f"{value:#x}" for value in operands)
        assert flags == self.model.flags, (
            f"flags {flags:#x}, expected {self.model.flags:#x}, with operands {values}")
        events = self.saturation_pulses - pulses
        if exact_events:
            assert events == bin(flags).count("1"), f"{events} events for flags {flags:#x}"
        else:
            assert (events > 0) == (flags != 0)
            assert events <= bin(flags).count("1")
        if flags:
            await self.write(REG_SAT_FLAGS, flags)
            assert await self.read(REG_SAT_FLAGS) == 0

    async def adder_runs(self, pairs):
        """The adder section on the pairs, four to a run in r1 to r8."""
        for start in range(0, len(pairs), 4):
            chunk = pairs[start:start + 4]
            chunk += pairs[:4 - len(chunk)]
            await self.checked_run(SELECT_ADDER, [value for pair in chunk for value in pair])


async def make_bench(dut, cycles=400000):
    bench = AluBench(dut)
    start_watchdog(dut.clk, cycles)
    await bench.start()
    return bench


@cocotb.test()
async def test_operations(dut):
    """Every operation against Python integers, with the saturation flags."""
    bench = await make_bench(dut)
    rng = random.Random(1)
    for _ in range(40):
        operands = [operand(rng) for _ in range(8)]
        bench.model.flags = 0
        pulses = bench.saturation_pulses
        await bench.run(SELECT_OPS, operands)
        flags = await bench.read(REG_SAT_FLAGS)
        assert flags == bench.model.flags, f"flags {flags:#x}, expected {bench.model.flags:#x}"
        events = bench.saturation_pulses - pulses
        assert (events > 0) == (flags != 0)
        assert events <= bin(flags).count("1")
        await bench.write(REG_SAT_FLAGS, flags)
        assert await bench.read(REG_SAT_FLAGS) == 0


@cocotb.test()
async def test_adder_carry_runs(dut):
    """Carry and borrow runs from every 8-bit boundary to every one above it."""
    bench = await make_bench(dut)
    rng = random.Random(11)
    pairs = []
    for low in [0] + BOUNDARIES:
        for high in [bound for bound in BOUNDARIES if bound > low] + [64]:
            pairs.append(carry_run(rng, low, high))
            pairs.append(borrow_run(rng, low, high))
            # the same run from inside the block below to inside the block above
            inner_low = low + rng.randrange(8) if low else 0
            inner_high = max(inner_low + 1, high - rng.randrange(8)) if high < 64 else 64
            pairs.append(rng.choice([carry_run, borrow_run])(rng, inner_low, inner_high))
    await bench.adder_runs(pairs)


@cocotb.test()
async def test_adder_blocks(dut):
    """All-ones, all-zero and sign blocks, complements, negations and equal halves."""
    bench = await make_bench(dut)
    rng = random.Random(12)
    pairs = [block_pair(rng) for _ in range(64)]
    pairs += [equal_half_pair(rng, high_equal=True) for _ in range(24)]
    pairs += [equal_half_pair(rng, high_equal=False) for _ in range(8)]
    await bench.adder_runs(pairs)


@cocotb.test()
async def test_adder_extremes(dut):
    """Every pair of MIN, MAX and their neighbours, both orders."""
    bench = await make_bench(dut)
    pairs = [(a, b) for index, a in enumerate(EXTREMES) for b in EXTREMES[index:]]
    await bench.adder_runs(pairs)


@cocotb.test()
async def test_carry_chains(dut):
    """addc, adc and subc, sbc chains through words that generate, propagate or kill C."""
    bench = await make_bench(dut)
    rng = random.Random(13)
    directed = [
        ["generate", "propagate", "propagate", "propagate"],
        ["generate", "propagate", "kill", "generate"],
        ["kill", "propagate", "propagate", "generate"],
        ["generate", "generate", "generate", "generate"],
        ["propagate", "propagate", "propagate", "propagate"],
        ["generate", "kill", "propagate", "propagate"],
    ]
    kinds = ["generate", "propagate", "kill", "random"]
    plans = directed + [[rng.choice(kinds) for _ in range(4)] for _ in range(6)]
    for add in (True, False):
        for plan in plans:
            operands = []
            for kind in plan:
                operands += chain_word(rng, kind, add)
            await bench.checked_run(SELECT_ADDER, operands)


@cocotb.test()
async def test_adder_random(dut):
    """Random operands on a fixed seed, edges and blocks mixed in."""
    bench = await make_bench(dut)
    rng = random.Random(14)
    for _ in range(16):
        operands = [operand(rng) if rng.random() < 0.6 else block_operand(rng) for _ in range(8)]
        await bench.checked_run(SELECT_ADDER, operands)


@cocotb.test()
async def test_saturation_flags(dut):
    """One adds and one subs per run, so each flag and event belongs to one pair."""
    bench = await make_bench(dut)
    rng = random.Random(15)
    pairs = [(a, b) for a in EXTREMES for b in EXTREMES]
    for _ in range(12):
        # sums and differences at the clamp and one past it
        a = rng.getrandbits(64)
        for target in (MAX, MAX + 1, MIN, MIN - 1):
            signed_a = a - (1 << 64) if a >> 63 else a
            sum_b, difference_b = target - signed_a, signed_a - target
            if MIN <= sum_b <= MAX:
                pairs.append((a, sum_b & MASK))
            if MIN <= difference_b <= MAX:
                pairs.append((a, difference_b & MASK))
    for a, b in pairs:
        await bench.checked_run(SELECT_SATURATE, [a, b], exact_events=True)


@cocotb.test()
async def test_control_flow(dut):
    """Branches on zero, negative and positive values, and calls four deep."""
    bench = await make_bench(dut)
    values = [0, 1, MASK, 1 << 63, (1 << 63) - 1, 5]
    for first in values:
        for second in values[::2]:
            await bench.run(SELECT_FLOW, [first, second, (first + second) & MASK])


@cocotb.test()
async def test_reciprocal(dut):
    """The recip routine meets its error bound and matches the model."""
    bench = await make_bench(dut)
    rng = random.Random(2)
    values = [1, 2, 3, MASK, 1 << 63, (1 << 63) - 1, 1 << 31, (1 << 32) - 1]
    values += [rng.getrandbits(rng.randint(1, 64)) | 1 for _ in range(120)]
    worst = 0.0
    for value in values:
        stores, _ = await bench.run(SELECT_RECIP, [value])
        y, s = stores[0][1], stores[1][1]
        assert (1 << 31) <= y <= (1 << 32) - 1
        error = abs(Fraction(y * value, 1 << s) - 1)
        worst = max(worst, float(error))
        assert error < Fraction(1, 1 << 30), f"1/{value}: error {float(error):.3g}"
    dut._log.info("reciprocal: worst relative error %.3g over %d values", worst, len(values))

    bench.model.flags = 0
    await bench.run(SELECT_RECIP, [0])
    assert await bench.read(REG_SAT_FLAGS) & SAT_RECIP


@cocotb.test()
async def test_overrun_and_cycles(dut):
    """A start during a run is dropped and counted; cycle counts are kept."""
    bench = await make_bench(dut)
    worst = 0
    for count in (1, 5, 40):
        _, cycles = await bench.run(SELECT_LOOP, [count])
        worst = max(worst, cycles)
    assert await bench.read(REG_WORST_CYCLES) == worst
    assert await bench.read(REG_RUN_COUNT) == 3

    # a start in the middle of a run, and one in the cycle that end issues
    for offset in (10, None):
        bench.memory[alu_programs.SELECT] = SELECT_LOOP
        bench.memory[alu_programs.OPERANDS] = 20
        expected, cycles, _ = bench.model.run(dict(bench.memory))
        bench.stores = []
        pulses = bench.overrun_pulses
        await bench.pulse_start()
        # the pulse was high in one cycle, the run counts from the next
        wait = offset if offset is not None else cycles
        await ClockCycles(dut.clk, wait - 1)
        await FallingEdge(dut.clk)
        dut.program_start.value = 1
        await FallingEdge(dut.clk)
        dut.program_start.value = 0
        await ClockCycles(dut.clk, cycles + 10)
        assert bench.overrun_pulses - pulses == 1
        assert bench.stores == expected
        assert await bench.read(REG_LAST_CYCLES) == cycles
    assert await bench.read(REG_OVERRUN_COUNT) == 2
    assert await bench.read(REG_STATUS) == 0b010
    await bench.write(REG_STATUS, 0b010)
    assert await bench.read(REG_STATUS) == 0
    await bench.write(REG_OVERRUN_COUNT, 0)
    assert await bench.read(REG_OVERRUN_COUNT) == 0

    # a start in the cycle after end is a new run
    _, cycles = await bench.run(SELECT_LOOP, [3])
    bench.stores = []
    await bench.pulse_start()
    await ClockCycles(dut.clk, cycles)
    await bench.pulse_start()
    await ClockCycles(dut.clk, cycles + 10)
    assert len(bench.stores) == 2
    assert await bench.read(REG_OVERRUN_COUNT) == 0

    await bench.write(REG_WORST_CYCLES, 0)
    assert await bench.read(REG_WORST_CYCLES) == 0


@cocotb.test()
async def test_timeout(dut):
    """A run that never ends is stopped at the cycle limit."""
    bench = await make_bench(dut)
    bench.memory[alu_programs.SELECT] = SELECT_SPIN
    _, cycles, ended = bench.model.run(dict(bench.memory))
    assert not ended and cycles == RUN_LIMIT
    await bench.pulse_start()
    await ClockCycles(dut.clk, RUN_LIMIT + 10)
    assert await bench.read(REG_STATUS) == 0b100
    assert await bench.read(REG_TIMEOUT_COUNT) == 1
    assert await bench.read(REG_LAST_CYCLES) == RUN_LIMIT
    await bench.run(SELECT_LOOP, [2])


@cocotb.test()
async def test_reset_mid_run(dut):
    """Reset in a run, then a start and a register access just after it."""
    bench = await make_bench(dut)
    bench.memory[alu_programs.SELECT] = SELECT_LOOP
    bench.memory[alu_programs.OPERANDS] = 50
    await bench.pulse_start()
    await ClockCycles(dut.clk, 37)
    await FallingEdge(dut.clk)
    dut.rst.value = 1
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst.value = 0
    # first cycle after reset: both are ignored
    dut.program_start.value = 1
    dut.s_reg_req.value = 1
    dut.s_reg_addr.value = REG_STATUS
    await FallingEdge(dut.clk)
    dut.program_start.value = 0
    dut.s_reg_req.value = 0
    for _ in range(4):
        assert not int(dut.s_reg_ack.value)
        await FallingEdge(dut.clk)
    assert await bench.read(REG_STATUS) == 0
    assert await bench.read(REG_RUN_COUNT) == 0
    assert bench.in_reset_transfers == 0
    await bench.run(SELECT_OPS, [3, 5, 7, 11, 13, 17, 19, 23])


@cocotb.test()
async def test_unmapped(dut):
    """Unmapped offsets answer with an error."""
    bench = await make_bench(dut)
    for address in (0x01C, 0x020, 0x3FC):
        _, error = await bench.access(address)
        assert error
        _, error = await bench.access(address, True, 1)
        assert error
    _, error = await bench.access(REG_LAST_CYCLES)
    assert not error


@cocotb.test()
async def test_tables_match_sources(dut):
    """The committed ROM and seed table are what the sources give."""
    sources = ["ucode/main.s", "ucode/lib.s", "ucode/srv.s"]
    sources += [name for name in ("ucode/avar.s", "ucode/ens.s")
                if os.path.exists(os.path.join(ROOT, name))]
    program = skd_asm.assemble_files([os.path.join(ROOT, name) for name in sources])
    with open(os.path.join(ROOT, "rtl/alu/skd_alu_rom.v")) as handle:
        assert handle.read() == program.verilog(sources), "run make ucode"
    with open(os.path.join(ROOT, "rtl/alu/skd_alu_seed.v")) as handle:
        assert handle.read() == skd_seed.verilog(), "run make ucode"


@cocotb.test()
async def test_latency_check(dut):
    """The assembler refuses programs that break the fixed latencies."""
    refused = [
        "li r1, 5\nadd r2, r1, r1\nend",                       # A read too early
        "ld r1, 4\nnop 3\nadd r2, r1, r1\nend",                # load read too early
        "mul r1, r2, r3\nnop 3\nst r1, 0x100\nend",            # multiply read too early
        "addc r1, r2, r3\nnop 1\nadc r4, r2, r3\nend",         # carry read too early
        "mul r1, r2, r3\nli r1, 2\nnop 5\nend",                # write lands before an older one
        "mul r1, r2, r3\nend",                                   # pending at end
        "mul r1, r2, r3\ncall f\nend\nf:\nret",                # pending at call
        "mul r1, r2, r3\nbr x\nx:\nnop 1\nadd r2, r1, r1\nnop 2\nend",  # jump costs two
        "call a\nend\na:\ncall b\nret\nb:\ncall c\nret\nc:\ncall d\nret\nd:\ncall e\nret\ne:\nret",
    ]
    accepted = [
        "li r1, 5\nnop 2\nadd r2, r1, r1\nnop 2\nend",
        "ld r1, 4\nnop 4\nadd r2, r1, r1\nnop 2\nend",
        "li r1, 1\nbr x\nx:\nadd r2, r1, r1\nnop 2\nend",
        "li r1, 1\nbeqz r0, x\nnop 1\nx:\nadd r2, r1, r1\nnop 2\nend",
    ]
    for text in refused:
        try:
            skd_asm.assemble_text(text)
        except skd_asm.AsmError as error:
            dut._log.info("refused as expected: %s", error)
        else:
            raise AssertionError(f"accepted: {text!r}")
    for text in accepted:
        skd_asm.assemble_text(text)


@cocotb.test()
async def test_call_check(dut):
    """The assembler refuses a call that writes a register its caller still needs."""
    routines = ("f:\nli r9, 2\nnop 2\nret\n"
                "g:\ncall f\nret\n"
                "h:\nst r9, 0x100\nret\n"
                "k:\naddc r1, r0, r0\nnop 2\nret\n")
    refused = [
        "li r9, 1\nnop 2\ncall f\nst r9, 0x100\nend\n",              # read after the call
        "li r9, 1\nnop 2\ncall g\nst r9, 0x100\nend\n",              # written by a callee's callee
        "li r9, 1\nnop 2\ncall f\nnop 1\ncall h\nend\n",            # read by the next routine
        "li r9, 1\nnop 2\nbeqz r0, x\ncall f\nx:\nst r9, 0x100\nend\n",  # on one path
        "addc r2, r0, r0\nnop 2\ncall k\nadc r3, r0, r0\nnop 2\nend\n",    # carry
        ".results f, r8\nend\n",                                          # never written
        ".results q, r9\nend\n",                                          # unknown routine
        ".results f, r9\ncall g\nst r9, 0x100\nend\n",                  # not a result of g
    ]
    accepted = [
        "li r9, 1\nnop 2\ncall f\nli r9, 3\nnop 2\nst r9, 0x100\nend\n",
        "li r10, 1\nnop 2\ncall f\nst r10, 0x100\nend\n",
        ".results f, r9\ncall f\nst r9, 0x100\nend\n",
        ".results g, r9\ncall g\nst r9, 0x100\nend\n",
    ]
    for text in refused:
        try:
            skd_asm.assemble_text(text + routines)
        except skd_asm.AsmError as error:
            dut._log.info("refused as expected: %s", error)
        else:
            raise AssertionError(f"accepted: {text!r}")
    for text in accepted:
        skd_asm.assemble_text(text + routines)
