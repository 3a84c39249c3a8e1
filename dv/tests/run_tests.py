#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
CASES = ROOT / "dv" / "tests" / "cases" / "tests.txt"
KNOWN = ROOT / "dv" / "tests" / "known_failures.txt"
# seconds each test took in a whole run on an idle 8-core machine, so the longest start first
DURATIONS = ROOT / "dv" / "tests" / "cases" / "durations.txt"
BUILD = Path(os.environ.get("HMP_BUILD", ROOT / "build")).resolve()
MAX_JOBS = 8
# a wall-clock limit only against a hung process; the harness has its own cycle watchdog
TIME_LIMIT = 2400


def read_cases(path):
    cases = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split()
        if len(fields) < 2:
            raise SystemExit(f"{path}:{number}: a test needs a name and a config")
        cases.append((fields[0], fields[1], fields[2:]))
    names = [name for name, _, _ in cases]
    duplicates = {name for name in names if names.count(name) > 1}
    if duplicates:
        raise SystemExit(f"{path}: duplicate test names {sorted(duplicates)}")
    return cases


def read_known(path):
    known = {}
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        if not reason.strip():
            raise SystemExit(f"{path}:{number}: known failure {name} has no reason")
        known[name] = reason.strip()
    return known


def read_durations(path):
    durations = {}
    if not path.exists():
        return durations
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if len(fields) != 2:
            raise SystemExit(f"{path}:{number}: a duration needs a test name and seconds")
        durations[fields[0]] = float(fields[1])
    return durations


def run_case(name, config, arguments):
    binary = BUILD / "sim" / config / "hmp_sim"
    directory = BUILD / "tests" / name
    directory.mkdir(parents=True, exist_ok=True)
    log = directory / "log.txt"
    if not binary.exists():
        log.write_text(f"missing simulator {binary}\n")
        return name, False, 0.0, "no simulator"
    command = [str(binary), *arguments, "--dump", str(directory / "samples")]
    coverage = directory / "coverage.dat"
    coverage.unlink(missing_ok=True)
    environment = dict(os.environ, HMP_ROOT=str(ROOT), HMP_COVERAGE_FILE=str(coverage))
    start = time.monotonic()
    try:
        result = subprocess.run(command, cwd=ROOT, env=environment, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, timeout=TIME_LIMIT, check=False)
        output = result.stdout.decode(errors="replace")
        passed = result.returncode == 0 and output.rstrip().endswith("PASS")
        detail = "" if passed else f"exit {result.returncode}"
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace")
        passed = False
        detail = f"timed out after {TIME_LIMIT} s"
    log.write_text(" ".join(command) + "\n" + output)
    return name, passed, time.monotonic() - start, detail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=MAX_JOBS)
    parser.add_argument("--record", type=Path, help="write the seconds of every test run here")
    parser.add_argument("names", nargs="*", help="run only these tests")
    options = parser.parse_args()

    cases = read_cases(CASES)
    known = read_known(KNOWN)
    unknown = sorted(set(known) - {name for name, _, _ in cases})
    if unknown:
        raise SystemExit(f"{KNOWN}: names not in the test list: {unknown}")
    if options.names:
        missing = sorted(set(options.names) - {name for name, _, _ in cases})
        if missing:
            raise SystemExit(f"no such tests: {missing}")
        cases = [case for case in cases if case[0] in options.names]

    # longest first, and a test with no recorded time counts as long
    durations = read_durations(DURATIONS)
    longest = max(durations.values(), default=0.0)
    cases.sort(key=lambda case: -durations.get(case[0], longest + 1.0))

    jobs = max(1, min(options.jobs, MAX_JOBS))
    seconds_taken = {}
    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_case, *case) for case in cases]
        for future in concurrent.futures.as_completed(futures):
            name, ok, seconds, detail = future.result()
            seconds_taken[name] = seconds
            if ok:
                passed += 1
                verdict = "PASS"
                if name in known:
                    verdict = "PASS (listed as a known failure)"
            elif name in known:
                known_failed += 1
                verdict = f"KNOWN-FAIL ({known[name]})"
            else:
                failed += 1
                verdict = f"FAIL ({detail}, log {BUILD / 'tests' / name / 'log.txt'})"
            print(f"{name:32s} {seconds:7.1f} s  {verdict}", flush=True)

    if options.record:
        options.record.write_text("".join(f"{name} {seconds_taken[name]:.0f}\n" for name in sorted(seconds_taken)))

    summary = f"{passed} passed, {failed} failed"
    if known_failed:
        summary += f", {known_failed} known failures"
    print(summary)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
