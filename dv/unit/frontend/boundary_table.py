#!/usr/bin/env python3
"""Boundary error of the acquisition test's cases, grouped, from a test-frontend log."""

import argparse
import re
import statistics
import sys
from collections import defaultdict

CASE = re.compile(
    r"^(PASS|FAIL) (\S+) mode=(\d) L=(\d+) roll=(\d+) .* noise=(\d+) echoes=(\d) suffix=(\d): "
    r"found after ([\d.]+) symbols, .* boundary err=(-?\d+)")


def roll_class(prefix, rolloff):
    if rolloff == 0:
        return "0"
    if rolloff == prefix:
        return "L"
    quarter = min(3, 4 * rolloff // prefix)
    return ("(0,L/4)", "[L/4,L/2)", "[L/2,3L/4)", "[3L/4,L)")[quarter]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("--by", default="roll", choices=["roll", "prefix", "size"])
    parser.add_argument("--names", default="", help="regular expression the case names must match")
    args = parser.parse_args()

    groups = defaultdict(list)
    unread = 0
    with open(args.log) as log:
        for line in log:
            if not line.startswith(("PASS ", "FAIL ")):
                continue
            match = CASE.match(line)
            if not match:
                # a case that found nothing has no boundary
                unread += 1
                continue
            verdict, name, mode, prefix, rolloff, _, echoes, suffix, _, error = match.groups()
            if not re.match(args.names, name):
                continue
            prefix, rolloff = int(prefix), int(rolloff)
            key = {"roll": roll_class(prefix, rolloff), "prefix": str(prefix),
                   "size": "8K" if mode == "1" else "4K"}[args.by]
            groups[(int(suffix), int(echoes), key)].append((int(error), prefix, rolloff, verdict == "PASS"))

    print(f"{'suffix':>6} {'echoes':>6} {args.by:>10} {'cases':>5} {'mean':>7} {'min':>5} {'max':>5} {'late':>4} {'early':>5}")
    for (suffix, echoes, key), rows in sorted(groups.items()):
        errors = [row[0] for row in rows]
        late = sum(1 for error, *_ in rows if error > 4)
        early = sum(1 for error, prefix, rolloff, _ in rows
                    if error < -(2 + ((prefix - rolloff) // 4 if prefix - rolloff > 32 else 8)))
        print(f"{suffix:>6} {echoes:>6} {key:>10} {len(rows):>5} {statistics.mean(errors):>7.1f} "
              f"{min(errors):>5} {max(errors):>5} {late:>4} {early:>5}")
    if unread:
        print(f"{unread} cases found nothing and have no boundary")
    return 0


if __name__ == "__main__":
    sys.exit(main())
