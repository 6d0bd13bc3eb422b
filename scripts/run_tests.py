#!/usr/bin/env python3
"""Run make test targets and print one closing count line."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from run_dv import is_listed_failure, load_known, machine_jobs

# Time-out of each target, from its time pinned to two cores on a loaded machine
# (Verification plan, CI time). The step must leave .ci/run inside its 120 minutes.
TARGET_TIMEOUT_S = {
    # both top-level models built from clean, then the CI set two tests at a time: 2,890 s
    "dv-test": 4500,
}
# the slowest unit test, test-common, took 651 s and the ten proofs 141 s
DEFAULT_TIMEOUT_S = 1800
# Memory of one unit target with room. The top-level tests of dv-test share the machine
# with these and size their own pool.
TARGET_MEMORY_MB = 1024
RESULT_LINE = re.compile(r"^(PASS|FAIL|XFAIL|XPASS)\s+([\w.\-]+)(.*)$")

# Closing lines of the targets that report their own cases: the pattern, how many times it
# must appear, and the failures one line counts. Only these targets can pass with a listed
# failure, because only there does a missing or short count show that a run stopped early.
CLOSING = {
    "dv-test": (re.compile(r"^\d+ passed, (\d+) failed$"), 1, lambda m: int(m[1])),
    "test-frontend": (re.compile(r"^tb_acq: (?:PASS|FAIL \((\d+) cases?\))$"), 1, lambda m: int(m[1] or 0)),
    "test-acq-run": (re.compile(r"^tb_acq_run: (?:PASS|FAIL \((\d+) cases?\))$"), 1, lambda m: int(m[1] or 0)),
    "test-sched": (re.compile(r"^\d+ passed, (\d+) failed$"), 1, lambda m: int(m[1])),
    # one line for each of the two seeds
    "test-align": (re.compile(r"^(\d+) of (\d+) cases passed$"), 2, lambda m: int(m[2]) - int(m[1])),
    "formal": (re.compile(r"^\d+ passed, \d+ known failures, (\d+) failed$"), 1, lambda m: int(m[1])),
}


def stopped_early(target, lines, code):
    """Why the closing lines and exit code of a target do not show that it ran to its end, or None."""
    printed = sum(1 for line in lines if re.match(r"FAIL\b", line))
    if target not in CLOSING:
        return "it has no closing count to show that the rest ran"
    pattern, wanted, counted = CLOSING[target]
    closing = [counted(match) for match in map(pattern.match, lines) if match]
    if len(closing) != wanted:
        return f"{len(closing)} of its {wanted} closing lines"
    if sum(closing) != printed:
        return f"its closing lines count {sum(closing)} failures and it printed {printed}"
    if (code == 0) != (printed == 0):
        return f"exited with {code} after {printed} failures"
    return None


def run_target(target, coverage_dir=None):
    start = time.monotonic()
    timeout = TARGET_TIMEOUT_S.get(target, DEFAULT_TIMEOUT_S)
    env = dict(os.environ)
    env.pop("JDB_COVERAGE_FILE", None)
    env.pop("JDB_COVERAGE_DIR", None)
    if coverage_dir:
        # every model run by the target writes its own file here
        folder = Path(coverage_dir) / target
        shutil.rmtree(folder, ignore_errors=True)
        folder.mkdir(parents=True)
        env["JDB_COVERAGE_DIR"] = str(folder.resolve())
    # make runs in its own process group, so that a time-out also stops the builds and tests below it
    proc = subprocess.Popen(["make", "--no-print-directory", target], stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, env=env, start_new_session=True)
    try:
        output, _ = proc.communicate(timeout=timeout)
        code = proc.returncode
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        output, _ = proc.communicate()
        output += f"\ntimed out after {timeout} s\n"
        code = -1
    return output, code, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--coverage-dir", default=None)
    parser.add_argument("targets", nargs="+")
    args = parser.parse_args()
    targets = args.targets

    try:
        known = load_known()
    except ValueError as err:
        print(f"FAIL known-failures: {err}")
        print("0 passed, 1 failed")
        return 1
    passed = failed = 0
    workers = max(1, min(len(targets), machine_jobs(TARGET_MEMORY_MB)))
    with ThreadPoolExecutor(max_workers=workers) as pool:
        runs = list(pool.map(lambda target: run_target(target, args.coverage_dir), targets))
    for target, (output, code, seconds) in zip(targets, runs):
        sys.stdout.write(output)
        lines = output.splitlines()
        results = [match.groups() for match in map(RESULT_LINE.match, lines) if match]
        named = [result for result in results if result[1] != target]

        if named:
            # a target that reports its own cases: count those, then its closing lines. A FAIL
            # line under the target's own name, such as that of a run cut short, is a failure.
            listed = 0
            unlisted = sum(1 for verdict, name, _ in results if verdict == "FAIL" and name == target)
            for verdict, name, rest in named:
                if verdict in ("PASS", "XPASS"):
                    passed += 1
                elif verdict == "XFAIL" and target in ("dv-test", "formal"):
                    # run_dv.py and make formal match the list themselves
                    listed += 1
                elif is_listed_failure(known, name, rest.lstrip(": ")):
                    print(f"XFAIL {name} in {target}: {known[name][1]}")
                    listed += 1
                else:
                    unlisted += 1
            failed += unlisted
            problem = stopped_early(target, lines, code) if listed else None
            if problem:
                print(f"FAIL {target}: listed failures, but {problem}")
                failed += 1
            elif code != 0 and not listed and not unlisted:
                print(f"FAIL {target}: exited with {code}")
                failed += 1
            continue

        if code == 0:
            print(f"PASS {target} ({seconds:.0f} s)")
            passed += 1
        else:
            print(f"FAIL {target}: exited with {code} ({seconds:.0f} s)")
            failed += 1

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
