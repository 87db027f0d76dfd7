#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

NUMBER = r"(-?\d+(?:\.\d+)?)"
SLACK = re.compile(r"slack (setup|hold) (\w+) " + NUMBER + r"$")
UNROUTED = re.compile(r"unrouted (\d+)$")
ELAPSED = re.compile(r"Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")

# cells, area and utilization are taken after routing and before filler cells
# are inserted, so that the cell count compares with synthesis
METRICS = {
    "cells": ("5_1_grt", "globalroute__design__instance__count__stdcell"),
    "area": ("5_1_grt", "globalroute__design__instance__area"),
    "utilization": ("5_1_grt", "globalroute__design__instance__utilization"),
    "drc": ("5_2_route", "detailedroute__route__drc_errors"),
}


def fail(message):
    sys.exit(f"error: {message}")


def read_metric(logs, stage, key):
    path = logs / f"{stage}.json"
    try:
        metrics = json.loads(path.read_text())
    except (OSError, ValueError) as error:
        fail(f"{path}: {error}")
    if key not in metrics:
        fail(f"{path} lacks {key}")
    return metrics[key]


def seconds(text):
    total = 0.0
    for field in text.split(":"):
        total = total * 60 + float(field)
    return total


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_report.py WORK_HOME DESIGN_NICKNAME")
    work = Path(sys.argv[1])
    name = sys.argv[2]
    logs = work / "logs" / "asap7" / name / "base"
    reports = work / "reports" / "asap7" / name / "base"

    summary_path = reports / "hsb_layout.txt"
    try:
        lines = summary_path.read_text().splitlines()
    except OSError as error:
        fail(error)
    slack = {}
    unrouted = None
    for number, line in enumerate(lines, 1):
        if match := SLACK.match(line):
            slack[match[1], match[2]] = float(match[3])
        elif match := UNROUTED.match(line):
            unrouted = int(match[1])
        else:
            fail(f"{summary_path} line {number} not understood: {line!r}")
    missing = [f"{check} {corner}" for check in CHECKS for corner in CORNERS
               if (check, corner) not in slack]
    if missing or unrouted is None:
        fail(f"{summary_path} lacks " + (", ".join(missing) or "the unrouted count"))

    figures = {label: read_metric(logs, stage, key) for label, (stage, key) in METRICS.items()}
    if not (reports / "5_route_drc.rpt").exists():
        fail(f"{reports / '5_route_drc.rpt'} is missing")

    run_time = 0.0
    peak = 0
    for log in sorted(logs.glob("*.log")):
        for line in log.read_text(errors="replace").splitlines():
            if match := ELAPSED.search(line):
                run_time += seconds(match[1])
                peak = max(peak, int(match[2]))
    if run_time == 0:
        fail(f"no stage times in {logs}")

    print(f"{name}")
    print(f"  cells        {figures['cells']:,}")
    print(f"  area         {figures['area']:,.1f} um2")
    print(f"  utilization  {100 * figures['utilization']:.1f} %")
    for corner in CORNERS:
        print(f"  slack {corner}     setup {slack['setup', corner]:.1f} ps, "
              f"hold {slack['hold', corner]:.1f} ps")
    print(f"  router DRC   {figures['drc']}")
    print(f"  unrouted     {unrouted}")
    print(f"  run time     {run_time / 60:.1f} min, peak memory {peak / 1024 / 1024:.2f} GB")

    violations = [f"{check} {corner}" for (check, corner), value in slack.items() if value < 0]
    if figures["drc"] != 0:
        violations.append("router DRC")
    if unrouted != 0:
        violations.append("unrouted nets")
    if violations:
        fail(f"{name} fails: " + ", ".join(violations))
    print("  pass")


if __name__ == "__main__":
    main()
