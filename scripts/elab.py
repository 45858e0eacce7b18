#!/usr/bin/env python3
"""Yosys elaboration of every build: latches, loops, undriven and multiply driven nets."""

import argparse
import concurrent.futures
import json
import os
import subprocess
import sys

import flist

WAIVERS = "rtl/elab_waivers.txt"
LOG_DIR = "build/elab"
LATCH_CELLS = "t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_*"


def load_waivers():
    """Lines of '<module> <latch|undriven> <reason>'."""
    waivers = set()
    if os.path.isfile(WAIVERS):
        with open(WAIVERS) as handle:
            for number, line in enumerate(handle, 1):
                line = line.split("#")[0].strip()
                if not line:
                    continue
                fields = line.split(None, 2)
                if len(fields) < 3 or fields[1] not in ("latch", "undriven"):
                    sys.exit(f"{WAIVERS}:{number}: needs '<module> latch|undriven <reason>'")
                waivers.add((fields[0], fields[1]))
    return waivers


def base_module(name):
    # Elaborated names carry the instance path after a dollar sign
    return name.lstrip("\\").split("$")[0]


def undriven_nets(netlist):
    """Nets that the front end ties to x because nothing drives them."""
    found = []
    for module, body in netlist["modules"].items():
        names = {}
        for net, info in body["netnames"].items():
            for bit, signal in enumerate(info["bits"]):
                names.setdefault(signal, f"{net}[{bit}]")
        for cell in body["cells"].values():
            if cell["type"] != "$buf":
                continue
            if all(bit == "x" for bit in cell["connections"]["A"]):
                nets = [names.get(bit, str(bit)) for bit in cell["connections"]["Y"]]
                found.append((module, ", ".join(nets)))
    return found


def elab(build, waivers):
    name, top, filelist, defines = build
    files, incdirs, list_defines, missing = flist.parse(filelist)
    if missing:
        return name, ["missing " + " ".join(missing)]
    work = os.path.join(LOG_DIR, name)
    os.makedirs(work, exist_ok=True)
    latch_file = os.path.join(work, "latches.txt")
    json_file = os.path.join(work, "netlist.json")
    args = ["--keep-hierarchy", "-D", "SYNTHESIS", "--top", top]
    for define in list_defines + defines:
        args += ["-D", define]
    for incdir in incdirs:
        args += ["-I", incdir]
    script = "\n".join([
        "read_slang " + " ".join(args + files),
        f"hierarchy -top {top}",
        "proc",
        f"write_json {json_file}",
        f"tee -q -o {latch_file} select -list {LATCH_CELLS}",
        "flatten",
        "check -assert",
    ])
    with open(os.path.join(work, "elab.ys"), "w") as handle:
        handle.write(script + "\n")
    env = dict(os.environ, TMPDIR="/tmp")
    result = subprocess.run(["yosys", "-s", os.path.join(work, "elab.ys")], stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, env=env)
    with open(os.path.join(work, "yosys.log"), "w") as handle:
        handle.write(result.stdout)

    problems = []
    lines = result.stdout.splitlines()
    for index, line in enumerate(lines):
        if line.startswith("Warning: found logic loop") or line.startswith(
                "Warning: multiple conflicting drivers") or "is used but has no driver" in line:
            problems.append(line[len("Warning: "):].rstrip(":") + " " +
                            (lines[index + 1].strip() if index + 1 < len(lines) else ""))
        elif line.startswith("ERROR:") or ": error:" in line:
            problems.append(line.strip())
    if result.returncode != 0 and not problems:
        problems.append(f"yosys exit {result.returncode}")

    if os.path.isfile(latch_file):
        with open(latch_file) as handle:
            for line in handle:
                cell = line.strip()
                if cell and (base_module(cell.split("/")[0]), "latch") not in waivers:
                    problems.append(f"latch {cell}")
    elif result.returncode == 0:
        problems.append("latch list not written")

    if os.path.isfile(json_file):
        with open(json_file) as handle:
            netlist = json.load(handle)
        for module, nets in undriven_nets(netlist):
            if (base_module(module), "undriven") not in waivers:
                problems.append(f"undriven in {module}: {nets}")
    elif result.returncode == 0:
        problems.append("netlist not written")
    return name, problems


LONG = "rtl/elab_long.txt"


def long_builds():
    """Builds whose flattened check runs outside CI, one name per line."""
    names = set()
    if os.path.isfile(LONG):
        with open(LONG) as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                if line:
                    names.add(line.split()[0])
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--long", action="store_true",
                        help="elaborate only the builds of rtl/elab_long.txt")
    args = parser.parse_args()
    os.makedirs(LOG_DIR, exist_ok=True)
    table = flist.builds("rtl/builds.txt")
    if not table:
        sys.exit("elab: no builds in rtl/builds.txt")
    long_names = long_builds()
    unknown = long_names - {build[0] for build in table}
    if unknown:
        sys.exit("elab: rtl/elab_long.txt names unknown builds: " + " ".join(sorted(unknown)))
    if args.long:
        table = [build for build in table if build[0] in long_names]
    else:
        for build in table:
            if build[0] in long_names:
                print(f"elab {build[0]}: not run here, see rtl/elab_long.txt and make elab-long")
        table = [build for build in table if build[0] not in long_names]
    waivers = load_waivers()
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(len(os.sched_getaffinity(0))) as pool:
        for name, problems in pool.map(lambda build: elab(build, waivers), table):
            if problems:
                failed += 1
                print(f"elab {name}: FAIL")
                for problem in problems[:20]:
                    print("    " + problem)
            else:
                print(f"elab {name}: ok")
    print(f"elab: {len(table) - failed} clean, {failed} failed (logs in {LOG_DIR})")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
