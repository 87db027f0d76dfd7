import argparse
import os
import re
import sys

HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")
LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*$")
UNITS = ["hsb_sq", "hsb_fwd", "hsb_sb", "hsb_grp", "hsb_l1", "hsb_mshr", "hsb_snp", "hsb_cfg", "hsb_top"]
# the ram wrapper is only instanced inside the l1, and the byte-mask include serves the sb
UNIT_OF_FILE = {"hsb_ram_sp": "hsb_l1", "hsb_byte_mask": "hsb_sb"}


class InputError(Exception):
    pass


def unit_of(path):
    stem = os.path.splitext(os.path.basename(path))[0]
    if stem in UNIT_OF_FILE:
        return UNIT_OF_FILE[stem]
    for unit in sorted(UNITS, key=len, reverse=True):
        if stem == unit or stem.startswith(unit + "_"):
            return unit
    raise InputError(f"{path}: file belongs to no unit")


def spans(text):
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    points = {}
    with open(path) as data:
        if data.readline().rstrip("\n") != HEADER:
            raise InputError(f"{path}: not a Verilator coverage file")
        for number, text in enumerate(data, 2):
            match = POINT.match(text.rstrip("\n"))
            if not match:
                raise InputError(f"{path}:{number}: unreadable line")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, separator, value = item.partition("\x02")
                if not separator:
                    raise InputError(f"{path}:{number}: unreadable field {item!r}")
                fields[key] = value
            for key in ("f", "l", "t", "page"):
                if key not in fields:
                    raise InputError(f"{path}:{number}: no {key} field")
            module = fields["page"].partition("/")[2]
            if fields["t"] == "user":
                label = fields.get("o", "cover")
                key = ("user", module + "." + (fields["l"] if label == "cover" else label))
            else:
                key = (fields["t"], fields["f"], int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            lines = spans(fields["S"]) if "S" in fields else {int(fields["l"])}
            count, old_lines = points.get(key, (0, set()))
            points[key] = (count + int(match.group(2)), old_lines | lines)
    if not points:
        raise InputError(f"{path}: no coverage points")
    return points


def read_table(path, fields):
    rows = []
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, fields - 1)
            if len(parts) < fields:
                raise InputError(f"{path}:{number}: expected {fields} fields with a reason last")
            rows.append((number, parts))
    return rows


def read_exclusions(path):
    excluded = {}
    for number, (file, lines, reason) in read_table(path, 3):
        if not re.fullmatch(r"[\d,-]+", lines):
            raise InputError(f"{path}:{number}: bad line list {lines}")
        excluded[(number, file)] = (spans(lines), reason)
    return excluded


def read_known(path):
    known = {}
    for number, (name, figure, reason) in read_table(path, 3):
        try:
            known[name] = float(figure)
        except ValueError:
            raise InputError(f"{path}:{number}: bad figure {figure}")
    return known


def checker_labels(folder):
    labels = set()
    for name in sorted(os.listdir(folder)):
        if name.endswith(".sv"):
            module = os.path.splitext(name)[0]
            for text in open(os.path.join(folder, name)):
                match = LABEL.match(text)
                if match:
                    labels.add(f"{module}.{match.group(1)}")
    return labels


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--checkers", required=True)
    parser.add_argument("--rtl", default="rtl/")
    parser.add_argument("--goal", type=float, default=90.0)
    args = parser.parse_args()

    try:
        points = read_points(args.data)
        excluded = read_exclusions(args.exclude)
        known = read_known(args.known)
        labels = checker_labels(args.checkers)
    except (OSError, ValueError, InputError) as error:
        print(f"coverage: {error}")
        return 2

    # line and branch points of the rtl, less the exclusions
    matched = set()
    reached = set()

    def is_excluded(file, line, count):
        for (number, excluded_file), (lines, _) in excluded.items():
            if excluded_file == file and line in lines:
                matched.add((number, line))
                if count:
                    reached.add(number)
                return True
        return False

    line_count = {}
    branch = {}
    missed = []
    for key, (count, lines) in points.items():
        if key[0] not in ("line", "branch") or not key[1].startswith(args.rtl):
            continue
        kind, file = key[0], key[1]
        if kind == "branch":
            if not is_excluded(file, key[2], count):
                branch.setdefault(file, []).append(count > 0)
                if not count:
                    missed.append(f"{file}:{key[2]} {key[4]} branch")
            continue
        for line in lines:
            if not is_excluded(file, line, count):
                # a line counts as hit only if every point that spans it was hit
                line_count[(file, line)] = line_count.get((file, line), True) and count > 0

    # an exclusion must still name code without a hit, line for line
    for (number, file), (lines, _) in excluded.items():
        if any((number, line) not in matched for line in lines):
            print(f"coverage: {args.exclude}:{number}: a line of the exclusion has no point")
            return 2
        if number in reached:
            print(f"coverage: {args.exclude}:{number}: excluded code was reached")
            return 2
    if not line_count or not branch:
        print("coverage: no line or branch points of the rtl in the data")
        return 2

    files = sorted({file for file, _ in line_count} | set(branch))
    table = {}
    try:
        [unit_of(file) for file in files]
    except InputError as error:
        print(f"coverage: {error}")
        return 2
    for file in files:
        lines = [hit for (name, _), hit in line_count.items() if name == file]
        arms = branch.get(file, [])
        row = (sum(lines), len(lines), sum(arms), len(arms))
        for name in (file, unit_of(file), "total"):
            old = table.get(name, (0, 0, 0, 0))
            table[name] = tuple(a + b for a, b in zip(old, row))

    print(f"{'file or unit':<24} {'lines':>13} {'line %':>7} {'branches':>13} {'branch %':>8}")
    for name in files + UNITS + ["total"]:
        if name not in table:
            continue
        if name == UNITS[0] or name == "total":
            print()
        lines_hit, lines, arms_hit, arms = table[name]
        label = os.path.basename(name)
        print(f"{label:<24} {lines_hit:>6}/{lines:<6} {percent(lines_hit, lines):>7.1f}"
              f" {arms_hit:>6}/{arms:<6} {percent(arms_hit, arms):>8.1f}")

    missed += [f"{file}:{line} line" for (file, line), hit in sorted(line_count.items()) if not hit]
    if missed:
        print()
        print("not reached:")
        for text in sorted(missed, key=lambda item: (item.split(":")[0], int(re.split("[: ]", item)[1]))):
            print("  " + text)

    misses = []
    lines_hit, lines, arms_hit, arms = table["total"]
    for name, figure in (("total-line", percent(lines_hit, lines)), ("total-branch", percent(arms_hit, arms))):
        if figure < args.goal:
            misses.append((name, figure))

    # cover points of the checkers
    covers = {key[1]: count for key, (count, _) in points.items() if key[0] == "user"}
    print()
    print(f"{'cover point':<56} {'hits':>8}")
    for name in sorted(covers):
        print(f"{name:<56} {covers[name]:>8}")
        if covers[name] == 0:
            misses.append(("cover " + name, 0.0))
    for label in sorted(labels):
        if label not in covers:
            print(f"coverage: cover point {label} is missing from the data")
            return 2

    print()
    failed = 0
    for name, figure in misses:
        key = name.replace("cover ", "", 1)
        if key in known and figure >= known[key]:
            print(f"KNOWN {name}: {figure:.1f}")
        else:
            print(f"MISS {name}: {figure:.1f}")
            failed += 1
    for key in sorted(set(known) - {name.replace("cover ", "", 1) for name, _ in misses}):
        print(f"known miss {key} is met now")
    print(f"coverage: {failed} misses")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
