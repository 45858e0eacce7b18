#!/usr/bin/env python3
"""Unit results and failing paths from the synthesis reports in build/synth."""

import argparse
import collections
import os
import re

INSTANCES = {
    "u_cmd": "qae_cmd", "u_axi": "qae_axi", "u_pagedec": "qae_pagedec",
    "u_filter": "qae_filter", "u_keynorm": "qae_keynorm", "u_bloom": "qae_bloom",
    "u_route": "qae_grace_route", "u_hash": "qae_hash", "u_emit": "qae_grace_emit",
    "u_part": "qae_part", "u_spill": "qae_spill", "u_out": "qae_out", "u_sort": "qae_sort",
    "u_rst_sync": "qae_top", "u_rungen": "qae_rungen", "u_merge": "qae_merge",
}


def read_summary(path):
    values = {}
    with open(path) as handle:
        for line in handle:
            match = re.match(r"(worst slack at a flop|worst slack as mapped|worst slack|tns) (\S+)", line)
            if match:
                values[match.group(1)] = match.group(2)
            match = re.match(r"area (\S+) um2, (\d+) instances", line)
            if match:
                values["area"] = match.group(1)
                values["instances"] = match.group(2)
    return values


def read_endpoints(path):
    with open(path) as handle:
        next(handle)
        for line in handle:
            fields = line.rstrip("\n").split("\t") + ["0", ""]
            slack, start, end, cells, slowest, at = fields[:6]
            yield float(slack), start, end, int(cells), float(slowest), at


def owner(top, name):
    """Unit and instance path of a pin or port name in the netlist of top."""
    parts = re.split(r"[/.]", name)
    unit = top
    for part in parts[:-1]:
        if part in INSTANCES and part not in ("u_rst_sync",):
            unit = INSTANCES[part]
    instance = "/".join(name.split("/")[:-1]) or "(top)"
    return unit, instance


def module_cells(path):
    """Mapped cells, flops and area of every module of a unit's synth_stat.txt."""
    with open(path) as handle:
        text = handle.read()
    sections = re.split(r"\n=== (.+?) ===\n", text)
    for index in range(1, len(sections), 2):
        name, body = sections[index], sections[index + 1]
        if name == "design hierarchy":
            continue
        cells = flops = 0
        area = 0.0
        for match in re.finditer(r"^\s+(\d+)\s+([\d.E+-]+)\s+(\S+_ASAP7\S*|fake\S+)$", body, re.M):
            count = int(match.group(1))
            cells += count
            area += float(match.group(2))
            if match.group(3).startswith(("DFF", "ASYNC_DFF", "DHL", "DLL")):
                flops += count
        yield name, cells, flops, area


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", default="build/synth")
    parser.add_argument("--failing", metavar="TOP", help="list the failing paths of one run")
    parser.add_argument("--count", type=int, default=5, help="paths shown per group")
    parser.add_argument("--cells", action="store_true", help="largest modules after mapping")
    args = parser.parse_args()

    if args.cells:
        rows = []
        for unit in sorted(os.listdir(args.dir)):
            stat = os.path.join(args.dir, unit, "reports/asap7/qae_full/base/synth_stat.txt")
            if os.path.isfile(stat):
                rows += [(unit,) + row for row in module_cells(stat)]
        print("unit\tmodule\tcells\tflops\tarea")
        for unit, name, cells, flops, area in sorted(rows, key=lambda row: -row[2])[:40]:
            print(f"{unit}\t{name}\t{cells}\t{flops}\t{area:.0f}")
        return

    if args.failing:
        path = os.path.join(args.dir, args.failing, "worst_endpoints.tsv")
        groups = collections.OrderedDict()
        for slack, start, end, cells, slowest, _ in read_endpoints(path):
            if slack >= 0:
                break
            key = owner(args.failing, end)[0], owner(args.failing, start)[0]
            groups.setdefault(key, []).append((slack, start, end, cells, slowest))
        for (end_unit, start_unit), paths in groups.items():
            print(f"{end_unit} (from {start_unit}): {len(paths)} endpoints, worst {paths[0][0]:.1f} ps")
            for slack, start, end, cells, slowest in paths[:args.count]:
                print(f"  {slack:9.1f}  {start}  ->  {end}  ({cells} cells, slowest {slowest:.0f} ps)")
        return

    print("unit\tas mapped\tworst slack\tworst at a flop\ttns\tarea\tinstances\tworst path")
    for unit in sorted(os.listdir(args.dir)):
        summary = os.path.join(args.dir, unit, "summary.txt")
        if not os.path.isfile(summary):
            continue
        values = read_summary(summary)
        worst = next(read_endpoints(os.path.join(args.dir, unit, "worst_endpoints.tsv")), None)
        path = f"{worst[1]} -> {worst[2]}, {worst[3]} cells, slowest {worst[4]:.0f} ps" if worst else ""
        print("\t".join([unit, values.get("worst slack as mapped", ""), values.get("worst slack", ""), values.get("worst slack at a flop", ""),
                         values.get("tns", ""), values.get("area", ""), values.get("instances", ""),
                         path]))


if __name__ == "__main__":
    main()
