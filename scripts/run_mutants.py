#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of the tree and runs tests on it."""

import argparse
import concurrent.futures
import glob
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

import jobslots

TABLE = "dv/mutants/mutants.tsv"
WATCHDOGS = "dv/mutants/watchdogs.txt"
WORK = "build/mutants"
SKIPPED = shutil.ignore_patterns(".git", "build", "__pycache__")
COLUMNS = ["id", "unit", "file", "line", "old text", "new text", "catching test", "status",
           "anchor"]
OPT_FAST = None
COVERAGE = False
LONG_TESTS = set()
# How far from its stored line a row's old text may have moved
WINDOW = 300
UNIT_TESTS = "dv/unit/"


# Outcomes that pass a run, in the order of its count line. Every other outcome fails it.
SETTLED = {"killed": "killed", "waived": "waived", "equivalent": "proved equivalent",
           "proof-not-run": "proof not run in CI", "pending": "pending"}


def code_of(text):
    return text.split("//")[0].strip()


def anchor_of(lines, index, text):
    """A line near a line (0-based index) that tells apart the copies of its text, or
    an empty string where the text stands only once in the file.

    It is the nearest code line that no other line of the file repeats, either above
    the line with no copy of the text in between ("above 3: ...", three lines up) or
    else below it ("below 2: ..."). The row's line must then stand exactly that far from
    the anchor line, which tells apart a reset branch and a clear branch that set the
    same value.
    """
    codes = [code_of(line) for line in lines]
    copies = [number for number, line in enumerate(lines) if line.strip() == text]
    if len(copies) < 2:
        return ""
    low = max([number for number in copies if number < index], default=-1)
    high = min([number for number in copies if number > index], default=len(lines))
    for above in range(index - 1, low, -1):
        if codes[above] and codes.count(codes[above]) == 1:
            return f"above {index - above}: {codes[above]}"
    for below in range(index + 1, high):
        if codes[below] and codes.count(codes[below]) == 1:
            return f"below {below - index}: {codes[below]}"
    return ""


def locate(lines, row):
    """Line number of the row's old text near its stored line, or (None, problem).

    The text must stand on exactly one line within WINDOW lines of the stored one. Where
    the file held several copies when the row was drawn, the row's anchor line picks
    one, and if the anchor line is gone, repeated or at another distance the row is
    ambiguous. A row is never moved silently to a line
    further away.
    """
    stored = int(row["line"])
    hits = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old text"]]
    near = [number for number in hits if abs(number - stored) <= WINDOW]
    if not near:
        where = f", only at line {', '.join(map(str, hits))}" if hits else ""
        return None, f"gone: old text not within {WINDOW} lines of {row['file']}:{stored}{where}"
    if row["anchor"] or len(near) > 1:
        match = re.fullmatch(r"(above|below) (\d+): (.+)", row["anchor"])
        anchors = [index + 1 for index, text in enumerate(lines)
                   if match and code_of(text) == match.group(3)]
        picked = []
        if len(anchors) == 1:
            distance = int(match.group(2)) * (1 if match.group(1) == "above" else -1)
            picked = [number for number in near if number == anchors[0] + distance]
        if not picked:
            return None, (f"ambiguous: old text at lines {', '.join(map(str, near))} of "
                          f"{row['file']}, and the anchor line is found {len(anchors)} times, or not at "
                          "its distance")
        near = picked
    return near[0], None


def read_lines(path):
    with open(path) as handle:
        return handle.read().split("\n")


def find_line(tree, row):
    path = os.path.join(tree, row["file"])
    if not os.path.isfile(path):
        return None, f"gone: {row['file']} does not exist"
    return locate(read_lines(path), row)


def apply(tree, row, number):
    path = os.path.join(tree, row["file"])
    lines = read_lines(path)
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new text"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


class Slots:
    """Job slots shared by every copy, from the make jobserver when make runs us with
    -j, else from a fifo of our own.

    A copy holds its slots while its tests build and run. Slots are taken under one
    lock, so two copies never hold part of what each needs and wait for each other.
    """

    def __init__(self, jobs):
        self.lock = threading.Lock()
        self.free_implicit = 0
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        shared = jobslots.shared()
        if shared:
            # The fifo of .ci/run, which the tests share, with no slot given to us apart
            self.path, self.count = shared
            self.handle = os.open(self.path, os.O_RDWR)
            self.source = f"{self.count} slots of the shared jobserver"
            self.own = False
        elif match and os.path.exists(match.group(1)):
            self.path = match.group(1)
            self.handle = os.open(self.path, os.O_RDWR)
            # make gave this process one slot of its own, beside those in the fifo
            self.free_implicit = 1
            self.source = "make jobserver"
            self.count = jobs
            self.own = False
        else:
            os.makedirs(WORK, exist_ok=True)
            self.path = os.path.abspath(os.path.join(WORK, f"jobserver_{os.getpid()}.fifo"))
            if os.path.exists(self.path):
                os.unlink(self.path)
            os.mkfifo(self.path)
            self.handle = os.open(self.path, os.O_RDWR)
            os.write(self.handle, b"+" * jobs)
            self.source = f"{jobs} slots"
            self.count = jobs
            self.own = True

    def close(self):
        if self.own:
            os.close(self.handle)
            os.unlink(self.path)

    def acquire(self, count):
        tokens = []
        with self.lock:
            while len(tokens) < count:
                if self.free_implicit:
                    self.free_implicit = 0
                    tokens.append(None)
                else:
                    tokens.append(os.read(self.handle, 1))
        return tokens

    def release(self, tokens):
        for token in tokens:
            if token is None:
                self.free_implicit = 1
            else:
                os.write(self.handle, token)


def copy_tree(target):
    """Copies the tree without its builds, and shares the compiler cache of the tree.

    A mutant changes one line, so most of the C++ that Verilator writes for a copy is the
    same as for the unchanged tree and comes out of the cache.
    """
    if os.path.isdir(target):
        shutil.rmtree(target)
    shutil.copytree(".", target, ignore=SKIPPED, symlinks=True)
    set_watchdogs(target, read_watchdogs())
    cache = os.path.abspath(os.path.join("build", "ccache"))
    os.makedirs(cache, exist_ok=True)
    os.makedirs(os.path.join(target, "build"))
    os.symlink(cache, os.path.join(target, "build", "ccache"))
    # Top-level tests read the join cases and their oracle results, at both sizes
    for cases in ("cases", "cases_reduced"):
        path = os.path.abspath(os.path.join("build", cases))
        if os.path.isdir(path):
            os.symlink(path, os.path.join(target, "build", cases))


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
        lines = read_lines(path)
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


def run_tests(tree, tests, wrap, jobs, slots, tag):
    """Runs tests in a tree in the given number of slots.

    Returns each test's runner status and detail, and the CPU and wall seconds of the run.
    """
    log = os.path.join(tree, f"mutant_run_{tag}.log")
    pattern = "^(" + "|".join(re.escape(test) for test in tests) + ")$"
    command = wrap + [sys.executable, "scripts/run_tests.py", "--filter", pattern,
                      "--jobs", str(jobs)]
    # With the counters of the test run, every generated file that the mutant leaves
    # alone comes out of the cache that the test builds filled
    if COVERAGE:
        command += ["--coverage", "--no-merge"]
    # Tests of the long lists run only under --long, so a copy runs them alone
    if any(test in LONG_TESTS for test in tests):
        if not all(test in LONG_TESTS for test in tests):
            sys.exit(f"run_mutants: {' '.join(tests)} mixes long and other tests in one run")
        command.append("--long")
    env = dict(os.environ)
    env.pop("MAKEFLAGS", None)
    env.pop("MFLAGS", None)
    # The copy runs in the slots taken for it here, and its results stay in the copy
    env.pop("QAE_JOBSERVER", None)
    env.pop("QAE_TEST_RESULTS", None)
    # GNUMAKEFLAGS reaches the generated makefiles, where run_tests.py sets MAKEFLAGS
    env.pop("GNUMAKEFLAGS", None)
    if OPT_FAST:
        env["GNUMAKEFLAGS"] = f"OPT_FAST={OPT_FAST}"
    results = os.path.join(tree, "build/coverage/test" if COVERAGE else "build/test",
                           "results.tsv")
    if os.path.isfile(results):
        os.unlink(results)
    tokens = slots.acquire(jobs)
    start = time.monotonic()
    try:
        with open(log, "w") as handle:
            process = subprocess.Popen(command, cwd=tree, stdout=handle,
                                       stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                       env=env)
            _, _, usage = os.wait4(process.pid, 0)
    finally:
        slots.release(tokens)
    wall = time.monotonic() - start
    cpu = usage.ru_utime + usage.ru_stime
    found = {test: ("NO-RESULT", f"test {test} not found, see {log}") for test in tests}
    if os.path.isfile(results):
        with open(results) as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                if fields[0] in found:
                    found[fields[0]] = (fields[1], fields[3] if len(fields) > 3 else "")
    return found, cpu, wall


class Baseline:
    """Results of tests on the unchanged tree.

    With the results file of a test run beside us (--baseline), a test's result is
    taken from that run once it is written there, which also tells that its build has
    filled the cache. Any other test runs once on an unchanged copy, when a row first
    needs it.
    """

    def __init__(self, listed, wrap, jobs, slots, wanted=(), results=None):
        self.listed = listed
        # Tests that rows will need, run together with the first that a row asks for,
        # because every run of a list verilates its testbench again
        self.wanted = {}
        for test in wanted:
            self.wanted.setdefault((listed[test][0], test in LONG_TESTS), set()).add(test)
        self.wrap = wrap
        self.jobs = jobs
        self.slots = slots
        self.status = {}
        self.source = {}
        self.cpu = 0.0
        self.trees = set()
        self.lock = threading.Lock()
        self.list_locks = {}
        self.results = results
        self.limits = read_watchdogs()
        self.rerun = set()

    def from_test_run(self, tests):
        """Waits until the test run has written a result for each test or has ended, and
        returns the results that can stand for the unchanged tree."""
        taken = {}
        while True:
            lines, done = [], False
            if os.path.isfile(self.results):
                with open(self.results) as handle:
                    lines = [line.rstrip("\n").split("\t") for line in handle]
                done = ["# done"] in lines
            found = {fields[0]: fields for fields in lines if len(fields) >= 7}
            if done or all(test in found for test in tests):
                break
            time.sleep(5)
        for test in tests:
            if test not in found:
                continue
            status, cycles = found[test][1], found[test][5]
            # A mutant copy runs with the cycle limit of the watchdog list, which the
            # unchanged run must have stayed under
            limit = self.limits.get(test)
            if limit and not (cycles.isdigit() and 0 < int(cycles) < limit):
                with self.lock:
                    if test not in self.rerun:
                        self.rerun.add(test)
                        print(f"baseline {test}: {cycles} cycles in the test run, against a "
                              f"limit of {limit}, so it runs again on an unchanged copy",
                              flush=True)
                continue
            taken[test] = status
        return taken

    def need(self, tests):
        if self.results:
            taken = self.from_test_run(tests)
            with self.lock:
                for test, status in taken.items():
                    if test not in self.status:
                        self.status[test] = status
                        self.source[test] = "test run"
        by_list = {}
        for test in tests:
            by_list.setdefault((self.listed[test][0], test in LONG_TESTS), []).append(test)
        for (filelist, long), mine in sorted(by_list.items()):
            with self.lock:
                list_lock = self.list_locks.setdefault(filelist, threading.Lock())
            with list_lock:
                with self.lock:
                    done = set(self.status)
                if set(mine) <= done:
                    continue
                mine = sorted((set(mine) | self.wanted.get((filelist, long), set())) - done)
                if self.results:
                    # The test run has ended, and the others of the list it did not run
                    mine = [test for test in mine if test not in self.from_test_run(mine)]
                    if not mine:
                        continue
                stem = os.path.splitext(os.path.basename(filelist))[0]
                tree = os.path.join(WORK, "baseline_" + stem)
                if tree not in self.trees:
                    copy_tree(tree)
                    self.trees.add(tree)
                found, cpu, wall = run_tests(tree, mine, self.wrap, self.jobs, self.slots,
                                             str(len(self.status)))
                with self.lock:
                    for test, (status, _) in found.items():
                        self.status[test] = status
                        self.source[test] = "unchanged copy"
                    self.cpu += cpu
                print(f"baseline {filelist}: {len(mine)} tests, {cpu:.0f} s CPU, "
                      f"{wall:.0f} s wall", flush=True)
        return {test: self.status[test] for test in tests}


def proof_path(row):
    """The row's proof: a Yosys script (<id>.ys) before an eqy configuration (<id>.eqy)."""
    for ext in (".ys", ".eqy"):
        path = os.path.join(os.path.dirname(TABLE), row["id"] + ext)
        if os.path.isfile(path):
            return path
    return os.path.join(os.path.dirname(TABLE), row["id"] + ".eqy")


def long_proof(row):
    """Reason on a '# LONG reason' line among the leading comments of the row's proof, for
    a proof too slow for CI, or None."""
    with open(proof_path(row)) as handle:
        for line in handle:
            line = line.strip()
            if not line.startswith("#"):
                break
            if line.startswith("# LONG"):
                return line[len("# LONG"):].strip() or "no reason given"
    return None


def prove(row, timeout, jobs, slots):
    """Runs the row's proof against the mutant copy.

    A Yosys script passes when it ends without an error, so it must end in a command that
    fails on an unproven goal (equiv_status -assert, sat -verify). An eqy proof passes when
    eqy leaves its PASS file.
    """
    template = proof_path(row)
    if not os.path.isfile(template):
        return "no-proof", f"{template} does not exist", 0.0
    tree = os.path.join(WORK, row["id"] + "_proof")
    copy_tree(tree)
    number, problem = find_line(tree, row)
    if problem:
        return "not-applied", problem, 0.0
    apply(tree, row, number)
    with open(template) as handle:
        text = handle.read()
    script = template.endswith(".ys")
    config = os.path.join(tree, "proof.ys" if script else "proof.eqy")
    with open(config, "w") as handle:
        handle.write(text.replace("{gold}", os.path.abspath(".")).replace(
            "{gate}", os.path.abspath(tree)))
    workdir = os.path.join(tree, "proof")
    log = os.path.join(tree, "proof.log")
    if script:
        tool = "yosys"
        command = ["yosys", "-q", "-l", log, "-s", config]
    else:
        tool = "eqy"
        command = ["eqy", "-f", "-j", str(jobs), "-d", workdir, config]
    if not shutil.which(tool):
        return "proof-failed", f"{tool} is not installed", 0.0
    tokens = slots.acquire(jobs)
    start = time.monotonic()
    try:
        with open(log + ".out" if script else log, "w") as handle:
            # A session of its own, so a time-out also stops the solvers eqy starts
            process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, start_new_session=True)
            try:
                _, status, usage = wait_with_timeout(process, timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return "proof-failed", f"{tool} timed out after {timeout} s, see {log}", 0.0
    finally:
        slots.release(tokens)
    code = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    took = f"{cpu:.0f} s CPU, {time.monotonic() - start:.0f} s wall"
    if code == 0 and (script or os.path.isfile(os.path.join(workdir, "PASS"))):
        return "equivalent", f"proved by {tool} in this run ({took}), see {log}", cpu
    return "proof-failed", f"{tool} exit {code} ({took}), see {log}", cpu


def wait_with_timeout(process, timeout):
    """os.wait4 of a process, raising TimeoutExpired after timeout seconds."""
    deadline = time.monotonic() + timeout
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return pid, status, usage
        if time.monotonic() > deadline:
            raise subprocess.TimeoutExpired(process.args, timeout)
        time.sleep(0.5)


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


def judge(tests, found, baseline):
    """Outcome of a row from its tests' results on the mutant and on the unchanged tree."""
    invalid = [test for test in tests if baseline.get(test) != "PASS"]
    valid = [test for test in tests if test not in invalid]
    outcomes = {test: verdict(*found[test]) for test in valid if test in found}
    killers = [test for test in valid if outcomes.get(test) == "killed"]
    if killers:
        return "killed", " ".join(killers)
    if not valid:
        return "invalid", f"{' '.join(invalid)} does not pass on the unchanged tree"
    for outcome in ("build-error", "timeout", "no-result"):
        hit = [test for test in valid if outcomes.get(test) == outcome]
        if hit:
            return outcome, f"{hit[0]}: {found[hit[0]][1]}"
    note = f" ({' '.join(invalid)} invalid on the unchanged tree)" if invalid else ""
    return "survived", f"{len(valid)} tests passed{note}"


def read_table():
    if not os.path.isfile(TABLE):
        sys.exit(f"run_mutants: {TABLE} does not exist")
    with open(TABLE) as handle:
        raw = [line.rstrip("\n").split("\t") for line in handle if line.strip()]
    if raw[0] != COLUMNS:
        sys.exit(f"run_mutants: unexpected header in {TABLE}")
    for number, fields in enumerate(raw[1:], 2):
        if len(fields) != len(COLUMNS):
            sys.exit(f"run_mutants: {TABLE}:{number} has {len(fields)} columns, "
                     f"not {len(COLUMNS)}")
    return [dict(zip(COLUMNS, fields)) for fields in raw[1:]]


def write_lines(rows, moved):
    """Writes the lines that rows were found at back into the table."""
    with open(TABLE) as handle:
        raw = [line.rstrip("\n").split("\t") for line in handle if line.strip()]
    for fields in raw[1:]:
        if fields[0] in moved:
            fields[3] = str(moved[fields[0]])
    with open(TABLE, "w") as handle:
        handle.write("".join("\t".join(fields) + "\n" for fields in raw))


def read_ids(path):
    """Mutant ids of a list file, one per line, with # comments."""
    with open(path) as handle:
        return {line.split("#")[0].split()[0] for line in handle if line.split("#")[0].strip()}


def read_reasons(path):
    """Mutant ids of a list file with the reason after each id, as {id: reason}."""
    reasons = {}
    with open(path) as handle:
        for line in handle:
            code, _, reason = line.partition("#")
            if code.strip():
                reasons[code.split()[0]] = reason.strip() or "no reason given"
    return reasons


def last_walls():
    """Wall time of each row in the last run."""
    walls = {}
    path = os.path.join(WORK, "results.tsv")
    if os.path.isfile(path):
        with open(path) as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                if len(fields) >= 6 and re.fullmatch(r"M\d+", fields[0]):
                    try:
                        walls[fields[0]] = float(fields[5])
                    except ValueError:
                        pass
    return walls


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", help="comma-separated units to run (default: all)")
    parser.add_argument("--ids", help="comma-separated mutant ids to run")
    parser.add_argument("--only-list", help="file of mutant ids, one per line: only these rows")
    parser.add_argument("--pending", action="append", default=[],
                        help="file of rows not yet settled, one id and its reason per line, "
                             "which are listed with their reason and not run")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="slots shared by all copies, unless make gives a jobserver")
    parser.add_argument("--test-jobs", type=int, default=1,
                        help="slots of each copy, for its builds and test runs")
    parser.add_argument("--test-filter",
                        help="with --all-tests, only the unit tests whose name matches this regex")
    parser.add_argument("--scope", choices=("all", "unit", "top"), default="all",
                        help="unit: rows caught by a unit test, top: rows caught by a top-level "
                             "test")
    parser.add_argument("--all-tests", action="store_true",
                        help="run every unit test of the row's unit, not only its catching test")
    parser.add_argument("--tests",
                        help="with --all-tests, these comma-separated tests in place of the unit "
                             "tests, for rows that only a top-level test can catch")
    parser.add_argument("--stop-at-kill", action="store_true",
                        help="with --all-tests, run the first test alone and the rest only if "
                             "it did not kill the mutant")
    parser.add_argument("--prove", action="store_true",
                        help="run the eqy proof of every row that has one in dv/mutants")
    parser.add_argument("--proof-timeout", type=int, default=3600)
    parser.add_argument("--update-lines", action="store_true",
                        help="write the lines where moved rows were found back into the table "
                             "and stop")
    parser.add_argument("--opt-fast",
                        help="g++ optimization of the generated model in every copy and "
                             "unchanged tree, such as -O1, in place of the default -Os")
    parser.add_argument("--wrap", default="",
                        help="command put in front of every test run, such as a slot wrapper")
    parser.add_argument("--coverage", action="store_true",
                        help="build every copy with the coverage counters, as make test does")
    parser.add_argument("--baseline",
                        help="results file of a test run on the unchanged tree beside this "
                             "run (QAE_TEST_RESULTS of run_tests.py), whose results stand for "
                             "the unchanged tree")
    args = parser.parse_args()
    LONG_TESTS.update(name for name, _, _, _ in read_lists("dv/**/long_tests.txt"))
    wrap = shlex.split(args.wrap)
    global OPT_FAST, COVERAGE
    OPT_FAST = args.opt_fast
    COVERAGE = args.coverage
    start = time.monotonic()
    rows = read_table()

    if args.units and args.units != "all":
        enabled = set(args.units.split(","))
    else:
        enabled = {row["unit"] for row in rows}
    unknown = enabled - {row["unit"] for row in rows}
    if unknown:
        sys.exit(f"run_mutants: no rows of unit {', '.join(sorted(unknown))} in {TABLE}")
    rows = [row for row in rows if row["unit"] in enabled]
    if args.ids:
        wanted = args.ids.split(",")
        missing = set(wanted) - {row["id"] for row in rows}
        if missing:
            sys.exit(f"run_mutants: no row {', '.join(sorted(missing))} of an enabled unit")
        rows = [row for row in rows if row["id"] in wanted]
    if args.only_list:
        only = read_ids(args.only_list)
        rows = [row for row in rows if row["id"] in only]
    if not rows:
        print("run_mutants: no rows of an enabled unit")
        print("0 killed, 0 not killed")
        sys.exit(1)

    # Every row's line is found before anything builds. A row whose text is gone or
    # ambiguous fails the run.
    results = []
    lines_of = {}
    moved = {}
    for row in list(rows):
        number, problem = find_line(".", row)
        if problem:
            print(f"ERROR {row['id']} {row['unit']} not-applied: {problem}", file=sys.stderr,
                  flush=True)
            results.append((row, "not-applied", problem, 0.0, 0.0))
            rows.remove(row)
            continue
        lines_of[row["id"]] = number
        if number != int(row["line"]):
            moved[row["id"]] = number
            print(f"{row['id']} {row['file']}: old text moved from line {row['line']} to "
                  f"{number}", flush=True)
    if args.update_lines:
        write_lines(rows, moved)
        print(f"run_mutants: {len(moved)} rows moved in {TABLE}, "
              f"{len(results)} rows not found")
        sys.exit(1 if results else 0)

    listed = {name: (filelist, path) for name, filelist, _, path in
              read_lists("dv/**/tests.txt") + read_lists("dv/**/long_tests.txt")}
    pending = {}
    for path in args.pending:
        pending.update(read_reasons(path))
    plan = {}
    proofs = []
    for row in list(rows):
        rows.remove(row)
        mark = settled(row)
        has_proof = os.path.isfile(proof_path(row))
        if row["id"] in pending:
            results.append((row, "pending", pending[row["id"]], 0.0, 0.0))
            continue
        if mark == "waived":
            if args.scope != "top":
                results.append((row, mark, row["status"], 0.0, 0.0))
            continue
        if mark == "equivalent" and args.scope == "top":
            continue
        if mark == "equivalent" and args.prove:
            reason = long_proof(row) if has_proof else None
            if not has_proof:
                results.append((row, "no-proof", f"{proof_path(row)} does not exist", 0.0, 0.0))
            elif reason:
                results.append((row, "proof-not-run", reason, 0.0, 0.0))
            else:
                proofs.append(row)
            continue
        if mark == "equivalent":
            results.append((row, mark, f"from the table, proof not run: {row['status']}", 0.0,
                            0.0))
            continue
        if args.prove and has_proof and args.scope != "top" and not long_proof(row):
            proofs.append(row)
            continue
        catcher = row["catching test"]
        top_level = catcher in listed and not listed[catcher][1].startswith(UNIT_TESTS)
        if (args.scope == "unit" and top_level) or (args.scope == "top" and not top_level):
            continue
        if args.all_tests:
            tests = args.tests.split(",") if args.tests else unit_suite(row["unit"])
            tests = [test for test in tests
                     if not args.test_filter or re.search(args.test_filter, test)]
            unknown = [test for test in tests if test not in listed]
            if unknown:
                results.append((row, "no-test", f"{' '.join(unknown)} is in no tests.txt", 0.0,
                                0.0))
                continue
            if not tests:
                results.append((row, "no-test", f"no unit test list for {row['unit']}", 0.0, 0.0))
                continue
            if catcher in tests:
                tests.remove(catcher)
                tests.insert(0, catcher)
        elif catcher in ("", "-"):
            results.append((row, "no-test", "no catching test in the table", 0.0, 0.0))
            continue
        elif catcher not in listed:
            results.append((row, "no-test", f"{catcher} is in no tests.txt", 0.0, 0.0))
            continue
        else:
            tests = [catcher]
        plan[row["id"]] = (row, tests)

    # Every test must pass on an unchanged tree before its mutants count. The unchanged
    # tree runs each test once, in a copy per file list, before the first mutant that
    # needs it, so the mutant builds find the unchanged objects in the cache.
    os.makedirs(WORK, exist_ok=True)
    slots = Slots(max(1, args.jobs))
    first_tests = {test for _, names in plan.values()
                   for test in (names[:1] if args.stop_at_kill else names)}
    baseline = Baseline(listed, wrap, args.test_jobs, slots, first_tests, args.baseline)
    print(f"run_mutants: {len(plan)} rows to run, {len(proofs)} proofs, {slots.source}, "
          f"{args.test_jobs} per copy", flush=True)
    for row, outcome, detail, _, _ in results:
        if outcome in ("pending", "waived", "equivalent", "proof-not-run", "no-proof"):
            label = "equivalent, proof not run in CI" if outcome == "proof-not-run" else outcome
            print(f"{row['id']} {row['unit']} {label}: {detail}", flush=True)

    def run_row(row_id):
        row, names = plan[row_id]
        tree = os.path.join(WORK, row_id)
        stages = [names[:1], names[1:]] if args.stop_at_kill else [names]
        found, statuses, cpu, wall = {}, {}, 0.0, 0.0
        copied = False
        for index, stage in enumerate(stage for stage in stages if stage):
            statuses.update(baseline.need(stage))
            valid = [test for test in stage if statuses[test] == "PASS"]
            if not valid:
                continue
            if not copied:
                copied = True
                copy_tree(tree)
                number, problem = find_line(tree, row)
                if problem:
                    return row_id, None, statuses, problem, 0.0, 0.0
                apply(tree, row, number)
            more, stage_cpu, stage_wall = run_tests(tree, valid, wrap, args.test_jobs, slots,
                                                    str(index))
            found.update(more)
            cpu += stage_cpu
            wall += stage_wall
            if any(verdict(*more[test]) == "killed" for test in valid):
                break
        return row_id, found, statuses, None, cpu, wall

    # Rows that have never named a catching test go first, then the rows that took
    # longest in the last run, so the longest copies do not start last
    last = last_walls()
    order = sorted(plan, key=lambda row_id: (plan[row_id][0]["catching test"] != "-",
                                             -last.get(row_id, 0.0), row_id))
    for row_id in order:
        shutil.rmtree(os.path.join(WORK, row_id), ignore_errors=True)
    # A row waits for its baseline without a slot, so every row gets a thread, and the
    # slots alone bound the work
    with concurrent.futures.ThreadPoolExecutor(max(1, len(order) + len(proofs))) as pool:
        proved = [(row, pool.submit(prove, row, args.proof_timeout, args.test_jobs, slots))
                  for row in proofs]
        runs = [pool.submit(run_row, row_id) for row_id in order]
        for run in concurrent.futures.as_completed(runs):
            row_id, found, statuses, problem, cpu, wall = run.result()
            row, names = plan[row_id]
            if problem:
                outcome, detail = "not-applied", problem
            else:
                ran = [test for test in names if test in statuses]
                outcome, detail = judge(ran, found, statuses)
            print(f"{row_id} {row['unit']} {row['file']}:{lines_of[row_id]} {outcome}: {detail} "
                  f"({cpu:.0f} s CPU, {wall:.0f} s wall)", flush=True)
            results.append((row, outcome, detail, cpu, wall))
        for row, run in proved:
            outcome, detail, cpu = run.result()
            print(f"{row['id']} {row['unit']} {row['file']}:{lines_of[row['id']]} {outcome}: "
                  f"{detail}", flush=True)
            results.append((row, outcome, detail, cpu, 0.0))
    for test, status in sorted(baseline.status.items()):
        if status != "PASS":
            print(f"baseline {test}: {status}", flush=True)
    taken = sum(source == "test run" for source in baseline.source.values())
    print(f"baseline: {sum(status == 'PASS' for status in baseline.status.values())} of "
          f"{len(baseline.status)} tests pass on the unchanged tree ({taken} taken from the "
          f"test run), {baseline.cpu:.0f} s CPU in unchanged copies", flush=True)

    slots.close()
    results.sort(key=lambda item: item[0]["id"])
    with open(os.path.join(WORK, "results.tsv"), "w") as handle:
        handle.write("id\tunit\toutcome\tdetail\tCPU s\twall s\n")
        for row, outcome, detail, cpu, wall in results:
            handle.write(f"{row['id']}\t{row['unit']}\t{outcome}\t{detail}\t{cpu:.0f}\t"
                         f"{wall:.0f}\n")
    failing = [(row, outcome, detail) for row, outcome, detail, _, _ in results
               if outcome not in SETTLED]
    for row, outcome, detail in failing:
        print(f"NOT KILLED {row['id']} {row['unit']} {outcome}: {detail}")
    usage = os.times()
    print(f"run_mutants: {time.monotonic() - start:.0f} s wall, "
          f"{usage.children_user + usage.children_system:.0f} s CPU "
          f"({baseline.cpu:.0f} s in unchanged copies)")
    counts = {}
    for _, outcome, _, _, _ in results:
        counts[outcome] = counts.get(outcome, 0) + 1
    named = [f"{counts.get(outcome, 0)} {label}" for outcome, label in SETTLED.items()]
    named += [f"{count} {outcome}" for outcome, count in sorted(counts.items())
              if outcome not in SETTLED]
    print(f"{len(results)} rows: " + ", ".join(named) + f", {len(failing)} not killed")
    sys.exit(1 if failing else 0)


if __name__ == "__main__":
    main()
