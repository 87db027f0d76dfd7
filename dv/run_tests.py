import re
import shlex
import subprocess
import sys

SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed")
TIMEOUT = 1800


def start(binary):
    try:
        return subprocess.Popen(shlex.split(binary), stdout=subprocess.PIPE, stderr=subprocess.PIPE, text=True)
    except OSError as error:
        return error


def collect(binary, proc):
    if isinstance(proc, OSError):
        print(f"{binary}: did not run ({proc})")
        return 0, 1
    try:
        stdout, stderr = proc.communicate(timeout=TIMEOUT)
    except subprocess.TimeoutExpired as error:
        proc.kill()
        proc.communicate()
        print(f"{binary}: did not run ({error})")
        return 0, 1
    sys.stdout.write(stdout)
    sys.stderr.write(stderr)
    counts = [SUMMARY.match(line) for line in stdout.splitlines()]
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
    # every testbench runs at once, and the results are printed in the order given
    running = [(binary, start(binary)) for binary in sys.argv[1:]]
    total_passed = total_failed = 0
    for binary, proc in running:
        passed, failed = collect(binary, proc)
        print(f"{binary}: {passed} passed, {failed} failed")
        total_passed += passed
        total_failed += failed
    print(f"{total_passed} passed, {total_failed} failed")
    return 1 if total_failed or not sys.argv[1:] else 0


if __name__ == "__main__":
    sys.exit(main())
