#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of the tree and runs tests on it."""

import argparse
import concurrent.futures
import glob
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

TABLE = "dv/mutants/mutants.tsv"
UNITS_FILE = "dv/mutants/units.txt"
WATCHDOGS = "dv/mutants/watchdogs.txt"
WORK = "build/mutants"
SKIPPED = shutil.ignore_patterns(".git", "build", "__pycache__")
COLUMNS = ["id", "unit", "file", "line", "old text", "new text", "catching test", "status"]


def copy_tree(target):
    """Copies the tree without its builds, and shares the compiler cache of the tree.

    A mutant changes one line, so most of the C++ that Verilator writes for a copy is the
    same as for the unchanged tree and comes out of the cache, which make test also fills
    when it runs with OBJCACHE=ccache.
    """
    if os.path.isdir(target):
        shutil.rmtree(target)
    shutil.copytree(".", target, ignore=SKIPPED, symlinks=True)
    set_watchdogs(target, read_watchdogs())
    cache = os.path.abspath(os.path.join("build", "ccache"))
    os.makedirs(cache, exist_ok=True)
    os.makedirs(os.path.join(target, "build"))
    os.symlink(cache, os.path.join(target, "build", "ccache"))


def read_watchdogs():
    """Cycle limit of each test in the watchdog list."""
    limits = {}
    if os.path.isfile(WATCHDOGS):
        with open(WATCHDOGS) as handle:
            for line in handle:
                fields = line.split("#")[0].split()
                if len(fields) == 2:
                    limits[fields[0]] = int(fields[1])
    return limits


def set_watchdogs(tree, limits):
    """Gives the tests of the watchdog list their cycle limit in a copy's test lists.

    The testbench defaults allow far more cycles than a test needs, so a mutant that
    hangs a slow testbench would reach the wall-clock limit first, which is no kill.
    """
    for path in glob.glob(os.path.join(tree, "dv/**/tests.txt"), recursive=True):
        with open(path) as handle:
            lines = handle.read().split("\n")
        changed = False
        for index, line in enumerate(lines):
            fields = line.split()
            if fields and fields[0] in limits:
                fields = [field for field in fields if not field.startswith("+max_cycles=")]
                lines[index] = " ".join(fields + [f"+max_cycles={limits[fields[0]]}"])
                changed = True
        if changed:
            with open(path, "w") as handle:
                handle.write("\n".join(lines))


def run_tests(tree, tests, wrap, jobs):
    """Runs tests in a tree and returns each test's runner status and detail."""
    log = os.path.join(tree, "mutant_run.log")
    pattern = "^(" + "|".join(re.escape(test) for test in tests) + ")$"
    command = wrap + [sys.executable, "scripts/run_tests.py", "--filter", pattern,
                      "--jobs", str(jobs)]
    # Every object goes through ccache, not only the run-time library
    env = dict(os.environ, OBJCACHE="ccache", CCACHE_NOHASHDIR="1",
               CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,include_file_ctime")
    with open(log, "w") as handle:
        subprocess.run(command, cwd=tree, stdout=handle, stderr=subprocess.STDOUT,
                       stdin=subprocess.DEVNULL, env=env)
    found = {test: ("NO-RESULT", f"test {test} not found, see {log}") for test in tests}
    results = os.path.join(tree, "build/test/results.tsv")
    if os.path.isfile(results):
        with open(results) as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                if fields[0] in found:
                    found[fields[0]] = (fields[1], fields[3] if len(fields) > 3 else "")
    return found


def old_text_problem(path, row):
    """Why the row's old text is not at its line of a file, or None."""
    if not os.path.isfile(path):
        return f"{row['file']} is gone"
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old text"]:
        return None
    moved = [str(index + 1) for index, text in enumerate(lines) if text.strip() == row["old text"]]
    where = f", but it is at line {', '.join(moved)}" if moved else ", nor anywhere in the file"
    return f"old text not found at {row['file']}:{number}{where}"


def apply(tree, row):
    path = os.path.join(tree, row["file"])
    problem = old_text_problem(path, row)
    if problem:
        return problem
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new text"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None


def prove(row, timeout):
    """Runs the row's eqy proof of its whole module against the mutant copy."""
    template = os.path.join(os.path.dirname(TABLE), row["id"] + ".eqy")
    if not os.path.isfile(template):
        return "no-proof", f"{template} does not exist"
    tree = os.path.join(WORK, row["id"])
    copy_tree(tree)
    problem = apply(tree, row)
    if problem:
        return "not-applied", problem
    with open(template) as handle:
        text = handle.read()
    config = os.path.join(tree, "proof.eqy")
    with open(config, "w") as handle:
        handle.write(text.replace("{gold}", os.path.abspath(".")).replace(
            "{gate}", os.path.abspath(tree)))
    workdir = os.path.join(tree, "proof")
    log = os.path.join(tree, "proof.log")
    with open(log, "w") as handle:
        try:
            result = subprocess.run(["eqy", "-f", "-j", "2", "-d", workdir, config], stdout=handle,
                                    stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                    timeout=timeout)
            code = result.returncode
        except FileNotFoundError:
            return "proof-failed", "eqy is not installed"
        except subprocess.TimeoutExpired:
            return "proof-failed", f"eqy timed out after {timeout} s, see {log}"
    if code == 0 and os.path.isfile(os.path.join(workdir, "PASS")):
        return "equivalent", f"proved by eqy, see {log}"
    return "proof-failed", f"eqy exit {code}, see {log}"


def verdict(status, detail):
    """Outcome of one test on a mutant. A build error or a time-out is no kill."""
    if status == "BUILD-ERROR":
        return "build-error"
    if detail.startswith("timeout"):
        return "timeout"
    if status in ("FAIL", "KNOWN-FAIL"):
        return "killed"
    if status in ("PASS", "UNEXPECTED-PASS"):
        return "survived"
    return "no-result"


def read_lists(pattern):
    """Test name, file list and known reason of every test in the matching lists, in order."""
    tests = []
    for path in sorted(glob.glob(pattern, recursive=True)):
        known = None
        with open(path) as handle:
            for line in handle:
                text = line.strip()
                if text.startswith("#KNOWN"):
                    known = text
                    continue
                fields = text.split()
                if len(fields) >= 2 and not fields[0].startswith("#"):
                    tests.append((fields[0], fields[1], known, path))
                known = None
    return tests


def unit_dirs(unit):
    """Test folders of a unit: dv/unit/<unit> and dv/unit/<unit>_<variant>."""
    return [path for path in sorted(glob.glob("dv/unit/*/"))
            if re.fullmatch(re.escape(unit) + r"(_\w+)?", os.path.basename(path.rstrip("/")))]


def unit_suite(unit):
    """Tests of a unit that are expected to pass, in list order."""
    tests = []
    for folder in unit_dirs(unit):
        tests += [name for name, _, known, _ in read_lists(os.path.join(folder, "tests.txt"))
                  if not known]
    return tests


def settled(row):
    """Waived rows and rows proved equivalent are reported, not run."""
    for mark in ("waived", "equivalent"):
        if row["status"].startswith(mark) or f"; {mark}" in row["status"]:
            return mark
    return None


def judge(row, tests, found, baseline):
    """Outcome of a row from its tests' results on the mutant and on the unchanged tree."""
    invalid = [test for test in tests if baseline.get(test) != "PASS"]
    valid = [test for test in tests if test not in invalid]
    outcomes = {test: verdict(*found[test]) for test in valid}
    killers = [test for test in valid if outcomes[test] == "killed"]
    if killers:
        return "killed", " ".join(killers)
    if not valid:
        return "invalid", f"{' '.join(invalid)} does not pass on the unchanged tree"
    for outcome in ("build-error", "timeout", "no-result"):
        hit = [test for test in valid if outcomes[test] == outcome]
        if hit:
            return outcome, f"{hit[0]}: {found[hit[0]][1]}"
    note = f" ({' '.join(invalid)} invalid on the unchanged tree)" if invalid else ""
    return "survived", f"{len(valid)} tests passed{note}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", help=f"comma-separated units to run (default: {UNITS_FILE})")
    parser.add_argument("--ids", help="comma-separated mutant ids to run")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 1) // 4))
    parser.add_argument("--test-jobs", type=int, default=1,
                        help="jobs of each build and test run inside a copy")
    parser.add_argument("--test-filter",
                        help="with --all-tests, only the unit tests whose name matches this regex")
    parser.add_argument("--unit-only", action="store_true",
                        help="fail a row whose catching test is not a unit test")
    parser.add_argument("--all-tests", action="store_true",
                        help="run every unit test of the row's unit, not only its catching test")
    parser.add_argument("--prove", action="store_true",
                        help="run the eqy proof of every row that the table says is equivalent")
    parser.add_argument("--proof-timeout", type=int, default=3600)
    parser.add_argument("--wrap", default="",
                        help="command put in front of every test run, such as a slot wrapper")
    args = parser.parse_args()
    wrap = shlex.split(args.wrap)
    start = time.monotonic()

    if not os.path.isfile(TABLE):
        sys.exit(f"run_mutants: {TABLE} does not exist")
    with open(TABLE) as handle:
        raw = [line.rstrip("\n").split("\t") for line in handle if line.strip()]
    header, rows = raw[0], [dict(zip(raw[0], fields)) for fields in raw[1:]]
    if header[:8] != COLUMNS:
        sys.exit(f"run_mutants: unexpected header in {TABLE}")

    if args.units:
        enabled = set(args.units.split(","))
    elif os.path.isfile(UNITS_FILE):
        with open(UNITS_FILE) as handle:
            enabled = {line.split("#")[0].strip() for line in handle} - {""}
    else:
        enabled = set()
    unknown = enabled - {row["unit"] for row in rows}
    if unknown:
        sys.exit(f"run_mutants: no rows of unit {', '.join(sorted(unknown))} in {TABLE}")
    rows = [row for row in rows if row["unit"] in enabled]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    if not rows:
        print("run_mutants: no rows of an enabled unit")
        print("0 killed, 0 not killed")
        sys.exit(1)

    # A row whose old text is not at its line fails the run before anything builds
    results = []
    for row in list(rows):
        problem = old_text_problem(row["file"], row)
        if problem:
            print(f"ERROR {row['id']} {row['unit']} not-applied: {problem}", file=sys.stderr,
                  flush=True)
            results.append((row, "not-applied", problem))
            rows.remove(row)

    listed = {name: (filelist, path) for name, filelist, _, path in read_lists("dv/**/tests.txt")}
    plan = {}
    proofs = []
    for row in list(rows):
        if args.prove and settled(row) == "equivalent":
            proofs.append(row)
            rows.remove(row)
            continue
        if settled(row):
            results.append((row, settled(row), row["status"]))
            rows.remove(row)
            continue
        if args.all_tests:
            tests = [test for test in unit_suite(row["unit"])
                     if not args.test_filter or re.search(args.test_filter, test)]
            if not tests:
                results.append((row, "no-test", f"no unit test list for {row['unit']}"))
                rows.remove(row)
                continue
        elif row["catching test"] in ("", "-"):
            results.append((row, "no-test", "no catching test in the table"))
            rows.remove(row)
            continue
        else:
            tests = [row["catching test"]]
            origin = listed.get(tests[0], (None, ""))[1]
            if tests[0] not in listed:
                results.append((row, "no-test", f"{tests[0]} is in no tests.txt"))
                rows.remove(row)
                continue
            if args.unit_only and not origin.startswith("dv/unit/"):
                results.append((row, "not-unit", f"{tests[0]} is not a unit test"))
                rows.remove(row)
                continue
        plan[row["id"]] = tests

    # Every test must pass on an unchanged tree before its mutants count. Baselines
    # and mutants each run in a tree of their own. The baselines are queued first.
    os.makedirs(WORK, exist_ok=True)
    tests = sorted({test for names in plan.values() for test in names})
    filelists = sorted({listed[test][0] for test in tests})

    def run_baseline(filelist):
        tree = os.path.join(WORK, "baseline_" + os.path.splitext(os.path.basename(filelist))[0])
        copy_tree(tree)
        mine = [test for test in tests if listed[test][0] == filelist]
        found = run_tests(tree, mine, wrap, args.test_jobs)
        return {test: status for test, (status, _) in found.items()}

    def run_row(row):
        # Starts once the unchanged builds of its lists are done, so it finds their
        # objects in the cache
        for filelist in sorted({listed[test][0] for test in plan[row["id"]]}):
            baselines[filelist].result()
        tree = os.path.join(WORK, row["id"])
        copy_tree(tree)
        problem = apply(tree, row)
        if problem:
            return row, None, problem
        return row, run_tests(tree, plan[row["id"]], wrap, args.test_jobs), None

    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        baselines = {filelist: pool.submit(run_baseline, filelist) for filelist in filelists}
        runs = [pool.submit(run_row, row) for row in rows]
        proved = [(row, pool.submit(prove, row, args.proof_timeout)) for row in proofs]
        baseline = {}
        for done in baselines.values():
            baseline.update(done.result())
        for test in tests:
            if baseline.get(test) != "PASS":
                print(f"baseline {test}: {baseline.get(test, 'NO-RESULT')}", flush=True)
        if tests:
            print(f"baseline: {sum(baseline.get(test) == 'PASS' for test in tests)} of "
                  f"{len(tests)} tests pass on the unchanged tree", flush=True)
        for run in concurrent.futures.as_completed(runs):
            row, found, problem = run.result()
            if problem:
                outcome, detail = "not-applied", problem
            else:
                outcome, detail = judge(row, plan[row["id"]], found, baseline)
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {outcome}: {detail}",
                  flush=True)
            results.append((row, outcome, detail))
        for row, run in proved:
            outcome, detail = run.result()
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {outcome}: {detail}",
                  flush=True)
            results.append((row, outcome, detail))

    order = {row_id: index for index, row_id in enumerate(sorted(r["id"] for r, _, _ in results))}
    results.sort(key=lambda item: order[item[0]["id"]])
    with open(os.path.join(WORK, "results.tsv"), "w") as handle:
        for row, outcome, detail in results:
            handle.write(f"{row['id']}\t{row['unit']}\t{outcome}\t{detail}\n")
    for row, outcome, detail in results:
        if outcome in ("waived", "equivalent", "no-test", "not-unit", "not-applied"):
            print(f"{row['id']} {row['unit']} {outcome}: {detail}")
    killed = sum(outcome == "killed" for _, outcome, _ in results)
    settled_rows = sum(outcome in ("waived", "equivalent") for _, outcome, _ in results)
    failing = [row for row, outcome, _ in results
               if outcome not in ("killed", "waived", "equivalent")]
    print(f"run_mutants: {time.monotonic() - start:.0f} s")
    print(f"{killed} killed, {settled_rows} waived or proved equivalent, "
          f"{len(failing)} not killed")
    sys.exit(1 if failing else 0)


if __name__ == "__main__":
    main()
