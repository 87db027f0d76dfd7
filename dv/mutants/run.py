import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import time

TABLE = "dv/mutants/mutants.tsv"
KNOWN = "dv/tests/cases/known_failures.txt"
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed")
RESULT = re.compile(r"^(PASS|FAIL|KNOWN) (\S+) \(seed \d+\): (.*)$")
BINARY = {"sb": "sb-large/tb_sb", "grp": "grp-large/tb_grp", "top": "top-large/hsb_tb"}
MAX_WAIVERS = 2
GONE = ("line gone", "no build")
# proofs start first, then the rows of the largest modules, which rebuild the most files
HEAVY = ("sq", "sb")


def copy_tree(tree):
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    for item in ("rtl", "dv", "Makefile"):
        if os.path.isdir(item):
            shutil.copytree(item, os.path.join(tree, item))
        else:
            shutil.copy(item, os.path.join(tree, item))


def apply(row, tree):
    path = os.path.join(tree, row["file"])
    lines = open(path).read().split("\n")
    hits = [index for index, text in enumerate(lines) if text == row["old"]]
    if len(hits) != 1:
        return False
    lines[hits[0]] = row["new"]
    open(path, "w").write("\n".join(lines))
    return True


# every tree is built under one ccache, so a mutant recompiles only the files that its
# mutated module changed; paths below the work folder are hashed relative to it
def build(tree, target, args, jobs):
    env = dict(os.environ)
    env.update(OBJCACHE="ccache", CCACHE_DIR=os.path.join(args.work, "ccache"),
               CCACHE_BASEDIR=args.work, CCACHE_NOHASHDIR="1")
    command = ["make", "-C", tree, "BUILD=out", "JOBS=%d" % jobs,
               "VERILATOR=" + args.verilator, os.path.join("out", target)]
    return subprocess.run(command, capture_output=True, text=True, env=env)


def first_error(text):
    for line in text.splitlines():
        if "%Error" in line or "error:" in line:
            return line.strip()[:160]
    return "see the build output"


def run_top(tree, names, args):
    command = [os.path.join(tree, "out", BINARY["top"]), "+verilator+rand+reset+2",
               "--jobs", str(args.row_jobs), "--timeout", str(args.timeout),
               "--known", KNOWN, "--log", os.path.join(tree, "out", "logs")] + names
    try:
        test = subprocess.run(command, capture_output=True, text=True,
                              timeout=args.timeout * len(names) + 60)
    except subprocess.TimeoutExpired:
        return "survived (time-out is no kill)"
    results = [RESULT.match(line) for line in test.stdout.splitlines()]
    results = [match for match in results if match]
    caught = [match for match in results
              if match.group(1) == "FAIL" and not match.group(3).startswith("timeout")]
    if caught:
        return "killed (%s: %s)" % (caught[0].group(2), caught[0].group(3)[:120])
    if len(results) != len(names):
        return "killed (test run ended without a result for every test, exit %d)" % test.returncode
    if any(match.group(1) == "FAIL" for match in results):
        return "survived (time-out is no kill)"
    if any(match.group(1) == "KNOWN" for match in results):
        return "survived (a named test is a known failure)"
    return "survived"


def run_unit(tree, kind, args):
    try:
        test = subprocess.run([os.path.join(tree, "out", BINARY[kind])], capture_output=True,
                              text=True, timeout=args.timeout, cwd=tree)
    except subprocess.TimeoutExpired:
        return "survived (time-out is no kill)"
    summary = [line for line in test.stdout.splitlines() if SUMMARY.match(line)]
    if test.returncode != 0 or (summary and SUMMARY.match(summary[-1]).group(2) != "0"):
        return "killed"
    return "survived"


# a proof row has its own eqy config, dv/mutants/<id>.eqy, read with the unchanged and the
# mutated tree in place of @GOLD@ and @GATE@
def run_proof(row, tree, args):
    config = open(os.path.join("dv/mutants", row["id"] + ".eqy")).read()
    config = config.replace("@GOLD@", args.base).replace("@GATE@", tree)
    path = os.path.join(tree, "equiv.eqy")
    open(path, "w").write(config)
    workdir = os.path.join(tree, "equiv")
    # a proof has hundreds of small partitions and starts before the other rows, so it
    # takes every job and shares the cores with the rows that follow
    try:
        subprocess.run(["eqy", "-f", "-j", str(args.jobs), "-d", workdir, path],
                       capture_output=True, text=True, timeout=args.timeout)
    except subprocess.TimeoutExpired:
        return "survived (proof undecided in time)"
    for status in ("PASS", "FAIL", "UNKNOWN", "ERROR"):
        if os.path.exists(os.path.join(workdir, status)):
            break
    else:
        status = "ERROR"
    if status == "PASS":
        return "proved equivalent"
    return "survived (eqy %s)" % status


def run_row(row, args):
    start = time.monotonic()
    result = check_row(row, args)
    return "%s [%.0f s]" % (result, time.monotonic() - start)


def check_row(row, args):
    tree = os.path.abspath(os.path.join(args.work, row["id"]))
    copy_tree(tree)
    if not apply(row, tree):
        shutil.rmtree(tree, ignore_errors=True)
        return "line gone"
    kind, _, names = row["test"].partition(":")
    if kind == "top" and not names:
        result = "survived (no top-level test named)"
    elif kind == "eqy":
        result = run_proof(row, tree, args)
    else:
        made = build(tree, BINARY[kind], args, args.row_jobs)
        if made.returncode != 0:
            result = "no build (%s)" % first_error(made.stdout + made.stderr)
        elif kind == "top":
            result = run_top(tree, names.split(","), args)
        else:
            result = run_unit(tree, kind, args)
    if not args.keep:
        shutil.rmtree(tree, ignore_errors=True)
    return result


# the unchanged tree is built first: it fills the cache, and a build or test binary that
# cannot be made unchanged would otherwise show every row as "no build"
def build_base(rows, args):
    copy_tree(args.base)
    kinds = sorted({row["test"].partition(":")[0] for row in rows} - {"eqy"})
    for kind in kinds:
        made = build(args.base, BINARY[kind], args, args.jobs)
        if made.returncode != 0:
            print("unchanged tree does not build %s: %s"
                  % (BINARY[kind], first_error(made.stdout + made.stderr)))
            return False
    return True


def start_order(row):
    kind = row["test"].partition(":")[0]
    if kind == "eqy":
        return 0
    if row["unit"] in HEAVY:
        return 1
    return 2 if kind == "top" else 3


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--parallel", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--rows", nargs="*", default=[])
    parser.add_argument("--keep", action="store_true")
    args = parser.parse_args()
    args.work = os.path.abspath(args.work)
    args.base = os.path.join(args.work, "base")
    args.row_jobs = max(1, args.jobs // args.parallel)
    start = time.monotonic()

    with open(TABLE) as handle:
        table = list(csv.DictReader(handle, delimiter="\t"))
    rows = [row for row in table if row["unit"] in args.units
            and (not args.rows or row["id"] in args.rows)]
    if not rows:
        print("no mutant rows for units %s" % " ".join(args.units))
        print("0 passed, 1 failed")
        return 1
    for tool in ("make", "ccache", "eqy"):
        if shutil.which(tool) is None:
            print("missing tool: %s" % tool)
            print("0 passed, 1 failed")
            return 1
    if not build_base(rows, args):
        print("0 passed, 1 failed")
        return 1
    print("unchanged tree built in %.0f s" % (time.monotonic() - start), flush=True)

    results = []
    with concurrent.futures.ThreadPoolExecutor(args.parallel) as pool:
        queue = sorted(rows, key=start_order)
        futures = {pool.submit(run_row, row, args): row for row in queue}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            results.append((row, future.result()))
            print("%s %s %s: %s" % (row["id"], row["unit"], row["test"], results[-1][1]),
                  flush=True)

    passed = failed = 0
    for row, result in sorted(results, key=lambda item: item[0]["id"]):
        if result.startswith(GONE):
            print("%s %s: the row must leave the table" % (row["id"], result))
            failed += 1
        elif result.startswith(("killed", "proved")):
            passed += 1
        elif row["waiver"]:
            print("%s waived: %s" % (row["id"], row["waiver"]))
            passed += 1
        else:
            print("%s survived and is neither waived nor proved" % row["id"])
            failed += 1
    waived = [row["id"] for row in table if row["waiver"]]
    if len(waived) > MAX_WAIVERS:
        print("%d waivers in the table, at most %d allowed: %s"
              % (len(waived), MAX_WAIVERS, " ".join(waived)))
        failed += 1
    print("%d rows in %.0f s, %d jobs, %d rows at a time"
          % (len(rows), time.monotonic() - start, args.jobs, args.parallel))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
