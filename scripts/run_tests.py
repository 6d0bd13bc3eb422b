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

KNOWN_FILE = Path("dv/known_failures.txt")
# Time-out of each target, from its time pinned to two cores on a loaded machine
# (Verification plan, CI time). The step must leave .ci/run inside its 120 minutes.
TARGET_TIMEOUT_S = {
    # both top-level models built from clean, then the CI set two tests at a time: 2,890 s
    "dv-test": 4500,
}
# the slowest unit test, test-common, took 651 s and the ten proofs 141 s
DEFAULT_TIMEOUT_S = 1800
RESULT_LINE = re.compile(r"^(PASS|FAIL|XFAIL|XPASS)\s+([\w.\-]+)")


def load_known():
    known = {}
    if KNOWN_FILE.exists():
        for line in KNOWN_FILE.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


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

    known = load_known()
    passed = failed = 0
    workers = max(1, min(len(targets), len(os.sched_getaffinity(0)), 4))
    with ThreadPoolExecutor(max_workers=workers) as pool:
        runs = list(pool.map(lambda target: run_target(target, args.coverage_dir), targets))
    for target, (output, code, seconds) in zip(targets, runs):
        sys.stdout.write(output)
        results = [m.groups() for m in map(RESULT_LINE.match, output.splitlines()) if m]
        named = [r for r in results if r[1] != target]

        if named:
            # a runner that reports its own tests: count those, and its exit code as well
            for verdict, name in named:
                if verdict in ("PASS", "XPASS"):
                    passed += 1
                elif verdict == "FAIL" and (name in known or target in known):
                    reason = known.get(name) or known.get(target)
                    print(f"XFAIL {name} in {target}: {reason}")
                elif verdict == "XFAIL" and name in known:
                    continue
                else:
                    failed += 1
            if code != 0 and not any(v == "FAIL" for v, _ in named) and target not in known:
                print(f"FAIL {target}: exited with {code}")
                failed += 1
            continue

        if code == 0:
            print(f"PASS {target} ({seconds:.0f} s)")
            passed += 1
        elif target in known:
            print(f"XFAIL {target}: {known[target]}")
        else:
            print(f"FAIL {target}: exited with {code} ({seconds:.0f} s)")
            failed += 1

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
