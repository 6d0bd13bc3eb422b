#!/usr/bin/env python3
"""Merge the Verilator coverage data of the unit and top-level tests and report it."""

import argparse
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

TARGET_PERCENT = 90.0
RTL_LISTS = [Path("rtl/jdb_rx.f"), Path("rtl/jdb_common.f")]
EXCLUSIONS_FILE = Path("dv/cover/exclusions.txt")
MISSED_FILE = Path("dv/cover/missed.txt")
KNOWN_FILE = Path("dv/known_failures.txt")
DV_BUILDS = ["small", "large"]
# Listing the tests of a build takes well under a second
LIST_TIMEOUT_S = 60
# Verilator point kinds: statement blocks and the arms of if, case and ?:
LINE_COMMENTS = {"block", "if", "elsif", "else", "case"}
BRANCH_COMMENTS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
CONDITIONAL = re.compile(r"^\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)")


class Problem(Exception):
    pass


def load_list(path):
    """Lines of a name-and-reason file, without comments."""
    entries = []
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                entries.append(line)
    return entries


def rtl_files():
    files = []
    for listing in RTL_LISTS:
        if not listing.exists():
            raise Problem(f"missing file list {listing}")
        for line in listing.read_text().splitlines():
            line = line.strip()
            if line.endswith(".sv") and line not in files:
                files.append(line)
    return files


def assertion_lines(path):
    """Lines inside `ifndef SYNTHESIS, where the assertions of every module are placed."""
    lines = set()
    stack = []
    for number, text in enumerate(Path(path).read_text().splitlines(), start=1):
        match = CONDITIONAL.match(text)
        if match:
            word, name = match.groups()
            if word in ("ifdef", "ifndef"):
                stack.append(word == "ifndef" and name == "SYNTHESIS")
            elif word in ("else", "elsif") and stack:
                stack[-1] = False
            elif word == "endif" and stack:
                stack.pop()
            continue
        if any(stack):
            lines.add(number)
    return lines


def load_exclusions(files):
    """Exclusions as a file, the quoted text of the lines (or of the first and last line of a
    range, joined by ..) and the reason, which every exclusion must give."""
    exclusions = []
    pattern = re.compile(r'^(\S+)\s+"([^"]+)"(?:\s*\.\.\s*"([^"]+)")?\s+(\S.*)$')
    for entry in load_list(EXCLUSIONS_FILE):
        match = pattern.match(entry)
        if not match:
            raise Problem(f"{EXCLUSIONS_FILE}: cannot parse '{entry}' (want: file \"text\" reason)")
        file, first, last, reason = match.groups()
        if file not in files:
            raise Problem(f"{EXCLUSIONS_FILE}: {file} is not an RTL file of the design")
        text = f'"{first}"' + (f' .. "{last}"' if last else "")
        exclusions.append({"file": file, "first": first, "last": last, "text": text, "reason": reason,
                           "lines": set(), "points": 0})
    for exclusion in exclusions:
        source = Path(exclusion["file"]).read_text().splitlines()
        inside = False
        for number, line in enumerate(source, start=1):
            if exclusion["first"] in line:
                inside = exclusion["last"] is not None
                exclusion["lines"].add(number)
            elif inside:
                exclusion["lines"].add(number)
                inside = exclusion["last"] not in line
    return exclusions


def collect_data(args):
    """Data files of every unit target and every top-level CI test, and what is missing."""
    found, missing = [], []
    known = {entry.split()[0] for entry in load_list(KNOWN_FILE)}
    for target in args.targets:
        folder = Path(args.units) / target
        files = sorted(folder.glob("*.dat"))
        if files:
            found += [(path, target) for path in files]
        else:
            missing.append((target, target in known))
    for build in DV_BUILDS:
        binary = Path(args.dv) / build / "Vjdb_rx_top"
        if not binary.exists():
            raise Problem(f"top-level {build} build missing ({binary})")
        listing = subprocess.run([str(binary), "--list"], stdout=subprocess.PIPE, text=True, timeout=LIST_TIMEOUT_S,
                                 check=True)
        for line in listing.stdout.splitlines():
            fields = line.split()
            if len(fields) != 2 or fields[1] != "ci":
                continue
            folder = Path(args.dv) / "coverage" / build
            data = sorted(folder.glob(f"{fields[0]}.dat")) + sorted(folder.glob(f"{fields[0]}.[0-9]*.dat"))
            if data:
                found += [(path, fields[0]) for path in data]
            else:
                missing.append((fields[0], fields[0] in known))
    return found, missing


def parse_points(merged):
    points = []
    for line in merged.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, _, count = line[3:].rpartition("' ")
        fields = {}
        for part in key.split("\x01")[1:]:
            name, _, value = part.partition("\x02")
            fields[name] = value
        fields["count"] = int(count)
        points.append(fields)
    return points


def cover_sources(found):
    """The tests whose data reach each cover point."""
    sources = defaultdict(set)
    for path, source in found:
        for point in parse_points(path):
            if point.get("t") == "user" and point["count"] > 0:
                sources[(Path(point.get("f", "?")).name, point.get("o", "?"))].add(source)
    return sources


def source_lines(point):
    """Lines a point stands for: its statement lines (S, as in 7-8,10) or else its own line."""
    lines = set()
    for span in filter(None, point.get("S", "").split(",")):
        first, _, last = span.partition("-")
        if first.isdigit() and (not last or last.isdigit()):
            lines.update(range(int(first), int(last or first) + 1))
    return lines or {int(point["l"])}


def rtl_name(path, files):
    """The rtl/ file a point belongs to, whatever folder the model was built from."""
    parts = Path(path).parts
    if len(parts) >= 2 and parts[-2] == "rtl":
        name = f"rtl/{parts[-1]}"
        if name in files:
            return name
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(args):
    files = rtl_files()
    exclusions = load_exclusions(files)
    missed_reasons = {}
    for entry in load_list(MISSED_FILE):
        name, _, reason = entry.partition(" ")
        missed_reasons[name] = reason.strip()

    found, missing = collect_data(args)
    if not found:
        raise Problem("no coverage data; run make test first")
    newest_rtl = max(Path(file).stat().st_mtime for file in files)
    stale = [path for path, _ in found if path.stat().st_mtime < newest_rtl]
    if stale:
        raise Problem(f"{len(stale)} data files are older than the RTL (first {stale[0]}); run make test again")

    tool = shutil.which("verilator_coverage")
    if not tool:
        raise Problem("verilator_coverage not found")
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"
    merged.unlink(missing_ok=True)
    subprocess.run([tool, "--write", str(merged)] + [str(path) for path, _ in found], check=True,
                   stdout=subprocess.DEVNULL)
    annotated = out / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    subprocess.run([tool, "--annotate", str(annotated), "--annotate-min", "1", str(merged)], check=True,
                   stdout=subprocess.DEVNULL)

    # sum each point over instances and builds
    line_counts = defaultdict(int)
    branch_counts = defaultdict(int)
    covers = defaultdict(int)
    assertions = {}
    for point in parse_points(merged):
        kind = point.get("t", "")
        if kind == "user":
            if Path(point.get("f", "")).parent.name == "cover":
                covers[(Path(point["f"]).name, point.get("o", "?"))] += point["count"]
            continue
        if kind not in ("line", "branch"):
            continue
        file = rtl_name(point.get("f", ""), files)
        if file is None:
            continue
        if file not in assertions:
            assertions[file] = assertion_lines(file)
        line = int(point["l"])
        if line in assertions[file]:
            continue
        excluded = [e for e in exclusions if e["file"] == file and line in e["lines"]]
        if excluded:
            excluded[0]["points"] += 1
            continue
        comment = point.get("o", "")
        key = (file, line, point.get("n", ""), comment)
        if comment in BRANCH_COMMENTS:
            branch_counts[key] += point["count"]
        if comment in LINE_COMMENTS and point.get("S"):
            for number in source_lines(point):
                line_counts[(file, number, key)] += point["count"]

    # a line is covered when every point on it was reached
    line_state = {}
    for (file, number, _), count in line_counts.items():
        line_state[(file, number)] = line_state.get((file, number), True) and count > 0
    per_file = {file: [0, 0, 0, 0] for file in files}
    for (file, _), covered in line_state.items():
        per_file[file][0] += covered
        per_file[file][1] += 1
    for (file, *_), count in branch_counts.items():
        per_file[file][2] += count > 0
        per_file[file][3] += 1

    print(f"coverage: {len(found)} data files merged into {merged}")
    for name, listed in missing:
        print(f"coverage: no data from {name}{' (known failure)' if listed else ''}")
    print(f"{'file':34} {'lines':>15} {'branches':>15}")
    totals = [0, 0, 0, 0]
    for file in files:
        lines_hit, lines, branches_hit, branches = per_file[file]
        if lines == 0 and branches == 0:
            print(f"{file:34} {'no code':>15} {'':>15}")
            continue
        totals = [a + b for a, b in zip(totals, per_file[file])]
        print(f"{file:34} {percent(lines_hit, lines):6.1f}% {lines_hit:4}/{lines:<4}"
              f" {percent(branches_hit, branches):6.1f}% {branches_hit:4}/{branches:<4}")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print(f"{'total':34} {line_percent:6.1f}% {totals[0]:4}/{totals[1]:<4}"
          f" {branch_percent:6.1f}% {totals[2]:4}/{totals[3]:<4}")

    print(f"exclusions ({EXCLUSIONS_FILE}):")
    for exclusion in exclusions:
        used = f"{exclusion['points']} points" if exclusion["points"] else "UNUSED, matches no point"
        print(f"  {exclusion['file']} {exclusion['text']}: {used}. {exclusion['reason']}")

    print("cover points:")
    missed_unexplained = 0
    sources = cover_sources(found)
    for key, count in sorted(covers.items()):
        label = key[1]
        if count > 0:
            cycles = "cycle" if count == 1 else "cycles"
            print(f"  HIT    {label}: {count} {cycles} in {', '.join(sorted(sources[key]))}")
        elif label in missed_reasons:
            print(f"  MISSED {label}: {missed_reasons[label]}")
        else:
            print(f"  MISSED {label}: no reason given in {MISSED_FILE}")
            missed_unexplained += 1
    if not covers:
        raise Problem("no cover points in the data")

    failures = []
    if line_percent < TARGET_PERCENT:
        failures.append(f"line coverage {line_percent:.1f}% below {TARGET_PERCENT:.0f}%")
    if branch_percent < TARGET_PERCENT:
        failures.append(f"branch coverage {branch_percent:.1f}% below {TARGET_PERCENT:.0f}%")
    unlisted = [name for name, listed in missing if not listed]
    if unlisted:
        failures.append(f"no data from {', '.join(unlisted)}")
    if missed_unexplained:
        failures.append(f"{missed_unexplained} cover points missed without a reason")
    for failure in failures:
        print(f"FAIL coverage: {failure}")
    if not failures:
        print(f"PASS coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%")
    return 0 if not failures else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="build/coverage")
    parser.add_argument("--dv", default="build/dv")
    parser.add_argument("--out", default="build/coverage/merged")
    parser.add_argument("targets", nargs="*")
    args = parser.parse_args()
    try:
        return report(args)
    except (Problem, subprocess.SubprocessError, OSError) as err:
        print(f"FAIL coverage: {err}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
