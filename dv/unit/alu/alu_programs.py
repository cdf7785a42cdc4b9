import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "ucode"))
import skd_asm  # noqa: E402

LIB = os.path.join(os.path.dirname(__file__), "..", "..", "..", "ucode", "lib.s")

SECTIONS = ["ops", "flow", "reciprocal", "loop", "adder", "saturate"]

SELECT = 0x000
OPERANDS = 0x010
RESULTS = 0x100

BINARY = ["add", "sub", "adds", "subs", "and", "or", "xor", "slt", "sltu", "min",
          "max", "shlv", "shrv", "sarv", "shlsv"]
UNARY = ["clz", "ctz", "rseed"]
IMMEDIATES = [0, 1, -1, 0x7FFFFFFF, -0x80000000, 0x12345678, -77]
SHIFTS = [0, 1, 17, 31, 32, 63]
PAIRS = [(1, 2), (3, 4), (5, 6), (7, 8), (2, 1), (4, 3), (6, 5), (8, 7)]
HALVES = ["lu", "ls", "hu", "hs"]
MUL_SHIFTS = [0, 5, 31, 63]

ADDER_OPS = ["add", "sub", "adds", "subs", "slt", "sltu", "min", "max"]
ZERO_LEFT_OPS = ["sub", "subs", "slt", "sltu", "min", "max"]
ADDI_IMMEDIATES = [1, -1, -0x80000000, 0x7FFFFFFF]
DESIGNED = [(1, 2), (3, 4), (5, 6), (7, 8)]
CARRY_PAIRS = PAIRS + [(1, 1), (4, 4), (5, 5), (8, 8)]
CHAINS = [
    ("addc", [(1, 2), (3, 4), (5, 6), (7, 8)], 3),
    ("addc", [(2, 1), (4, 3), (6, 5), (8, 7)], 4),
    ("addc", [(1, 2), (1, 2), (1, 2), (1, 2)], 3),
    ("addc", [(1, 2), (3, 0), (5, 0), (7, 0)], 3),
    ("subc", [(1, 2), (3, 4), (5, 6), (7, 8)], 3),
    ("subc", [(2, 1), (4, 3), (6, 5), (8, 7)], 4),
    ("subc", [(1, 2), (1, 2), (1, 2), (1, 2)], 3),
    ("subc", [(1, 2), (0, 3), (0, 5), (0, 7)], 3),
]
# steps of an accumulating chain, x being the result of the step before
ACCUMULATE = [("add", "a", "b"), ("sub", "x", "b"), ("sub", "x", "b"), ("add", "x", "b"),
              ("adds", "x", "b"), ("subs", "x", "b"), ("subs", "b", "x"), ("adds", "b", "x"),
              ("max", "x", "a"), ("min", "x", "b"), ("sub", "a", "x"), ("slt", "x", "b"),
              ("sub", "x", "a"), ("sltu", "b", "x")]


class Writer:
    def __init__(self):
        self.lines = []
        self.address = RESULTS
        self.section = None
        self.notes = {}

    def emit(self, text):
        self.lines.append("        " + text)

    def label(self, name):
        self.lines.append(f"{name}:")

    def start(self, section):
        self.label(section)
        self.section = section
        self.address = RESULTS
        self.notes[section] = {}

    def store(self, register, note):
        self.emit(f"st r{register}, {self.address:#x}")
        self.notes[self.section][self.address] = note
        self.address += 1

    def group(self, ops, latency):
        # Issue up to four independent operations into r10 to r13, then store
        # them once the last result can be read.
        for start in range(0, len(ops), 4):
            chunk = ops[start:start + 4]
            for index, op in enumerate(chunk):
                self.emit(op.format(rd=f"r{10 + index}"))
            if latency > len(chunk):
                self.emit(f"nop {latency - len(chunk)}")
            for index in range(len(chunk)):
                self.emit(f"st r{10 + index}, {self.address:#x}")
                self.address += 1


def operations(writer):
    ops = []
    for name in BINARY:
        ops += [f"{name} {{rd}}, r{a}, r{b}" for a, b in PAIRS]
    for name in UNARY:
        ops += [f"{name} {{rd}}, r{a}" for a in range(1, 9)]
    for name in ("addi", "andi", "ori", "xori", "lih"):
        ops += [f"{name} {{rd}}, r{1 + i % 8}, {value}" for i, value in enumerate(IMMEDIATES)]
    for name in ("shl", "shr", "sar", "shls"):
        ops += [f"{name} {{rd}}, r{1 + i}, {k}" for i, k in enumerate(SHIFTS)]
    writer.group(ops, 3)

    muls = []
    for index, (sel_a, sel_b) in enumerate((x, y) for x in HALVES for y in HALVES):
        a, b = PAIRS[index % len(PAIRS)]
        k = MUL_SHIFTS[index % len(MUL_SHIFTS)]
        muls.append(f"mul {{rd}}, r{a}.{sel_a}, r{b}.{sel_b}")
        muls.append(f"mul {{rd}}, r{b}.{sel_a}, r{a}.{sel_b}, {k}")
        muls.append(f"mulsl {{rd}}, r{a}.{sel_a}, r{b}.{sel_b}, {(k + 7) % 64}")
    writer.group(muls, 5)

    # carry chains, each step three slots after the one that set C
    for first, second in (("addc", "adc"), ("subc", "sbc")):
        writer.emit(f"{first} r10, r1, r2")
        writer.emit("nop 2")
        writer.emit(f"{second} r11, r3, r4")
        writer.emit("nop 2")
        writer.emit(f"{second} r12, r5, r6")
        writer.emit("nop 2")
        writer.emit(f"{second} r13, r7, r8")
        writer.emit("nop 2")
        for index in range(4):
            writer.emit(f"st r1{index}, {writer.address:#x}")
            writer.address += 1
    writer.emit("li64 r10, 0x0123456789ABCDEF")
    writer.emit("neg r11, r1")
    writer.emit("mov r12, r2")
    writer.emit("nop 2")
    for index in range(3):
        writer.emit(f"st r1{index}, {writer.address:#x}")
        writer.address += 1
    writer.emit("end")


def control_flow(writer):
    conditions = ["beqz", "bnez", "bltz", "bgez", "blez", "bgtz"]
    for index, condition in enumerate(conditions):
        for source in (1, 2, 3):
            tag = f"{condition}_{source}"
            writer.emit(f"{condition} r{source}, taken_{tag}")
            writer.emit("li r20, 0")
            writer.emit(f"br join_{tag}")
            writer.label(f"taken_{tag}")
            writer.emit("li r20, 1")
            writer.label(f"join_{tag}")
            writer.emit("nop 2")
            writer.emit(f"st r20, {writer.address:#x}")
            writer.address += 1
    writer.emit(f"call nest_1")
    writer.emit(f"st r21, {writer.address:#x}")
    writer.emit("end")
    for depth in range(1, 5):
        writer.emit(f".results nest_{depth}, r21")
        writer.label(f"nest_{depth}")
        writer.emit(f"li r21, {depth}")
        writer.emit("nop 2")
        writer.emit(f"st r21, {RESULTS + 0x200 + depth:#x}")
        if depth < 4:
            writer.emit(f"call nest_{depth + 1}")
        writer.emit("ret")


def adder(writer):
    # Operands against themselves and against zero, and immediates, each
    # result stored from the write-back register.
    ops = [(name, a, a) for a in range(1, 9) for name in ADDER_OPS]
    ops += [(name, 0, a) for a in range(1, 9) for name in ZERO_LEFT_OPS]
    ops += [("slt", a, 0) for a in range(1, 9)]
    texts = [f"{name} r{{rd}}, r{a}, r{b}" for name, a, b in ops]
    texts += [f"addi r{{rd}}, r{a}, {value}" for a in range(1, 9) for value in ADDI_IMMEDIATES]
    for start in range(0, len(texts), 3):
        chunk = texts[start:start + 3]
        for index, op in enumerate(chunk):
            writer.emit(op.format(rd=10 + index))
        if len(chunk) < 3:
            writer.emit(f"nop {3 - len(chunk)}")
        for index, op in enumerate(chunk):
            writer.store(10 + index, op.format(rd=10 + index))

    # Each op with both operands from the register file, with a from the
    # write-back register and with b from it. The copies go through the
    # adder too, b - 0 with a full carry run.
    for a, b in PAIRS:
        for name in ADDER_OPS:
            writer.emit(f"add r10, r{a}, r0")
            writer.emit(f"sub r11, r{b}, r0")
            writer.emit(f"{name} r12, r{a}, r{b}")
            writer.emit(f"{name} r13, r10, r{b}")
            writer.emit(f"{name} r14, r{a}, r11")
            writer.store(12, f"{name} r{a}, r{b}")
            writer.store(13, f"{name} r{a} (bypass), r{b}")
            writer.store(14, f"{name} r{a}, r{b} (bypass)")
            writer.store(10, f"add r{a}, r0")
            writer.store(11, f"sub r{b}, r0")

    # C of each carry op read back at the least distance, with ops between
    # that must leave it alone
    for a, b in CARRY_PAIRS:
        steps = [(f"addc r10, r{a}, r{b}", 10), (f"sub r11, r{b}, r{a}", 11),
                 (f"subs r12, r{a}, r{b}", 12), ("adc r13, r0, r0", 13),
                 (f"subc r14, r{a}, r{b}", 14), (f"add r15, r{a}, r{b}", 15),
                 (f"adds r16, r{b}, r{a}", 16), ("sbc r17, r0, r0", 17)]
        for op, _ in steps:
            writer.emit(op)
        for op, register in steps:
            writer.store(register, op)

    # multiword chains, each step three or four slots after the one before
    for first, pairs, distance in CHAINS:
        carry_op = "adc" if first == "addc" else "sbc"
        noise = ["sub", "subs"] if first == "addc" else ["add", "adds"]
        notes = []
        for step, (a, b) in enumerate(pairs + [(0, 0)]):
            name = first if step == 0 else carry_op
            writer.emit(f"{name} r{20 + step}, r{a}, r{b}")
            notes.append((20 + step, f"{name} r{a}, r{b} (chain step {step})"))
            if step == len(pairs):
                break
            writer.emit(f"{noise[step % 2]} r{30 + step}, r{b}, r{a}")
            notes.append((30 + step, f"{noise[step % 2]} r{b}, r{a} (in chain)"))
            writer.emit(f"nop {distance - 2}")
        writer.emit("nop 2")
        for register, note in notes:
            writer.store(register, note)

    # An accumulating chain per pair, each step reading the one before from
    # the write-back register
    for a, b in DESIGNED:
        names = {"a": f"r{a}", "b": f"r{b}"}
        for step, (name, left, right) in enumerate(ACCUMULATE):
            names["x"] = f"r{20 + step - 1}"
            op = f"{name} r{20 + step}, {names[left]}, {names[right]}"
            writer.emit(op)
            if step:
                writer.store(20 + step - 1, last)
            else:
                writer.emit("nop 1")
            writer.emit("nop 1")
            last = f"{op} (step {step} of the chain on r{a}, r{b})"
        writer.emit("nop 1")
        writer.store(20 + len(ACCUMULATE) - 1, last)
    writer.emit("end")


def saturate(writer):
    writer.emit("adds r10, r1, r2")
    writer.emit("nop 1")
    writer.emit("subs r11, r1, r2")
    writer.emit("nop 2")
    writer.store(10, "adds r1, r2")
    writer.store(11, "subs r1, r2")
    writer.emit("end")


def test_program(writer=None):
    writer = writer or Writer()
    writer.label("start")
    writer.emit(f"ld r60, {SELECT:#x}")
    for index in range(1, 9):
        writer.emit(f"ld r{index}, {OPERANDS + index - 1:#x}")
    writer.emit("nop 1")
    for name in SECTIONS:
        writer.emit(f"beqz r60, {name}")
        writer.emit("addi r60, r60, -1")
        writer.emit("nop 2")
    writer.label("spin")
    writer.emit("br spin")

    writer.label("ops")
    operations(writer)
    writer.label("flow")
    writer.address = RESULTS
    control_flow(writer)

    writer.label("reciprocal")
    writer.emit("call recip")
    writer.emit(f"st r1, {RESULTS:#x}")
    writer.emit(f"st r2, {RESULTS + 1:#x}")
    writer.emit("end")

    # r1 counts down, so a run lasts a known number of cycles
    writer.label("loop")
    writer.emit("addi r1, r1, -1")
    writer.emit("nop 2")
    writer.emit("bgtz r1, loop")
    writer.emit(f"st r1, {RESULTS:#x}")
    writer.emit("end")

    writer.start("adder")
    adder(writer)
    writer.start("saturate")
    saturate(writer)
    return "\n".join(writer.lines) + "\n"


def notes():
    writer = Writer()
    test_program(writer)
    return writer.notes


def assemble():
    assembler = skd_asm.Assembler()
    assembler.parse_text(test_program(), "alu_test")
    assembler.parse_file(LIB)
    assembler.link()
    assembler.check()
    return assembler


if __name__ == "__main__":
    parser = argparse.ArgumentParser(description="Write the ROM of the skd_alu unit test.")
    parser.add_argument("-o", "--output", required=True)
    options = parser.parse_args()
    program = assemble()
    with open(options.output, "w") as handle:
        handle.write(program.verilog(["dv/unit/alu/alu_programs.py", "ucode/lib.s"]))
