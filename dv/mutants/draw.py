import argparse
import csv
import os
import re
import subprocess
import tempfile

TABLE = "dv/mutants/mutants.tsv"
FIELDS = ["id", "unit", "file", "kind", "old", "new", "test", "waiver"]

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" >= ", " > "),
    (r" > ", " >= "),
    (r" < ", " <= "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
]

CONTROL = re.compile(
    r"\b(if|case)\b|(valid|ready|state|busy|lock|pin|seal|head|tail|count|"
    r"ptr|grant|pass|full|empty|done|pending|ack|err|narrow|mode|stall|"
    r"replay|hit|alloc|free|sel|phase|squash|park)\w*\s*(<=|=)"
)

UNIT_TEST = {"sb": "sb", "grp": "grp"}


def unit_of(path):
    name = os.path.basename(path)[len("hsb_"):-len(".v")]
    for unit in ("sq", "sb", "grp", "fwd", "l1", "mshr", "snp", "cfg"):
        if name == unit or name.startswith(unit + "_"):
            return unit
    return None


def mutate(text):
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, text)
        if match:
            return text[: match.start()] + replacement + text[match.end():]
    return None


def candidates():
    rows = []
    for name in sorted(os.listdir("rtl")):
        path = os.path.join("rtl", name)
        unit = unit_of(path) if name.endswith(".v") else None
        if unit is None:
            continue
        lines = open(path).read().splitlines()
        for text in lines:
            stripped = text.strip()
            if not stripped or stripped.startswith("//") or "input" in stripped \
                    or "output" in stripped or "parameter" in stripped:
                continue
            if lines.count(text) != 1:
                continue
            new = mutate(text)
            if new is None:
                continue
            kind = "control" if CONTROL.search(stripped) else "data"
            rows.append((unit, path, kind, text, new))
    return rows


def shuffled(items, count, source):
    with tempfile.NamedTemporaryFile("w", delete=False) as handle:
        handle.write("\n".join(str(index) for index in range(len(items))) + "\n")
        listing = handle.name
    with tempfile.NamedTemporaryFile("w", delete=False) as handle:
        handle.write(source * 4096)
        random_source = handle.name
    out = subprocess.run(
        ["shuf", "-n", str(count), "--random-source=" + random_source, listing],
        check=True, capture_output=True, text=True).stdout.split()
    os.unlink(listing)
    os.unlink(random_source)
    return [items[int(index)] for index in out]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--source", default="haifa-sb mutants\n")
    args = parser.parse_args()

    existing = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            existing = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], row["old"]) for row in existing}
    pool = [row for row in candidates() if (row[1], row[3]) not in taken]
    want = args.count - len(existing)
    if want <= 0:
        return
    control = [row for row in pool if row[2] == "control"]
    data = [row for row in pool if row[2] == "data"]
    have_control = sum(1 for row in existing if row["kind"] == "control")
    take_control = max(0, min(len(control), (args.count + 1) // 2 - have_control))
    drawn = shuffled(control, take_control, args.source)
    drawn += shuffled(data, want - len(drawn), args.source)

    next_id = 1 + max([int(row["id"][1:]) for row in existing] or [0])
    for unit, path, kind, old, new in drawn:
        existing.append({
            "id": "M%02d" % next_id, "unit": unit, "file": path, "kind": kind,
            "old": old, "new": new, "test": UNIT_TEST.get(unit, "top"),
            "waiver": ""})
        next_id += 1
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(existing)


if __name__ == "__main__":
    main()
