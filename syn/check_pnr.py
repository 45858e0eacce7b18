#!/usr/bin/env python3
"""Fails a layout run that is not routed clean or has negative slack at a corner."""

import argparse
import glob
import json
import math
import os
import re
import sys

CORNERS = ("WC", "BC")
# OpenSTA gives a huge slack when no path is timed
NO_PATH = 1e20


def read_signoff(path, errors):
    values = {}
    unrouted_nets = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            try:
                if fields[0] == "unrouted_net" and len(fields) == 2:
                    unrouted_nets.append(fields[1])
                elif len(fields) == 2:
                    values[fields[0]] = float(fields[1])
                elif len(fields) == 3 and fields[1] in CORNERS:
                    values[(fields[0], fields[1])] = float(fields[2])
                else:
                    raise ValueError
            except ValueError:
                errors.append(f"{path}: unparsed line: {line.rstrip()}")
    return values, unrouted_nets


def read_metric(path, name, errors):
    if not os.path.isfile(path):
        errors.append(f"missing report {path}")
        return None
    with open(path) as handle:
        metrics = json.load(handle)
    if name not in metrics:
        errors.append(f"{path}: no {name}")
        return None
    return float(metrics[name])


def run_time(log_dir):
    """Wall time in seconds and peak memory in MB over the stage logs."""
    seconds = 0.0
    peak = 0
    for path in glob.glob(os.path.join(log_dir, "*.log")):
        with open(path) as handle:
            for line in handle:
                match = re.search(r"Elapsed time: ([\d:.]+)\[h:\]min:sec.*Peak memory: (\d+)KB", line)
                if match:
                    total = 0.0
                    for part in match.group(1).split(":"):
                        total = total * 60 + float(part)
                    seconds += total
                    peak = max(peak, int(match.group(2)) // 1024)
    return seconds, peak


def check(work, variant):
    errors = []
    reports = os.path.join(work, "reports", variant)
    logs = os.path.join(work, "logs", variant)
    unit = os.path.basename(os.path.normpath(work))

    # Per-corner figures written after the final report
    signoff = os.path.join(reports, "6_signoff.rpt")
    if not os.path.isfile(signoff):
        errors.append(f"missing report {signoff}")
        values, unrouted_nets = {}, []
    else:
        values, unrouted_nets = read_signoff(signoff, errors)
    required = ["cells", "cell_area_um2", "flops", "macros", "macro_area_um2", "nets", "unrouted"]
    required += [(kind, corner) for corner in CORNERS
                 for kind in ("setup_ws", "hold_ws", "setup_tns", "hold_tns")]
    for key in required:
        if os.path.isfile(signoff) and key not in values:
            errors.append(f"{signoff}: no {' '.join(key) if isinstance(key, tuple) else key}")

    # Routing
    if values.get("nets", 1) <= 0:
        errors.append("no signal nets in the routed block")
    if values.get("unrouted", 0) > 0:
        errors.append(f"{int(values['unrouted'])} unrouted nets, first {', '.join(unrouted_nets)}")
    drc = read_metric(os.path.join(logs, "5_2_route.json"), "detailedroute__route__drc_errors", errors)
    if drc is not None and drc > 0:
        errors.append(f"{int(drc)} router DRC violations ({os.path.join(reports, '5_route_drc.rpt')})")

    # Slack at each corner
    for corner in CORNERS:
        for kind in ("setup_ws", "hold_ws"):
            slack = values.get((kind, corner))
            if slack is None:
                continue
            if slack >= NO_PATH:
                errors.append(f"{kind} {corner}: no timed path")
            elif math.copysign(1.0, slack) < 0:
                errors.append(f"{kind} {corner} {slack:.3f} ps")
    report = os.path.join(logs, "6_report.json")
    for kind in ("setup", "hold"):
        if not os.path.isfile(report) and kind == "hold":
            break
        slack = read_metric(report, f"finish__timing__{kind}__ws", errors)
        if slack is not None and math.copysign(1.0, slack) < 0:
            errors.append(f"flow's worst {kind} slack {slack:.1f} ps")

    seconds, peak = run_time(logs)
    if seconds <= 0:
        errors.append(f"no stage times in {logs}")
    slack_text = " ".join(
        f"{corner} setup {values.get(('setup_ws', corner), float('nan')):.1f} "
        f"hold {values.get(('hold_ws', corner), float('nan')):.1f}"
        for corner in CORNERS)
    print(f"{unit}: {int(values.get('cells', -1))} cells, "
          f"{values.get('cell_area_um2', float('nan')):.1f} um2, "
          f"{int(values.get('flops', -1))} flops, {int(values.get('macros', -1))} macros "
          f"({values.get('macro_area_um2', float('nan')):.1f} um2), "
          f"{int(values.get('unrouted', -1))} unrouted, "
          f"{'?' if drc is None else int(drc)} DRC, {slack_text} ps, "
          f"{seconds / 60:.1f} min, peak {peak} MB")
    for error in errors:
        print(f"{unit}: FAIL {error}")
    if not errors:
        print(f"{unit}: PASS")
    return not errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", nargs="+", help="WORK_HOME of a layout run (build/pnr/<unit>)")
    parser.add_argument("--variant", default="asap7/qae_reduced/base")
    args = parser.parse_args()
    results = [check(work, args.variant) for work in args.work]
    sys.exit(0 if all(results) else 1)


if __name__ == "__main__":
    main()
