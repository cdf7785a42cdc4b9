import os
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "dv"))
sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "dv" / "mutants"))

from results import task_label  # noqa: E402
from run import copy_tree, read_rows  # noqa: E402

TABLE = Path(__file__).with_name("planted.rst")
WORK = Path("build/planted")
FIELDS = ["file", "old", "new", "task"]


def plant(tree, row):
    source = tree / row["file"]
    if not source.exists():
        return f"no file {row['file']}"
    lines = source.read_text().splitlines(keepends=True)
    matches = [index for index, text in enumerate(lines)
               if text.split("//")[0].strip() == row["old"]]
    if len(matches) != 1:
        return f"old text found {len(matches)} times in {row['file']}"
    line = lines[matches[0]]
    indent = line[:len(line) - len(line.lstrip())]
    lines[matches[0]] = indent + row["new"] + "\n"
    source.write_text("".join(lines))
    return None


def run_row(row):
    tree = WORK / row["name"]
    label = task_label(row["task"])
    copy_tree(tree)
    problem = plant(tree, row)
    if problem:
        return False, problem, []

    known = tree / "doc/known_issues.rst"
    known.write_text(known.read_text()
                     + f"\n- ``{label}`` may end in TIMEOUT (entry of the planted-fault copy).\n")

    with open(tree / "planted.log", "w") as log:
        run = subprocess.run(["make", "--no-print-directory", "formal",
                              f"FORMAL_TASKS={row['task']}"],
                             cwd=tree, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        log.write(run.stdout)
    lines = [line for line in run.stdout.splitlines() if line.startswith("formal: ")]
    result = tree / "build/formal" / f"{row['task']}.result"
    fields = result.read_text().split() if result.exists() else []
    status = fields[0] if fields else "no result"
    if run.returncode == 0:
        return False, f"make formal passed with the fault ({status})", lines
    if status != "FAIL":
        return False, f"the task ended {status}, not in a counterexample", lines
    if not any(line.startswith(f"formal: {label}: FAILED: FAIL ") for line in lines):
        return False, "make formal did not name the task as failed", lines
    return True, "counterexample, make formal failed", lines


def main():
    rows = read_rows(TABLE, FIELDS, "P")
    if not rows:
        print(f"no rows in {TABLE}")
        return 1
    jobs = len(os.sched_getaffinity(0))
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        outcomes = list(pool.map(run_row, rows))

    failed = 0
    for row, (caught, detail, lines) in zip(rows, outcomes):
        for line in lines:
            print(f"  {row['name']}: {line}")
        print(f"{row['name']} {row['file']} {row['task']}: {'caught' if caught else 'NOT CAUGHT'}, "
              f"{detail}")
        failed += not caught
    print(f"{len(rows) - failed} of {len(rows)} planted faults caught")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
