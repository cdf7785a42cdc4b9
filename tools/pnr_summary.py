import argparse
import pathlib
import re
import sys

SECTIONS = ("cells", "area", "setup WC", "hold WC", "setup BC", "hold BC", "unrouted", "end")
TIMING = ("setup WC", "hold WC", "setup BC", "hold BC")


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    return path.read_text()


def sections_of(text, path):
    sections = {}
    name = None
    for line in text.splitlines():
        match = re.match(r"^== (.+)$", line)
        if match:
            name = match.group(1)
            sections[name] = {}
            continue
        match = re.match(r"^(\w+) (\S+)$", line)
        if name is None or not match:
            raise Missing(f"{path}: unparsed line '{line}'")
        sections[name].setdefault(match.group(1), match.group(2))
    missing = [name for name in SECTIONS if name not in sections]
    if missing:
        raise Missing(f"{path}: sections missing: {', '.join(missing)}")
    return sections


def number(sections, section, key, path):
    try:
        return float(sections[section][key])
    except (KeyError, ValueError):
        raise Missing(f"{path}: no number '{key}' in section '{section}'")


def unit_row(folder, name, design):
    """Figures of one layout, and the list of its misses."""
    base = folder / name
    flow = base / "flow"
    reports = flow / "reports" / "asap7" / design / "base"
    logs = flow / "logs" / "asap7" / design / "base"

    for stage, rc_file in (("synthesis", base / "synth" / "synth.rc"), ("layout", flow / "flow.rc")):
        rc = read(rc_file).strip()
        if rc != "0":
            route_log = logs / "5_2_route.log"
            counts = re.findall(r"Number of violations = (\d+)", route_log.read_text()) \
                if route_log.is_file() else []
            after = f", the router left {counts[-1]} violations" if counts else ""
            raise Missing(f"{stage} exited {rc}{after}")

    report_path = reports / "skd_layout.rpt"
    sections = sections_of(read(report_path), report_path)
    row = {
        "cells": int(number(sections, "cells", "cells", report_path)),
        "area": number(sections, "area", "area", report_path),
        "utilization": number(sections, "area", "utilization", report_path),
        "unrouted": int(number(sections, "unrouted", "unrouted", report_path)),
    }
    for name in TIMING:
        # Slacks are in ps; a corner without paths of its kind is a miss.
        row[name] = (number(sections, name, "wns", report_path), number(sections, name, "tns", report_path))

    # Violations in the router's report, which must agree with its last count.
    drc_text = read(reports / "5_route_drc.rpt")
    row["drc"] = len(re.findall(r"^\s*violation type:", drc_text, re.M))
    counts = re.findall(r"Number of violations = (\d+)", read(logs / "5_2_route.log"))
    if not counts:
        raise Missing("no count of violations in 5_2_route.log")
    if int(counts[-1]) != row["drc"]:
        raise Missing(f"5_route_drc.rpt lists {row['drc']} violations, the log {counts[-1]}")

    # A proof that did not run is a miss, but the layout's figures stand.
    eq_rc_file = base / "eq" / "eq.rc"
    eq_rc = eq_rc_file.read_text().strip() if eq_rc_file.is_file() else None
    row["eq"] = {None: "not run", "0": "proved", "1": "differs", "2": "no answer"}.get(eq_rc, f"exit {eq_rc}")
    timed = [base / "synth" / "synth.seconds", flow / "flow.seconds"]
    if eq_rc is not None:
        timed.append(base / "eq" / "eq.seconds")
    row["seconds"] = sum(int(read(path).strip()) for path in timed)

    misses = []
    for name in TIMING:
        if row[name][0] < 0:
            misses.append(f"{name} WNS {row[name][0]:.1f} ps")
    if row["unrouted"]:
        misses.append(f"{row['unrouted']} unrouted nets")
    if row["drc"]:
        misses.append(f"{row['drc']} DRC violations")
    if row["eq"] != "proved":
        misses.append(f"equivalence {row['eq']}")
    return row, misses


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--title", default="Layout of the large build by unit")
    parser.add_argument("units", nargs="+", help="UNIT, or FOLDER=DESIGN for a whole build")
    args = parser.parse_args()
    folder = pathlib.Path(args.dir)

    header = ["layout", "cells", "area um2", "util %"]
    for name in TIMING:
        header += [f"{name} WNS", f"{name} TNS"]
    header += ["unrouted", "DRC", "equivalence", "wall s"]
    rows = []
    failures = []
    for entry in args.units:
        unit, _, design = entry.partition("=")
        try:
            row, misses = unit_row(folder, unit, design or unit)
        except Missing as error:
            rows.append([unit] + ["-"] * (len(header) - 1))
            failures.append(f"{unit}: {error}")
            continue
        cells = [unit, str(row["cells"]), f"{row['area']:.0f}", f"{row['utilization']:.1f}"]
        for name in TIMING:
            cells += [f"{row[name][0]:.1f}", f"{row[name][1]:.1f}"]
        cells += [str(row["unrouted"]), str(row["drc"]), row["eq"], str(row["seconds"])]
        rows.append(cells)
        failures += [f"{unit}: {miss}" for miss in misses]

    widths = [max(len(line[column]) for line in rows + [header]) for column in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    print(f"{args.title}, ASAP7, clock clk 2083 ps, slacks in ps")
    print()
    print(rule)
    print("  ".join(text.ljust(width) for text, width in zip(header, widths)).rstrip())
    print(rule)
    for line in rows:
        print("  ".join(text.ljust(width) for text, width in zip(line, widths)).rstrip())
    print(rule)
    print()
    if failures:
        print(f"{len(failures)} misses")
        for failure in failures:
            print(f"  {failure}")
        sys.exit(1)
    print("every layout met timing at both corners, routed clean and was proved equal to its RTL")


if __name__ == "__main__":
    main()
