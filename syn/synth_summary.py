#!/usr/bin/env python3
"""Cells, flops, macros and areas from the flow's synthesis statistics."""

import re
import sys

MACRO = re.compile(r"^fake(ram|regfile)")
FLOP = re.compile(r"^(DFF|SDF|ASYNC_DFF|DHL|DLL)")
CELL_ROW = re.compile(r"^\s+(\d+)\s+([\d.E+]+)\s+(\S+)$")


def main(path):
    cells = flops = 0
    std_area = macro_area = 0.0
    macros = {}
    words = {}
    for line in open(path):
        match = CELL_ROW.match(line)
        if not match or match.group(3) == "cells":
            continue
        count, area, name = int(match.group(1)), float(match.group(2)), match.group(3)
        if MACRO.match(name):
            macros[name] = count
            macro_area += area
            depth, width = map(int, re.search(r"(\d+)x(\d+)$", name).groups())
            words[name] = depth * width
        else:
            cells += count
            std_area += area
            if FLOP.match(name):
                flops += count
    if cells == 0:
        sys.exit(f"{path}: no cell rows found")
    bits = sum(count * words[name] for name, count in macros.items())
    print(f"standard cells {cells}")
    print(f"flops {flops}")
    for name, count in sorted(macros.items()):
        print(f"macro {name} {count}")
    print(f"macro bits {bits}")
    print(f"standard-cell area {std_area:.0f} um2")
    print(f"macro area {macro_area:.0f} um2")


if __name__ == "__main__":
    main(sys.argv[1])
