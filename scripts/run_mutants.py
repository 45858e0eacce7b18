#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of the tree and runs its catching test."""

import argparse
import concurrent.futures
import glob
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


def run_tests(tree, tests):
    """Runs tests in a tree and returns each test's runner status and detail."""
    log = os.path.join(tree, "mutant_run.log")
    pattern = "^(" + "|".join(re.escape(test) for test in tests) + ")$"
    with open(log, "w") as handle:
        subprocess.run([sys.executable, "scripts/run_tests.py", "--filter", pattern,
                        "--jobs", "1"], cwd=tree, stdout=handle, stderr=subprocess.STDOUT,
                       stdin=subprocess.DEVNULL)
    found = {test: ("NO-RESULT", f"test {test} not found, see {log}") for test in tests}
    results = os.path.join(tree, "build/test/results.tsv")
    if os.path.isfile(results):
        with open(results) as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                if fields[0] in found:
                    found[fields[0]] = (fields[1], fields[3] if len(fields) > 3 else "")
    return found


def run_test(tree, test):
    return run_tests(tree, [test])[test]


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


def test_lists():
    """File list of every test in a tests.txt list."""
    lists = {}
    for path in glob.glob("dv/**/tests.txt", recursive=True):
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) >= 2 and not fields[0].startswith("#"):
                    lists[fields[0]] = fields[1]
    return lists


def unit_tests():
    """Names of the tests listed under dv/unit."""
    names = set()
    for path in glob.glob("dv/unit/**/tests.txt", recursive=True):
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if fields and not fields[0].startswith("#"):
                    names.add(fields[0])
    return names


def settled(row):
    """Waived rows and rows proved equivalent are reported, not run."""
    for mark in ("waived", "equivalent"):
        if row["status"].startswith(mark) or f"; {mark}" in row["status"]:
            return mark
    return None


def run_row(row):
    test = row["catching test"]
    if settled(row):
        return row, settled(row), row["status"]
    if test in ("", "-"):
        return row, "no-test", "no catching test in the table"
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
    parser.add_argument("--unit-only", action="store_true",
                        help="fail a row whose catching test is not a unit test")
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

    results = []
    if args.unit_only:
        units = unit_tests()
        for row in [row for row in rows if not settled(row) and row["catching test"] not in units]:
            print(f"{row['id']} {row['unit']} not-unit: {row['catching test']} is not a unit test",
                  flush=True)
            results.append((row, "not-unit"))
            rows.remove(row)

    # Every catching test must pass on an unchanged tree before its mutants
    # count. Baselines and mutants each run in a tree of their own, so they
    # all build side by side and a row is judged once its baseline is known.
    os.makedirs(WORK, exist_ok=True)
    tests = sorted({row["catching test"] for row in rows if not settled(row)} - {"", "-"})

    def run_baseline(filelist):
        tree = os.path.join(WORK, "baseline_" + os.path.splitext(os.path.basename(filelist))[0])
        copy_tree(tree)
        mine = [test for test in tests if lists[test] == filelist]
        return {test: status for test, (status, _) in run_tests(tree, mine).items()}

    lists = test_lists()
    for test in [test for test in tests if test not in lists]:
        lists[test] = "-"
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        baselines = [pool.submit(run_baseline, filelist)
                     for filelist in sorted(set(lists[test] for test in tests))]
        runs = [pool.submit(run_row, row) for row in rows]
        baseline = {}
        for done in baselines:
            baseline.update(done.result())
        for test in tests:
            print(f"baseline {test}: {baseline.get(test, 'NO-RESULT')}", flush=True)
        for run in runs:
            row, outcome, detail = run.result()
            test = row["catching test"]
            ran = outcome in ("killed", "survived", "build-error", "timeout", "no-result")
            if ran and baseline.get(test) != "PASS":
                outcome, detail = "invalid", f"{test} does not pass on the unchanged tree"
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {outcome}"
                  + (f": {detail}" if detail and outcome != "killed" else ""), flush=True)
            results.append((row, outcome))

    with open(os.path.join(WORK, "results.tsv"), "w") as handle:
        for row, outcome in results:
            handle.write(f"{row['id']}\t{outcome}\n")
    killed = sum(outcome == "killed" for _, outcome in results)
    settled_rows = sum(outcome in ("waived", "equivalent") for _, outcome in results)
    failing = [row for row, outcome in results if outcome not in ("killed", "waived", "equivalent")]
    print(f"{killed} killed, {settled_rows} waived or proved equivalent, "
          f"{len(failing)} not killed")
    sys.exit(1 if failing else 0)


if __name__ == "__main__":
    main()
