import os
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

TABLE = Path(__file__).with_name("mutants.rst")
WAIVERS = Path(__file__).with_name("waivers.rst")
MAX_WAIVED = 2
WORK = Path("build/mutants")
FIELDS = ["kind", "place", "operator", "old", "new", "test"]


def read_rows():
    rows = []
    lines = TABLE.read_text().splitlines()
    for index, line in enumerate(lines):
        match = re.match(r"^   \* - (M\d+)$", line)
        if match:
            values = [re.sub(r"^     - (``)?|(``)?$", "", lines[index + 1 + k])
                      for k in range(len(FIELDS))]
            rows.append(dict(zip(FIELDS, values), name=match.group(1)))
    return rows


def copy_tree(destination):
    subprocess.run(["rm", "-rf", str(destination)], check=True)
    destination.mkdir(parents=True)
    files = subprocess.run(["git", "ls-files", "-z"], capture_output=True, check=True).stdout
    packed = subprocess.run(["tar", "--null", "-T", "-", "-cf", "-"], input=files,
                            capture_output=True, check=True).stdout
    subprocess.run(["tar", "-xf", "-", "-C", str(destination)], input=packed, check=True)


def run_test(tree, test):
    target, _, testcase = test.partition(":")
    command = ["make", "--no-print-directory", target]
    if testcase:
        command.append(f"TESTCASE={testcase}")
    with open(tree / "mutant.log", "w") as log:
        subprocess.run(command, cwd=tree, stdout=log, stderr=subprocess.STDOUT)
    failures = [line for path in sorted((tree / "build/sim").glob(f"{target}/*/failures"))
                for line in path.read_text().splitlines()]
    counts = list((tree / "build/sim").glob(f"{target}/*/counts"))
    if not counts:
        return "not run", "no results"
    if any(line.startswith("test ") for line in failures):
        return "killed", next(line for line in failures if line.startswith("test "))
    if failures:
        return "not run", failures[0]
    return "passed", ""


def main():
    rows = read_rows()
    if not rows:
        print("no mutants in dv/mutants/mutants.rst")
        return 1

    # The unmutated tree must pass each test, or a failure proves nothing.
    jobs = int(os.environ.get("MUTANT_JOBS", os.cpu_count() or 1))
    tests = sorted({row["test"] for row in rows})

    def run_baseline(test):
        tree = WORK / ("baseline-" + test.replace(":", "-"))
        copy_tree(tree)
        return run_test(tree, test)[0] == "passed"

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        baseline = dict(zip(tests, pool.map(run_baseline, tests)))
    for test in tests:
        print(f"baseline {test}: {'passes' if baseline[test] else 'FAILS'}")

    def run_row(row):
        if not baseline[row["test"]]:
            return "not run", "baseline fails"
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
            indent = source[number][:len(source[number]) - len(source[number].lstrip())]
            source[number] = indent + row["new"] + "\n"
            (tree / path).write_text("".join(source))
            status, detail = run_test(tree, row["test"])
            return ("survived" if status == "passed" else status), detail
        return "not run", "line gone"

    waived = set(re.findall(r"^   \* - (M\d+)$", WAIVERS.read_text(), re.MULTILINE))
    if len(waived) > MAX_WAIVED:
        print(f"{len(waived)} waivers, at most {MAX_WAIVED} are allowed")
        return 1
    tally = {"killed": 0, "survived": 0, "waived": 0, "not run": 0}
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        outcomes = list(pool.map(run_row, rows))
    for row, (status, detail) in zip(rows, outcomes):
        if status == "survived" and row["name"] in waived:
            status, detail = "waived", "equivalent, see waivers.rst"
        tally[status] += 1
        print(f"{row['name']} {row['place']} {row['operator']}: {status} {detail}".rstrip())
    print(f"{tally['killed']} killed, {tally['survived']} survived, {tally['waived']} waived, "
          f"{tally['not run']} not run")
    return 0 if tally["killed"] + tally["waived"] == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
