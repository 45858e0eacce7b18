#!/usr/bin/env python3
"""Builds and runs every test listed in dv/**/tests.txt."""

import argparse
import concurrent.futures
import glob
import heapq
import math
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time
import zlib

import flist
import jobslots

TEST_DIR = "build/test"
LOG_DIR = os.path.join(TEST_DIR, "logs")
COVERAGE_DIR = "build/coverage"
COVERAGE = False
DEFAULT_TIMEOUT = 300
WALL_FACTOR = 8
# g++ at -Os spent over 780 s of CPU on one 2.6 MB function of the engine model, so
# functions are cut at 3,000 statements, whose pieces compile in about 34 s
VERILATOR = ["verilator", "--main", "--exe", "--timing", "--assert", "--x-assign", "unique",
             "--x-initial", "unique", "--timescale", "1ns/1ps", "--output-split-cfuncs", "3000"]
# A generated file whose coroutines are larger than this is compiled without optimization
COROUTINE_LIMIT = 256 * 1024
COROUTINE_START = re.compile(r"^VlCoroutine \S+\(.*\{$")
# Coverage counters give functions a side effect and split combinational blocks, so
# two warnings appear that the plain builds do not raise. SIDEEFFECT is on the functions
# inside $stable() of the memory model's handshake assertions, where a counter may count
# twice, and UNOPTFLAT on the page decode lane sums, which only evaluate more slowly.
COVERAGE_OPTIONS = ["--coverage-line", "--coverage-user", "-Wno-SIDEEFFECT", "-Wno-UNOPTFLAT"]
WAIVERS = ["rtl/lint_waivers.vlt", "dv/tb_waivers.vlt"]
PERF_LINE = re.compile(r"^PERF\s+(\S+)\s+(\S+)\s+target\s+(>=|<=|>|<|==)\s+(\S+)\s*$")
SIMULATOR_LINE = re.compile(r"^- (\S+:\d+: Verilog \$finish|S i m u l a t i o n|Verilator:)")
CYCLES_LINE = re.compile(r"^\S+: (\d+) cycles\b")
COVERAGE_POINT = re.compile(r"^C '(.*)' (\d+)$")
COVERAGE_GOAL = 0.90
SOURCE_POINT = re.compile(r"`QAE_COVER\(\s*(\w+)|\b(\w+)\s*:\s*cover\s+property\b|"
                          r"\b(\w+)\s*:\s*coverpoint\b")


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
        self.cpu = 0.0
        self.cycles = 0
        self.perf = []


def discover(list_name):
    tests = []
    for path in sorted(glob.glob("dv/**/" + list_name, recursive=True)):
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


def natural_key(key):
    """Sorts group2 before group10."""
    return [[int(part) if part.isdigit() else part for part in re.split(r"(\d+)", field)]
            for field in key]


def build_dirs(tests):
    """One build per top and file list contents, so lists that say the same share a build.

    Returns the build directory of every (file list, top) pair of the tests. A build is
    named by its top. Where a top has several builds, the one with the shortest list keeps
    that name and the others add the name of their first file list.
    """
    contents = {}
    for test in tests:
        key = (test.filelist, test.top)
        if key not in contents:
            tokens = flist.expand(test.filelist) if os.path.isfile(test.filelist) else [key[0]]
            contents[key] = (test.top, tuple(tokens))
    first = {}
    for key in sorted(contents, key=natural_key):
        first.setdefault(contents[key], key)
    plain = {}
    for content in sorted(first, key=lambda content: len(content[1])):
        plain.setdefault(content[0], content)
    dirs = {}
    for key, content in contents.items():
        filelist, top = first[content]
        if plain[top] == content:
            dirs[key] = os.path.join(TEST_DIR, top)
        else:
            stem = os.path.splitext(os.path.basename(filelist))[0]
            dirs[key] = os.path.join(TEST_DIR, f"{top}__{stem}")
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


class Jobserver:
    """Slots shared by the compile jobs of every build and by the test runs, through a
    GNU make jobserver fifo, so that all of them together keep to the CPU count. Under
    .ci/run the fifo is the one of the whole run, already filled."""

    def __init__(self, slots):
        shared = jobslots.shared()
        if shared:
            self.path, self.slots = shared
            self.handle = os.open(self.path, os.O_RDWR)
            return
        self.slots = slots
        self.path = os.path.abspath(os.path.join(TEST_DIR, "jobserver.fifo"))
        if os.path.exists(self.path):
            os.unlink(self.path)
        os.mkfifo(self.path)
        self.handle = os.open(self.path, os.O_RDWR)
        os.write(self.handle, b"+" * slots)

    def acquire(self):
        return os.read(self.handle, 1)

    def release(self, token):
        os.write(self.handle, token)

    def makeflags(self):
        return f"-j{self.slots} --jobserver-auth=fifo:{self.path}"


class PriorityPool:
    """A private jobserver fifo for the compile of the largest build, which is on the
    critical path because the longest tests wait for it.

    A feeder thread moves every slot that comes free in the shared jobserver into the
    private fifo, up to one less than the slot count, so the other builds and the test
    runs get what is left over. When the compile ends, the slots go back."""

    def __init__(self, jobserver, name):
        self.jobserver = jobserver
        self.limit = max(0, jobserver.slots - 1)
        self.path = os.path.abspath(os.path.join(TEST_DIR, name + ".fifo"))
        if os.path.exists(self.path):
            os.unlink(self.path)
        os.mkfifo(self.path)
        self.handle = os.open(self.path, os.O_RDWR | os.O_NONBLOCK)
        # A read end of its own that never blocks, so the feeder can stop at any time
        self.shared = os.open(jobserver.path, os.O_RDONLY | os.O_NONBLOCK)
        self.held = 0
        self.done = threading.Event()
        self.feeder = threading.Thread(target=self.feed, daemon=True)
        self.feeder.start()

    def feed(self):
        while not self.done.is_set():
            if self.held >= self.limit:
                self.done.wait(0.5)
                continue
            try:
                token = os.read(self.shared, 1)
            except BlockingIOError:
                token = b""
            if not token:
                self.done.wait(0.2)
                continue
            os.write(self.handle, token)
            self.held += 1

    def makeflags(self):
        return f"-j{self.limit + 1} --jobserver-auth=fifo:{self.path}"

    def close(self):
        """Returns the slots once make has ended, which has then put back all it took."""
        self.done.set()
        self.feeder.join()
        returned = 0
        while returned < self.held:
            try:
                token = os.read(self.handle, 1)
            except BlockingIOError:
                break
            self.jobserver.release(token)
            returned += 1
        # make returns every slot it takes, so none should be missing
        for _ in range(self.held - returned):
            self.jobserver.release(b"+")
        os.close(self.shared)
        os.close(self.handle)
        os.unlink(self.path)


def run_timed(command, stdout, stderr, timeout=None, env=None):
    """Runs a command to its end and returns (exit code or None on a time-out, CPU seconds).

    A time limit is one of CPU seconds, so a test gets the same limit on a loaded
    two-core machine as on an idle one. A wall-clock limit of WALL_FACTOR times as
    much stops a process that waits without running. The CPU time is that of the
    command and every process it waited for, so a make run counts its compile jobs.
    The output goes to open files, because a pipe read by communicate() would reap
    the process before its usage can be read.
    """
    limit = None
    if timeout:
        seconds = int(math.ceil(timeout))
        limit = lambda: resource.setrlimit(resource.RLIMIT_CPU, (seconds, seconds + 5))
    process = subprocess.Popen(command, stdout=stdout, stderr=stderr, stdin=subprocess.DEVNULL,
                               env=env, preexec_fn=limit)
    expired = threading.Event()

    def stop():
        expired.set()
        process.kill()

    timer = threading.Timer(timeout * WALL_FACTOR, stop) if timeout else None
    if timer:
        timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    if timer:
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    if timeout and (process.returncode == -signal.SIGXCPU
                    or (process.returncode == -signal.SIGKILL and cpu >= timeout - 1)):
        expired.set()
    code = None if expired.is_set() else process.returncode
    return code, cpu


def coroutine_bytes(path):
    """Bytes of the coroutine bodies that a generated C++ file defines."""
    total = 0
    inside = False
    with open(path, errors="replace") as handle:
        for line in handle:
            if inside:
                total += len(line)
                inside = line != "}\n"
            elif COROUTINE_START.match(line):
                inside = True
    return total


def demote_coroutines(directory, prefix):
    """Moves the files that hold large coroutines to the slow class of the generated makefile.

    Verilator inlines every test task into the initial block that calls it, so a testbench
    ends in one coroutine of several megabytes. g++ at -Os needs many minutes for one of
    9 MB, and under a minute at -O0, which is what Verilator gives its slow files. Note that
    the same file holds the scheduler and the sampling for assertions, which then run at
    -O0 as well, while the RTL logic stays at -Os. Returns the moved files, largest first.
    """
    heavy = []
    for path in glob.glob(os.path.join(directory, prefix + "*.cpp")):
        name = os.path.splitext(os.path.basename(path))[0]
        if name.endswith("__Slow"):
            continue
        size = coroutine_bytes(path)
        if size > COROUTINE_LIMIT:
            heavy.append((size, name))
    heavy = [name for _, name in sorted(heavy, reverse=True)]
    lines = []
    if heavy:
        names = " ".join(heavy)
        lines += [f"VM_CLASSES_FAST := $(filter-out {names},$(VM_CLASSES_FAST))",
                  f"VM_CLASSES_SLOW := {names} $(VM_CLASSES_SLOW)"]
    if shutil.which("ccache"):
        # The run-time library is the same in every build, and a model whose sources did
        # not change comes out of Verilator the same, so both are taken from the cache
        lines.append("OBJCACHE = ccache")
    if lines:
        with open(os.path.join(directory, prefix + "_classes.mk"), "a") as handle:
            handle.write("\n# Added by scripts/run_tests.py\n" + "\n".join(lines) + "\n")
    return heavy


def objects_by_size(directory, prefix):
    """Objects of the generated classes, largest source first, so that the long compile
    jobs of a build start first and the short ones fill in behind them."""
    names = []
    listing = None
    with open(os.path.join(directory, prefix + "_classes.mk")) as handle:
        for line in handle:
            if line.startswith("VM_") and line.rstrip().endswith("+= \\"):
                listing = line.split()[0]
            elif listing and line.strip() and line.strip() != "\\":
                if listing.startswith(("VM_CLASSES_", "VM_SUPPORT_")):
                    names.append(line.strip().rstrip("\\").strip())
            else:
                listing = None
    sized = [(os.path.getsize(os.path.join(directory, name + ".cpp")), name) for name in names
             if os.path.isfile(os.path.join(directory, name + ".cpp"))]
    return [name + ".o" for _, name in sorted(sized, reverse=True)]


def cpp_bytes(directory):
    return sum(os.path.getsize(path) for path in glob.glob(os.path.join(directory, "*.cpp")))


def build(key, directory, jobserver, options, first=False):
    """Verilates one build and compiles it in the shared slots.

    Returns (key, error, figures) with the verilate and compile wall times, the CPU time
    of both and the size of the generated C++.
    """
    filelist, top = key
    prefix = "V" + top
    log_path = os.path.join(LOG_DIR, "build_" + os.path.basename(directory) + ".log")
    figures = {"verilate": 0.0, "compile": 0.0, "cpu": 0.0, "cpp": 0, "slow": 0}
    _, _, _, missing = flist.parse(filelist)
    if missing:
        with open(log_path, "w") as log:
            log.write("missing " + " ".join(missing) + "\n")
        return key, "missing " + " ".join(missing), figures
    # With a job count, Verilator would also merge the C++ files into that many
    # groups, which serializes the compile, so grouping is turned off.
    # Verilator runs a few of its passes in threads, and takes one slot for them all
    verilate_jobs = max(1, cpu_count() // 2)
    command = VERILATOR + options + ["-j", str(verilate_jobs), "--output-groups", "0",
                                     "--top-module", top, "-Mdir", directory]
    command += WAIVERS + ["-f", filelist]
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        token = jobserver.acquire()
        start = time.monotonic()
        try:
            code, cpu = run_timed(command, log, subprocess.STDOUT)
        finally:
            jobserver.release(token)
        figures["verilate"] = time.monotonic() - start
        figures["cpu"] += cpu
        if code != 0:
            return key, f"verilator exit {code}, see {log_path}", figures
        figures["cpp"] = cpp_bytes(directory)

        heavy = demote_coroutines(directory, prefix)
        figures["slow"] = sum(os.path.getsize(os.path.join(directory, name + ".cpp"))
                              for name in heavy)
        # The large coroutine files, then the others by size, so that they start first
        command = ["make", "-C", directory, "-f", prefix + ".mk"]
        objects = [name + ".o" for name in heavy]
        objects += [name for name in objects_by_size(directory, prefix) if name not in objects]
        command += objects + [prefix]
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        token = jobserver.acquire()
        pool = PriorityPool(jobserver, os.path.basename(directory)) if first else None
        # Mutant copies build in other folders and look up the objects of these builds.
        # Verilator writes its headers just before the compile, which ccache takes for
        # a header changed under it unless the header times are ignored.
        env = dict(os.environ, MAKEFLAGS=(pool or jobserver).makeflags(),
                   CCACHE_DIR=os.path.abspath(os.path.join("build", "ccache")),
                   CCACHE_NOHASHDIR="1",
                   CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,"
                                     "include_file_ctime")
        start = time.monotonic()
        try:
            # The precompiled headers come first. Otherwise make starts every slow-path
            # file while the fast header compiles, and the largest files start last.
            with open(os.path.join(directory, prefix + "_classes.mk")) as handle:
                if "VM_PARALLEL_BUILDS = 1" in handle.read():
                    _, cpu = run_timed(["make", "-C", directory, "-f", prefix + ".mk",
                                        prefix + "__pch.h.fast.gch", prefix + "__pch.h.slow.gch"],
                                       log, subprocess.STDOUT, env=env)
                    figures["cpu"] += cpu
            code, cpu = run_timed(command, log, subprocess.STDOUT, env=env)
            figures["cpu"] += cpu
        finally:
            if pool:
                pool.close()
            jobserver.release(token)
        figures["compile"] = time.monotonic() - start
    if code != 0:
        return key, f"make exit {code}, see {log_path}", figures
    return key, None, figures


def seed_of(name):
    return zlib.crc32(name.encode()) % 0x7FFFFFFF + 1


class ReadyTests:
    """Tests whose build is done, handed out longest first."""

    def __init__(self):
        self.heap = []
        self.lock = threading.Lock()

    def add(self, test, executable, expected):
        with self.lock:
            heapq.heappush(self.heap, (-expected, test.origin, test, executable))

    def take(self):
        with self.lock:
            _, _, test, executable = heapq.heappop(self.heap)
        return test, executable


class Preparation:
    """Commands that write test inputs (the join cases), run in one jobserver slot beside
    the builds. Only the tests that read those inputs wait for them."""

    def __init__(self, commands, jobserver):
        self.commands = commands
        self.jobserver = jobserver
        self.error = None
        self.seconds = 0.0
        self.cpu = 0.0
        self.done = threading.Event()
        self.thread = threading.Thread(target=self.work, daemon=True)
        self.thread.start()

    def work(self):
        env = {name: value for name, value in os.environ.items()
               if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
        token = self.jobserver.acquire()
        start = time.monotonic()
        try:
            for command in self.commands:
                log_path = os.path.join(LOG_DIR, "prepare.log")
                with open(log_path, "a") as log:
                    log.write("$ " + command + "\n")
                    log.flush()
                    code, cpu = run_timed(["bash", "-c", command], log, subprocess.STDOUT,
                                          env=env)
                self.cpu += cpu
                if code != 0:
                    self.error = f"'{command}' exit {code}, see {log_path}"
                    break
        finally:
            self.seconds = time.monotonic() - start
            self.jobserver.release(token)
            self.done.set()


def needs_inputs(test):
    return any(arg.startswith("+cases=") for arg in test.plusargs)


def run_next(ready, jobserver, preparation, live):
    test, executable = ready.take()
    if preparation and needs_inputs(test):
        preparation.done.wait()
        if preparation.error:
            test.status = "KNOWN-FAIL" if test.known else "FAIL"
            test.detail = "no test inputs: " + preparation.error
            live.add(test)
            return test
    token = jobserver.acquire()
    try:
        run(test, executable)
    finally:
        jobserver.release(token)
    live.add(test)
    return test


def run(test, executable):
    command = [executable, "+verilator+rand+reset+2", f"+verilator+seed+{seed_of(test.name)}"]
    command += test.plusargs
    if COVERAGE:
        command.append(f"+verilator+coverage+file+{coverage_file(test)}")
    log_path = os.path.join(LOG_DIR, test.name + ".log")
    start = time.monotonic()
    with tempfile.TemporaryFile("w+", errors="replace") as out, \
            tempfile.TemporaryFile("w+", errors="replace") as err:
        code, test.cpu = run_timed(command, out, err, timeout=test.timeout)
        out.seek(0)
        err.seek(0)
        stdout, stderr = out.read(), err.read()
    timed_out = code is None
    test.seconds = time.monotonic() - start
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(command) + "\n" + stdout + stderr)

    lines = [line.rstrip() for line in stdout.splitlines() if line.strip()]
    test.perf = [match.groups() for match in map(PERF_LINE.match, lines) if match]
    cycles = [int(match.group(1)) for match in map(CYCLES_LINE.match, lines) if match]
    test.cycles = cycles[-1] if cycles else 0
    lines = [line for line in lines if not SIMULATOR_LINE.match(line)]
    failures = [line for line in lines if line.startswith("TEST FAILED")]
    failures += [line.strip() for line in stderr.splitlines() + lines
                 if line.lstrip().startswith(("%Error", "%Fatal", "[")) and "%" in line]
    if timed_out:
        passed, test.detail = False, f"timeout after {test.timeout} s of CPU"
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


def result_line(test):
    return (f"{test.name}\t{test.status}\t{test.seconds:.1f}\t{test.detail}\t{test.cpu:.1f}\t"
            f"{test.cycles}\t{test.filelist}\n")


class LiveResults:
    """Each result as its test ends, in the file that QAE_TEST_RESULTS names, so that a
    mutant run beside the tests can take the results on the unchanged tree as its own.
    The last line is '# done'."""

    def __init__(self):
        self.path = os.environ.get("QAE_TEST_RESULTS")
        self.lock = threading.Lock()
        if self.path:
            with open(self.path, "w"):
                pass

    def add(self, test):
        if self.path:
            with self.lock, open(self.path, "a") as handle:
                handle.write(result_line(test))

    def close(self):
        if self.path:
            with self.lock, open(self.path, "a") as handle:
                handle.write("# done\n")


def cpu_count():
    """Cores this process may run on, which taskset can make fewer than the machine has."""
    return len(os.sched_getaffinity(0)) if hasattr(os, "sched_getaffinity") else os.cpu_count() or 1


def coverage_file(test):
    return os.path.join(COVERAGE_DIR, "data", test.name + ".dat")


def coverage_info(data_files, kind, path):
    """Writes the lcov file of one coverage type of the merged data, or returns an error."""
    command = ["verilator_coverage", "--filter-type", kind, "--write-info", path] + data_files
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0 or not os.path.isfile(path):
        return f"verilator_coverage --filter-type {kind} exit {result.returncode}: " + \
            result.stdout.strip()[-300:]
    return None


def read_info(path):
    """Per source file, the set of lines with their hit state and the branches likewise."""
    lines, branches = {}, {}
    source = None
    with open(path) as handle:
        for raw in handle:
            record, _, value = raw.strip().partition(":")
            if record == "SF":
                source = os.path.relpath(value) if os.path.isabs(value) else value
                lines.setdefault(source, {})
                branches.setdefault(source, {})
            elif record == "DA" and source:
                number, count = value.split(",")[:2]
                lines[source][number] = lines[source].get(number, False) or int(count) > 0
            elif record == "BRDA" and source:
                number, block, branch, count = value.split(",")[:4]
                hit = count not in ("-", "0")
                key = (number, block, branch)
                branches[source][key] = branches[source].get(key, False) or hit
    return lines, branches


def unit_of(source):
    """The RTL unit of a source file (rtl/hash/x.sv is hash), or None outside rtl/."""
    parts = source.split(os.sep)
    if parts[0] != "rtl" or len(parts) < 2:
        return None
    return parts[1] if len(parts) > 2 else "top-level files"


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def read_points(path):
    """Cover points of a merged data file, named and counted once per source line.

    A cover property is named by its label and a covergroup bin by its group, coverpoint
    and bin. Returns {(file, line, name): hit} and the lines that could not be read.
    """
    points, bad = {}, []
    with open(path, errors="replace") as handle:
        for raw in handle:
            if raw.startswith("#") or not raw.strip():
                continue
            match = COVERAGE_POINT.match(raw.rstrip("\n"))
            if not match:
                bad.append(raw.strip()[:120])
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")
                          if "\x02" in item)
            kind = fields.get("t")
            if kind not in ("user", "covergroup"):
                continue
            source = os.path.relpath(fields.get("f", "?")) if os.path.isabs(fields.get("f", "")) \
                else fields.get("f", "?")
            if kind == "user":
                name = fields.get("o") or fields.get("h", "?").split(".")[-1]
            else:
                name = fields.get("h", "?")
            key = (source, int(fields.get("l", 0)), name)
            points[key] = points.get(key, False) or int(match.group(2)) > 0
    return points, bad


def source_points():
    """Cover properties and coverpoints written in dv/ and rtl/, as {(file, name): line},
    so that a point in a module that no test build contains is listed as well."""
    found = {}
    for path in sorted(glob.glob("rtl/**/*.sv*", recursive=True) +
                       glob.glob("dv/**/*.sv*", recursive=True)):
        with open(path, errors="replace") as handle:
            in_macro = False
            for number, line in enumerate(handle, 1):
                code = line.split("//")[0]
                # Macro bodies hold parameters, not points
                macro = in_macro or code.lstrip().startswith("`define")
                in_macro = code.rstrip().endswith("\\")
                if macro:
                    continue
                for match in SOURCE_POINT.finditer(code):
                    name = next(group for group in match.groups() if group)
                    found.setdefault((path, name), number)
    return found


def read_exclusions(path="dv/coverage/exclusions.txt"):
    """Excluded cover points as (target, reason, origin). A target is a point name or a
    source file and line (rtl/out/qae_out_lineq.sv:99). Returns them and the bad lines."""
    exclusions, bad = [], []
    if not os.path.isfile(path):
        return exclusions, [f"{path} is missing"]
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            target, _, reason = line.partition(" ")
            if not reason.strip():
                bad.append(f"{path}:{number}: {target} has no reason")
                continue
            exclusions.append((target, reason.strip(), f"{path}:{number}"))
    return exclusions, bad


def apply_exclusions(listed, exclusions):
    """Marks the missed points that an exclusion names. Returns the reasons by point, the
    exclusions that name no point and those whose name belongs to more than one."""
    reasons, unknown, ambiguous = {}, [], []
    for target, reason, origin in exclusions:
        source, _, number = target.rpartition(":")
        if source and number.isdigit():
            keys = [key for key, _ in listed if key[:2] == (source, int(number))]
        else:
            keys = [key for key, _ in listed if key[2] == target]
        if not keys:
            unknown.append(f"{origin}: exclusion {target} names no cover point")
        elif len(keys) > 1 and not (source and number.isdigit()):
            ambiguous.append(f"{origin}: exclusion {target} names {len(keys)} cover points, "
                             "give its file and line")
        for key in keys:
            reasons[key] = reason
    return reasons, unknown, ambiguous


def coverage_summary(tests):
    """Merges the data of the tests that ran, writes line and branch coverage of every RTL
    unit and lists every cover point of dv/ and rtl/ as hit or missed.

    Returns the reasons why a figure could not be produced, which fail the run.
    """
    problems = []
    data_files = sorted(path for path in (coverage_file(test) for test in tests)
                        if os.path.isfile(path))
    # A passing test must leave its data, while one that failed or timed out may not
    missing = [test.name for test in tests if not os.path.isfile(coverage_file(test))]
    lost = [test.name for test in tests if test.status in ("PASS", "UNEXPECTED-PASS")
            and not os.path.isfile(coverage_file(test))]
    if lost:
        problems.append("no coverage data from passing tests " + " ".join(lost))
    summary_path = os.path.join(COVERAGE_DIR, "summary.txt")
    if not data_files:
        return problems + ["no coverage data was written"]
    merged = os.path.join(COVERAGE_DIR, "merged.dat")
    result = subprocess.run(["verilator_coverage", "--write", merged] + data_files,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0:
        return problems + [f"verilator_coverage --write exit {result.returncode}: "
                           f"{result.stdout[-300:]}"]
    infos = {}
    for kind in ("line", "branch"):
        path = os.path.join(COVERAGE_DIR, kind + ".info")
        error = coverage_info([merged], kind, path)
        if error:
            return problems + [error]
        infos[kind] = read_info(path)
    points, bad = read_points(merged)
    if bad:
        problems.append(f"{len(bad)} unreadable lines in {merged}, the first: {bad[0]}")

    # A line counts once and a branch once per source line, so a line is covered when
    # any instance of its module reaches it
    table = {}
    for kind, (lines, branches) in infos.items():
        found = lines if kind == "line" else branches
        for source, hits in found.items():
            unit = unit_of(source)
            if unit is None:
                continue
            row = table.setdefault(unit, {"line": [0, 0], "branch": [0, 0]})
            row[kind][0] += sum(hits.values())
            row[kind][1] += len(hits)
    if not table:
        return problems + ["the coverage data holds no line of an RTL file"]
    total = {kind: [sum(row[kind][i] for row in table.values()) for i in (0, 1)]
             for kind in ("line", "branch")}
    for kind in ("line", "branch"):
        if total[kind][1] == 0:
            problems.append(f"the coverage data holds no {kind} point of an RTL file")
    report = [f"{len(data_files)} tests merged, {len(missing)} without coverage data "
              "(a test that fails or times out may write none)",
              "",
              f"{'unit':18} {'lines':>20} {'branches':>20}"]
    for unit, row in sorted(table.items()) + [("all RTL", total)]:
        cells = [f"{percent(*row[kind])} {row[kind][0]:6}/{row[kind][1]:<6}"
                 for kind in ("line", "branch")]
        report.append(f"{unit:18} " + " ".join(f"{cell:>20}" for cell in cells))
    below = [kind for kind in ("line", "branch")
             if total[kind][1] and total[kind][0] < COVERAGE_GOAL * total[kind][1]]
    if below:
        report.append(f"below the {COVERAGE_GOAL:.0%} goal: " + " and ".join(below))

    # Every named point of the RTL and the testbench
    listed = sorted((key, "hit" if hit else "MISSED") for key, hit in points.items()
                    if key[0].split(os.sep)[0] in ("rtl", "dv"))
    # A covergroup bin is named group.coverpoint.bin in the data
    seen = {(source, part) for (source, _, name), _ in listed for part in name.split(".")}
    unbuilt = 0
    for (source, name), number in source_points().items():
        if (source, name) not in seen:
            listed.append(((source, number, name), "MISSED"))
            unbuilt += 1
    # An excluded point that a test hits anyway counts as hit
    exclusions, bad_lines = read_exclusions()
    problems += bad_lines
    reasons, unknown, ambiguous = apply_exclusions(listed, exclusions)
    problems += ambiguous
    # Points written through macros are known only from the data of a build that
    # contains them, so only a run of every test can tell that a point is gone
    if {test.name for test in tests} >= {test.name for test in discover("tests.txt")}:
        problems += unknown
    elif unknown:
        report += ["", f"{len(unknown)} exclusions name no point of this run, which does "
                   "not run every test, so they were not checked"]
    listed = [(key, "EXCLUDED" if state == "MISSED" and key in reasons else state)
              for key, state in listed]
    hit_count = sum(state == "hit" for _, state in listed)
    excluded = sum(state == "EXCLUDED" for _, state in listed)
    report += ["", f"cover points: {hit_count} of {len(listed)} hit, {excluded} excluded, "
               f"{len(listed) - hit_count - excluded} missed, {unbuilt} not in the data of any "
               "test"]
    for (source, number, name), state in sorted(listed):
        report.append(f"{state:8} {name} ({source}:{number})" +
                      (f" {reasons[(source, number, name)]}" if state == "EXCLUDED" else ""))
    if missing:
        report += ["", "without coverage data: " + " ".join(missing)]
    with open(summary_path, "w") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report))
    return problems


def repeat_runs(tests, executables, runs):
    """Runs every passing test again, one at a time, and keeps the wall and CPU time of its
    run with the least CPU time, because a loaded machine only ever slows a run down. A test
    with a fixed seed simulates the same cycles every time, so another count is an error."""
    problems = []
    for test in tests:
        if test.status not in ("PASS", "UNEXPECTED-PASS"):
            continue
        best = (test.cpu, test.seconds)
        cycles = test.cycles
        for _ in range(runs - 1):
            run(test, executables[test.name])
            if test.status not in ("PASS", "UNEXPECTED-PASS"):
                problems.append(f"{test.name} failed when run again: {test.detail}")
                break
            if test.cycles != cycles:
                problems.append(f"{test.name} ran {test.cycles} cycles, {cycles} before")
                break
            best = min(best, (test.cpu, test.seconds))
        test.cpu, test.seconds = best
    return problems


def simulation_rate(tests, runs):
    """Prints and writes to rate.txt the simulated cycles per wall and CPU second of every
    test and of all of them together. Returns the tests that give no figure."""
    problems = [f"{test.name}: {test.status}, so it gives no rate" for test in tests
                if test.status not in ("PASS", "UNEXPECTED-PASS")]
    problems += [f"{test.name}: no cycle count in its log" for test in tests
                 if test.status in ("PASS", "UNEXPECTED-PASS") and not test.cycles]
    rows = [(test.name, test.cycles, test.seconds, test.cpu) for test in tests
            if test.cycles and test.seconds and test.cpu]
    if len(rows) == len(tests):
        rows.append(("all", sum(row[1] for row in rows), sum(row[2] for row in rows),
                     sum(row[3] for row in rows)))
    lines = [f"{'test':24} {'cycles':>10} {'wall s':>9} {'CPU s':>9} {'cycles/wall s':>14} "
             f"{'cycles/CPU s':>13}"]
    for name, cycles, wall, cpu in rows:
        lines.append(f"{name:24} {cycles:10} {wall:9.1f} {cpu:9.1f} {cycles / wall:14.0f} "
                     f"{cycles / cpu:13.0f}")
    lines.append(f"one test at a time, fastest of {runs} runs by CPU time, "
                 f"{'with' if COVERAGE else 'without'} coverage counters, "
                 f"load average {os.getloadavg()[0]:.1f} at the end")
    lines += problems
    with open(os.path.join(TEST_DIR, "rate.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return problems


def meets(value, operator, target):
    value, target = float(value), float(target)
    return {">=": value >= target, "<=": value <= target, ">": value > target,
            "<": value < target, "==": value == target}[operator]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--filter", help="run tests whose name matches this regex")
    parser.add_argument("--list", action="store_true", help="list the tests and stop")
    parser.add_argument("--long", action="store_true",
                        help="run the long tests of dv/**/long_tests.txt, which CI does not run")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and cover point coverage in build/coverage "
                             "and write its summary per RTL unit")
    parser.add_argument("--jobs", type=int, default=cpu_count())
    parser.add_argument("--prepare", action="append", default=[],
                        help="shell command that writes test inputs, run beside the builds; "
                             "tests with +cases= wait for it")
    parser.add_argument("--no-merge", action="store_true",
                        help="with --coverage, leave the coverage data unmerged (mutant copies)")
    parser.add_argument("--rate", action="store_true",
                        help="run the tests one at a time and print each one's simulated cycles "
                             "per wall and CPU second")
    parser.add_argument("--repeat", type=int, default=1,
                        help="with --rate, run every test this many times and keep the run "
                             "with the least CPU time")
    args = parser.parse_args()
    global TEST_DIR, LOG_DIR, COVERAGE
    COVERAGE = args.coverage
    options = []
    if COVERAGE:
        TEST_DIR = os.path.join(COVERAGE_DIR, "test")
        LOG_DIR = os.path.join(TEST_DIR, "logs")
        options = COVERAGE_OPTIONS
        shutil.rmtree(os.path.join(COVERAGE_DIR, "data"), ignore_errors=True)
        os.makedirs(os.path.join(COVERAGE_DIR, "data"))

    tests = discover("long_tests.txt" if args.long else "tests.txt")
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

    # Builds, largest first, and each build's tests as soon as it is done, longest
    # first. Verilator runs, compile jobs and test runs all take their slot from one
    # jobserver, so the CPU count holds across builds.
    # Directories are named from every listed test, so a filtered run never puts one
    # build into the directory of another
    named = build_dirs(discover("tests.txt") + discover("long_tests.txt"))
    dirs = {(test.filelist, test.top): named[(test.filelist, test.top)] for test in tests}
    keys_of = {}
    for key in sorted(dirs, key=natural_key):
        keys_of.setdefault(dirs[key], []).append(key)
    tests_of = {directory: [test for test in tests if dirs[(test.filelist, test.top)] == directory]
                for directory in keys_of}
    durations = last_durations()

    def longest(directory):
        return max(durations.get(test.name, test.timeout) for test in tests_of[directory])

    # Of two builds with the same sources and equally long tests, the one with fewer
    # tests goes first, because it exists for its long tests (the full-size engine)
    order = sorted(((keys_of[directory][0], directory) for directory in keys_of),
                   key=lambda item: (-source_bytes(item[0][0]), -longest(item[1]),
                                     len(tests_of[item[1]])))
    cpus = cpu_count()
    started = time.monotonic()
    live = LiveResults()
    jobserver = Jobserver(max(1, args.jobs))
    preparation = Preparation(args.prepare, jobserver) if args.prepare else None
    ready = ReadyTests()
    build_table = []
    with concurrent.futures.ThreadPoolExecutor(max(1, min(len(keys_of), cpus // 2))) as builders, \
            concurrent.futures.ThreadPoolExecutor(1 if args.rate else max(1, args.jobs)) as runners:
        builds = [builders.submit(build, *item, jobserver, options, index == 0)
                  for index, item in enumerate(order)]
        runs = []
        for done in concurrent.futures.as_completed(builds):
            key, error, figures = done.result()
            build_table.append((key, error, figures))
            mine = tests_of[dirs[key]]
            if error:
                print(f"BUILD-ERROR {key[1]} ({key[0]}): {error}", flush=True)
                for test in mine:
                    test.status = "BUILD-ERROR"
                    test.detail = error
                    print(f"{test.status:15} {test.name}: {test.detail}", flush=True)
                    live.add(test)
                continue
            print(f"BUILT {key[1]} ({key[0]}): verilated in {figures['verilate']:.0f} s, "
                  f"{figures['cpp'] / 1e6:.1f} MB of C++ ({figures['slow'] / 1e6:.1f} MB at -O0) "
                  f"compiled in {figures['compile']:.0f} s, {figures['cpu']:.0f} s CPU", flush=True)
            executable = os.path.join(dirs[key], "V" + key[1])
            for test in mine:
                ready.add(test, executable, durations.get(test.name, test.timeout))
                runs.append(runners.submit(run_next, ready, jobserver, preparation, live))
        for future in concurrent.futures.as_completed(runs):
            test = future.result()
            detail = f": {test.detail}" if test.detail else ""
            speed = f", {test.cycles / test.cpu:.0f} cycles/s" if test.cycles and test.cpu else ""
            print(f"{test.status:15} {test.name} ({test.seconds:.1f} s{speed}){detail}", flush=True)
    live.close()

    with open(os.path.join(TEST_DIR, "builds.tsv"), "w") as handle:
        handle.write("top\tfile list\tverilate s\tC++ bytes\tC++ bytes at -O0\tcompile s\t"
                     "CPU s\terror\n")
        for (filelist, top), error, figures in build_table:
            handle.write(f"{top}\t{filelist}\t{figures['verilate']:.1f}\t{figures['cpp']}\t"
                         f"{figures['slow']}\t{figures['compile']:.1f}\t{figures['cpu']:.0f}\t"
                         f"{error or ''}\n")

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
            handle.write(result_line(test))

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
    # CPU time of every build and test, to compare runs on a shared machine
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    build_cpu = sum(figures["cpu"] for _, _, figures in build_table)
    test_cpu = sum(test.cpu for test in tests)
    if preparation:
        preparation.done.wait()
        print(f"test inputs written in {preparation.seconds:.0f} s, {preparation.cpu:.0f} s CPU")
        if preparation.error:
            print(f"test inputs: {preparation.error}")
            unexpected.append(preparation.error)
    print(f"{time.monotonic() - started:.0f} s wall, {usage.ru_utime + usage.ru_stime:.0f} s CPU "
          f"({build_cpu:.0f} s in builds, {test_cpu:.0f} s in tests) with {jobserver.slots} jobs "
          f"on {cpus} cores, load average {os.getloadavg()[0]:.1f} at the end")
    if COVERAGE and not args.no_merge:
        start = time.monotonic()
        for problem in coverage_summary(tests):
            print(f"coverage: {problem}")
            unexpected.append(problem)
        print(f"coverage merged in {time.monotonic() - start:.0f} s")
    if args.rate:
        executables = {test.name: os.path.join(dirs[(test.filelist, test.top)], "V" + test.top)
                       for test in tests}
        problems = repeat_runs(tests, executables, args.repeat)
        for problem in problems:
            print(f"rate: {problem}")
        unexpected += problems + simulation_rate(tests, args.repeat)
    if known_failed:
        print(f"{known_failed} known failures, listed above")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if unexpected else 0)


if __name__ == "__main__":
    main()
