import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import re
import sys

TABLE = "dv/mutants/mutants.tsv"
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed")
BINARY = {"sb": "sb-large/tb_sb", "grp": "grp-large/tb_grp", "top": "top-large/hsb_tb"}


def apply(row, tree):
    path = os.path.join(tree, row["file"])
    lines = open(path).read().split("\n")
    hits = [index for index, text in enumerate(lines) if text == row["old"]]
    if len(hits) != 1:
        return False
    lines[hits[0]] = row["new"]
    open(path, "w").write("\n".join(lines))
    return True


def run_row(row, work, jobs):
    tree = os.path.abspath(os.path.join(work, row["id"]))
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    for item in ("rtl", "dv", "Makefile"):
        if os.path.isdir(item):
            shutil.copytree(item, os.path.join(tree, item))
        else:
            shutil.copy(item, os.path.join(tree, item))
    if not apply(row, tree):
        return "line gone"
    # a test column of the form top:NAME runs named top-level tests only
    test_kind, _, test_names = row["test"].partition(":")
    binary = os.path.join("out", BINARY[test_kind])
    build = subprocess.run(["make", "-C", tree, "BUILD=out", "JOBS=%d" % jobs, binary],
                           capture_output=True, text=True)
    if build.returncode != 0:
        return "no build"
    try:
        command = [os.path.join(tree, binary)]
        if test_names:
            command += ["+verilator+rand+reset+2", "--jobs", "2", "--log",
                        os.path.join(tree, "out", "logs")] + test_names.split(",")
        test = subprocess.run(command, capture_output=True, text=True, timeout=900, cwd=tree)
    except subprocess.TimeoutExpired:
        return "survived (time-out is no kill)"
    summary = [line for line in test.stdout.splitlines() if SUMMARY.match(line)]
    failed = test.returncode != 0 or (summary and SUMMARY.match(summary[-1]).group(2) != "0")
    shutil.rmtree(tree, ignore_errors=True)
    return "killed" if failed else "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--parallel", type=int, default=4)
    args = parser.parse_args()
    with open(TABLE) as handle:
        rows = [row for row in csv.DictReader(handle, delimiter="\t")
                if row["unit"] in args.units]
    if not rows:
        print("no mutant rows for units %s" % " ".join(args.units))
        return 1
    killed = survived = 0
    with concurrent.futures.ThreadPoolExecutor(args.parallel) as pool:
        futures = {pool.submit(run_row, row, args.work, args.jobs): row for row in rows}
        results = []
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            results.append((row, future.result()))
            print("%s %s %s: %s" % (row["id"], row["unit"], row["test"], results[-1][1]),
                  flush=True)
    for row, result in sorted(results, key=lambda item: item[0]["id"]):
        waived = bool(row["waiver"]) and result.startswith("survived")
        if waived:
            print("%s waived: %s" % (row["id"], row["waiver"]))
        if result == "killed" or waived:
            killed += 1
        else:
            survived += 1
    print("%d passed, %d failed" % (killed, survived))
    return 1 if survived else 0


if __name__ == "__main__":
    sys.exit(main())
