#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SLACKS = [(check, corner) for corner in CORNERS for check in CHECKS]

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

HEADER = (f"{'run':24} {'cells':>7} {'area um2':>10} {'util %':>6} "
          f"{'setup WC':>9} {'hold WC':>8} {'setup BC':>9} {'hold BC':>8} "
          f"{'DRC':>5} {'unrouted':>8} {'min':>5} {'GB':>5}  result")


class Missing(Exception):
    pass


def read_metric(logs, stage, key):
    path = logs / f"{stage}.json"
    try:
        metrics = json.loads(path.read_text())
    except (OSError, ValueError) as error:
        raise Missing(f"{path.name}: {error.__class__.__name__}")
    if key not in metrics:
        raise Missing(f"{path.name} lacks {key}")
    return metrics[key]


def read_summary(path):
    try:
        lines = path.read_text().splitlines()
    except OSError:
        raise Missing(f"no {path.name}")
    slack = {}
    unrouted = None
    for number, line in enumerate(lines, 1):
        if match := SLACK.match(line):
            slack[match[1], match[2]] = float(match[3])
        elif match := UNROUTED.match(line):
            unrouted = int(match[1])
        else:
            raise Missing(f"{path.name} line {number} not understood: {line!r}")
    absent = [f"{check} {corner}" for check, corner in SLACKS if (check, corner) not in slack]
    if unrouted is None:
        absent.append("unrouted count")
    if absent:
        raise Missing(f"{path.name} lacks " + ", ".join(absent))
    return slack, unrouted


def seconds(text):
    total = 0.0
    for field in text.split(":"):
        total = total * 60 + float(field)
    return total


def stage_times(logs):
    run_time = 0.0
    peak = 0
    for log in sorted(logs.glob("*.log")):
        for line in log.read_text(errors="replace").splitlines():
            if match := ELAPSED.search(line):
                run_time += seconds(match[1])
                peak = max(peak, int(match[2]))
    if run_time == 0:
        raise Missing("no stage times")
    return run_time, peak


def report(work, name):
    logs = work / "logs" / "asap7" / name / "base"
    reports = work / "reports" / "asap7" / name / "base"

    slack, unrouted = read_summary(reports / "hsb_layout.txt")
    figures = {label: read_metric(logs, stage, key) for label, (stage, key) in METRICS.items()}
    if not (reports / "5_route_drc.rpt").exists():
        raise Missing("no 5_route_drc.rpt")
    run_time, peak = stage_times(logs)

    violations = [f"{check} {corner}" for check, corner in SLACKS if slack[check, corner] < 0]
    if figures["drc"] != 0:
        violations.append("router DRC")
    if unrouted != 0:
        violations.append("unrouted nets")

    slacks = " ".join(f"{slack[key]:>{9 if key[0] == 'setup' else 8}.1f}" for key in SLACKS)
    result = "fail: " + ", ".join(violations) if violations else "pass"
    print(f"{name:24} {figures['cells']:>7,} {figures['area']:>10,.1f} "
          f"{100 * figures['utilization']:>6.1f} {slacks} {figures['drc']:>5} {unrouted:>8} "
          f"{run_time / 60:>5.0f} {peak / 1024 / 1024:>5.1f}  {result}")
    return not violations


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py WORK_HOME DESIGN_NICKNAME...")
    work = Path(sys.argv[1])

    print(HEADER)
    passed = 0
    for name in sys.argv[2:]:
        try:
            passed += report(work, name)
        except Missing as reason:
            print(f"{name:24} error: {reason}")
    failed = len(sys.argv) - 2 - passed
    print(f"{passed} of {passed + failed} runs pass")
    if failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
