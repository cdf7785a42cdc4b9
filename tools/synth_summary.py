import argparse
import collections
import pathlib
import re
import sys

SECTIONS = ("cells", "memories", "wns", "tns", "worst", "endpoints", "paths", "estimate", "end")


def fail(message):
    print(f"synth summary: {message}")
    sys.exit(1)


def split_sections(text):
    sections = {}
    name = None
    for line in text.splitlines():
        match = re.match(r"^== (\w+)$", line)
        if match:
            name = match.group(1)
            sections[name] = []
        elif name is not None:
            sections[name].append(line)
    return sections


def unit_of(pin):
    """Instance path of a pin up to its second level (u_alu.u_mul)."""
    if "." not in pin:
        return "(ports)", "(ports)"
    parts = pin.split(".")
    top = parts[0]
    inner = ".".join(parts[:2]) if len(parts) > 2 else top
    return top, inner


def register_name(pin):
    """u_alu.e1_imm_reg[8]$_DFF_P_/CLK -> u_alu.e1_imm_reg[8]"""
    return re.sub(r"\$_\w+_/\w+$", "", pin).replace("/CLK", "").replace("/D", "")


def cell_kind(cell):
    """FAx1_ASAP7_75t_R -> FA; fakeram7_256x32 stays whole."""
    if not cell.endswith(("_R", "_L", "_SL")):
        return cell
    kind = cell.split("_ASAP7")[0]
    return re.sub(r"(x\d+(p\d+)?|xp\d+)(_.*)?$", "", kind)


def parse_paths(lines):
    paths = []
    path = None
    for line in lines:
        match = re.match(r"^Endpoint (\S+), slack (\S+)$", line)
        if match:
            path = {"end": match.group(1), "slack": float(match.group(2)), "start": "", "cells": []}
            paths.append(path)
            continue
        match = re.match(r"^Startpoint (\S+),", line)
        if match and path is not None:
            path["start"] = match.group(1)
            continue
        match = re.search(r"\((\S+)\) \S+$", line)
        if match and path is not None and "->" in line:
            path["cells"].append(match.group(1))
    return paths


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--name", required=True)
    parser.add_argument("--focus", help="instance glob of the focus reports")
    args = parser.parse_args()
    folder = pathlib.Path(args.dir)

    # A failed run or a missing report exits 1, so that it is never read as a
    # result.
    for name in ("synth.rc", "synth.seconds", "synth.log", "reports.txt"):
        if not (folder / name).is_file():
            fail(f"{folder / name} is missing")
    rc = (folder / "synth.rc").read_text().strip()
    seconds = int((folder / "synth.seconds").read_text().strip())
    log = (folder / "synth.log").read_text()
    if rc != "0":
        errors = [line for line in log.splitlines() if line.startswith("ERROR")]
        fail(f"synthesis exited {rc} after {seconds} s\n" + "\n".join(errors[:10]))

    sections = split_sections((folder / "reports.txt").read_text())
    missing = [name for name in SECTIONS if name not in sections]
    if missing:
        fail(f"report sections missing: {' '.join(missing)}")

    def number(section, key):
        for line in sections[section]:
            match = re.match(rf"^{key} (\S+)$", line.strip())
            if match:
                return float(match.group(1))
        fail(f"no '{key}' line in the {section} report")

    wns = number("wns", "wns")
    tns = number("tns", "tns")
    worst = number("worst", "worst slack")

    estimate = re.search(r"\[FLOW-040\] (.*)", log)
    if not estimate:
        fail("no FLOW-040 line in synth.log")

    failing = []
    for line in sections["endpoints"]:
        match = re.match(r"^Endpoint (\S+), slack (\S+), from (\S+)$", line)
        if match:
            failing.append((match.group(1), float(match.group(2)), match.group(3)))
        elif line.strip() == "no path is found":
            continue
        elif line.strip() and not line.startswith(("Note", "Warning")):
            fail(f"unparsed endpoint line: {line}")
    if any(slack > 0 for _, slack, _ in failing):
        fail("a listed failing endpoint has positive slack")
    if (wns < 0) != bool(failing):
        fail(f"wns {wns} does not agree with {len(failing)} failing endpoints")

    paths = parse_paths(sections["paths"])
    if worst < 0 and not paths:
        fail("no paths in the path report")

    print(f"{args.name}, slow corner (ASAP7 RVT SS), clock clk 2083 ps")
    print(f"synthesis exit 0 after {seconds} s")
    print(f"estimate: {estimate.group(1)}")
    print()
    print(f"setup WNS          {wns:10.1f} ps")
    print(f"setup TNS          {tns:10.1f} ps")
    print(f"worst slack        {worst:10.1f} ps")
    print(f"failing endpoints  {len(failing):10d}")
    print()

    by_unit = collections.Counter(unit_of(end)[1] for end, _, _ in failing)
    worst_by_unit = {}
    for end, slack, _ in failing:
        unit = unit_of(end)[1]
        worst_by_unit[unit] = min(worst_by_unit.get(unit, 0.0), slack)
    if failing:
        print("failing endpoints by unit (count, worst slack)")
        for unit, count in sorted(by_unit.items(), key=lambda item: worst_by_unit[item[0]]):
            print(f"  {unit:32s} {count:6d} {worst_by_unit[unit]:9.1f}")
        print()

    print(f"worst {len(paths)} paths by unit")
    grouped = collections.OrderedDict()
    for path in sorted(paths, key=lambda path: path["slack"]):
        grouped.setdefault(unit_of(path["end"])[0], []).append(path)
    for unit, unit_paths in grouped.items():
        print(f"  {unit}")
        for path in unit_paths:
            kinds = collections.Counter(cell_kind(cell) for cell in path["cells"])
            logic = ", ".join(f"{kind} {count}" for kind, count in kinds.most_common(4))
            print(f"    {path['slack']:8.1f}  {register_name(path['start'])} -> {register_name(path['end'])}")
            print(f"              {len(path['cells'])} cells: {logic}")

    # The worst path into and out of the focus cells. A requested report
    # that is missing or holds no path fails.
    if args.focus:
        print()
        for section, direction in (("focus_to", "into"), ("focus_from", "out of")):
            if section not in sections:
                fail(f"report section missing: {section}")
            found = parse_paths(sections[section])
            if not found:
                fail(f"no path {direction} {args.focus} in the {section} report")
            path = found[0]
            print(f"worst path {direction} {args.focus}: {path['slack']:.1f} ps, "
                  f"{register_name(path['start'])} -> {register_name(path['end'])}, "
                  f"{len(path['cells'])} cells")

    # Arrays over 4,096 bits belong in macros, and the layout flow refuses
    # them in flip-flops.
    large = []
    for line in sections["memories"]:
        match = re.search(r"= (\d+) bits", line)
        if match and int(match.group(1)) > 4096:
            large.append(line.strip())
    print()
    print(f"arrays over 4,096 bits built from flip-flops: {len(large)}")
    for line in large:
        print(f"  {line}")


if __name__ == "__main__":
    main()
