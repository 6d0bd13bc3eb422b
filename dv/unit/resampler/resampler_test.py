#!/usr/bin/env python3
"""Stimulus and double-precision reference for the half-band and resampler testbench."""

import argparse
import sys

import numpy as np

import coef_tables

FS = 409.6e6
BAND = 95.0e6
FULL_SCALE = 32767
Q30 = 2**30
HB_LATENCY = 9
LATENCY = 12
HB_DELAY = 59
CENTRE = 3
HALF_AHEAD = 4
HALF_LATENCY = 6
LAST_PAIR = 5
LIMIT_DBC = -55.0
HB_TOL = 1.0
FARROW_TOL = 2.0
DRAIN = 60
RESET_CYCLES = 5

# Segments of one run, each entered through a reset under traffic. Steps are in input
# samples per output, adjustments are (cycle, samples) and whole-sample skips are (cycle,
# inputs), all from the segment start. The square wave overdrives both filters to check
# saturation.
SEGMENTS = [
    {"name": "step 2.0", "kind": "tones", "steps": [(0, 2.0)],
     "adjust": [(5000, 0.3721), (9000, -0.8125)]},
    {"name": "+10 ppm", "kind": "tones", "steps": [(0, 2.0 * (1 + 10e-6))],
     "adjust": [(6000, -0.45), (6001, 0.125)]},
    {"name": "-10 to +10 ppm", "kind": "tones",
     "steps": [(0, 2.0 * (1 - 10e-6)), (7000, 2.0 * (1 + 10e-6))], "adjust": [(4000, 1.37)]},
    {"name": "mu sweep", "kind": "tones", "steps": [(0, 2.0 * (1 + 3e-4))],
     "adjust": [(3000, -1.6), (8000, 0.999)]},
    {"name": "overdrive", "kind": "square", "steps": [(0, 2.0 * (1 - 1e-3))],
     "adjust": [(2000, -2.0)]},
    {"name": "skips", "kind": "tones", "steps": [(0, 2.0 * (1 + 10e-6))],
     "adjust": [(3600, -1.75), (10400, 0.4)],
     "skip": [(1500, 1), (2500, -1), (3000, 37), (4200, -45), (5000, 600), (7000, -300),
              (9800, -7), (11000, 1), (12000, -2)]},
    {"name": "skips slow", "kind": "tones", "steps": [(0, 2.0 * (1 - 10e-6))],
     "adjust": [(7700, 1.75)],
     "skip": [(1000, -500), (2500, 4095), (7600, -4), (8500, -3000)]},
]
SEGMENT_CYCLES = 14000


def tones(rng):
    """In-band tones plus out-of-band ones that the half-band must remove."""
    count = 48
    freq = rng.uniform(-BAND, BAND, count)
    amp = rng.uniform(0.3, 1.0, count) * np.exp(2j * np.pi * rng.uniform(size=count))
    out_freq = np.array([112.0e6, -150.0e6, 190.0e6])
    out_amp = 0.1 * np.sqrt(np.sum(np.abs(amp) ** 2) / 3) * np.exp(2j * np.pi * rng.uniform(size=3))
    return freq, amp, out_freq, out_amp


def evaluate(freq, amp, position):
    return np.exp(2j * np.pi * np.outer(position, freq) / FS) @ amp


def build(seed):
    rng = np.random.default_rng(seed)
    rows = []
    meta = []
    cycle = 0
    for segment in SEGMENTS:
        for _ in range(RESET_CYCLES):
            rows.append((0, int(rng.integers(2)), int(rng.integers(-32768, 32768)), 0, 2 * Q30, 0, 0, 0, 0))
            cycle += 1
        start = cycle
        total = SEGMENT_CYCLES

        # Valid pattern: random gaps and a few long bursts, then a drain with no input
        valid = rng.uniform(size=total) < 0.85
        for burst in rng.integers(0, total - 200, 6):
            valid[burst : burst + rng.integers(10, 60)] = False
        valid[total - DRAIN :] = False
        count = int(valid.sum())
        index = np.arange(count)

        freq, amp, out_freq, out_amp = tones(rng)
        if segment["kind"] == "tones":
            inputs = evaluate(freq, amp, index) + evaluate(out_freq, out_amp, index)
            scale = 0.7 * FULL_SCALE / max(np.abs(inputs.real).max(), np.abs(inputs.imag).max())
            inputs = np.round(inputs * scale)
            amp = amp * scale
        else:
            level = np.where((index // 24) % 2 == 0, FULL_SCALE, -FULL_SCALE)
            inputs = level + 1j * np.roll(level, 7)

        # Samples on invalid cycles are noise that must never enter the filters
        samples = rng.integers(-32768, 32768, total) + 1j * rng.integers(-32768, 32768, total)
        samples[valid] = inputs

        step_code = np.zeros(total, dtype=np.int64)
        for at, step in segment["steps"]:
            step_code[at:] = int(round(step * Q30))
        adjust = {at: max(-(2**31), int(round(value * Q30))) for at, value in segment["adjust"]}
        skip = dict(segment.get("skip", []))
        for offset in range(total):
            rows.append((1, int(valid[offset]), int(samples[offset].real), int(samples[offset].imag),
                         int(step_code[offset]), int(offset in adjust), adjust.get(offset, 0),
                         int(offset in skip), skip.get(offset, 0)))
        meta.append({"name": segment["name"], "kind": segment["kind"], "start": start,
                     "end": start + total, "freq": freq, "amp": amp, "steps": step_code,
                     "adjust": adjust, "skip": skip, "inputs": inputs,
                     "in_cycles": start + np.flatnonzero(valid)})
        cycle += total
    return rows, meta


def write_stimulus(path, rows):
    with open(path, "w", encoding="ascii") as handle:
        for row in rows:
            handle.write(" ".join(str(v) for v in row) + "\n")


def positions(segment, update_cycles):
    """P(k) in Q30 from the step and adjustment definitions.

    P(0) = 0. The first cycle out of reset sets P(1), and the issue of output k sets
    P(k + 2), each adding i_step of that cycle and the adjustments presented since the
    previous update and before this one. A skip of K > 0 inputs presented in cycle t moves
    every output issued after t by K. A skip of -K adds -1.0 to each of the next K updates
    after t.
    """
    start = segment["start"]
    pending_cycles = sorted(segment["adjust"])
    back = sorted((start + at, -count) for at, count in segment["skip"].items() if count < 0)
    taken = 0
    back_left = 0
    pos = [0]
    for update in [start] + list(update_cycles):
        pending = 0
        while taken < len(pending_cycles) and start + pending_cycles[taken] < update:
            pending += segment["adjust"][pending_cycles[taken]]
            taken += 1
        if back_left == 0 and back and back[0][0] < update:
            back_left = back.pop(0)[1]
        if back_left > 0:
            pending -= Q30
            back_left -= 1
        pos.append(pos[-1] + int(segment["steps"][update - start]) + pending)
    pos = np.array(pos, dtype=np.int64)
    issued = np.array(list(update_cycles) + [np.iinfo(np.int64).max] * (len(pos) - len(update_cycles)))
    for at, count in segment["skip"].items():
        if count > 0:
            pos[issued > start + at] += count * Q30
    return pos


def half_rail(codes, frac, guard, samples):
    """Half samples of one rail in the RTL's integer arithmetic.

    Half sample m lies between inputs m and m + 1, and inputs before 0 are zero. Each
    product is floored to guard fraction bits, and the sum is rounded with the same
    correction for that flooring, then saturated.
    """
    pairs = len(codes)
    padded = np.concatenate((np.zeros(pairs, dtype=np.int64), samples, np.zeros(pairs, dtype=np.int64)))
    count = len(samples)
    total = np.zeros(count, dtype=np.int64)
    for k, code in enumerate(codes):
        pair = padded[pairs - k : pairs - k + count] + padded[pairs + 1 + k : pairs + 1 + k + count]
        total += (pair * int(code)) >> (frac - guard)
    rounded = (total + 2 ** (guard - 1) + pairs // 2) >> guard
    return np.clip(rounded, -32768, 32767)


def grid_model(half, samples):
    """Whole and half samples interleaved, whole sample m at 2m and half sample m at 2m + 1."""
    codes, frac = half
    guard = coef_tables.rtl_param("jdb_half_phase", "GUARD")
    re = np.round(samples.real).astype(np.int64)
    im = np.round(samples.imag).astype(np.int64)
    grid = np.zeros(2 * len(samples), dtype=complex)
    grid[0::2] = samples
    grid[1::2] = half_rail(codes, frac, guard, re) + 1j * half_rail(codes, frac, guard, im)
    return grid


def farrow_model(coef, grid, pos):
    """Double-precision interpolation of the committed tables on the grid at positions pos (Q30)."""
    lead = (pos // (Q30 // 2)) % 2
    mu = (pos % (Q30 // 2)) / (Q30 // 2) - 0.5
    first = 2 * (pos // Q30) + CENTRE + lead
    window = grid[first[:, None] + np.arange(coef.shape[1])[None, :]]
    sub = window @ coef.T
    return np.sum(sub * mu[:, None] ** np.arange(coef.shape[0])[None, :], axis=1)


def saturate(values):
    clip = lambda v: np.clip(np.round(v), -32768, 32767)
    return clip(values.real) + 1j * clip(values.imag)


def rail_max(diff):
    return max(np.abs(diff.real).max(initial=0.0), np.abs(diff.imag).max(initial=0.0))


def check_segment(segment, observed, hb_taps, farrow, half):
    window = observed[segment["start"] : segment["end"]]
    cycles = np.arange(segment["start"], segment["end"])
    problems = []

    # Half-band: one output per full window, fixed latency, against a double-precision filter
    hb_valid = window[:, 3] == 1
    hb_out = window[hb_valid, 4] + 1j * window[hb_valid, 5]
    hb_cycles = cycles[hb_valid]
    expect = saturate(np.convolve(segment["inputs"], hb_taps, mode="valid"))
    if len(hb_out) != len(expect):
        problems.append(f"{len(hb_out)} half-band outputs, expected {len(expect)}")
        return problems, {}
    if np.any(hb_cycles != segment["in_cycles"][len(hb_taps) - 1 :] + HB_LATENCY):
        problems.append("half-band output latency differs")
    hb_err = rail_max(hb_out - expect)
    if hb_err > HB_TOL:
        problems.append(f"half-band error {hb_err:.2f} LSB")

    # Resampler output k was issued LATENCY cycles before it appears
    out_valid = window[:, 0] == 1
    out = window[out_valid, 1] + 1j * window[out_valid, 2]
    issue = cycles[out_valid] - LATENCY
    pos = positions(segment, list(issue) + [segment["end"] - 1] * 4)

    # Pair m of whole and half samples is complete HALF_LATENCY cycles after input m + HALF_AHEAD
    last_input = pos // Q30 + LAST_PAIR + HALF_AHEAD
    complete = int(np.sum(last_input < len(hb_out)))
    if complete != len(out):
        problems.append(f"{len(out)} outputs for {complete} complete windows")
        return problems, {}
    pos = pos[: len(out)]
    last_input = last_input[: len(out)]

    # Each output issues in the cycle after its last pair arrives, or after the output before it
    arrival = hb_cycles[last_input] + HALF_LATENCY
    prompt = np.maximum(arrival, np.concatenate(([segment["start"]], issue[:-1]))) + 1
    if np.any(issue != prompt):
        problems.append(f"{int(np.sum(issue != prompt))} outputs not issued at the expected cycle")

    # Fixed-point interpolator against the committed tables on the same half-band output
    farrow_err = rail_max(out - saturate(farrow_model(farrow, grid_model(half, hb_out), pos)))
    if farrow_err > FARROW_TOL:
        problems.append(f"interpolator error {farrow_err:.2f} LSB")

    figures = {"outputs": len(out), "back_to_back": int(np.sum(np.diff(issue) == 1)),
               "hb_err": hb_err, "farrow_err": farrow_err}
    if segment["kind"] == "tones":
        ideal = evaluate(segment["freq"], segment["amp"], pos / Q30 + CENTRE + HB_DELAY)
        err_dbc = 10 * np.log10(np.sum(np.abs(out - ideal) ** 2) / np.sum(np.abs(ideal) ** 2))
        figures["dbc"] = err_dbc
        if err_dbc >= LIMIT_DBC:
            problems.append(f"error {err_dbc:.1f} dBc against the band-limited signal")
    return problems, figures


def check(seed, observed_path):
    _, meta = build(seed)
    observed = np.loadtxt(observed_path, dtype=np.int64)
    hb_taps = coef_tables.halfband_taps()
    farrow, _ = coef_tables.farrow_taps()
    half = coef_tables.half_codes()
    failed = 0
    worst = -200.0
    for segment in meta:
        problems, figures = check_segment(segment, observed, hb_taps, farrow, half)
        line = f"  {segment['name']:15s}"
        if figures:
            line += (f" outputs {figures['outputs']:5d} back-to-back {figures['back_to_back']:2d}"
                     f" half-band {figures['hb_err']:.2f} LSB interpolator {figures['farrow_err']:.2f} LSB")
            if "dbc" in figures:
                line += f" error {figures['dbc']:6.1f} dBc"
                worst = max(worst, figures["dbc"])
        print(line + (" ok" if not problems else " FAIL"))
        for problem in problems:
            print(f"    {problem}")
        failed += bool(problems)
    print(f"  worst error against the band-limited signal {worst:.1f} dBc (limit {LIMIT_DBC:.0f} dBc)")
    print(f"{'PASS' if not failed else 'FAIL'} resampler-sim")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=["gen", "check"])
    parser.add_argument("path")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.mode == "gen":
        rows, _ = build(args.seed)
        write_stimulus(args.path, rows)
        return 0
    return check(args.seed, args.path)


if __name__ == "__main__":
    sys.exit(main())
