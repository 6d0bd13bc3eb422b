#!/usr/bin/env python3
"""Run the top-level testbench's tests and print one verdict line per test."""

import argparse
import fnmatch
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

KNOWN_FILE = Path("dv/known_failures.txt")
BUILDS = ["small", "large"]
# Builds with the RAM wrappers on the macro models. Their results are named build.test.
MACRO_BUILDS = ["macro", "macro-large"]
# Memory of one top-level test with room. two_channel_load on the large build peaks at 51 MB.
TEST_MEMORY_MB = 256
# Time-out of one test. The slowest CI test, clock_reversal_4k, took 580 s pinned to two
# cores on a loaded machine (Verification plan, CI time). The long set runs outside CI, and
# timing_8k_2000 (37 million cycles) ran past an hour beside layouts on a loaded machine.
TEST_TIMEOUT_S = {"ci": 1200, "long": 14400}
# Listing the tests of a build takes well under a second
LIST_TIMEOUT_S = 60
VERDICT = re.compile(r"^(PASS|FAIL) (\S+)(?:: (.*))?$")
CHECK_NAME = re.compile(r"^[a-z][a-z0-9_]*$")
# A failure line joins its misses with "; ", and each miss ends with the checks it names
MISS_CHECKS = re.compile(r"(?:\s*\[[a-z][a-z0-9_]*\])+\s*$")


def load_known(path=KNOWN_FILE):
    """Listed tests, each with the set of checks it may miss and the reason."""
    known = {}
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(" ", 2)
        checks = fields[1].split(",") if len(fields) == 3 else []
        if not checks or not all(CHECK_NAME.match(check) for check in checks):
            raise ValueError(f"{path}:{number}: not a name, its checks and a reason")
        known[fields[0]] = (set(checks), fields[2])
    return known


def missed_checks(reason):
    """The checks that a failure reason names, or an empty set if any miss in it names none."""
    checks = set()
    for miss in reason.split("; "):
        tail = MISS_CHECKS.search(miss)
        if not tail:
            return set()
        checks.update(re.findall(r"\[(\w+)\]", tail.group(0)))
    return checks


def is_listed_failure(known, name, reason):
    """A failure is the listed one only if it names checks and every one is listed for the test."""
    checks = missed_checks(reason)
    return name in known and bool(checks) and checks <= known[name][0]


def machine_jobs(job_memory_mb):
    """Jobs for the cores this process may use, each with job_memory_mb of the memory free now."""
    cores = len(os.sched_getaffinity(0))
    with open("/proc/meminfo") as meminfo:
        free_kb = next(int(line.split()[1]) for line in meminfo if line.startswith("MemAvailable:"))
    return max(1, min(cores, free_kb // 1024 // job_memory_mb))


def list_tests(binary):
    proc = subprocess.run([str(binary), "--list"], stdout=subprocess.PIPE, text=True, timeout=LIST_TIMEOUT_S)
    if proc.returncode != 0:
        raise RuntimeError(f"{binary} --list exited with {proc.returncode}")
    tests = []
    for line in proc.stdout.splitlines():
        fields = line.split()
        if len(fields) == 2:
            tests.append((fields[0], fields[1]))
    return tests


def run_test(binary, name, timeout, log_dir, extra):
    start = time.monotonic()
    build_name = binary.parent.name
    label = name if build_name in BUILDS else f"{build_name}.{name}"
    command = [str(binary), "--test", name, "+verilator+rand+reset+2"] + extra

    # coverage data of the test, removed first so that a test that dies leaves none
    coverage_file = binary.parent.parent / "coverage" / binary.parent.name / f"{name}.dat"
    coverage_file.parent.mkdir(parents=True, exist_ok=True)
    for stale in coverage_file.parent.glob(f"{name}.*dat"):
        stale.unlink()
    env = dict(os.environ)
    env.pop("JDB_COVERAGE_DIR", None)
    env["JDB_COVERAGE_FILE"] = str(coverage_file.resolve())

    try:
        proc = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, timeout=timeout,
                              env=env)
        output, code = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as err:
        output = err.stdout.decode(errors="replace") if isinstance(err.stdout, bytes) else (err.stdout or "")
        output += f"\nFAIL {name}: no verdict within {timeout} s\n"
        code = None
    seconds = time.monotonic() - start
    (log_dir / f"{label}.log").write_text(output)
    verdicts = [match for match in map(VERDICT.match, output.splitlines()) if match and match.group(2) == name]
    if code is None:
        verdict, reason = "FAIL", f"no verdict within {timeout} s"
    elif not verdicts:
        verdict, reason = "FAIL", f"exited with {code} and no verdict"
    else:
        verdict, reason = verdicts[-1].group(1), verdicts[-1].group(3) or ""

    # A model exits with 1 after a failed test. Another exit code or an assertion is added
    # to the reason as a miss that names no check, so it can never pass as a listed failure.
    if code is not None and verdict == "PASS" and code != 0:
        verdict, reason = "FAIL", f"exited with {code}"
    elif code is not None and verdicts and verdict == "FAIL" and code != 1:
        reason += f"; exited with {code}"
    if verdict == "FAIL":
        for line in output.splitlines():
            if "Assertion failed in" in line:
                reason += "; " + line.split("%Error: ", 1)[-1].strip()
                break
    notes = [line[5:] for line in output.splitlines() if line.startswith("NOTE ")]
    return label, verdict, reason, notes, seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/dv")
    parser.add_argument("--set", choices=["ci", "long"], default="ci")
    parser.add_argument("--jobs", type=int, default=0, help="tests at a time, 0 to fit the cores and memory")
    parser.add_argument("--only", nargs="*", default=None, help="test names or shell patterns")
    parser.add_argument("--no-assert", action="store_true", help="debug aid: leave the RTL assertions off")
    parser.add_argument("--builds", nargs="+", choices=BUILDS + MACRO_BUILDS, default=BUILDS)
    parser.add_argument("--macro", nargs="*", default=[], help="tests of the set to run on the macro build as well")
    args = parser.parse_args()

    try:
        known = load_known()
    except ValueError as err:
        print(f"FAIL known-failures: {err}")
        print("0 passed, 1 failed")
        return 1
    build = Path(args.build)
    log_dir = build / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)

    selections = [(build_name, args.only, False) for build_name in args.builds]
    if args.macro:
        selections.append(("macro", args.macro, True))
    jobs = []
    broken = []
    for build_name, patterns, named in selections:
        binary = build / build_name / "Vjdb_rx_top"
        if not binary.exists():
            broken.append(f"{build_name} build missing ({binary})")
            continue
        try:
            names = list_tests(binary)
        except (RuntimeError, OSError, subprocess.TimeoutExpired) as err:
            broken.append(f"{build_name} build cannot list its tests: {err}")
            continue
        chosen = [name for name, test_set in names if test_set == args.set
                  and (not patterns or any(fnmatch.fnmatchcase(name, pattern) for pattern in patterns))]
        # A test named for the macro build that it does not hold fails, never a skip
        for pattern in patterns if named else []:
            if not any(fnmatch.fnmatchcase(name, pattern) for name in chosen):
                broken.append(f"{build_name} build holds no {args.set} test {pattern}")
        jobs += [(binary, name) for name in chosen]

    passed = failed = 0
    for problem in broken:
        print(f"FAIL dv-build: {problem}")
        failed += 1
    if not jobs:
        print(f"FAIL dv-{args.set}: no test selected")
        failed += 1

    timeout = TEST_TIMEOUT_S[args.set]
    workers = max(1, min(len(jobs), args.jobs or machine_jobs(TEST_MEMORY_MB)))
    print(f"dv-{args.set}: {len(jobs)} tests, {workers} at a time")
    with ThreadPoolExecutor(max_workers=workers) as pool:
        extra = ["--no-assert"] if args.no_assert else []
        futures = [pool.submit(run_test, binary, name, timeout, log_dir, extra) for binary, name in jobs]
        for future in futures:
            label, verdict, reason, notes, seconds = future.result()
            name = label.split(".", 1)[-1]
            for note in notes:
                print(f"  {label}: {note}")
            if verdict == "PASS":
                if name in known:
                    print(f"XPASS {label} ({seconds:.0f} s)")
                else:
                    print(f"PASS {label} ({seconds:.0f} s)")
                passed += 1
            elif is_listed_failure(known, name, reason):
                print(f"XFAIL {label}: {reason} (listed: {known[name][1]})")
            elif name in known:
                print(f"FAIL {label}: {reason} (listed for {', '.join(sorted(known[name][0]))} only)")
                failed += 1
            else:
                print(f"FAIL {label}: {reason}")
                failed += 1
            sys.stdout.flush()

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
