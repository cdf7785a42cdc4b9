import os
import re
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

TABLE = Path(__file__).with_name("mutants.rst")
WAIVERS = Path(__file__).with_name("waivers.rst")
KNOWN_ISSUES = Path("doc/known_issues.rst")
MAX_WAIVED = 2
WORK = Path("build/mutants")
FIELDS = ["kind", "place", "operator", "old", "new", "test"]
PROOFS = Path("dv/mutants/equiv")
PROOF_TIMEOUT = int(os.environ.get("MUTANT_PROOF_TIMEOUT", "1800"))
MODE = "sim"  # the simulator of record
ENDED_EARLY = "the simulation ended prematurely"  # cocotb, when a run stops inside a test


def read_rows(table=TABLE, fields=FIELDS, prefix="M"):
    # One row per list-table entry whose first cell is PREFIX and a number.
    rows = []
    lines = table.read_text().splitlines()
    for index, line in enumerate(lines):
        match = re.match(rf"^   \* - ({prefix}\d+)$", line)
        if match:
            values = [re.sub(r"^     - (``)?|(``)?$", "", lines[index + 1 + k])
                      for k in range(len(fields))]
            rows.append(dict(zip(fields, values), name=match.group(1)))
    return rows


def copy_tree(destination):
    subprocess.run(["rm", "-rf", str(destination)], check=True)
    destination.mkdir(parents=True)
    files = subprocess.run(["git", "ls-files", "-z"], capture_output=True, check=True).stdout
    packed = subprocess.run(["tar", "--null", "-T", "-", "-cf", "-"], input=files,
                            capture_output=True, check=True).stdout
    subprocess.run(["tar", "-xf", "-", "-C", str(destination)], input=packed, check=True)


def write_original(tree, path):
    # The unmutated unit goes beside the mutant under a name of its own, so
    # that a proof can instantiate both.
    source = tree / path
    module = source.stem
    text = re.sub(rf"^module {module}\b", f"module {module}_original", source.read_text(),
                  count=1, flags=re.MULTILINE)
    original = tree / "build/equiv" / f"{module}_original.v"
    original.parent.mkdir(parents=True, exist_ok=True)
    original.write_text(text)


def run_proof(tree, name):
    # An equivalence proof of the mutant against the unmutated unit. Only a
    # proof that ends in PASS counts; a counterexample means the mutant
    # differs, and anything else leaves the row not run.
    script = PROOFS / f"{name}.sby"
    work = tree / "build/equiv" / name
    if not (tree / script).exists():
        return "not run", f"no proof {script}"
    with open(tree / "mutant.log", "w") as log:
        run = subprocess.run(["timeout", "-k", "10", str(PROOF_TIMEOUT), "sby", "-f", "-d",
                              str(work.resolve()), script.name],
                             cwd=tree / script.parent, stdout=log, stderr=subprocess.STDOUT)
    if run.returncode in (124, 137):
        return "not run", f"proof stopped at its {PROOF_TIMEOUT} s limit"
    status = (work / "status").read_text().split() if (work / "status").exists() else []
    status = status[0] if status else "ERROR"
    if status == "PASS":
        text = (tree / script).read_text()
        depth = re.search(r"^depth (\d+)$", text, re.MULTILINE)
        bounded = re.search(r"^mode bmc$", text, re.MULTILINE)
        return "proved", f"bounded, depth {depth.group(1)}" if bounded and depth else "unbounded"
    if status == "FAIL":
        return "differs", f"counterexample in {script.name}"
    return "not run", f"proof ended {status}"


def parse_test(test):
    # SUITE[.VARIANT]:CASE, as in unit-lbk.small:rise_hold
    target, _, case = test.partition(":")
    suite, _, variant = target.partition(".")
    return suite, variant, case


def run_test(tree, test):
    if test.startswith("proof:"):
        return run_proof(tree, test.partition(":")[2])
    suite, variant, case = parse_test(test)
    if not case:
        return "not run", f"{test} names no test case"

    # The filter is a search over module.test, so it is anchored on both
    # sides to keep test_x from also running test_x_long. STOP_AT_ERROR ends
    # the simulation at its first assertion error, and make stops after the
    # first variant that fails.
    command = ["make", "--no-print-directory", suite, f"MODE={MODE}", "STOP_AT_ERROR=1",
               f"TESTCASE=\\.{case}\\b"]
    if variant:
        command.append(f"VARIANTS={variant}")
    with open(tree / "mutant.log", "w") as log:
        subprocess.run(command, cwd=tree, stdout=log, stderr=subprocess.STDOUT)

    runs = [path.parent for path in
            sorted((tree / "build" / MODE / suite).glob(f"{variant or '*'}/counts"))]
    if not runs:
        return "not run", "no results"
    ran = False
    for run in runs:
        failures = (run / "failures").read_text().splitlines()
        results = run / "results.xml"
        names = ({entry.get("name") for entry in ElementTree.parse(results).getroot().iter("testcase")}
                 if results.exists() else set())
        # A variant whose test module lacks the named case runs nothing.
        if not names and failures == ["run: no test ran"]:
            continue
        ran = ran or case in names
        problem = next((line for line in failures if not line.startswith(f"test {case}: ")), None)
        if problem:
            return "not run", problem
        failure = next((line for line in failures if line.startswith(f"test {case}: ")), None)
        if failure and ENDED_EARLY in failure:
            # A simulation that ends in the middle of the case is a kill only
            # when the simulator reported an error, because a crash or a
            # wall-clock stop ends it the same way.
            errors = (run / "errors.txt").read_text().split("\n") if (run / "errors.txt").exists() else [""]
            if not errors[0].strip():
                return "not run", "the simulation ended early with no error reported"
            return "killed", f"test {case}: {errors[0].partition(' ')[2]}"
        if failure:
            return "killed", failure
    if not ran:
        return "not run", f"no test named {case} ran"
    return "passed", ""


def main():
    rows = read_rows()
    if not rows:
        print("no mutants in dv/mutants/mutants.rst")
        return 1
    # MUTANT_ROWS=M021,M031 runs those rows alone, for a quick look at them.
    chosen = [name for name in os.environ.get("MUTANT_ROWS", "").split(",") if name]
    if chosen:
        rows = [row for row in rows if row["name"] in chosen]

    waived = set(re.findall(r"^   \* - (M\d+)$", WAIVERS.read_text(), re.MULTILINE))
    if len(waived) > MAX_WAIVED:
        print(f"{len(waived)} waivers, at most {MAX_WAIVED} are allowed")
        return 1

    # The unmutated tree must pass each test, or a failure proves nothing.
    # Baselines and rows share one pool, so that a row does not wait for the
    # slowest baseline. A row whose baseline fails is then reported as not run.
    jobs = int(os.environ.get("MUTANT_JOBS", os.cpu_count() or 1))
    tests = sorted({row["test"] for row in rows})

    proof_places = {row["test"]: row["place"].rsplit(":", 1)[0] for row in rows
                    if row["test"].startswith("proof:")}

    def run_baseline(test):
        tree = WORK / ("baseline-" + test.replace(":", "-"))
        copy_tree(tree)
        if test in proof_places:
            if not (tree / proof_places[test]).exists():
                return "not run", "line gone"
            write_original(tree, proof_places[test])
        return run_test(tree, test)

    def run_row(row):
        tree = WORK / row["name"]
        copy_tree(tree)
        path, line = row["place"].rsplit(":", 1)
        source = (tree / path).read_text().splitlines(keepends=True) if (tree / path).exists() else []
        # Edits above the drawn line move it, so the line is found again by
        # its text, nearest to where it was drawn.
        matches = [index for index, text in enumerate(source)
                   if text.split("//")[0].strip() == row["old"]]
        number = min(matches, key=lambda index: abs(index - (int(line) - 1))) if matches else -1
        if matches:
            if row["test"].startswith("proof:"):
                write_original(tree, path)
            indent = source[number][:len(source[number]) - len(source[number].lstrip())]
            source[number] = indent + row["new"] + "\n"
            (tree / path).write_text("".join(source))
            status, detail = run_test(tree, row["test"])
            if status == "proved":
                return "equivalent", f"to the unmutated unit ({detail})"
            if status == "differs":
                return "survived", f"not equivalent ({detail}), needs a test"
            return ("survived" if status == "passed" else status), detail
        return "not run", "line gone"

    # The proofs take minutes where a case takes seconds, so they start first.
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        baseline_runs = {}
        row_runs = {}
        for proofs in (True, False):
            for test in tests:
                if test.startswith("proof:") == proofs:
                    baseline_runs[test] = pool.submit(run_baseline, test)
            for row in rows:
                if row["test"].startswith("proof:") == proofs:
                    row_runs[row["name"]] = pool.submit(run_row, row)
        baseline_outcomes = {test: run.result() for test, run in baseline_runs.items()}
        outcomes = [row_runs[row["name"]].result() for row in rows]
    baseline = {test: baseline_outcomes[test][0] in ("passed", "proved") for test in tests}
    for test in tests:
        status, detail = baseline_outcomes[test]
        print(f"baseline {test}: " + ("passes" if baseline[test] else f"FAILS ({status}: {detail})"))
    outcomes = [outcome if baseline[row["test"]] else ("not run", "baseline fails")
                for row, outcome in zip(rows, outcomes)]

    # A survivor named in the known issues is reported as such and does not
    # fail the target, as for tests. It still counts as a survivor, and it
    # counts against the limit of waivers together with the waived rows.
    listed = KNOWN_ISSUES.read_text() if KNOWN_ISSUES.exists() else ""
    tally = {"killed": 0, "survived": 0, "equivalent": 0, "waived": 0, "not run": 0}
    known = set()
    for row, (status, detail) in zip(rows, outcomes):
        if status == "survived" and row["name"] in waived:
            status, detail = "waived", "equivalent, see waivers.rst"
        if status == "survived" and re.search(rf"\bMutant {row['name']}\b", listed):
            known.add(row["name"])
            detail = "listed in the known issues"
        tally[status] += 1
        label = "proved equivalent" if status == "equivalent" else status
        print(f"{row['name']} {row['place']} {row['operator']}: {label} {detail}".rstrip())
    print(f"{tally['killed']} killed, {tally['survived']} survived ({len(known)} of them listed as known), "
          f"{tally['equivalent']} proved equivalent, {tally['waived']} waived, "
          f"{tally['not run']} not run")
    excused = waived | known
    if len(excused) > MAX_WAIVED:
        print(f"{len(excused)} rows waived or listed as known ({', '.join(sorted(excused))}), "
              f"at most {MAX_WAIVED} are allowed")
        return 1
    settled = tally["killed"] + tally["equivalent"] + tally["waived"] + len(known)
    return 0 if settled == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
