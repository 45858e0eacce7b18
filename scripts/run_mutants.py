#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of the tree and runs its catching test."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
UNITS_FILE = "dv/mutants/units.txt"
WORK = "build/mutants"
SKIPPED = shutil.ignore_patterns(".git", "build", "__pycache__")


def copy_tree(target):
    if os.path.isdir(target):
        shutil.rmtree(target)
    shutil.copytree(".", target, ignore=SKIPPED, symlinks=True)


def run_test(tree, test):
    """Runs one test in a tree and returns the runner's status and detail."""
    log = os.path.join(tree, "mutant_run.log")
    with open(log, "w") as handle:
        subprocess.run([sys.executable, "scripts/run_tests.py", "--filter", f"^{re.escape(test)}$",
                        "--jobs", "1"], cwd=tree, stdout=handle, stderr=subprocess.STDOUT,
                       stdin=subprocess.DEVNULL)
    results = os.path.join(tree, "build/test/results.tsv")
    if not os.path.isfile(results):
        return "NO-RESULT", f"see {log}"
    with open(results) as handle:
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if fields[0] == test:
                return fields[1], fields[3] if len(fields) > 3 else ""
    return "NO-RESULT", f"test {test} not found"


def apply(tree, row):
    path = os.path.join(tree, row["file"])
    if not os.path.isfile(path):
        return f"{row['file']} is gone"
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old text"]:
        return f"old text not found at {row['file']}:{number}"
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new text"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None


def verdict(status, detail):
    if status == "BUILD-ERROR":
        return "build-error"
    if detail.startswith("timeout"):
        return "timeout"
    if status in ("FAIL", "KNOWN-FAIL"):
        return "killed"
    if status in ("PASS", "UNEXPECTED-PASS"):
        return "survived"
    return "no-result"


def run_row(row, baseline):
    test = row["catching test"]
    if test in ("", "-"):
        return row, "no-test", "no catching test in the table"
    if baseline.get(test) != "PASS":
        return row, "invalid", f"{test} does not pass on the unchanged tree"
    tree = os.path.join(WORK, row["id"])
    copy_tree(tree)
    problem = apply(tree, row)
    if problem:
        return row, "not-applied", problem
    status, detail = run_test(tree, test)
    return row, verdict(status, detail), detail


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", help=f"comma-separated units to run (default: {UNITS_FILE})")
    parser.add_argument("--ids", help="comma-separated mutant ids to run")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 1) // 4))
    args = parser.parse_args()

    if not os.path.isfile(TABLE):
        sys.exit(f"run_mutants: {TABLE} does not exist")
    with open(TABLE) as handle:
        raw = [line.rstrip("\n").split("\t") for line in handle if line.strip()]
    header, rows = raw[0], [dict(zip(raw[0], fields)) for fields in raw[1:]]
    if header[:8] != ["id", "unit", "file", "line", "old text", "new text", "catching test",
                      "status"]:
        sys.exit(f"run_mutants: unexpected header in {TABLE}")

    if args.units:
        enabled = set(args.units.split(","))
    elif os.path.isfile(UNITS_FILE):
        with open(UNITS_FILE) as handle:
            enabled = {line.split("#")[0].strip() for line in handle} - {""}
    else:
        enabled = set()
    rows = [row for row in rows if row["unit"] in enabled]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    if not rows:
        print("run_mutants: no rows of an enabled unit")
        print("0 killed, 0 not killed")
        sys.exit(1)

    # Every catching test must pass before its mutants count
    os.makedirs(WORK, exist_ok=True)
    baseline = {}
    tests = sorted({row["catching test"] for row in rows} - {"", "-"})
    base_tree = os.path.join(WORK, "baseline")
    copy_tree(base_tree)
    for test in tests:
        baseline[test], _ = run_test(base_tree, test)
        print(f"baseline {test}: {baseline[test]}", flush=True)

    results = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for row, outcome, detail in pool.map(lambda row: run_row(row, baseline), rows):
            waived = row["status"].startswith("waived")
            note = " (waived)" if waived and outcome != "killed" else ""
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {outcome}{note}"
                  + (f": {detail}" if detail and outcome != "killed" else ""), flush=True)
            results.append((row, outcome, waived))

    with open(os.path.join(WORK, "results.tsv"), "w") as handle:
        for row, outcome, waived in results:
            handle.write(f"{row['id']}\t{outcome}\t{'waived' if waived else ''}\n")
    killed = sum(outcome == "killed" for _, outcome, _ in results)
    failing = [row for row, outcome, waived in results if outcome != "killed" and not waived]
    print(f"{killed} killed, {len(results) - killed} not killed")
    sys.exit(1 if failing else 0)


if __name__ == "__main__":
    main()
