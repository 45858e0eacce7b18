#!/usr/bin/env python3
"""Verilator -Wall and slang on every build in rtl/builds.txt."""

import concurrent.futures
import os
import subprocess
import sys

import flist

WAIVERS = "rtl/lint_waivers.vlt"
LOG_DIR = "build/lint"


def run(command, log):
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    log.write("$ " + " ".join(command) + "\n" + result.stdout + "\n")
    return result.returncode, result.stdout


def lint(build):
    name, top, filelist, defines = build
    problems = []
    _, _, _, missing = flist.parse(filelist)
    if missing:
        return name, ["missing " + " ".join(missing)]
    define_args = ["+define+" + define for define in defines]
    with open(os.path.join(LOG_DIR, name + ".log"), "w") as log:
        code, output = run(["verilator", "--lint-only", "-Wall", "--top-module", top, WAIVERS,
                            "-f", filelist] + define_args, log)
        findings = [line for line in output.splitlines() if line.startswith("%")]
        if code != 0 or findings:
            problems.append("verilator: " + (findings[0] if findings else f"exit {code}"))
        code, output = run(["slang", "-Werror", "--top", top, "-f", filelist] + define_args, log)
        findings = [line for line in output.splitlines() if ": warning:" in line or ": error:" in line]
        if code != 0 or findings:
            problems.append("slang: " + (findings[0] if findings else f"exit {code}"))
    return name, problems


def main():
    os.makedirs(LOG_DIR, exist_ok=True)
    table = flist.builds(sys.argv[1] if len(sys.argv) > 1 else "rtl/builds.txt")
    if not table:
        sys.exit("lint: no builds in rtl/builds.txt")
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(len(os.sched_getaffinity(0))) as pool:
        for name, problems in pool.map(lint, table):
            if problems:
                failed += 1
                print(f"lint {name}: FAIL")
                for problem in problems:
                    print("    " + problem)
            else:
                print(f"lint {name}: ok")
    print(f"lint: {len(table) - failed} clean, {failed} failed (logs in {LOG_DIR})")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
