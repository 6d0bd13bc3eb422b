#!/usr/bin/env python3
"""Floating-point model of the acquisition's refine peaks, for choosing its window and leads."""

import argparse

import numpy as np

LEVEL = 6000.0
PREFIXES = (192, 256, 512, 768, 1024)
ECHOES = ((-12.0, 0.15), (-18.0, 0.45), (-24.0, 0.9))
CLASSES = ((0.0, 0.001), (0.001, 0.25), (0.25, 0.5), (0.5, 0.75), (0.75, 0.999), (0.999, 1.1))


def symbols(rng, size, prefix, rolloff, suffix, count, echoes, noise):
    """Tapered symbols as the unit test builds them, with echoes and noise."""
    period = size + prefix
    out = np.zeros(count * period, complex)
    phase = 0.5 - 0.5 * np.cos(np.pi * (np.arange(rolloff) + 0.5) / max(rolloff, 1))
    last = (rng.standard_normal(size) + 1j * rng.standard_normal(size)) * LEVEL / 1.414
    for k in range(count):
        body = (rng.standard_normal(size) + 1j * rng.standard_normal(size)) * LEVEL / 1.414
        sym = np.concatenate([body[size - prefix:], body])
        if rolloff:
            if suffix:
                tail = last[:rolloff]
            else:
                tail = (rng.standard_normal(rolloff) + 1j * rng.standard_normal(rolloff)) * LEVEL / 1.414
            sym[:rolloff] = phase * sym[:rolloff] + (1 - phase) * tail
        out[k * period:(k + 1) * period] = sym
        last = body
    if echoes:
        room = max(prefix - rolloff, 4)
        clean = out.copy()
        for level_db, at in ECHOES:
            delay = max(int(room * at), 1)
            gain = 10 ** (level_db / 20) * np.exp(2j * np.pi * rng.random())
            out[delay:] += gain * clean[:-delay]
    return out + noise * (rng.standard_normal(len(out)) + 1j * rng.standard_normal(len(out)))


def moving_sums(x, size, window):
    prod = np.zeros(len(x), complex)
    prod[size:] = x[size:] * np.conj(x[:-size])
    energy = np.abs(x) ** 2
    delayed = np.zeros(len(x))
    delayed[size:] = energy[:-size]

    def moving(v):
        total = np.cumsum(v)
        total[window:] = total[window:] - total[:-window].copy()
        return total

    return moving(prod), moving(energy), moving(delayed)


def peaks(seed, suffix, echoes, noise):
    """Peaks of the three scores around the ends of symbols 1 and 2, relative to the end."""
    rng = np.random.default_rng(seed)
    size = (4096, 8192)[rng.integers(0, 2)]
    prefix = PREFIXES[rng.integers(0, 5)]
    draw = rng.integers(0, 8)
    rolloff = 0 if draw == 0 else prefix if draw in (1, 2) else int(rng.integers(0, prefix + 1))
    clean = prefix - rolloff
    window = max(48, min(1024, clean + rolloff // 4)) & ~1
    x = symbols(rng, size, prefix, rolloff, suffix, 4, echoes, noise)
    p, r, q = moving_sums(x, size, window)
    scores = {"newest": np.abs(p) ** 2 - r ** 2, "coherence": np.abs(p) ** 2 - r * q,
              "boundary": np.abs(p) ** 2 - np.maximum(r, q) ** 2}
    strong = np.abs(p) ** 2 >= r ** 2 / 2
    found = []
    for k in (1, 2):
        end = (k + 1) * (size + prefix) - 1
        span = np.arange(end - 64 - 3 * rolloff // 4, end + rolloff + 64)
        found.append({name: span[np.argmax(np.where(strong[span], s[span], -np.inf))] - end
                      for name, s in scores.items()})
    return size, prefix, rolloff, window, found


def boundary_error(prefix, rolloff, window, found):
    """Reported boundary error in samples, as the refine pass places it from two peaks."""
    clean = prefix - rolloff
    lead = 1 + clean // 16 + rolloff // 256
    half_overhang = (window - clean) // 2
    coherence_path = rolloff <= clean
    share = rolloff // 8 if coherence_path else min(rolloff, clean) // 16
    suffix_lead = half_overhang + 3 + clean // 16 + share
    placed = []
    for peak in found:
        suffix = (rolloff >= 8 and peak["newest"] - peak["boundary"] >= rolloff // 8
                  and peak["newest"] - peak["coherence"] >= rolloff // 16)
        if suffix:
            base = peak["coherence"] if coherence_path else peak["boundary"]
            placed.append(base - (suffix_lead - lead))
        else:
            placed.append(max(peak["newest"], peak["coherence"]))
    return (placed[0] + placed[1]) / 2 - lead


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", type=int, default=500)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--noise", type=float, default=75.4, help="noise per component (75.4 is 35 dB)")
    parser.add_argument("--no-echoes", action="store_true")
    args = parser.parse_args()

    for suffix in (0, 1):
        misses = [[0, 0] for _ in CLASSES]
        worst = [0.0, 0.0]
        for seed in range(args.seed, args.seed + args.cases):
            size, prefix, rolloff, window, found = peaks(seed, suffix, not args.no_echoes, args.noise)
            error = boundary_error(prefix, rolloff, window, found)
            clean = prefix - rolloff
            early = 2 + (clean // 4 if clean > 32 else 8)
            worst = [min(worst[0], error), max(worst[1], error)]
            for index, (low, high) in enumerate(CLASSES):
                if low <= rolloff / prefix < high:
                    misses[index][0] += 1
                    misses[index][1] += int(error > 4 or error < -early)
        print(f"suffix={suffix}: boundary error {worst[0]:.1f} to {worst[1]:.1f} samples")
        for (low, high), (cases, missed) in zip(CLASSES, misses):
            print(f"  roll-off/L {low:.3f} to {high:.3f}: {missed} of {cases} outside the bounds")
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
