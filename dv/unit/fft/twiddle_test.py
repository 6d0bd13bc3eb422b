#!/usr/bin/env python3
"""Stimulus and checks for the twiddle multipliers of jdb_fft, against a full-circle table."""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

BLOCK = 4096
LATENCY = 3
FRAC = 17
DATA_MIN = -(1 << 17)
DATA_MAX = (1 << 17) - 1
LOG2_SIZES = (13, 12, 10, 8, 6, 4)
QUARTER_STEP = (0, 2, 1, 3)

# Blocks after an idle one: (odd, kind). A real input of -2^17 gives out = -coefficient,
# so that block shows every coefficient bit.
BLOCKS = ((1, "probe"), (1, "random"), (0, "random"), (1, "random"))


def coefficient(log2_size, pos, odd):
    """cos and -sin of the twiddle angle, rounded to 17 fraction bits."""
    if log2_size == 13:
        if not odd:
            return 1 << FRAC, 0
        size, exponent = 8192, pos
    else:
        size = 1 << log2_size
        local = pos % size
        quarter, step = divmod(local, size // 4)
        exponent = (step * QUARTER_STEP[quarter]) % size
    angle = 2.0 * math.pi * exponent / size
    return int(round(math.cos(angle) * (1 << FRAC))), -int(round(math.sin(angle) * (1 << FRAC)))


def multiply(x_re, x_im, c_re, c_im):
    """Complex product rounded half up and saturated, with the saturation flag."""
    half = 1 << (FRAC - 1)
    out_re = (x_re * c_re - x_im * c_im + half) >> FRAC
    out_im = (x_re * c_im + x_im * c_re + half) >> FRAC
    sat = not (DATA_MIN <= out_re <= DATA_MAX and DATA_MIN <= out_im <= DATA_MAX)
    return min(max(out_re, DATA_MIN), DATA_MAX), min(max(out_im, DATA_MIN), DATA_MAX), int(sat)


def generate(out_dir, seed):
    rng = np.random.default_rng(seed)
    rows = [(c, 0, 0, 0, 0) for c in range(BLOCK)]
    for number, (odd, kind) in enumerate(BLOCKS, start=1):
        if kind == "probe":
            data = [(DATA_MIN, 0)] * BLOCK
        else:
            data = rng.integers(DATA_MIN, DATA_MAX + 1, size=(BLOCK, 2)).tolist()
        for pos, (x_re, x_im) in enumerate(data):
            rows.append((pos, 1, odd, x_re, x_im))
    rows.extend((pos, 0, 0, 0, 0) for pos in range(LATENCY + 1))
    with open(out_dir / "twiddle_stim.txt", "w", encoding="ascii") as handle:
        handle.write(f"{len(rows)}\n")
        for row in rows:
            handle.write(" ".join(str(value) for value in row) + "\n")
    print(f"generated {len(BLOCKS)} blocks over {len(rows)} cycles")


def check(out_dir):
    stim = np.loadtxt(out_dir / "twiddle_stim.txt", dtype=np.int64, skiprows=1, ndmin=2)
    out = np.loadtxt(out_dir / "twiddle_out.txt", dtype=np.int64, ndmin=2)
    if len(out) != len(stim):
        print(f"FAIL test-fft: {len(out)} output rows for {len(stim)} input cycles")
        return 1
    failures = 0
    checked = 0
    for t in range(BLOCK, BLOCK * (len(BLOCKS) + 1)):
        pos, _, odd, x_re, x_im = (int(value) for value in stim[t])
        row = out[t + LATENCY]
        if row[1] != pos:
            failures += 1
            if failures <= 20:
                print(f"  error: cycle {t + LATENCY}: o_pos {row[1]}, expected {pos}")
        for v, log2_size in enumerate(LOG2_SIZES):
            want = multiply(x_re, x_im, *coefficient(log2_size, pos, odd))
            got = tuple(int(value) for value in row[2 + 3 * v:5 + 3 * v])
            checked += 1
            if got != want:
                failures += 1
                if failures <= 20:
                    print(f"  error: W{1 << log2_size} pos {pos} odd {odd} input ({x_re}, {x_im}): "
                          f"got {got}, expected {want}")
    if failures:
        print(f"FAIL test-fft: {failures} twiddle output(s) wrong")
        return 1
    print(f"PASS test-fft: twiddle multipliers, {checked} products exact")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("step", choices=("gen", "check"))
    parser.add_argument("--dir", type=Path, default=Path("build/fft"))
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()
    args.dir.mkdir(parents=True, exist_ok=True)
    if args.step == "gen":
        generate(args.dir, args.seed)
        return 0
    return check(args.dir)


if __name__ == "__main__":
    sys.exit(main())
