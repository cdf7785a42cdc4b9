#!/usr/bin/env python3

import os
import re
import subprocess
import sys
import time

MODEL_DIR = os.path.dirname(os.path.abspath(__file__))
BUILD = os.path.join(os.environ.get("BUILD", "build"), "model", "counterexamples")
LIMIT = int(os.environ.get("MODEL_LIMIT", "300"))
THREADS = os.environ.get("MODEL_THREADS", "2")

# name, model, constant changes, expected error (one of several for the
# pipeline, whose first error depends on the order of its threads)
CASES = [
    ("C1", "twt_pairing", {"LATE_IN_A_ROW": "true"},
     "valid result pairs t4 of another exchange"),
    ("C2", "twt_pairing", {"UP_TICKS": "6"},
     'invariant "the link is up once faults have stopped" failed'),
    ("C3", "twt_pairing", {"FORGET_EXCHANGE": "false"},
     "valid result pairs t4 of another exchange"),
    ("C4", "twt_pairing", {"WITH_FAULTS": "false", "WIN_BEFORE": "2", "WIN_AFTER": "2"},
     "exchange lost with no fault"),
    ("P", "twt_pipeline", {"BYPASS": "false"},
     ("a receive mark paired twice", "the write stage removed another mark",
      "t1 of another exchange", "two replies to one exchange passed checks 3 and 4")),
]


def variant(model, changes):
    with open(os.path.join(MODEL_DIR, model + ".m")) as handle:
        text = handle.read()
    for name, value in changes.items():
        text, count = re.subn(r"^(\s*%s\s*:\s*)[^;]+;" % name, r"\g<1>%s;" % value,
                              text, count=1, flags=re.M)
        if count != 1:
            raise SystemExit("constant %s not found in %s" % (name, model))
    return text


def run(case):
    name, model, changes, expected = case
    base = os.path.join(BUILD, name)
    with open(base + ".m", "w") as handle:
        handle.write(variant(model, changes))
    subprocess.run(["rumur", "--threads", THREADS, "--pack-state", "off",
                    "--output", base + ".c", base + ".m"], check=True)
    subprocess.run(["cc", "-std=gnu11", "-O2", "-mcx16", "-o", base, base + ".c",
                    "-lpthread"], check=True)
    start = time.time()
    try:
        result = subprocess.run([base], capture_output=True, text=True, timeout=LIMIT)
    except subprocess.TimeoutExpired:
        print("%s: FAIL, no counterexample within %d s" % (name, LIMIT))
        return False
    with open(base + ".log", "w") as handle:
        handle.write(result.stdout + result.stderr)
    if isinstance(expected, str):
        expected = (expected,)
    found = [message for message in expected if message in result.stdout]
    print("%s: %s in %.0f s, %s" % (name, "found" if found else "FAIL, not found",
                                     time.time() - start, (found or expected)[0]))
    return found and result.returncode != 0


def main():
    os.makedirs(BUILD, exist_ok=True)
    results = [run(case) for case in CASES]
    sys.exit(0 if all(results) else 1)


if __name__ == "__main__":
    main()
