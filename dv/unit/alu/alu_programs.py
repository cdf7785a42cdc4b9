import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "ucode"))
import skd_asm  # noqa: E402

LIB = os.path.join(os.path.dirname(__file__), "..", "..", "..", "ucode", "lib.s")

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


class Writer:
    def __init__(self):
        self.lines = []
        self.address = RESULTS

    def emit(self, text):
        self.lines.append("        " + text)

    def label(self, name):
        self.lines.append(f"{name}:")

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


def test_program():
    writer = Writer()
    writer.label("start")
    writer.emit(f"ld r60, {SELECT:#x}")
    for index in range(1, 9):
        writer.emit(f"ld r{index}, {OPERANDS + index - 1:#x}")
    writer.emit("nop 1")
    for index, name in enumerate(["ops", "flow", "reciprocal", "loop"]):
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
    return "\n".join(writer.lines) + "\n"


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
