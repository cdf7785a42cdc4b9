import itertools
import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from alu_model import multiply
from testbench import reset, start_clock, start_watchdog

LATENCY = 3  # issue in E1, result in E4

CORNERS = [0, 1, 2, 0xFFFFFFFF, 0x80000000, 0x7FFFFFFF, 0x80000001, 0xFFFFFFFE,
           0x0000FFFF, 0x00010000, 0xFFFF0000, 0x00008000, 0x00007FFF, 0xFFFF8000,
           0x7FFF8000, 0x8000FFFF, 0x55555555, 0xAAAAAAAA, 0x0001FFFF, 0xFFFE0000]
SHIFTS = [0, 1, 15, 31, 32, 33, 62, 63]


def value(half, is_signed):
    return half - (1 << 32) if is_signed and half >> 31 else half


def expect(operation):
    half_a, half_b, signed_a, signed_b, shift, saturate = operation
    return multiply(value(half_a, signed_a), value(half_b, signed_b), shift, saturate)


def random_half(rng):
    choice = rng.random()
    if choice < 0.2:
        return rng.choice(CORNERS)
    if choice < 0.4:
        return rng.getrandbits(rng.randint(1, 32))
    if choice < 0.5:
        return -rng.getrandbits(rng.randint(1, 31)) & 0xFFFFFFFF
    if choice < 0.6:
        # a run of ones or zeros across a digit boundary
        low = rng.randint(0, 31)
        high = rng.randint(low, 32)
        run = ((1 << high) - 1) ^ ((1 << low) - 1)
        return run ^ (0xFFFFFFFF if rng.random() < 0.5 else 0)
    return rng.getrandbits(32)


def random_operation(rng):
    saturate = rng.random() < 0.3
    shift = rng.choice(SHIFTS) if rng.random() < 0.3 else rng.getrandbits(6)
    if saturate and rng.random() < 0.5:
        shift = rng.randint(0, 4)
    return (random_half(rng), random_half(rng), rng.getrandbits(1), rng.getrandbits(1), shift,
            saturate)


class MulBench:
    """Drives one operation per issue cycle and checks every result in E4."""

    def __init__(self, dut):
        self.dut = dut
        self.in_flight = [None] * LATENCY
        self.checked = 0
        self.clamps = 0

    async def start(self):
        start_clock(self.dut.clk)
        self.idle()
        await reset(self.dut.clk, self.dut.rst)

    def idle(self):
        dut = self.dut
        dut.issue.value = 0
        dut.saturate.value = 0
        dut.signed_a.value = 0
        dut.signed_b.value = 0
        dut.shift.value = 0
        dut.half_a.value = 0
        dut.half_b.value = 0

    def check(self):
        dut = self.dut
        operation = self.in_flight.pop(0)
        valid = int(dut.result_valid.value)
        clamped = int(dut.clamped.value)
        if operation is None:
            assert not valid, "result without an issue three cycles before"
            assert not clamped, "clamp without a result"
            return
        assert valid, f"no result for {self.describe(operation)}"
        result, hit = expect(operation)
        got = int(dut.result.value)
        assert got == result, f"{self.describe(operation)}: got {got:#018x}, expected {result:#018x}"
        assert clamped == int(hit), f"{self.describe(operation)}: clamped {clamped}, expected {hit}"
        self.checked += 1
        self.clamps += int(hit)

    @staticmethod
    def describe(operation):
        half_a, half_b, signed_a, signed_b, shift, saturate = operation
        name = "mulsl" if saturate else "mul"
        return (f"{name} {half_a:#010x}{'s' if signed_a else 'u'} x "
                f"{half_b:#010x}{'s' if signed_b else 'u'}, {shift}")

    def drive(self, operation):
        if operation is None:
            self.idle()
            return
        dut = self.dut
        half_a, half_b, signed_a, signed_b, shift, saturate = operation
        dut.issue.value = 1
        dut.saturate.value = int(saturate)
        dut.signed_a.value = signed_a
        dut.signed_b.value = signed_b
        dut.shift.value = shift
        dut.half_a.value = half_a
        dut.half_b.value = half_b

    async def step(self, operation):
        """One cycle: check the result that is due, then drive the next issue."""
        await FallingEdge(self.dut.clk)
        self.check()
        self.drive(operation)
        self.in_flight.append(operation)

    async def drain(self):
        for _ in range(LATENCY + 1):
            await self.step(None)


async def make_bench(dut, cycles):
    bench = MulBench(dut)
    start_watchdog(dut.clk, cycles)
    await bench.start()
    return bench


@cocotb.test()
async def test_corners(dut):
    """Every pair of corner halves, in all four signednesses, back to back."""
    bench = await make_bench(dut, 100000)
    rng = random.Random(2)
    for half_a, half_b in itertools.product(CORNERS, CORNERS):
        for signed_a, signed_b in itertools.product((0, 1), (0, 1)):
            saturate = rng.random() < 0.5
            shift = rng.choice(SHIFTS) if not saturate else rng.choice((0, 1, 2, 31, 63))
            await bench.step((half_a, half_b, signed_a, signed_b, shift, saturate))
    await bench.drain()
    assert bench.checked == len(CORNERS) ** 2 * 4
    assert bench.clamps > 0


@cocotb.test()
async def test_shifts(dut):
    """Every shift amount of mul and mulsl on a few operand pairs."""
    bench = await make_bench(dut, 100000)
    pairs = [(0x80000000, 0x80000000, 1, 1), (0xFFFFFFFF, 0xFFFFFFFF, 0, 0),
             (0x80000000, 0x7FFFFFFF, 1, 0), (0x12345678, 0x9ABCDEF0, 0, 1), (1, 1, 0, 0),
             (0xFFFFFFFF, 1, 1, 0)]
    for half_a, half_b, signed_a, signed_b in pairs:
        for shift in range(64):
            for saturate in (False, True):
                await bench.step((half_a, half_b, signed_a, signed_b, shift, saturate))
    await bench.drain()
    assert bench.checked == len(pairs) * 128


@cocotb.test()
async def test_random(dut):
    """Random operations against Python integers, with gaps between issues."""
    bench = await make_bench(dut, 400000)
    rng = random.Random(1)
    for _ in range(200000):
        await bench.step(random_operation(rng) if rng.random() < 0.8 else None)
    await bench.drain()
    assert bench.checked > 150000
    assert bench.clamps > 5000


@cocotb.test()
async def test_reset_mid_stream(dut):
    """A reset drops the operations in flight, and an issue right after it works."""
    bench = await make_bench(dut, 20000)
    rng = random.Random(3)
    for _ in range(20):
        for _ in range(rng.randint(1, 12)):
            await bench.step(random_operation(rng))
        # Reset for a few cycles while the pipeline is full. Nothing may come
        # out of it, during the reset or after.
        await FallingEdge(dut.clk)
        dut.rst.value = 1
        bench.idle()
        await ClockCycles(dut.clk, rng.randint(1, 3))
        await FallingEdge(dut.clk)
        assert not int(dut.result_valid.value), "result valid during reset"
        dut.rst.value = 0
        operation = random_operation(rng)
        bench.drive(operation)
        bench.in_flight = [None] * (LATENCY - 1) + [operation]
        await bench.drain()
    assert bench.checked > 20
