import re
import subprocess
import sys
from pathlib import Path

TABLE = Path(__file__).with_name("mutants.rst")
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
    command = ["make", "--no-print-directory", "-j4", target]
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
    baseline = {}
    for test in sorted({row["test"] for row in rows}):
        tree = WORK / ("baseline-" + test.replace(":", "-"))
        copy_tree(tree)
        baseline[test] = run_test(tree, test)[0] == "passed"
        print(f"baseline {test}: {'passes' if baseline[test] else 'FAILS'}")

    tally = {"killed": 0, "survived": 0, "not run": 0}
    for row in rows:
        status, detail = "not run", "baseline fails"
        if baseline[row["test"]]:
            tree = WORK / row["name"]
            copy_tree(tree)
            path, line = row["place"].rsplit(":", 1)
            source = (tree / path).read_text().splitlines(keepends=True) if (tree / path).exists() else []
            number = int(line) - 1
            if number < len(source) and source[number].split("//")[0].strip() == row["old"]:
                indent = source[number][:len(source[number]) - len(source[number].lstrip())]
                source[number] = indent + row["new"] + "\n"
                (tree / path).write_text("".join(source))
                status, detail = run_test(tree, row["test"])
                status = "survived" if status == "passed" else status
            else:
                detail = "line gone"
        tally[status] += 1
        print(f"{row['name']} {row['place']} {row['operator']}: {status} {detail}".rstrip())
    print(f"{tally['killed']} killed, {tally['survived']} survived, {tally['not run']} not run")
    return 0 if tally["killed"] == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
