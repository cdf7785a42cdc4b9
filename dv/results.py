import argparse
import ast
import fnmatch
import re
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def read_tests(results):
    tests = []
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        props = {p.get("name"): p.get("value") for p in case.iter("property")}
        problems = []
        for tag in ("failure", "error"):
            node = case.find(tag)
            if node is not None:
                problems.append(((node.get("message") or "").strip() or tag).splitlines()[0])
        if case.find("skipped") is not None:
            problems = ["skipped"]
        start = float(props.get("sim_time_start", "nan"))
        stop = float(props.get("sim_time_stop", "nan"))
        tests.append({"name": case.get("name"), "problems": problems,
                      "start_ps": start * 1000.0, "stop_ps": stop * 1000.0})
    return tests


def read_errors(path):
    errors = []
    if path.exists():
        for line in path.read_text().splitlines():
            time, _, message = line.partition(" ")
            errors.append((float(time), message))
    return errors


def listed_entries(listed, runs, test):
    # The bullets that name the run (and the test, if given), with the
    # fragments of their sentences of the form: It fails with ``FRAGMENT``.
    entries = []
    for text in read_entries(listed):
        if any(is_listed(name, text) for name in runs) and (not test or is_listed(test, text)):
            entries.append(re.findall(r"It fails with ``(.+?)``", text))
    return entries


def run(args):
    run_dir = Path(args.dir)
    shown = f"{args.name}.{args.part}" if args.part else args.name
    results = run_dir / "results.xml"
    rc_file = run_dir / "sim.rc"
    rc = int(rc_file.read_text().strip() or 1) if rc_file.exists() else None
    tests = read_tests(results) if results.exists() else []
    extra = []
    if rc is None:
        extra.append("simulator did not run")
    elif not results.exists():
        extra.append(f"no results file (exit status {rc})")
    elif not tests:
        extra.append("no test ran")

    # Simulator errors (assertions, $error) fail the test running at the time.
    errors = read_errors(run_dir / "errors.txt")
    for time, message in errors:
        owner = [t for t in tests if t["start_ps"] <= time]
        if owner:
            owner[-1]["problems"].append(message)
        else:
            extra.append(f"at {time:.0f} ps: {message}")
    if rc and not errors and tests and all(not t["problems"] for t in tests):
        extra.append(f"simulator exit status {rc}")

    # A known failure counts only when every problem of the test contains a
    # fragment that its entry gives.
    known = args.known.split()
    listed = read_listed(args.known_list)
    runs = {args.name, args.name.split(".")[0]}
    passed = failed = known_failed = 0
    failures = []
    for test in tests:
        is_known = "all" in known or test["name"] in known
        problems = test["problems"]
        if not problems:
            passed += 1
            note = " (listed as a known failure)" if is_known else ""
            print(f"  {shown} {test['name']}: passed{note}")
            continue

        entries = []
        if is_known:
            entries = listed_entries(listed, runs, None if "all" in known else test["name"])
        fragments = [fragment for entry in entries for fragment in entry]
        matched = [any(" ".join(fragment.split()) in " ".join(problem.split())
                       for fragment in fragments) for problem in problems]
        if fragments and all(matched):
            known_failed += 1
            print(f"  {shown} {test['name']}: known failure: {problems[0]}")
            continue

        # Report the first problem that no fragment covers.
        failed += 1
        problem = problems[matched.index(False)]
        if len(problems) > 1:
            problem += f" (and {len(problems) - 1} more)"
        if fragments:
            problem += f" (not the failure listed in {args.known_list})"
        elif entries:
            problem += f" (marked known but its entry in {args.known_list} gives no failure)"
        elif is_known:
            named = args.name if "all" in known else f"{args.name.split('.')[0]} and the test"
            problem += f" (marked known but no entry in {args.known_list} names {named})"
        print(f"  {shown} {test['name']}: FAILED: {problem}")
        failures.append(f"test {test['name']}: {problem}")
    for problem in extra:
        failed += 1
        print(f"  {shown}: FAILED: {problem}")
        failures.append(f"run: {problem}")
    if failed:
        print(f"  {shown}: log in {run_dir}")
    (run_dir / "failures").write_text("".join(f"{line}\n" for line in failures))
    (run_dir / "counts").write_text(f"{passed} {failed} {known_failed}\n")
    return 1 if failed else 0


def total(args):
    # Each argument is the folder of one suite in one mode, such as
    # build/cov/unit-fifo.
    passed = failed = known_failed = 0
    for folder in map(Path, args.suites):
        suite = f"{folder.parent.name}/{folder.name}"
        variants_file = folder / "variants"
        variants = variants_file.read_text().split() if variants_file.exists() else []
        if not variants:
            failed += 1
            print(f"{suite}: FAILED: suite did not start")
        # A split variant lists its runs in VARIANT.runs.
        runs = []
        for variant in variants:
            runs_file = folder / f"{variant}.runs"
            runs += runs_file.read_text().split() if runs_file.exists() else [variant]
        for variant in runs:
            counts = folder / variant / "counts"
            if not counts.exists():
                failed += 1
                print(f"{suite} {variant}: FAILED: no counts")
                continue
            numbers = [int(n) for n in counts.read_text().split()]
            passed += numbers[0]
            failed += numbers[1]
            known_failed += numbers[2]
    if known_failed:
        print(f"{known_failed} known failures ran (not counted below)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


def is_listed(name, listed):
    return re.search(r"(?<![\w/.])" + re.escape(name) + r"(?![\w/.])", listed) is not None


def read_listed(path):
    return Path(path).read_text() if path and Path(path).exists() else ""


def read_entries(text):
    # An entry is a bullet at the margin with its indented lines, joined
    # into one line so that a name broken across lines still matches.
    entries = []
    inside = False
    for line in text.splitlines():
        if line.startswith("- "):
            entries.append(line[2:])
            inside = True
        elif inside and (line.startswith(" ") or not line.strip()):
            entries[-1] += " " + line
        else:
            inside = False
    return [" ".join(entry.split()) for entry in entries]


def task_label(task):
    # UNIT.FILE.TASK as the summary and the known issues name it
    unit, name, case = task.split(".", 2)
    return f"{unit}/{name}" + ("" if case == "default" else f" {case}")


def timeout_listed(label, entries):
    return any(f"``{label}``" in entry and re.search(r"\bTIMEOUT\b", entry) for entry in entries)


def formal(args):
    root = Path(args.dir)
    entries = read_entries(read_listed(args.known_list))
    passed = failed = known_failed = 0
    for task in args.tasks:
        label = task_label(task)
        result = root / f"{task}.result"
        fields = result.read_text().split() if result.exists() else []
        status = fields[0] if fields else "ERROR"
        detail = f"{fields[1]} s of {fields[2]} s" if len(fields) == 3 else "no result"
        tolerated = timeout_listed(label, entries)

        # Only a time-out of a task whose entry says TIMEOUT is let through.
        # A counterexample, an error or a missing result always fails.
        if status == "PASS":
            passed += 1
            note = " (listed as a known time-out)" if tolerated else ""
            print(f"formal: {label}: PASS ({detail}){note}")
        elif status == "TIMEOUT" and tolerated:
            known_failed += 1
            print(f"formal: {label}: known failure: {status} ({detail})")
        else:
            failed += 1
            print(f"formal: {label}: FAILED: {status} ({detail}), log in {root / task}.log")
    if known_failed:
        print(f"{known_failed} known failures ran (not counted below)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


# A point of the merged counts is one line of the form
# C '<fields>' COUNT, where each field is \x01KEY\x02VALUE.
def read_points(path):
    points = []
    for line in Path(path).read_bytes().decode("latin-1").splitlines():
        if line.startswith("#") or not line.strip():
            continue
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            raise ValueError(f"unparsed line in {path}: {line[:80]!r}")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        points.append((fields, int(match.group(2))))
    return points


def read_exclusions(path):
    exclusions = []
    lines = Path(path).read_text().splitlines()
    for index, line in enumerate(lines):
        match = re.match(r"^   \* - ``(.+)``$", line)
        if match:
            reason = lines[index + 1].strip() if index + 1 < len(lines) else ""
            if not reason.startswith("- ") or len(reason) < 12:
                raise ValueError(f"exclusion {match.group(1)} in {path} has no reason")
            exclusions.append(match.group(1))
    return exclusions


def excluded(file, line, exclusions):
    for pattern in exclusions:
        glob, _, lines = pattern.partition(":")
        if fnmatch.fnmatch(file, glob):
            if not lines:
                return True
            first, _, last = lines.partition("-")
            if int(first) <= line <= int(last or first):
                return True
    return False


def coverage(args):
    exclusions = read_exclusions(args.exclusions)
    listed = read_listed(args.known_list)
    lines = {}
    arms = {}
    for fields, count in read_points(args.data):
        file = fields.get("f", "")
        if not file.startswith("rtl/"):
            continue
        first = int(fields["l"])
        numbers = []
        for part in fields.get("S", str(first)).split(","):
            low, _, high = part.partition("-")
            numbers += range(int(low), int(high or low) + 1)
        kind = fields.get("t")
        if kind == "line":
            # A line counts as hit only when every point that spans it was
            # hit in at least one instance.
            point = (file, first, fields.get("n"), fields.get("o"))
            for number in numbers:
                if not excluded(file, number, exclusions):
                    lines.setdefault((file, number), {}).setdefault(point, 0)
                    lines[(file, number)][point] += count
        if kind == "branch" or fields.get("o") == "case":
            if not excluded(file, first, exclusions):
                arm = (file, first, fields.get("n"), fields.get("o"))
                arms[arm] = arms.get(arm, 0) + count
    line_hit = sum(1 for points in lines.values() if all(points.values()))
    arm_hit = sum(1 for count in arms.values() if count)
    status = 0
    for name, hit, total in (("lines", line_hit, len(lines)), ("branches", arm_hit, len(arms))):
        label = f"coverage/{name}"
        figure = 100.0 * hit / total if total else 0.0
        text = f"{label}: {figure:.1f}% ({hit} of {total}), target {args.target:g}%"
        if total and figure >= args.target:
            print(f"{text}: met")
        elif total and is_listed(label, listed):
            print(f"{text}: known miss")
        else:
            status = 1
            print(f"{text}: FAILED" + ("" if total else ", no points"))
    report = Path(args.data).with_name("missed.txt")
    with report.open("w") as out:
        for (file, number), points in sorted(lines.items()):
            if not all(points.values()):
                out.write(f"{file}:{number}: line\n")
        for (file, number, column, kind), count in sorted(arms.items(), key=lambda item: item[0][:2]):
            if not count:
                out.write(f"{file}:{number}: {kind} arm (column {column})\n")
    print(f"missed lines and arms in {report}")
    return status


def tests(args):
    # The names of the cocotb tests in the given modules, in file order.
    for module in args.modules:
        for node in ast.parse(Path(module).read_text()).body:
            if isinstance(node, ast.AsyncFunctionDef) and any(
                    "cocotb.test" in ast.unparse(decorator) for decorator in node.decorator_list):
                print(node.name)
    return 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    one = commands.add_parser("run")
    one.add_argument("--dir", required=True)
    one.add_argument("--name", required=True)
    one.add_argument("--part", default="")
    one.add_argument("--known", default="")
    one.add_argument("--known-list", default="")
    every = commands.add_parser("total")
    every.add_argument("suites", nargs="*")
    proofs = commands.add_parser("formal")
    proofs.add_argument("--dir", required=True)
    proofs.add_argument("--known-list", default="")
    proofs.add_argument("tasks", nargs="*")
    counts = commands.add_parser("coverage")
    counts.add_argument("--data", required=True)
    counts.add_argument("--exclusions", required=True)
    counts.add_argument("--known-list", default="")
    counts.add_argument("--target", type=float, required=True)
    names = commands.add_parser("tests")
    names.add_argument("modules", nargs="+")
    args = parser.parse_args()
    return {"run": run, "total": total, "formal": formal, "coverage": coverage,
            "tests": tests}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
