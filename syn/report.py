#!/usr/bin/env python3
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

NUMBER = r"(-?\d+(?:\.\d+)?)"
SLACK = re.compile(r"slack (setup|hold) (\w+) " + NUMBER + r"$")
PATH = re.compile(r"path (setup|hold) (\w+) (\S+) " + NUMBER + r" (\S+) (\S+)$")
UNIT = re.compile(r"unit (\S+) (\d+) " + NUMBER + r"$")


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: report.py SUMMARY")
    try:
        with open(sys.argv[1]) as summary:
            lines = summary.read().splitlines()
    except OSError as error:
        sys.exit(f"error: {error}")

    slack = {}
    paths = {}
    units = {}
    for number, line in enumerate(lines, 1):
        if match := SLACK.match(line):
            slack[match[1], match[2]] = float(match[3])
        elif match := PATH.match(line):
            paths.setdefault((match[1], match[2]), []).append(
                (match[3], float(match[4]), match[5], match[6]))
        elif match := UNIT.match(line):
            units[match[1]] = (int(match[2]), float(match[3]))
        else:
            sys.exit(f"error: line {number} not understood: {line!r}")

    missing = [f"{check} {corner}" for check in CHECKS for corner in CORNERS
               if (check, corner) not in slack]
    if missing or not units:
        sys.exit("error: summary lacks " + (", ".join(missing) or "unit figures"))

    print("corner  setup (ps)  hold (ps)")
    for corner in CORNERS:
        print(f"{corner:6}  {slack['setup', corner]:10.1f}  {slack['hold', corner]:9.1f}")

    print()
    print(f"{'unit':10} {'cells':>8} {'area (um2)':>11} "
          f"{'setup WC':>9} {'setup BC':>9} {'hold WC':>8} {'hold BC':>8}")
    worst = {key: {unit: value for unit, value, _, _ in rows}
             for key, rows in paths.items()}
    for unit, (cells, area) in sorted(units.items()):
        figures = [worst.get((check, corner), {}).get(unit)
                   for check in CHECKS for corner in CORNERS]
        text = " ".join(f"{'-' if value is None else f'{value:.1f}':>9}" for value in figures)
        print(f"{unit:10} {cells:8d} {area:11.1f} {text}")
    total_cells = sum(cells for cells, _ in units.values())
    total_area = sum(area for _, area in units.values())
    print(f"{'total':10} {total_cells:8d} {total_area:11.1f}")

    failing = [(check, corner, row) for (check, corner), rows in sorted(paths.items())
               for row in rows if row[1] < 0]
    if failing:
        print()
        print("failing paths, worst per unit:")
        for check, corner, (unit, value, start, end) in failing:
            print(f"  {check} {corner} {value:.1f} ps {start} -> {end}")
    if any(value < 0 for value in slack.values()):
        sys.exit(1)


if __name__ == "__main__":
    main()
