import re
import shlex
import subprocess
import sys

SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed")


def run(binary):
    try:
        proc = subprocess.run(shlex.split(binary), capture_output=True, text=True, timeout=1800)
    except (OSError, subprocess.TimeoutExpired) as error:
        print(f"{binary}: did not run ({error})")
        return 0, 1
    sys.stdout.write(proc.stdout)
    sys.stderr.write(proc.stderr)
    counts = [SUMMARY.match(line) for line in proc.stdout.splitlines()]
    counts = [match for match in counts if match]
    if not counts:
        print(f"{binary}: no summary line, exit code {proc.returncode}")
        return 0, 1
    passed, failed = int(counts[-1].group(1)), int(counts[-1].group(2))
    if proc.returncode != 0 and failed == 0:
        print(f"{binary}: exit code {proc.returncode} with no failed test")
        failed = 1
    return passed, failed


def main():
    total_passed = total_failed = 0
    for binary in sys.argv[1:]:
        passed, failed = run(binary)
        print(f"{binary}: {passed} passed, {failed} failed")
        total_passed += passed
        total_failed += failed
    print(f"{total_passed} passed, {total_failed} failed")
    return 1 if total_failed or not sys.argv[1:] else 0


if __name__ == "__main__":
    sys.exit(main())
