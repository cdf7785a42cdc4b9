import argparse
import hashlib
import re
import subprocess
import tempfile
from pathlib import Path

TABLE = Path(__file__).with_name("mutants.rst")
ROW = re.compile(r"^   \* - (M\d+)$")
SPACED = r"(?<=\S) {op} (?=\S)"

# OPERATORS
# Each entry is a name and a function that returns the mutated code of a line,
# or None where the operator does not apply.


def swap(old, new):
    pattern = re.compile(SPACED.format(op=re.escape(old)))

    def apply(code):
        for match in pattern.finditer(code):
            prefix = code[:match.start()]
            in_range = prefix.count("[") != prefix.count("]")
            in_repeat = re.search(r"\{\s*\([^)]*$", prefix)
            if not in_range and not in_repeat:
                return code[:match.start()] + f" {new} " + code[match.end():]
        return None
    return apply


def constant_off_by_one(code):
    match = re.search(r"\b(\d+)'([dh])([0-9a-fA-F_]+)\b", code)
    if not match:
        return None
    width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
    value = int(digits, 10 if base == "d" else 16)
    value = value + 1 if value + 1 < 2 ** width else value - 1
    text = f"{width}'{base}{value if base == 'd' else format(value, 'x')}"
    return code[:match.start()] + text + code[match.end():]


def condition_inverted(code):
    match = re.search(r"\bif \(", code)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            inner = code[match.end():index]
            return code[:match.end()] + f"!({inner})" + code[index:]
    return None


def reset_value_flipped(code):
    match = re.search(r"<= (\{[^{}]*\{)?1'b([01])(\}\})?;", code)
    if not match:
        return None
    flipped = match.group(0).replace(f"1'b{match.group(2)}", f"1'b{1 - int(match.group(2))}")
    return code[:match.start()] + flipped + code[match.end():]


OPERATORS = [
    ("== to !=", swap("==", "!=")),
    ("!= to ==", swap("!=", "==")),
    ("+ to -", swap("+", "-")),
    ("- to +", swap("-", "+")),
    ("& to |", swap("&", "|")),
    ("| to &", swap("|", "&")),
    ("&& to ||", swap("&&", "||")),
    ("|| to &&", swap("||", "&&")),
    ("< to <=", swap("<", "<=")),
    (">= to >", swap(">=", ">")),
    ("constant off by one", constant_off_by_one),
    ("condition inverted", condition_inverted),
    ("reset value flipped", reset_value_flipped),
]

CONTROL = re.compile(r"\bif \(|\bcase \(|\?|_(valid|ready|en|state|sel|busy|done|full|empty|start)"
                     r"(_reg|_next)?\b|\b(rst|state)\b|1'b[01];")
SKIP = re.compile(r"^\s*(`|//|module|endmodule|input|output|parameter|localparam|genvar|for \()")


def candidates(files):
    lines = {"control": [], "data": []}
    for path in files:
        in_function = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//")[0].rstrip()
            if re.match(r"^\s*(end)?function\b", code):
                in_function = not code.strip().startswith("end")
                continue
            if in_function or not code.strip() or SKIP.match(code):
                continue
            if re.match(r"^\s*(wire|reg)\b", code) and "=" not in code:
                continue
            if any(apply(code) for _, apply in OPERATORS):
                kind = "control" if CONTROL.search(code) else "data"
                lines[kind].append(f"{path}:{number}")
    return lines


def shuffled(items, source, count):
    result = subprocess.run(["shuf", f"--random-source={source}", "-n", str(count)],
                            input="\n".join(items) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults into the table.")
    parser.add_argument("--files", nargs="+", type=Path, required=True)
    parser.add_argument("--test", required=True, help="make target that should catch them")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", required=True)
    args = parser.parse_args()

    # A seeded byte stream makes every draw of shuf repeatable.
    with tempfile.NamedTemporaryFile() as source:
        for block in range(4096):
            source.write(hashlib.sha256(f"{args.seed}:{block}".encode()).digest())
        source.flush()

        text = TABLE.read_text()
        taken = set(re.findall(r"^     - ``(\S+:\d+)``$", text, re.MULTILINE))
        pool = candidates(args.files)
        for kind in pool:
            pool[kind] = [place for place in pool[kind] if place not in taken]
        control = (args.count + 1) // 2
        drawn = shuffled(pool["control"], source.name, control)
        drawn += shuffled(pool["data"], source.name, args.count - len(drawn))

        # Numbers are never reused, also after a row has left the table.
        number = max([int(ROW.match(line).group(1)[1:]) for line in text.splitlines() if ROW.match(line)] + [0])
        rows = []
        for place in drawn:
            path, line = place.rsplit(":", 1)
            original = Path(path).read_text().splitlines()[int(line) - 1]
            code = original.split("//")[0].rstrip()
            usable = [name for name, apply in OPERATORS if apply(code)]
            name = shuffled(usable, source.name, 1)[0] if len(usable) > 1 else usable[0]
            mutated = dict(OPERATORS)[name](code)
            kind = "control" if place in pool["control"] else "data"
            number += 1
            rows.append(f"   * - M{number:03d}\n"
                        f"     - {kind}\n"
                        f"     - ``{place}``\n"
                        f"     - {name}\n"
                        f"     - ``{code.strip()}``\n"
                        f"     - ``{mutated.strip()}``\n"
                        f"     - ``{args.test}``\n")
    TABLE.write_text(text.rstrip("\n") + "\n" + "".join(rows))
    print(f"added {len(rows)} rows to {TABLE}")


if __name__ == "__main__":
    main()
