import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "ucode"))
import skd_asm  # noqa: E402

MASK = (1 << 64) - 1
MAX = (1 << 63) - 1
MIN = -(1 << 63)
RUN_LIMIT = 65535

SAT_ADD, SAT_SUB, SAT_MUL, SAT_SHIFT, SAT_RECIP = 1, 2, 4, 8, 16


def signed(value):
    value &= MASK
    return value - (1 << 64) if value >> 63 else value


def clamp(value):
    if value > MAX:
        return MAX, True
    if value < MIN:
        return MIN, True
    return value, False


def half(value, select):
    part = (value >> 32) & 0xFFFFFFFF if select in ("hu", "hs") else value & 0xFFFFFFFF
    if select in ("ls", "hs") and part >> 31:
        part -= 1 << 32
    return part


def multiply(a, b, shift, saturate):
    """mul (p >> shift) or mulsl (sat(p << shift)) of two halves given as integers.

    Returns the 64-bit result and whether mulsl clamped.
    """
    product = a * b
    if not saturate:
        return (product >> shift) & MASK, False
    value, hit = clamp(product << shift)
    return value & MASK, hit


SELECT_NAME = {v: k for k, v in skd_asm.HALF_SELECT.items()}


def seed(value):
    if value == 0:
        return (1 << 32) - 1
    index = (value >> 55) & 0xFF
    middle = (1 << 31) + index * (1 << 23) + (1 << 22)
    return min((2**63 + middle // 2) // middle, (1 << 32) - 1)


def clz(value):
    return 64 - value.bit_length()


def ctz(value):
    return 64 if value == 0 else (value & -value).bit_length() - 1


class AluModel:
    """Instruction-level model of skd_alu, written from its notes."""

    def __init__(self, program):
        self.program = program
        self.regs = [0] * 64
        self.carry = 0
        self.flags = 0

    def run(self, memory, limit=RUN_LIMIT):
        """Run once from address 0. Returns (stores, cycles, ended)."""
        instrs = self.program.instrs
        labels = self.program.labels
        stack = []
        pc = 0
        cycles = 1
        stores = []
        regs = self.regs
        while True:
            instr = instrs[pc] if pc < len(instrs) else None
            name = instr.mnemonic if instr else "nop"
            cost = 1
            next_pc = pc + 1
            if cycles + 1 > limit:
                return stores, limit, False
            if name == "end":
                return stores, cycles + 1, True
            a = regs[instr.ra] if instr else 0
            b = regs[instr.rb] if instr else 0
            result = None
            if name == "nop":
                pass
            elif name in ("br", "call"):
                cost = skd_asm.COST_JUMP
                if name == "call":
                    stack.append(pc + 1)
                next_pc = labels[instr.target]
            elif name == "ret":
                cost = skd_asm.COST_JUMP
                next_pc = stack.pop()
            elif name in skd_asm.COND_BRANCHES:
                value = signed(a)
                taken = {"beqz": value == 0, "bnez": value != 0, "bltz": value < 0,
                         "bgez": value >= 0, "blez": value <= 0, "bgtz": value > 0}[name]
                if taken:
                    cost = skd_asm.COST_TAKEN
                    next_pc = labels[instr.target]
            elif name == "ld":
                result = memory.get((a + instr.imm) & 0xFFF, 0)
            elif name == "st":
                address = (a + instr.imm) & 0xFFF
                memory[address] = b
                stores.append((address, b))
            elif name in ("mul", "mulsl"):
                sel_a = SELECT_NAME[instr.sel_a]
                sel_b = SELECT_NAME[instr.sel_b]
                result, hit = multiply(half(a, sel_a), half(b, sel_b), instr.shift,
                                       name == "mulsl")
                if hit:
                    self.flags |= SAT_MUL
            else:
                result = self.alu(name, a, b, instr.imm)
            if result is not None and instr.rd != 0:
                regs[instr.rd] = result & MASK
            cycles += cost
            pc = next_pc

    def alu(self, name, a, b, imm):
        sa, sb = signed(a), signed(b)
        immediate = imm & MASK
        if name == "add":
            return a + b
        if name == "sub":
            return a - b
        if name in ("adds", "subs"):
            value, hit = clamp(sa + sb if name == "adds" else sa - sb)
            if hit:
                self.flags |= SAT_ADD if name == "adds" else SAT_SUB
            return value
        if name == "addc":
            total = a + b
            self.carry = total >> 64
            return total
        if name == "adc":
            total = a + b + self.carry
            self.carry = total >> 64
            return total
        if name == "subc":
            self.carry = int(a < b)
            return a - b
        if name == "sbc":
            total = a - b - self.carry
            self.carry = int(total < 0)
            return total
        if name == "addi":
            return a + immediate
        if name == "and":
            return a & b
        if name == "or":
            return a | b
        if name == "xor":
            return a ^ b
        if name == "andi":
            return a & immediate
        if name == "ori":
            return a | immediate
        if name == "xori":
            return a ^ immediate
        if name == "lih":
            return ((imm & 0xFFFFFFFF) << 32) | (a & 0xFFFFFFFF)
        if name == "slt":
            return int(sa < sb)
        if name == "sltu":
            return int(a < b)
        if name == "min":
            return min(sa, sb)
        if name == "max":
            return max(sa, sb)
        if name in ("shl", "shr", "sar", "shls"):
            return self.shift(name, a, imm)
        if name in ("shlv", "shrv", "sarv", "shlsv"):
            return self.shift(name[:-1], a, b & 0x7F)
        if name == "clz":
            return clz(a)
        if name == "ctz":
            return ctz(a)
        if name == "rseed":
            if a == 0:
                self.flags |= SAT_RECIP
            return seed(a)
        raise ValueError(name)

    def shift(self, name, a, amount):
        if name == "shl":
            return a << amount if amount < 64 else 0
        if name == "shr":
            return a >> amount
        if name == "sar":
            return signed(a) >> amount
        value, hit = clamp(signed(a) << amount)
        if hit:
            self.flags |= SAT_SHIFT
        return value
