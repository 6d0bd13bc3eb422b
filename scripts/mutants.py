#!/usr/bin/env python3
"""Draw, apply and run one-line RTL mutants (deliberate test bugs)."""

import argparse
import csv
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

TABLE = Path("dv/mutants/table.csv")
WAIVERS = Path("dv/mutants/waivers.txt")
KNOWN = Path("dv/known_failures.txt")
FIELDS = ["id", "kind", "file", "line", "old", "new", "test"]
WORK = Path("build/mutants")
RUN_TIMEOUT_S = 900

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
TOP_LEVEL_TEST = "dv-test"

# A kill is a failed check, an assertion or the cycle watchdog, never a build error or time-out
KILL_MARK = re.compile(r"\bFAIL\b|Assertion failed|watchdog")
NAMED_FAIL = re.compile(r"^\s*FAIL\s+([\w.\-]+)")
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


def make_copy(row):
    """A copy of the repository with the one line changed, or None if the line moved."""
    target = WORK / f"m{int(row['id']):02d}"
    if target.exists():
        shutil.rmtree(target)
    # The copy is of the committed sources, so edits in progress never leak into a run
    target.mkdir(parents=True)
    archive = subprocess.run(["git", "archive", "HEAD"], capture_output=True, check=True).stdout
    subprocess.run(["tar", "-x", "-C", str(target)], input=archive, check=True)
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
        marks.add(f"FAIL {named.group(1)}" if named else re.sub(r"\d+", "#", line.strip()))
    return marks


def baseline_marks(test):
    """Failures of one test on the unchanged sources, such as cases on the known-issues list."""
    target = WORK / f"base_{test}"
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    archive = subprocess.run(["git", "archive", "HEAD"], capture_output=True, check=True).stdout
    subprocess.run(["tar", "-x", "-C", str(target)], input=archive, check=True)
    result = subprocess.run(["make", "--no-print-directory", test], cwd=target, capture_output=True, text=True,
                            timeout=RUN_TIMEOUT_S)
    marks = failure_marks(result.stdout + result.stderr) if result.returncode != 0 else set()
    shutil.rmtree(target, ignore_errors=True)
    return marks


def run_one(row, baseline):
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
    try:
        result = subprocess.run(
            ["make", "--no-print-directory", row["test"]],
            cwd=copy, capture_output=True, text=True, timeout=RUN_TIMEOUT_S,
        )
        output = result.stdout + result.stderr
        (copy / "mutant.log").write_text(output)
        # A failure that the unchanged sources also show is no kill
        caught = result.returncode != 0 and bool(failure_marks(output) - baseline.get(row["test"], set()))
    except subprocess.TimeoutExpired:
        caught = False
    if caught:
        shutil.rmtree(copy, ignore_errors=True)
        return True, f"PASS {label}: killed by {row['test']}"
    return False, f"FAIL {label}: survived {row['test']}"


def run(args):
    rows = [row for row in read_table() if row["test"] in args.tests]
    waived = {line.split()[0] for line in WAIVERS.read_text().splitlines()
              if line.strip() and not line.startswith("#")} if WAIVERS.exists() else set()
    known = {}
    if KNOWN.exists():
        for text in KNOWN.read_text().splitlines():
            if text.strip() and not text.startswith("#"):
                key, _, reason = text.strip().partition(" ")
                known[key] = reason.strip()
    killed = survived = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        tests = sorted({row["test"] for row in rows})
        baseline = dict(zip(tests, pool.map(baseline_marks, tests)))
        for row, (caught, line) in zip(rows, pool.map(lambda row: run_one(row, baseline), rows)):
            name = f"mutant_{int(row['id']):02d}"
            listed = not caught and (row["id"] in waived or name in known)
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
    print(f"{killed} passed, {survived} failed")
    return 0 if survived == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_cmd = sub.add_parser("draw", help="add drawn rows to the table")
    draw_cmd.add_argument("--count", type=int, default=30)
    draw_cmd.add_argument("--seed", default="jindabyne")
    run_cmd = sub.add_parser("run", help="run the rows whose test is listed")
    run_cmd.add_argument("--jobs", type=int, default=4)
    run_cmd.add_argument("tests", nargs="+")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
