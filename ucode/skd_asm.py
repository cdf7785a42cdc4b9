#!/usr/bin/env python3

import argparse
import ast
import re
import sys

WORD_BITS = 51
ROM_ADDR_W = 12
ROM_DEPTH = 1 << ROM_ADDR_W
NUM_REGS = 64
CARRY = "C"
STACK_DEPTH = 4

# latency of each class in issue slots
LATENCY = {"A": 3, "M": 5, "L": 5}

# mnemonic: (opcode, operand form, class)
OPCODES = {
    "nop": (0, "", None),
    "end": (1, "", None),
    "br": (2, "t", None),
    "call": (3, "t", None),
    "ret": (4, "", None),
    "beqz": (5, "at", None),
    "bnez": (6, "at", None),
    "bltz": (7, "at", None),
    "bgez": (8, "at", None),
    "blez": (9, "at", None),
    "bgtz": (10, "at", None),
    "add": (16, "dab", "A"),
    "sub": (17, "dab", "A"),
    "adds": (18, "dab", "A"),
    "subs": (19, "dab", "A"),
    "addc": (20, "dab", "A"),
    "adc": (21, "dab", "A"),
    "subc": (22, "dab", "A"),
    "sbc": (23, "dab", "A"),
    "addi": (24, "dai", "A"),
    "and": (25, "dab", "A"),
    "or": (26, "dab", "A"),
    "xor": (27, "dab", "A"),
    "andi": (28, "dai", "A"),
    "ori": (29, "dai", "A"),
    "xori": (30, "dai", "A"),
    "lih": (31, "dai", "A"),
    "slt": (32, "dab", "A"),
    "sltu": (33, "dab", "A"),
    "min": (34, "dab", "A"),
    "max": (35, "dab", "A"),
    "shl": (40, "dak", "A"),
    "shr": (41, "dak", "A"),
    "sar": (42, "dak", "A"),
    "shls": (43, "dak", "A"),
    "shlv": (44, "dab", "A"),
    "shrv": (45, "dab", "A"),
    "sarv": (46, "dab", "A"),
    "shlsv": (47, "dab", "A"),
    "clz": (48, "da", "A"),
    "ctz": (49, "da", "A"),
    "rseed": (50, "da", "A"),
    "mul": (56, "mul", "M"),
    "mulsl": (57, "mul", "M"),
    "ld": (60, "ld", "L"),
    "st": (61, "st", None),
}

USES_CARRY = {"adc", "sbc"}
SETS_CARRY = {"addc", "adc", "subc", "sbc"}
COND_BRANCHES = {"beqz", "bnez", "bltz", "bgez", "blez", "bgtz"}
HALF_SELECT = {"lu": 0, "ls": 2, "hu": 1, "hs": 3}  # bit 0 high half, bit 1 signed

# issue cycles of control transfers
COST_JUMP = 2
COST_TAKEN = 3


class AsmError(Exception):
    pass


class Instr:
    def __init__(self, mnemonic, where):
        self.mnemonic = mnemonic
        self.where = where
        self.rd = 0
        self.ra = 0
        self.rb = 0
        self.imm = 0
        self.target = None  # label name, resolved later
        self.sel_a = HALF_SELECT["ls"]
        self.sel_b = HALF_SELECT["ls"]
        self.shift = 0
        self.address = None

    @property
    def opcode(self):
        return OPCODES[self.mnemonic][0]

    @property
    def kind(self):
        return OPCODES[self.mnemonic][2]

    def sources(self):
        form = OPCODES[self.mnemonic][1]
        regs = []
        if form in ("dab", "dai", "dak", "da", "at", "mul", "ld"):
            if form != "ld" or self.ra:
                regs.append(self.ra)
        if form in ("dab", "mul"):
            regs.append(self.rb)
        if form == "st":
            regs += [self.ra, self.rb]
        resources = [r for r in regs if r != 0]
        if self.mnemonic in USES_CARRY:
            resources.append(CARRY)
        return resources

    def writes(self):
        out = []
        if self.kind is not None and self.rd != 0:
            out.append((self.rd, LATENCY[self.kind]))
        if self.mnemonic in SETS_CARRY:
            out.append((CARRY, LATENCY["A"]))
        return out

    # Fields of the 32-bit immediate: rb in 5:0, multiply selects in 9:6,
    # multiply shift in 17:12, load/store offset and branch target in 31:20.
    def encode(self, labels):
        form = OPCODES[self.mnemonic][1]
        if form in ("t", "at"):
            imm = labels[self.target] << 20
        elif form in ("ld", "st"):
            imm = ((self.imm & 0xFFF) << 20) | self.rb
        elif form == "mul":
            imm = self.rb | (self.sel_a << 6) | (self.sel_b << 8) | (self.shift << 12)
        elif form == "dab":
            imm = self.rb
        else:
            imm = self.imm & 0xFFFFFFFF
        return (self.opcode << 44) | (self.rd << 38) | (self.ra << 32) | imm


# EXPRESSIONS
_ALLOWED = (ast.Expression, ast.BinOp, ast.UnaryOp, ast.Constant, ast.Name,
            ast.Add, ast.Sub, ast.Mult, ast.FloorDiv, ast.Mod, ast.LShift,
            ast.RShift, ast.BitAnd, ast.BitOr, ast.BitXor, ast.USub,
            ast.Invert, ast.Load, ast.Pow)


def evaluate(text, symbols, where):
    text = text.strip()
    try:
        tree = ast.parse(text, mode="eval")
    except SyntaxError:
        raise AsmError(f"{where}: bad expression '{text}'")
    for node in ast.walk(tree):
        if not isinstance(node, _ALLOWED):
            raise AsmError(f"{where}: bad expression '{text}'")
        if isinstance(node, ast.Name) and node.id not in symbols:
            raise AsmError(f"{where}: unknown symbol '{node.id}'")
    return int(eval(compile(tree, "<expr>", "eval"), {"__builtins__": {}}, dict(symbols)))


class Assembler:
    def __init__(self):
        self.instrs = []
        self.labels = {}
        self.symbols = {}
        self.aliases = {}
        self.defaults = {}
        self.label_where = {}
        self.declared = []      # (routine, registers, where) of each .results

    # PARSING
    def register(self, text, where):
        text = text.strip()
        text = self.aliases.get(text, text)
        match = re.fullmatch(r"r(\d+)", text)
        if not match or int(match.group(1)) >= NUM_REGS:
            raise AsmError(f"{where}: bad register '{text}'")
        return int(match.group(1))

    def value(self, text, where):
        return evaluate(text, self.symbols, where)

    def parse_file(self, path):
        with open(path) as handle:
            self.parse_text(handle.read(), path)

    def parse_text(self, text, name="<text>"):
        for number, line in enumerate(text.splitlines(), 1):
            where = f"{name}:{number}"
            line = line.split(";", 1)[0].strip()
            while True:
                match = re.match(r"^([A-Za-z_][\w.]*)\s*:(.*)$", line)
                if not match:
                    break
                label = match.group(1)
                if label in self.labels:
                    raise AsmError(f"{where}: label '{label}' defined twice")
                self.labels[label] = len(self.instrs)
                self.label_where[label] = where
                line = match.group(2).strip()
            if line:
                self.parse_line(line, where)

    def parse_line(self, line, where):
        parts = line.split(None, 1)
        mnemonic = parts[0].lower()
        args = [a.strip() for a in parts[1].split(",")] if len(parts) > 1 else []
        if mnemonic == ".equ":
            self.expect(args, 2, where)
            self.symbols[args[0]] = self.value(args[1], where)
        elif mnemonic == ".reg":
            self.expect(args, 2, where)
            self.aliases[args[0]] = f"r{self.register(args[1], where)}"
        elif mnemonic == ".default":
            self.expect(args, 2, where)
            self.defaults[args[0]] = args[1]
        elif mnemonic == ".results":
            if len(args) < 2:
                raise AsmError(f"{where}: expected a routine and its result registers")
            registers = {self.register(a, where) for a in args[1:]}
            self.declared.append((args[0], registers, where))
        elif mnemonic == "nop":
            count = self.value(args[0], where) if args else 1
            for _ in range(count):
                self.instrs.append(Instr("nop", where))
        elif mnemonic == "li":
            self.expect(args, 2, where)
            instr = Instr("addi", where)
            instr.rd = self.register(args[0], where)
            instr.imm = self.immediate(args[1], where)
            self.instrs.append(instr)
        elif mnemonic == "li64":
            self.expect(args, 2, where)
            rd = self.register(args[0], where)
            value = self.value(args[1], where) & ((1 << 64) - 1)
            low = value & 0xFFFFFFFF
            first = Instr("addi", where)
            first.rd = rd
            first.imm = low - (1 << 32) if low & 0x80000000 else low
            self.instrs.append(first)
            if (first.imm & ((1 << 64) - 1)) != value:
                # lih reads the low half back, so it waits out the addi
                for _ in range(LATENCY["A"] - 1):
                    self.instrs.append(Instr("nop", where))
                second = Instr("lih", where)
                second.rd = rd
                second.ra = rd
                second.imm = value >> 32
                self.instrs.append(second)
        elif mnemonic in ("mov", "neg"):
            self.expect(args, 2, where)
            instr = Instr("or" if mnemonic == "mov" else "sub", where)
            instr.rd = self.register(args[0], where)
            source = self.register(args[1], where)
            if mnemonic == "mov":
                instr.ra = source
            else:
                instr.rb = source
            self.instrs.append(instr)
        elif mnemonic in OPCODES:
            self.instrs.append(self.parse_op(mnemonic, args, where))
        else:
            raise AsmError(f"{where}: unknown instruction '{mnemonic}'")

    @staticmethod
    def expect(args, count, where):
        if len(args) != count:
            raise AsmError(f"{where}: expected {count} operands")

    def immediate(self, text, where):
        value = self.value(text, where)
        if not -(1 << 31) <= value < (1 << 32):
            raise AsmError(f"{where}: immediate {value} out of range")
        return value - (1 << 32) if value >= (1 << 31) else value

    def ls_operand(self, text, instr, where):
        match = re.fullmatch(r"(.*)\((\s*\w+\s*)\)", text)
        if match:
            instr.ra = self.register(match.group(2), where)
            offset = self.value(match.group(1) or "0", where)
        else:
            offset = self.value(text, where)
        if not -(1 << 11) <= offset < (1 << 12):
            raise AsmError(f"{where}: load/store address {offset} out of range")
        instr.imm = offset & 0xFFF

    def half(self, text, where):
        match = re.fullmatch(r"(\w+?)(?:\.(lu|ls|hu|hs))?", text.strip())
        if not match:
            raise AsmError(f"{where}: bad multiply operand '{text}'")
        return self.register(match.group(1), where), HALF_SELECT[match.group(2) or "ls"]

    def parse_op(self, mnemonic, args, where):
        instr = Instr(mnemonic, where)
        form = OPCODES[mnemonic][1]
        if form == "":
            self.expect(args, 0, where)
        elif form == "t":
            self.expect(args, 1, where)
            instr.target = args[0]
        elif form == "at":
            self.expect(args, 2, where)
            instr.ra = self.register(args[0], where)
            instr.target = args[1]
        elif form == "dab":
            self.expect(args, 3, where)
            instr.rd, instr.ra, instr.rb = (self.register(a, where) for a in args)
        elif form == "dai":
            self.expect(args, 3, where)
            instr.rd = self.register(args[0], where)
            instr.ra = self.register(args[1], where)
            instr.imm = self.immediate(args[2], where)
        elif form == "dak":
            self.expect(args, 3, where)
            instr.rd = self.register(args[0], where)
            instr.ra = self.register(args[1], where)
            instr.imm = self.value(args[2], where)
            if not 0 <= instr.imm < 64:
                raise AsmError(f"{where}: shift amount out of range")
        elif form == "da":
            self.expect(args, 2, where)
            instr.rd = self.register(args[0], where)
            instr.ra = self.register(args[1], where)
        elif form == "mul":
            if len(args) not in (3, 4):
                raise AsmError(f"{where}: expected 3 or 4 operands")
            instr.rd = self.register(args[0], where)
            instr.ra, instr.sel_a = self.half(args[1], where)
            instr.rb, instr.sel_b = self.half(args[2], where)
            if len(args) == 4:
                instr.shift = self.value(args[3], where)
                if not 0 <= instr.shift < 64:
                    raise AsmError(f"{where}: shift amount out of range")
        elif form == "ld":
            self.expect(args, 2, where)
            instr.rd = self.register(args[0], where)
            self.ls_operand(args[1], instr, where)
        elif form == "st":
            self.expect(args, 2, where)
            instr.rb = self.register(args[0], where)
            self.ls_operand(args[1], instr, where)
        return instr

    # LINKING
    def link(self):
        for name, fallback in self.defaults.items():
            if name not in self.labels:
                if fallback not in self.labels:
                    raise AsmError(f"default '{fallback}' of '{name}' is not defined")
                self.labels[name] = self.labels[fallback]
        if len(self.instrs) > ROM_DEPTH:
            raise AsmError(f"program of {len(self.instrs)} words exceeds the ROM")
        for address, instr in enumerate(self.instrs):
            instr.address = address
            if instr.target is not None and instr.target not in self.labels:
                raise AsmError(f"{instr.where}: unknown label '{instr.target}'")
        self.words = [instr.encode(self.labels) for instr in self.instrs]
        self.results = {}
        for routine, registers, where in self.declared:
            if routine not in self.labels:
                raise AsmError(f"{where}: unknown routine '{routine}'")
            address = self.labels[routine]
            self.results[address] = self.results.get(address, set()) | registers

    # LATENCY CHECK
    # A state maps each resource (register number or C) to the issue slots
    # left until its pending write can be read. States meet by the maximum.
    def step(self, state, instr):
        for source in instr.sources():
            if state.get(source, 0) > 0:
                raise AsmError(
                    f"{instr.where}: {instr.mnemonic} reads {self.name(source)} "
                    f"{state[source]} slot(s) too early")
        after = dict(state)
        for resource, latency in instr.writes():
            if after.get(resource, 0) >= latency:
                raise AsmError(
                    f"{instr.where}: {instr.mnemonic} writes {self.name(resource)} "
                    f"before an earlier pending write lands")
            after[resource] = latency
        return after

    @staticmethod
    def name(resource):
        return "C" if resource == CARRY else f"r{resource}"

    @staticmethod
    def advance(state, cycles):
        return {r: left - cycles for r, left in state.items() if left - cycles > 0}

    def require_empty(self, state, instr):
        if state:
            pending = ", ".join(sorted(self.name(r) for r in state))
            raise AsmError(
                f"{instr.where}: {instr.mnemonic} with writes still pending ({pending})")

    def check(self):
        count = len(self.instrs)
        entry = {0: {}}
        for instr in self.instrs:
            if instr.mnemonic == "call":
                entry[self.labels[instr.target]] = {}
        states = [None] * count
        work = []

        def merge(address, state):
            if address >= count:
                raise AsmError(f"execution runs past the end of the program at {address}")
            old = states[address]
            if old is None:
                new = dict(state)
            else:
                new = dict(old)
                for resource, left in state.items():
                    new[resource] = max(new.get(resource, 0), left)
            if new != old:
                states[address] = new
                work.append(address)

        for address, state in entry.items():
            merge(address, state)
        while work:
            address = work.pop()
            instr = self.instrs[address]
            after = self.step(states[address], instr)
            mnemonic = instr.mnemonic
            if mnemonic in ("call", "ret"):
                self.require_empty(self.advance(after, COST_JUMP), instr)
                if mnemonic == "call":
                    merge(address + 1, {})
            elif mnemonic == "end":
                self.require_empty(self.advance(after, 1), instr)
            elif mnemonic == "br":
                merge(self.labels[instr.target], self.advance(after, COST_JUMP))
            elif mnemonic in COND_BRANCHES:
                merge(self.labels[instr.target], self.advance(after, COST_TAKEN))
                merge(address + 1, self.advance(after, 1))
            else:
                merge(address + 1, self.advance(after, 1))
        self.check_calls()
        self.check_clobbers()

    def successors(self, address):
        instr = self.instrs[address]
        if instr.mnemonic in ("ret", "end"):
            return []
        if instr.mnemonic == "br":
            return [self.labels[instr.target]]
        if instr.mnemonic in COND_BRANCHES:
            return [self.labels[instr.target], address + 1]
        return [address + 1]

    def walk(self, start):
        """Addresses of a routine's own instructions, and the routines it calls."""
        seen = set()
        calls = set()
        stack = [start]
        while stack:
            address = stack.pop()
            if address in seen or address >= len(self.instrs):
                continue
            seen.add(address)
            instr = self.instrs[address]
            if instr.mnemonic == "call":
                calls.add(self.labels[instr.target])
            stack += self.successors(address)
        return seen, calls

    def body(self, start):
        return self.walk(start)[1]

    def check_calls(self):
        depth_of = {}

        def depth(address, path):
            if address in path:
                raise AsmError(f"recursive call through address {address}")
            if address not in depth_of:
                callees = self.body(address)
                depth_of[address] = max(
                    (1 + depth(c, path | {address}) for c in callees), default=0)
            return depth_of[address]

        if depth(0, frozenset()) > STACK_DEPTH:
            raise AsmError(f"calls nest deeper than {STACK_DEPTH}")

    # REGISTERS ACROSS CALLS
    # A routine clobbers every register that it, or a routine it calls,
    # writes. A clobbered register that the caller reads after the call,
    # before writing it again, is refused unless the routine declares it as
    # a result (.results). Liveness assumes that nothing is read after a ret,
    # because the caller's own call site is checked against the whole set.
    def clobbered(self, start, memo):
        if start not in memo:
            addresses, calls = self.walk(start)
            written = set()
            for address in addresses:
                written |= {resource for resource, _ in self.instrs[address].writes()}
            for callee in calls:
                written |= self.clobbered(callee, memo)
            memo[start] = written
        return memo[start]

    def uses_and_defs(self, address, live_in):
        instr = self.instrs[address]
        if instr.mnemonic == "call":
            callee = self.labels[instr.target]
            return live_in[callee], self.results.get(callee, set())
        return set(instr.sources()), {resource for resource, _ in instr.writes()}

    def liveness(self):
        count = len(self.instrs)
        live_in = [set() for _ in range(count)]
        changed = True
        while changed:
            changed = False
            for address in reversed(range(count)):
                live_out = set()
                for successor in self.successors(address):
                    if successor < count:
                        live_out |= live_in[successor]
                uses, defs = self.uses_and_defs(address, live_in)
                new = uses | (live_out - defs)
                if new != live_in[address]:
                    live_in[address] = new
                    changed = True
        return live_in

    def first_read(self, start, resource, live_in):
        seen = set()
        stack = [start]
        while stack:
            address = stack.pop()
            if address in seen or address >= len(self.instrs):
                continue
            seen.add(address)
            uses, defs = self.uses_and_defs(address, live_in)
            if resource in uses:
                return self.instrs[address].where
            if resource not in defs:
                stack += self.successors(address)
        return None

    def check_clobbers(self):
        memo = {}
        for routine, registers, where in self.declared:
            unwritten = registers - self.clobbered(self.labels[routine], memo)
            if unwritten:
                raise AsmError(f"{where}: {routine} never writes its result "
                               f"{self.name(min(unwritten))}")
        live_in = self.liveness()
        for address, instr in enumerate(self.instrs):
            if instr.mnemonic != "call":
                continue
            callee = self.labels[instr.target]
            live_out = set()
            for successor in self.successors(address):
                live_out |= live_in[successor]
            hit = (live_out & self.clobbered(callee, memo)) - self.results.get(callee, set())
            if hit:
                resource = min(hit, key=lambda r: -1 if r == CARRY else r)
                raise AsmError(
                    f"{instr.where}: call {instr.target} writes {self.name(resource)}, "
                    f"which {self.first_read(address + 1, resource, live_in)} reads "
                    f"after the call")

    # OUTPUT
    def verilog(self, sources):
        lines = [
            "// Microprogram ROM, generated by ucode/skd_asm.py from "
            + " ".join(sources) + ".",
            "module skd_alu_rom #(",
            f"    parameter ADDR_W = {ROM_ADDR_W},",
            f"    parameter WORD_W = {WORD_BITS}",
            ") (",
            "    input  wire [ADDR_W-1:0] addr,",
            "    output reg  [WORD_W-1:0] data",
            ");",
            "",
            "  always @(*) begin",
            "    case (addr)",
        ]
        for address, word in enumerate(self.words):
            if word:
                lines.append(f"      {ROM_ADDR_W}'d{address}: data = {WORD_BITS}'h{word:013x};")
        lines += [
            f"      default: data = {WORD_BITS}'h0;",
            "    endcase",
            "  end",
            "",
            "endmodule",
            "",
        ]
        return "\n".join(lines)


def assemble_files(paths):
    assembler = Assembler()
    for path in paths:
        assembler.parse_file(path)
    assembler.link()
    assembler.check()
    return assembler


def assemble_text(text, name="<text>"):
    assembler = Assembler()
    assembler.parse_text(text, name)
    assembler.link()
    assembler.check()
    return assembler


def main():
    parser = argparse.ArgumentParser(description="Assemble the skd_alu microprogram.")
    parser.add_argument("sources", nargs="+")
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("--name", action="append", default=[],
                        help="source name to print in the header instead of its path")
    options = parser.parse_args()
    try:
        assembler = assemble_files(options.sources)
    except (AsmError, OSError) as error:
        print(f"skd_asm: {error}", file=sys.stderr)
        return 1
    names = options.name or options.sources
    with open(options.output, "w") as handle:
        handle.write(assembler.verilog(names))
    print(f"skd_asm: {len(assembler.words)} words")
    return 0


if __name__ == "__main__":
    sys.exit(main())
