#!/usr/bin/env python3
"""Die sizing and the results table of the unit-by-unit layout."""

import argparse
import math
import re
import sys
from pathlib import Path

# Pin positions per micron of die edge. The placer finds about 8.9 on M4 and M5 at ASAP7
# pitches, and we plan for 6 to leave room for its corner keep-out and macro blockages.
PINS_PER_UM = 6.0
# Macro footprints from the platform's LEFs (width, height in um)
MACROS = {
    "fakeram7_2048x39": (20.33, 166.6),
    "fakeram7_256x32": (8.36, 42.0),
    "fakeregfile_128x64": (8.36, 33.6),
    "fakeregfile_64x64": (8.36, 28.0),
}
# The deep RAMs take a wider halo. At 2 um the macro placer set them side by side with the
# pin edge of one facing the back of the next across a 4 um slot with no cell rows.
DEEP_MACRO = "fakeram7_2048x39"
DEEP_HALO = 5.0
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?\S+;")
CHIP_AREA = re.compile(r"Chip area for (?:module|top module) '\\?(\S+)': ([\d.]+)")


def port_bits(netlist):
    bits = 0
    for line in open(netlist):
        match = PORT.match(line)
        if match:
            high, low = match.group(2), match.group(3)
            bits += abs(int(high) - int(low)) + 1 if high else 1
    return bits


def chip_area(stat):
    areas = [float(m.group(2)) for m in CHIP_AREA.finditer(Path(stat).read_text())]
    if not areas:
        sys.exit(f"{stat}: no chip area found")
    return areas[-1]


def macro_counts(stat):
    text = Path(stat).read_text()
    counts = {}
    for name in MACROS:
        found = re.findall(rf"^\s+(\d+)\s+\S+\s+{name}$", text, re.MULTILINE)
        counts[name] = int(found[-1]) if found else 0
    return counts


def macro_side(counts, halo):
    """Smallest core side that holds the macros with their halos in rows."""
    side = 0.0
    for name, count in counts.items():
        if count == 0:
            continue
        width, height = MACROS[name]
        width += 2 * halo
        height += 2 * halo
        trial = max(width, height)
        while math.floor(trial / height) * math.floor(trial / width) < count:
            trial += 1.0
        side = max(side, trial)
    return side


def halo(args):
    deep = macro_counts(args.stat)[DEEP_MACRO] > 0
    print(f"{DEEP_HALO:g} {DEEP_HALO:g}" if deep else args.config_halo)


def utilization(args):
    bits = port_bits(args.netlist)
    if bits == 0:
        sys.exit(f"{args.netlist}: no ports found")
    area = chip_area(args.stat)
    # Core side needed for the pins, ignoring the margin, so the die comes out a little larger
    side = bits / PINS_PER_UM / 4.0
    # and for the macros, each kind in rows of its own, with a tenth to spare for the cells
    counts = macro_counts(args.stat)
    macro_halo = DEEP_HALO if counts[DEEP_MACRO] else float(args.config_halo.split()[0])
    side = max(side, 1.1 * macro_side(counts, macro_halo))
    limit = 100.0 * area / (side * side) if side > 0 else args.config_utilization
    print(f"{min(args.config_utilization, math.floor(limit * 10) / 10):g}")


# Route and timing figures, each a line of pnr_report.tcl
FIGURES = {
    "cells": re.compile(r"^cells (\d+)$"),
    "macros": re.compile(r"^macros (\d+)$"),
    "nets": re.compile(r"^nets (\d+)$"),
    "unrouted": re.compile(r"^unrouted nets (\d+)$"),
    "setup_wc": re.compile(r"^slack max WC (-?[\d.]+)$"),
    "hold_wc": re.compile(r"^slack min WC (-?[\d.]+)$"),
    "setup_bc": re.compile(r"^slack max BC (-?[\d.]+)$"),
    "hold_bc": re.compile(r"^slack min BC (-?[\d.]+)$"),
}
VIOLATIONS = re.compile(r"Total number of violations = (\d+)|Number of violations = (\d+)")
DRC_ENTRY = re.compile(r"^\s*violation type:", re.IGNORECASE)


def flow_stop(log):
    """The step at which the flow stopped and its first error."""
    if not log.exists():
        return "no flow log"
    text = log.read_text(errors="replace")
    steps = re.findall(r"^Running \S+, stage (\S+)$", text, re.MULTILINE)
    errors = re.findall(r"^\[ERROR [A-Z]+-\d+\].*$", text, re.MULTILINE)
    where = f"flow stopped in {steps[-1]}" if steps else "flow stopped"
    if errors:
        return f"{where}: {errors[0]}"
    if "terminated by signal" in text:
        return f"{where}: terminated by a signal"
    return where


def unit_row(work, unit):
    reports = work / "reports/asap7" / unit / "base"
    logs = work / "logs/asap7" / unit / "base"
    row = {"unit": unit, "problems": []}

    timing = reports / "pnr_time.txt"
    if timing.exists() and (m := re.match(r"seconds (\d+)", timing.read_text())):
        row["minutes"] = int(m.group(1)) / 60
    else:
        row["problems"].append("no run time")

    report = reports / "pnr_report.txt"
    lines = report.read_text().splitlines() if report.exists() else []
    if not lines:
        row["problems"].append("no layout report, " + flow_stop(logs / "pnr_flow.log"))
    elif lines and not any(line == "== End" for line in lines):
        row["problems"].append("layout report incomplete")
    for key, pattern in FIGURES.items():
        found = [m.group(1) for line in lines if (m := pattern.match(line))]
        if len(found) != 1:
            if lines:
                row["problems"].append(f"{key} not parsed")
            continue
        row[key] = float(found[0]) if "." in found[0] else int(found[0])

    # Each slack is the worse of the two corners together and the corner alone
    for corner in ("WC", "BC"):
        alone = reports / f"pnr_corner_{corner}.txt"
        text = alone.read_text().splitlines() if alone.exists() else []
        if f"== End {corner}" not in text:
            if lines:
                row["problems"].append(f"{corner} timing alone missing or incomplete")
            continue
        for delay, key in (("max", "setup"), ("min", "hold")):
            pattern = re.compile(rf"^alone {delay} {corner} (-?[\d.]+)$")
            found = [float(m.group(1)) for line in text if (m := pattern.match(line))]
            name = f"{key}_{corner.lower()}"
            if len(found) != 1:
                row["problems"].append(f"{name} alone not parsed")
            elif name in row:
                row[name] = min(row[name], found[0])

    # The router's own count in its log, checked against the entries of its report
    route_log = logs / "5_2_route.log"
    counts = []
    if route_log.exists():
        counts = [int(m.group(1) or m.group(2)) for m in VIOLATIONS.finditer(route_log.read_text())]
    drc_report = reports / "5_route_drc.rpt"
    if not counts:
        if lines:
            row["problems"].append("router violation count not found")
    else:
        row["drc"] = counts[-1]
        entries = None
        if drc_report.exists():
            entries = sum(1 for line in open(drc_report) if DRC_ENTRY.match(line))
        if entries is None:
            row["problems"].append("router DRC report missing")
        elif entries != row["drc"]:
            row["problems"].append(f"router log says {row['drc']} violations, report lists {entries}")

    if row.get("unrouted", 0) > 0:
        row["problems"].append("unrouted nets")
    if row.get("drc", 0) > 0:
        row["problems"].append("router DRC violations")
    for key in ("setup_wc", "hold_wc", "setup_bc", "hold_bc"):
        if row.get(key, 0) < 0:
            row["problems"].append(f"negative {key.replace('_', ' ').replace('wc', 'WC').replace('bc', 'BC')} slack")
    return row


def cell(row, key, fmt):
    return fmt.format(row[key]) if key in row else "-"


def table(args):
    work = Path(args.work)
    rows = [unit_row(work, unit) for unit in args.units]
    print("| Unit | Cells | Macros | Nets | Unrouted | DRC | Setup WC (ps) | Hold WC (ps) "
          "| Setup BC (ps) | Hold BC (ps) | Minutes | Result |")
    print("|---|---|---|---|---|---|---|---|---|---|---|---|")
    for row in rows:
        result = "pass" if not row["problems"] else "FAIL: " + ", ".join(row["problems"])
        print(f"| {row['unit']} | {cell(row, 'cells', '{}')} | {cell(row, 'macros', '{}')} "
              f"| {cell(row, 'nets', '{}')} | {cell(row, 'unrouted', '{}')} | {cell(row, 'drc', '{}')} "
              f"| {cell(row, 'setup_wc', '{:.1f}')} | {cell(row, 'hold_wc', '{:.1f}')} "
              f"| {cell(row, 'setup_bc', '{:.1f}')} | {cell(row, 'hold_bc', '{:.1f}')} "
              f"| {cell(row, 'minutes', '{:.1f}')} | {result} |")
    failed = sum(1 for row in rows if row["problems"])
    print(f"pnr: {len(rows) - failed} of {len(rows)} units pass")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    sizing = commands.add_parser("utilization")
    sizing.add_argument("--config-utilization", type=float, required=True)
    sizing.add_argument("--config-halo", required=True)
    sizing.add_argument("netlist")
    sizing.add_argument("stat")
    halos = commands.add_parser("halo")
    halos.add_argument("--config-halo", required=True)
    halos.add_argument("stat")
    results = commands.add_parser("table")
    results.add_argument("--work", required=True)
    results.add_argument("units", nargs="+")
    args = parser.parse_args()
    if args.command == "utilization":
        utilization(args)
        return 0
    if args.command == "halo":
        halo(args)
        return 0
    return table(args)


if __name__ == "__main__":
    sys.exit(main())
