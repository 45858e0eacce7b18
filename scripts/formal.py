#!/usr/bin/env python3
"""Runs every SymbiYosys proof in formal/, or with --faults the properties of
each proof on a copy of the RTL with its planted fault, as a bounded check that
must then find a counterexample."""

import argparse
import concurrent.futures
import configparser
import glob
import os
import re
import shutil
import subprocess
import sys
import threading
import time

import jobslots

FORMAL_DIR = "formal"
BUILD_DIR = "build/formal"
FAULTS = os.path.join(FORMAL_DIR, "faults.txt")
TIMEOUT = 900


def read_sby(path):
    """Returns (mode, depth, engine) of a .sby file."""
    sections = {}
    current = None
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            match = re.match(r"^\[(\w+)\]\s*$", line)
            if match:
                current = match.group(1)
                sections[current] = []
            elif current and line.strip() and not line.startswith("#"):
                sections[current].append(line.strip())
    options = dict(line.split(None, 1) for line in sections.get("options", []) if " " in line)
    engine = " ".join(sections.get("engines", ["?"]))
    return options.get("mode", "?"), options.get("depth", "20"), engine


def header_reason(path, tag):
    """Reason given on a line '# TAG reason' among the leading comment lines, or None."""
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line.startswith("#"):
                break
            if line.startswith("# " + tag):
                return line[len("# " + tag):].strip() or "no reason given"
    return None


def known_reason(path):
    """A proof headed '# KNOWN reason' is reported but does not fail the run."""
    return header_reason(path, "KNOWN")


def is_long(path):
    """A proof headed '# LONG reason' runs only with --long."""
    return header_reason(path, "LONG") is not None


def describe(mode, depth, engine):
    if mode == "prove":
        return "unbounded" if "abc" in engine else f"unbounded (k-induction, k={depth})"
    if mode == "cover":
        return f"cover, depth {depth}"
    return f"bounded, depth {depth}"


def run_sby(sby, workdir, cwd):
    """Runs one proof and returns (status, seconds). Anything but PASS fails."""
    start = time.monotonic()
    try:
        result = subprocess.run(["sby", "-f", "-d", workdir, os.path.basename(sby)], cwd=cwd,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                stdin=subprocess.DEVNULL, timeout=TIMEOUT)
        output = result.stdout
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout.decode(errors="replace") if expired.stdout else ""
        code = None
    seconds = time.monotonic() - start
    os.makedirs(BUILD_DIR, exist_ok=True)
    name = os.path.splitext(os.path.basename(sby))[0]
    with open(os.path.join(BUILD_DIR, os.path.basename(workdir) + ".log"), "w") as log:
        log.write(output)
    if code is None:
        return f"TIMEOUT after {TIMEOUT} s", seconds
    done = re.findall(r"DONE \((\w+)", output)
    status = done[-1] if done else f"no result (exit {code})"
    failed = re.findall(r"failed (?:assertion|cover) \S*?\\?([\w\[\]\.]+) ", output)
    if status != "PASS" and failed:
        status += " " + ",".join(sorted(set(failed))[:3])
    if code != 0 and status.startswith("PASS"):
        status = f"exit {code}"
    return status, seconds


def proofs(long_only):
    return [path for path in sorted(glob.glob(os.path.join(FORMAL_DIR, "*.sby")))
            if is_long(path) == long_only]


class SharedSlots:
    """Slots of the jobserver fifo that .ci/run shares between the tests and the other
    checks (QAE_JOBSERVER is "path:count"), held while a proof runs. A k-induction proof
    runs its base case and its induction step at once, so it takes two."""

    lock = threading.Lock()

    def __init__(self, count):
        shared = jobslots.shared()
        self.handle = os.open(shared[0], os.O_RDWR) if shared else None
        self.count = min(count, shared[1]) if shared else 0
        self.tokens = b""

    def __enter__(self):
        if self.handle is not None:
            # Taken under one lock, so two proofs never each hold half of what they need
            with SharedSlots.lock:
                while len(self.tokens) < self.count:
                    self.tokens += os.read(self.handle, self.count - len(self.tokens))
        return self

    def __exit__(self, *_):
        if self.handle is not None:
            os.write(self.handle, self.tokens)
            os.close(self.handle)


def run_proofs(jobs, long_only, only):
    table = [path for path in proofs(long_only)
             if not only or os.path.splitext(os.path.basename(path))[0] in only]
    if not table:
        print("formal: no .sby files")
        print("0 passed, 1 failed")
        return 1

    def one(sby):
        name = os.path.splitext(os.path.basename(sby))[0]
        workdir = os.path.join("..", BUILD_DIR, name)
        mode, _, engine = read_sby(sby)
        with SharedSlots(2 if mode == "prove" and "smtbmc" in engine else 1):
            return sby, run_sby(sby, workdir, FORMAL_DIR)

    passed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        for sby, (status, seconds) in pool.map(one, table):
            mode, depth, engine = read_sby(sby)
            name = os.path.splitext(os.path.basename(sby))[0]
            reason = known_reason(sby)
            ok = status == "PASS"
            if ok:
                passed += 1
                verdict = "PASS"
            elif reason:
                known += 1
                verdict = f"KNOWN-FAIL {status} ({reason})"
            else:
                failed += 1
                verdict = "FAIL " + status
            print(f"{name:18} {engine:18} {describe(mode, depth, engine):32} {seconds:6.1f} s  "
                  f"{verdict}", flush=True)
    if known:
        print(f"{known} known issues (not counted)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def read_faults():
    """Lines of 'proof | depth | file | old text | new text'."""
    faults = []
    with open(FAULTS) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.rstrip("\n").split(" | ")]
            if len(fields) != 5 or not fields[1].isdigit():
                sys.exit(f"{FAULTS}:{number}: needs 'proof | depth | file | old | new'")
            faults.append(fields)
    return faults


def bounded_copy(sby, depth):
    """Rewrites a copied proof as a bounded check of the given depth, so that a
    fault shows as a counterexample trace rather than an open induction. A proof
    headed '# FAULT-ENGINE engine' runs its faults on that engine, and one headed
    '# FAULT-DEFINE NAME=value' adds that define, which may narrow the stimulus,
    because a counterexample of a narrower harness is one of the proof's too."""
    engine = header_reason(sby, "FAULT-ENGINE")
    define = header_reason(sby, "FAULT-DEFINE")
    with open(sby) as handle:
        text = handle.read()
    text = re.sub(r"(?m)^mode \w+$", "mode bmc", text)
    text = re.sub(r"(?m)^depth \d+$", f"depth {depth}", text)
    text = re.sub(r"(?m)^abc pdr$", "smtbmc yices", text)
    if engine:
        text = re.sub(r"(?ms)^\[engines\]\n.*?\n\n", f"[engines]\n{engine}\n\n", text)
    if define:
        text = re.sub(r"(?m)^read_slang ", f"read_slang -D {define} ", text)
    with open(sby, "w") as handle:
        handle.write(text)


def run_faults(jobs, only):
    faults = [fault for fault in read_faults() if not only or fault[0] in only]

    def one(item):
        # A proof may have several faults, so each gets its own copy
        index, fault = item
        proof, depth, path, old, new = fault
        root = os.path.join(BUILD_DIR, "faults", f"{proof}-{index}")
        shutil.rmtree(root, ignore_errors=True)
        shutil.copytree("rtl", os.path.join(root, "rtl"))
        shutil.copytree(FORMAL_DIR, os.path.join(root, FORMAL_DIR),
                        ignore=shutil.ignore_patterns("faults.txt"))
        target = os.path.join(root, path)
        with open(target) as handle:
            text = handle.read()
        if text.count(old) != 1:
            return fault, f"old text found {text.count(old)} times", 0.0
        with open(target, "w") as handle:
            handle.write(text.replace(old, new))
        bounded_copy(os.path.join(root, FORMAL_DIR, proof + ".sby"), depth)
        status, seconds = run_sby(os.path.join(FORMAL_DIR, proof + ".sby"), "work",
                                  os.path.join(root, FORMAL_DIR))
        return fault, status, seconds

    caught = missed = 0
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        for (proof, depth, path, old, new), status, seconds in pool.map(one, enumerate(faults)):
            ok = status.startswith("FAIL")
            caught += ok
            missed += not ok
            verdict = "caught" if ok else "NOT caught"
            print(f"{proof:16} bmc {depth:>2} {path}: '{old}' -> '{new}'  {seconds:6.1f} s  "
                  f"{verdict} ({status})", flush=True)
    print(f"{caught} caught, {missed} missed")
    return 1 if missed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--faults", action="store_true", help="run the planted faults instead")
    parser.add_argument("--only", help="comma-separated proof names to run")
    parser.add_argument("--long", action="store_true",
                        help="run the proofs marked LONG, which are too slow for CI")
    parser.add_argument("--jobs", type=int, default=max(1, len(os.sched_getaffinity(0)) // 2))
    args = parser.parse_args()
    if not shutil.which("sby"):
        print("formal: sby not found")
        print("0 passed, 1 failed")
        sys.exit(1)
    only = set(args.only.split(",")) if args.only else None
    sys.exit(run_faults(args.jobs, only) if args.faults else run_proofs(args.jobs, args.long, only))


if __name__ == "__main__":
    main()
