#!/usr/bin/env python3
"""Builds and runs every test listed in dv/**/tests.txt."""

import argparse
import concurrent.futures
import glob
import os
import re
import subprocess
import sys
import time
import zlib

import flist

TEST_DIR = "build/test"
LOG_DIR = os.path.join(TEST_DIR, "logs")
DEFAULT_TIMEOUT = 300
VERILATOR = ["verilator", "--binary", "--timing", "--assert", "--x-assign", "unique",
             "--x-initial", "unique", "--timescale", "1ns/1ps"]
WAIVERS = ["rtl/lint_waivers.vlt", "dv/tb_waivers.vlt"]
PERF_LINE = re.compile(r"^PERF\s+(\S+)\s+(\S+)\s+target\s+(>=|<=|>|<|==)\s+(\S+)\s*$")
SIMULATOR_LINE = re.compile(r"^- (\S+:\d+: Verilog \$finish|S i m u l a t i o n|Verilator:)")


class Test:
    def __init__(self, name, filelist, top, plusargs, timeout, known, origin):
        self.name = name
        self.filelist = filelist
        self.top = top
        self.plusargs = plusargs
        self.timeout = timeout
        self.known = known
        self.origin = origin
        self.status = None
        self.detail = ""
        self.seconds = 0.0
        self.perf = []


def discover():
    tests = []
    for path in sorted(glob.glob("dv/**/tests.txt", recursive=True)):
        known = None
        with open(path) as handle:
            for number, raw in enumerate(handle, 1):
                line = raw.strip()
                if line.startswith("#KNOWN"):
                    known = line[len("#KNOWN"):].strip() or "no reason given"
                    continue
                if not line or line.startswith("#"):
                    known = None
                    continue
                fields = line.split()
                if len(fields) < 3:
                    sys.exit(f"{path}:{number}: needs '<test_name> <filelist> <top> <plusargs...>'")
                timeout = DEFAULT_TIMEOUT
                plusargs = []
                for field in fields[3:]:
                    if field.startswith("timeout="):
                        try:
                            timeout = float(field[len("timeout="):])
                        except ValueError:
                            sys.exit(f"{path}:{number}: bad {field}")
                    else:
                        plusargs.append(field)
                tests.append(Test(fields[0], fields[1], fields[2], plusargs, timeout, known,
                                  f"{path}:{number}"))
                known = None
    names = {}
    for test in tests:
        if test.name in names:
            sys.exit(f"test {test.name} listed twice ({names[test.name]}, {test.origin})")
        names[test.name] = test.origin
    return tests


def build_dirs(tests):
    """One build per (file list, top), named by the top unless a top has several lists."""
    lists_of_top = {}
    for test in tests:
        lists_of_top.setdefault(test.top, set()).add(test.filelist)
    dirs = {}
    for test in tests:
        key = (test.filelist, test.top)
        if len(lists_of_top[test.top]) == 1:
            dirs[key] = os.path.join(TEST_DIR, test.top)
        else:
            stem = os.path.splitext(os.path.basename(test.filelist))[0]
            dirs[key] = os.path.join(TEST_DIR, f"{test.top}__{stem}")
    return dirs


def source_bytes(filelist):
    """Size of a build's sources and of the headers it can include, to order the builds."""
    files, incdirs, _, _ = flist.parse(filelist)
    for incdir in incdirs:
        files += glob.glob(os.path.join(incdir, "*.svh"))
    return sum(os.path.getsize(path) for path in set(files) if os.path.isfile(path))


def last_durations():
    """Run times of the previous run, to start the longest tests first."""
    path = os.path.join(TEST_DIR, "results.tsv")
    durations = {}
    if os.path.isfile(path):
        with open(path) as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                if len(fields) >= 3:
                    try:
                        durations[fields[0]] = float(fields[2])
                    except ValueError:
                        pass
    return durations


def build(key, directory, jobs):
    filelist, top = key
    log_path = os.path.join(LOG_DIR, "build_" + os.path.basename(directory) + ".log")
    _, _, _, missing = flist.parse(filelist)
    if missing:
        with open(log_path, "w") as log:
            log.write("missing " + " ".join(missing) + "\n")
        return key, "missing " + " ".join(missing), 0.0
    # With a job count, Verilator would also merge the C++ files into that many
    # groups, which serializes the compile, so grouping is turned off.
    command = VERILATOR + ["-j", str(jobs), "--output-groups", "0", "--top-module", top,
                           "-Mdir", directory] + WAIVERS
    command += ["-f", filelist]
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL)
    seconds = time.monotonic() - start
    if result.returncode != 0:
        return key, f"verilator exit {result.returncode}, see {log_path}", seconds
    return key, None, seconds


def seed_of(name):
    return zlib.crc32(name.encode()) % 0x7FFFFFFF + 1


def run(test, executable):
    command = [executable, "+verilator+rand+reset+2", f"+verilator+seed+{seed_of(test.name)}"]
    command += test.plusargs
    start = time.monotonic()
    try:
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.PIPE,
                                stdin=subprocess.DEVNULL, text=True, errors="replace",
                                timeout=test.timeout)
        stdout, stderr, code = result.stdout, result.stderr, result.returncode
        timed_out = False
    except subprocess.TimeoutExpired as expired:
        stdout = expired.stdout.decode(errors="replace") if expired.stdout else ""
        stderr = expired.stderr.decode(errors="replace") if expired.stderr else ""
        code = None
        timed_out = True
    test.seconds = time.monotonic() - start
    with open(os.path.join(LOG_DIR, test.name + ".log"), "w") as log:
        log.write("$ " + " ".join(command) + "\n" + stdout + stderr)

    lines = [line.rstrip() for line in stdout.splitlines() if line.strip()]
    test.perf = [match.groups() for match in map(PERF_LINE.match, lines) if match]
    lines = [line for line in lines if not SIMULATOR_LINE.match(line)]
    failures = [line for line in lines if line.startswith("TEST FAILED")]
    failures += [line.strip() for line in stderr.splitlines() + lines
                 if line.lstrip().startswith(("%Error", "%Fatal", "[")) and "%" in line]
    if timed_out:
        passed, test.detail = False, f"timeout after {test.timeout} s"
    elif code != 0:
        passed, test.detail = False, failures[0] if failures else f"exit {code}"
    elif not lines or lines[-1] != "TEST PASSED":
        passed, test.detail = False, "last line is not TEST PASSED"
    else:
        passed = True
    if test.known:
        test.status = "UNEXPECTED-PASS" if passed else "KNOWN-FAIL"
    else:
        test.status = "PASS" if passed else "FAIL"
    return test


def meets(value, operator, target):
    value, target = float(value), float(target)
    return {">=": value >= target, "<=": value <= target, ">": value > target,
            "<": value < target, "==": value == target}[operator]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--filter", help="run tests whose name matches this regex")
    parser.add_argument("--list", action="store_true", help="list the tests and stop")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()

    tests = discover()
    if args.filter:
        tests = [test for test in tests if re.search(args.filter, test.name)]
    if args.list:
        for test in tests:
            known = f"  #KNOWN {test.known}" if test.known else ""
            print(f"{test.name} {test.filelist} {test.top} {' '.join(test.plusargs)}{known}")
        return
    os.makedirs(LOG_DIR, exist_ok=True)
    if not tests:
        print("no test selected")
        print("0 passed, 0 failed")
        sys.exit(1)

    # Builds, largest first, and each build's tests as soon as it is done. Most
    # builds end in one large C++ file that compiles alone, so we run several
    # builds side by side with a few compile jobs each.
    dirs = build_dirs(tests)
    count = {key: sum((test.filelist, test.top) == key for test in tests) for key in dirs}
    order = sorted(dirs.items(), key=lambda item: (-source_bytes(item[0][0]), -count[item[0]]))
    durations = last_durations()
    cpus = os.cpu_count() or 1
    build_jobs = max(1, min(len(dirs), cpus // 2))
    compile_jobs = max(2, 2 * cpus // build_jobs)
    with concurrent.futures.ThreadPoolExecutor(build_jobs) as builders, \
            concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as runners:
        builds = [builders.submit(build, *item, compile_jobs) for item in order]
        runs = []
        for done in concurrent.futures.as_completed(builds):
            key, error, seconds = done.result()
            mine = [test for test in tests if (test.filelist, test.top) == key]
            if error:
                print(f"BUILD-ERROR {key[1]} ({key[0]}): {error}", flush=True)
                for test in mine:
                    test.status = "BUILD-ERROR"
                    test.detail = error
                    print(f"{test.status:15} {test.name}: {test.detail}", flush=True)
                continue
            print(f"BUILT {key[1]} ({key[0]}) in {seconds:.0f} s", flush=True)
            mine.sort(key=lambda test: -durations.get(test.name, test.timeout))
            executable = os.path.join(dirs[key], "V" + key[1])
            runs += [runners.submit(run, test, executable) for test in mine]
        for future in concurrent.futures.as_completed(runs):
            test = future.result()
            detail = f": {test.detail}" if test.detail else ""
            print(f"{test.status:15} {test.name} ({test.seconds:.1f} s){detail}", flush=True)

    # Figures
    figures = [(test.name, perf) for test in tests for perf in test.perf]
    if figures:
        with open(os.path.join(TEST_DIR, "perf.txt"), "w") as handle:
            for name, (figure, value, operator, target) in figures:
                verdict = "met" if meets(value, operator, target) else "MISSED"
                line = f"PERF {figure} {value} target {operator} {target} {verdict} ({name})"
                handle.write(line + "\n")
                print(line)

    with open(os.path.join(TEST_DIR, "results.tsv"), "w") as handle:
        for test in tests:
            handle.write(f"{test.name}\t{test.status}\t{test.seconds:.1f}\t{test.detail}\n")

    known = [test for test in tests if test.status in ("KNOWN-FAIL", "UNEXPECTED-PASS")]
    if known:
        print("known issues:")
        for test in known:
            print(f"    {test.status} {test.name}: {test.known}")
    # A listed known failure does not fail the run, so it is counted apart
    passed = sum(test.status in ("PASS", "UNEXPECTED-PASS") for test in tests)
    known_failed = sum(test.status == "KNOWN-FAIL" for test in tests)
    failed = len(tests) - passed - known_failed
    unexpected = [test for test in tests if test.status in ("FAIL", "BUILD-ERROR")]
    if known_failed:
        print(f"{known_failed} known failures, listed above")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if unexpected else 0)


if __name__ == "__main__":
    main()
