#!/usr/bin/env python3
"""Draw, apply and run one-line RTL mutants (deliberate test bugs)."""

import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from run_dv import machine_jobs

TABLE = Path("dv/mutants/table.csv")
WAIVERS = Path("dv/mutants/waivers.txt")
PROOFS = Path("dv/mutants/proofs.txt")
RAM_BOX = Path("dv/mutants/jdb_ram_sp_box.sv")
KNOWN = Path("dv/known_failures.txt")
FIELDS = ["id", "kind", "file", "line", "old", "new", "test"]
WORK = Path("build/mutants")
# Time-outs from the runs pinned to two cores (Verification plan, CI time)
# a unit test in a copy with its build, test-frontend and its sweeps the longest
RUN_TIMEOUT_S = 1800
# the small top-level model of the copy built without coverage, then its test
TOP_RUN_TIMEOUT_S = 2700
# make prove-mutant-01, the longest proof
PROOF_TIMEOUT_S = 1800
# Memory of one row with room, for its unit build and run. The one row on the small
# top-level model compiles with the model's own job count (dv/tests.mk).
RUN_MEMORY_MB = 1024

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("&&", "||"),
    ("||", "&&"),
    ("==", "!="),
    ("!=", "=="),
    (">=", ">"),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (">>>", ">>"),
    ("<<", ">>"),
    ("~", ""),
    ("!", ""),
    ("'0", "'1"),
]

CONTROL_WORDS = re.compile(
    r"state|valid|ready|count|ptr|start|done|pending|busy|first|last|cut|discard|"
    r"commit|lock|epoch|bank|enable|_en\b|reset|rst|gen\b|drop|full|empty"
)

# Unit test that owns each file prefix; files without one fall back to the top-level set
UNIT_TESTS = {
    "jdb_fft_inbuf": "test-sched",
    "jdb_fft_sched": "test-sched",
    "jdb_fifo": "test-sched",
    "jdb_fft": "test-fft",
    "jdb_twiddle": "test-fft",
    "jdb_halfband": "test-resampler",
    "jdb_resampler": "test-resampler",
    "jdb_farrow": "test-resampler",
    "jdb_cmult": "test-common",
    "jdb_cordic": "test-common",
    "jdb_recip": "test-common",
    "jdb_derotator": "test-common",
    "jdb_eq_derot": "test-common",
    "jdb_eq": "test-eq",
    "jdb_chest": "test-chest",
    "jdb_align": "test-align",
    "jdb_acq": "test-frontend",
    "jdb_map": "test-control",
    "jdb_regs": "test-control",
    "jdb_chan_ctrl": "test-control",
    "jdb_reorder": "test-tracking",
    "jdb_cp_track": "test-tracking",
    "jdb_track": "test-tracking",
    "jdb_pilot_lock": "test-lock",
    "jdb_lock": "test-lock",
    "jdb_loop": "test-loop",
}
TOP_LEVEL_TEST = "dv-small-e2e_4k_cp192"

# A kill is a failed check, an assertion or the cycle watchdog, never a build error or time-out
KILL_MARK = re.compile(r"\bFAIL\b|Assertion failed|watchdog")
NAMED_FAIL = re.compile(r"^\s*FAIL\s+([\w.\-]+)")
CHECK_TAG = re.compile(r"\[([a-z][a-z0-9_]*)\]")
CASE_SUMMARY = re.compile(r": FAIL \(\d+ cases?\)")
SKIP_FILES = re.compile(r"_pkg\.sv$|jdb_rx_top\.sv$|jdb_channel\.sv$|jdb_ram_sp\.sv$|jdb_rf_1r1w\.sv$")


def catching_test(path):
    name = Path(path).stem
    for prefix, test in UNIT_TESTS.items():
        if name.startswith(prefix):
            return test
    return TOP_LEVEL_TEST


def candidate_lines():
    """Statement lines of the unit RTL that carry at least one listed operator."""
    files = [
        Path(line.strip())
        for f in ("rtl/jdb_common.f", "rtl/jdb_rx.f")
        for line in Path(f).read_text().splitlines()
        if line.strip().endswith(".sv")
    ]
    rows = []
    in_assert = False
    for path in files:
        if SKIP_FILES.search(path.name):
            continue
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//")[0]
            if "ifndef SYNTHESIS" in code:
                in_assert = True
            if in_assert:
                if "`endif" in code:
                    in_assert = False
                continue
            stripped = code.strip()
            if not stripped or stripped.startswith(("input", "output", "logic", "localparam", "parameter", "typedef", "import", "module", "function", "`")):
                continue
            if any(old in code for old, _ in OPERATORS):
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                rows.append((kind, str(path), number, text))
    return rows


def shuf(items, count, seed):
    """Pick count items with coreutils shuf and a fixed random source."""
    source = (seed + "\n").encode() * 4096
    random_file = WORK / f"random_{seed}.bin"
    random_file.parent.mkdir(parents=True, exist_ok=True)
    random_file.write_bytes(source)
    picked = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={random_file}"],
        input="\n".join(str(i) for i in range(len(items))),
        capture_output=True,
        text=True,
        check=True,
    ).stdout.split()
    return [items[int(i)] for i in picked]


def mutate(text):
    for old, new in OPERATORS:
        if old in text.split("//")[0]:
            return text.replace(old, new, 1)
    return None


def draw(args):
    existing = read_table()
    taken = {(row["file"], int(row["line"])) for row in existing}
    lines = [row for row in candidate_lines() if (row[1], row[2]) not in taken]
    per_kind = args.count // 2
    drawn = []
    for kind in ("control", "data"):
        pool = [row for row in lines if row[0] == kind]
        drawn += shuf(pool, min(per_kind, len(pool)), f"{args.seed}-{kind}")

    next_id = 1 + max((int(row["id"]) for row in existing), default=0)
    rows = list(existing)
    for kind, path, number, text in drawn:
        new = mutate(text)
        if new is None:
            continue
        rows.append({
            "id": next_id, "kind": kind, "file": path, "line": number,
            "old": text.strip(), "new": new.strip(), "test": catching_test(path),
        })
        next_id += 1
    write_table(rows)
    print(f"drew {len(rows) - len(existing)} mutants into {TABLE}")


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(handle))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)


def export_head(target):
    """The committed sources in target, so edits in progress never leak into a run."""
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    archive = subprocess.run(["git", "archive", "HEAD"], capture_output=True, check=True).stdout
    subprocess.run(["tar", "-x", "-C", str(target)], input=archive, check=True)


def make_copy(row, target=None):
    """A copy of the repository with the one line changed, or None if the line moved."""
    target = target or WORK / f"m{int(row['id']):02d}"
    export_head(target)
    path = target / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # the line moved with later edits: follow its text while it stays unique
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return None
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return target


def failure_marks(output):
    """The failures a run reports, each reduced to what names it (case, message or place)."""
    marks = set()
    for line in output.splitlines():
        if not KILL_MARK.search(line) or CASE_SUMMARY.search(line):
            continue
        named = NAMED_FAIL.match(line)
        if named:
            # a listed case that misses another check is a new failure
            checks = ",".join(sorted(set(CHECK_TAG.findall(line))))
            marks.add(f"FAIL {named.group(1)} {checks}")
        else:
            marks.add(re.sub(r"\d+", "#", line.strip()))
    return marks


def run_limited(command, timeout, cwd=None):
    """Return code and output of command, or TimeoutExpired. The command runs in its own
    process group, so that a time-out also stops the builds and simulations below it."""
    proc = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            start_new_session=True)
    try:
        output, _ = proc.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        raise
    return proc.returncode, output


def run_timeout(test):
    """A top-level run builds its own model first."""
    return TOP_RUN_TIMEOUT_S if test.startswith("dv-") else RUN_TIMEOUT_S


def baseline_marks(test):
    """Failures of one test on the unchanged sources, such as cases on the known-issues list."""
    target = WORK / f"base_{test}"
    export_head(target)
    code, output = run_limited(["make", "--no-print-directory", test], run_timeout(test), cwd=target)
    marks = failure_marks(output) if code != 0 else set()
    shutil.rmtree(target, ignore_errors=True)
    return marks


def load_ids(path):
    """Row ids and the rest of each line of a waiver or proof list."""
    entries = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                key, _, rest = line.strip().partition(" ")
                entries[key] = rest.strip()
    return entries


def run_proof(target):
    """Whether make target ran its proof to a pass, and why not."""
    try:
        code, output = run_limited(["make", "--no-print-directory", target], PROOF_TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return False, f"make {target} timed out after {PROOF_TIMEOUT_S} s"
    passed = [line for line in output.splitlines() if line.startswith("PASS ")]
    if code != 0 or not passed:
        last = (output.strip().splitlines() or ["no output"])[-1]
        return False, f"make {target} exited with {code} ({last})"
    return True, f"make {target}"


def run_one(row, baseline, proofs):
    label = f"mutant_{int(row['id']):02d} {row['file']}:{row['line']}"
    copy = make_copy(row)
    if copy is None:
        return False, f"FAIL {label}: line no longer matches the table"
    # A mutant that does not elaborate is no kill: its row leaves the table
    lint = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
         "-f", "rtl/jdb_rx.f", "--top-module", "jdb_rx_top"],
        cwd=copy, capture_output=True, text=True,
    )
    if lint.returncode != 0:
        return False, f"NOBUILD {label}: does not elaborate, remove the row"
    outcome = f"survived {row['test']}"
    try:
        code, output = run_limited(["make", "--no-print-directory", row["test"]], run_timeout(row["test"]), cwd=copy)
        (copy / "mutant.log").write_text(output)
        # A failure that the unchanged sources also show is no kill
        caught = code != 0 and bool(failure_marks(output) - baseline.get(row["test"], set()))
    except subprocess.TimeoutExpired:
        caught = False
        outcome = f"{row['test']} timed out after {run_timeout(row['test'])} s, which is no kill"
    if caught:
        shutil.rmtree(copy, ignore_errors=True)
        return True, f"PASS {label}: killed by {row['test']}"
    # A survivor with a proof of equivalence is closed only when that proof runs and passes
    if row["id"] in proofs:
        proved, how = run_proof(proofs[row["id"]])
        if proved:
            return True, f"PASS {label}: {outcome}, proved equivalent by {how}"
        return False, f"FAIL {label}: {outcome}, and {how}"
    return False, f"FAIL {label}: {outcome}"


def run(args):
    table = read_table()
    rows = [row for row in table if row["test"] in args.tests]
    # A row whose test is not in the list would go unrun without a word
    unrun = [row for row in table if row["test"] not in args.tests]
    waived = load_ids(WAIVERS)
    proofs = load_ids(PROOFS)
    known = load_ids(KNOWN)
    both = sorted(set(waived) & set(proofs), key=int)
    if both:
        print(f"FAIL rows {', '.join(both)} are both waived and closed by a proof")
        print("0 passed, 1 failed")
        return 1
    killed = survived = 0
    jobs = args.jobs or machine_jobs(RUN_MEMORY_MB)
    print(f"mutants: {len(rows)} rows, {jobs} at a time")
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        tests = sorted({row["test"] for row in rows})
        baseline = dict(zip(tests, pool.map(baseline_marks, tests)))
        def timed(row):
            start = time.monotonic()
            caught, line = run_one(row, baseline, proofs)
            return caught, f"{line} ({time.monotonic() - start:.0f} s)"

        for row, (caught, line) in zip(rows, pool.map(timed, rows)):
            name = f"mutant_{int(row['id']):02d}"
            listed = not caught and row["id"] not in proofs and (row["id"] in waived or name in known)
            if listed and line.startswith("FAIL"):
                reason = "waived" if row["id"] in waived else known[name]
                line = line.replace("FAIL", "XFAIL", 1) + f" ({reason})"
            print(line, flush=True)
            if line.startswith("NOBUILD"):
                continue
            if caught:
                killed += 1
            elif not listed:
                survived += 1
    for row in unrun:
        print(f"FAIL mutant_{int(row['id']):02d}: its test {row['test']} is not among those run")
        survived += 1
    print(f"{killed} passed, {survived} failed")
    return 0 if survived == 0 else 1


EQY_SCRIPT = """[gold]
read_slang -D SYNTHESIS {gold} --top {top}
prep -top {top}
flatten
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS {gate} --top {top}
prep -top {top}
flatten
memory_map
opt_clean

[strategy sat]
use sat
depth 10

[strategy sby]
use sby
depth 20
engine abc pdr
"""


def design_files(root):
    """The design's sources under root, with the RAM as a black box shared by both copies."""
    files = []
    for listing in ("rtl/jdb_common.f", "rtl/jdb_rx.f"):
        for line in (root / listing).read_text().splitlines():
            line = line.strip()
            if line.endswith(".sv") and not line.endswith("jdb_ram_sp.sv"):
                files.append(str(root / line))
    return [str(RAM_BOX.resolve())] + files


def prove(args):
    """eqy of the module a row changes, the mutant against the committed sources."""
    row = next((r for r in read_table() if int(r["id"]) == args.id), None)
    if row is None:
        print(f"FAIL mutant_{args.id:02d}_equivalence: no such row")
        return 1
    name = f"mutant_{args.id:02d}_equivalence"
    work = (WORK / f"proof_{args.id:02d}").resolve()
    export_head(work / "gold")
    if make_copy(row, work / "gate") is None:
        print(f"FAIL {name}: the row's line no longer matches {row['file']}")
        return 1
    top = Path(row["file"]).stem
    script = work / "equiv.eqy"
    script.write_text(EQY_SCRIPT.format(top=top, gold=" ".join(design_files(work / "gold")),
                                        gate=" ".join(design_files(work / "gate"))))
    command = ["eqy", "-f", "-j", str(len(os.sched_getaffinity(0))), "-d", str(work / "equiv"), str(script)]
    try:
        code, log = run_limited(command, PROOF_TIMEOUT_S, cwd=work)
    except subprocess.TimeoutExpired:
        print(f"FAIL {name}: eqy timed out after {PROOF_TIMEOUT_S} s")
        return 1
    (work / "eqy.log").write_text(log)
    proved = len(re.findall(r"Successfully proved equivalence of partition", log))
    unproved = re.findall(r"Failed to prove equivalence of partition (\S+)", log)
    print(f"NOTE eqy over {top}: {proved} partitions proved, {len(unproved)} not, log in {work / 'eqy.log'}")
    for partition in unproved:
        print(f"NOTE not proved: {partition}")
    if code != 0 or unproved or proved == 0 or "DONE" not in log:
        print(f"FAIL {name}: eqy exited with {code}")
        return 1
    print(f"PASS {name}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_cmd = sub.add_parser("draw", help="add drawn rows to the table")
    draw_cmd.add_argument("--count", type=int, default=30)
    draw_cmd.add_argument("--seed", default="jindabyne")
    run_cmd = sub.add_parser("run", help="run the rows whose test is listed")
    run_cmd.add_argument("--jobs", type=int, default=0, help="rows at a time, 0 to fit the cores and memory")
    run_cmd.add_argument("tests", nargs="+")
    prove_cmd = sub.add_parser("prove", help="eqy of one row's mutant against the product")
    prove_cmd.add_argument("id", type=int)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "prove":
        return prove(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
