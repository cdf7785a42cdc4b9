import argparse
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def read_tests(results):
    tests = []
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        props = {p.get("name"): p.get("value") for p in case.iter("property")}
        problem = None
        for tag in ("failure", "error"):
            node = case.find(tag)
            if node is not None:
                problem = (node.get("message") or tag).splitlines()[0]
        if case.find("skipped") is not None:
            problem = "skipped"
        start = float(props.get("sim_time_start", "nan"))
        stop = float(props.get("sim_time_stop", "nan"))
        tests.append({"name": case.get("name"), "problem": problem,
                      "start_ps": start * 1000.0, "stop_ps": stop * 1000.0})
    return tests


def read_errors(path):
    errors = []
    if path.exists():
        for line in path.read_text().splitlines():
            time, _, message = line.partition(" ")
            errors.append((float(time), message))
    return errors


def run(args):
    run_dir = Path(args.dir)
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
            owner[-1]["problem"] = owner[-1]["problem"] or message
        else:
            extra.append(f"at {time:.0f} ps: {message}")
    if rc and not errors and tests and all(t["problem"] is None for t in tests):
        extra.append(f"simulator exit status {rc}")

    known = args.known.split()
    listed = Path(args.known_list).read_text() if Path(args.known_list).exists() else ""
    passed = failed = known_failed = 0
    failures = []
    for test in tests:
        is_known = "all" in known or test["name"] in known
        label = args.name if "all" in known else test["name"]
        if test["problem"] is None:
            passed += 1
            note = " (listed as a known failure)" if is_known else ""
            print(f"  {args.name} {test['name']}: passed{note}")
        elif is_known and label in listed:
            known_failed += 1
            print(f"  {args.name} {test['name']}: known failure: {test['problem']}")
        else:
            failed += 1
            if is_known:
                test["problem"] += f" (marked known but not named in {args.known_list})"
            print(f"  {args.name} {test['name']}: FAILED: {test['problem']}")
            failures.append(f"test {test['name']}: {test['problem']}")
    for problem in extra:
        failed += 1
        print(f"  {args.name}: FAILED: {problem}")
        failures.append(f"run: {problem}")
    if failed:
        print(f"  {args.name}: log in {run_dir}")
    (run_dir / "failures").write_text("".join(f"{line}\n" for line in failures))
    (run_dir / "counts").write_text(f"{passed} {failed} {known_failed}\n")
    return 1 if failed else 0


def total(args):
    root = Path(args.dir)
    passed = failed = known_failed = 0
    for suite in args.suites:
        variants_file = root / suite / "variants"
        variants = variants_file.read_text().split() if variants_file.exists() else []
        if not variants:
            failed += 1
            print(f"{suite}: FAILED: suite did not start")
        for variant in variants:
            counts = root / suite / variant / "counts"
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


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    one = commands.add_parser("run")
    one.add_argument("--dir", required=True)
    one.add_argument("--name", required=True)
    one.add_argument("--known", default="")
    one.add_argument("--known-list", default="")
    every = commands.add_parser("total")
    every.add_argument("--dir", required=True)
    every.add_argument("suites", nargs="*")
    args = parser.parse_args()
    return run(args) if args.command == "run" else total(args)


if __name__ == "__main__":
    sys.exit(main())
