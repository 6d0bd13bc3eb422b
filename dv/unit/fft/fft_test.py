#!/usr/bin/env python3
"""Stimulus and checks for the jdb_fft unit test; expected bins come from numpy.fft."""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

BLOCK = 4096
LATENCY = 8237
FULL_SCALE = 2**17
SCHEDULE_4K = 0x02B4
SCHEDULE_8K = 0x035A
MER_LIMIT = 1e-7
# Recommended schedules, with room for a tone 25 dB above a data cell, and their error estimates
RECOMMENDED = {4096: (0x1AB4, 7e-7), 8192: (0x135A, 2e-7)}
TONE_DB = 25.0
TONE_BANDS = {4096: (1400, 1463), 8192: (2800, 2927)}
PEAK_FACTOR = 4.0
TWIDDLE_STAGES = (2, 4, 6, 8, 10)

# frame_tag_t fields, most significant first
TAG_FIELDS = (("channel", 1), ("epoch", 4), ("symbol", 16), ("mode", 1), ("scale", 13),
              ("cfg_bank", 1), ("backoff", 11), ("nco_gen", 4), ("cut", 1))


def pack_tag(tag):
    value = 0
    for name, width in TAG_FIELDS:
        value = (value << width) | (int(tag[name]) & ((1 << width) - 1))
    return value


def unpack_tag(value):
    tag = {}
    for name, width in reversed(TAG_FIELDS):
        tag[name] = value & ((1 << width) - 1)
        value >>= width
    return tag


def stages_of(size):
    return range(0, 13) if size == 8192 else range(1, 13)


def scale_count(size, scale):
    return sum((scale >> s) & 1 for s in stages_of(size))


def rounding_points(size, scale):
    """Stages whose output is rounded, each with its number of roundings."""
    points = {}
    for s in stages_of(size):
        count = ((scale >> s) & 1) + (1 if (s in TWIDDLE_STAGES or (s == 0 and size == 8192)) else 0)
        if count:
            points[s] = count
    return points


def later_gains(size, scale, stage):
    """Power and amplitude gain of the stages after a rounding point."""
    power, amplitude = 1.0, 1.0
    for s in stages_of(size):
        if s > stage:
            halved = (scale >> s) & 1
            power *= 0.5 if halved else 2.0
            amplitude *= 1.0 if halved else 2.0
    return power, amplitude


def error_bounds(size, scale):
    """Statistical rms, hard rms and hard peak bounds per output component, in output LSBs."""
    stat_var, hard_rms, hard_peak = 0.0, 0.0, 0.0
    for stage, count in rounding_points(size, scale).items():
        power, amplitude = later_gains(size, scale, stage)
        stat_var += 0.25 * count * power
        hard_rms += 0.5 * count * np.sqrt(power)
        twiddles = 1 if (stage in TWIDDLE_STAGES or (stage == 0 and size == 8192)) else 0
        hard_peak += (0.71 * count + 1.0 * twiddles) * amplitude
    return np.sqrt(stat_var), hard_rms, hard_peak


def stage_peaks(samples, scale):
    """Largest magnitude after every stage of a radix-2 decimation-in-frequency FFT."""
    size = len(samples)
    values = samples.astype(np.complex128).reshape(1, size)
    peaks = []
    for s in stages_of(size):
        half = values.shape[1] // 2
        upper, lower = values[:, :half], values[:, half:]
        twiddle = np.exp(-2j * np.pi * np.arange(half) / (2 * half))
        values = np.concatenate([upper + lower, (upper - lower) * twiddle], axis=0)
        values = values.reshape(-1, half)
        if (scale >> s) & 1:
            values = values / 2.0
        peaks.append(np.abs(values).max())
    return max(peaks)


def bit_reverse(value, bits):
    return int(format(value, f"0{bits}b")[::-1], 2)


def bin_order(size):
    order = [bit_reverse(m, 12) for m in range(BLOCK)]
    if size == 4096:
        return order
    return [2 * b for b in order] + [2 * b + 1 for b in order]


def quantize(values):
    re = np.clip(np.round(values.real), -32768, 32767)
    im = np.clip(np.round(values.imag), -32768, 32767)
    return (re + 1j * im).astype(np.complex128)


def ofdm_symbol(rng, size):
    guard = (size - (3800 if size == 4096 else 7600)) // 2
    levels = np.arange(-63, 64, 2)
    cells = rng.choice(levels, size) + 1j * rng.choice(levels, size)
    cells /= np.sqrt(np.mean(np.abs(cells) ** 2))
    index = np.arange(size)
    pilots = (index % 128) == 5
    cells[pilots] = 2.0 * rng.choice([-1.0, 1.0], pilots.sum())
    active = (index >= guard) & (index < size - guard)
    cells[~active] = 0
    bins = np.roll(cells, -size // 2)
    time = np.fft.ifft(bins)
    time *= 8192.0 / np.sqrt(np.mean(time.real**2 + time.imag**2) / 2)
    return quantize(time), np.roll(active, -size // 2)


def ofdm_with_tone(rng, size, tone_db):
    """Full-load OFDM at 12 dB below full scale in total RMS, and its data cells."""
    # The tone is put on the grid, where it grows coherently through every stage
    guard = (size - (3800 if size == 4096 else 7600)) // 2
    levels = np.arange(-63, 64, 2)
    cells = rng.choice(levels, size) + 1j * rng.choice(levels, size)
    cells /= np.sqrt(np.mean(np.abs(cells) ** 2))
    index = np.arange(size)
    pilots = (index % 128) == 5
    cells[pilots] = 2.0 * rng.choice([-1.0, 1.0], pilots.sum())
    low, high = TONE_BANDS[size]
    band = (index >= low) & (index <= high)
    data = (index >= guard) & (index < size - guard) & ~band
    cells[~data] = 0
    if tone_db is not None:
        cells[(low + high + 1) // 2] = 10.0 ** (tone_db / 20.0)
    time = np.fft.ifft(np.roll(cells, -size // 2))
    time *= 8192.0 / np.sqrt(np.mean(np.abs(time) ** 2))
    return quantize(time), np.roll(data, -size // 2)


def gaussian(rng, size, sigma):
    return quantize(sigma * (rng.standard_normal(size) + 1j * rng.standard_normal(size)))


def safe_schedule(rng, samples, scale):
    """Add halvings to a schedule until no stage can reach full scale."""
    size = len(samples)
    limit = FULL_SCALE - 512
    stages = list(stages_of(size))
    for _ in range(16):
        if stage_peaks(samples, scale) <= limit:
            return scale
        free = [s for s in stages if not (scale >> s) & 1]
        scale |= 1 << int(rng.choice(free[: max(1, len(free) // 2)]))
    raise RuntimeError("no safe schedule found")


def build_plan(rng):
    plan = []

    def frame(size, data, scale, channel, kind, **extra):
        plan.append(dict(size=size, data=data, scale=scale, channel=channel, kind=kind, **extra))

    def bubble():
        plan.append(None)

    def random_scale():
        return int(rng.integers(0, 1 << 13))

    x, active = ofdm_symbol(rng, 4096)
    frame(4096, x, SCHEDULE_4K, 0, "ofdm", active=active)
    x, active = ofdm_symbol(rng, 8192)
    frame(8192, x, SCHEDULE_8K, 1, "ofdm", active=active)
    x = gaussian(rng, 4096, 2048)
    frame(4096, x, safe_schedule(rng, x, random_scale()), 0, "noise", cut_at=[0])
    bubble()
    x = gaussian(rng, 8192, 8192)
    frame(8192, x, safe_schedule(rng, x, random_scale()), 1, "noise", cut_at=[6000, 6001],
          discard_at=[(100, 1)])
    x = np.zeros(4096, complex)
    x[3] = 20000 - 15000j
    frame(4096, x, safe_schedule(rng, x, 0), 0, "impulse", discard_at=[(50, 1)])
    n = np.arange(4096)
    x = quantize(30000 * np.exp(2j * np.pi * 37 * n / 4096))
    frame(4096, x, 0, 1, "overload", expect_sat=True)
    n = np.arange(8192)
    x = (32767 * np.sign(np.cos(2 * np.pi * 1000 * n / 8192) + 1e-9)
         - 32768j * np.sign(np.sin(2 * np.pi * 1000 * n / 8192) + 1e-9))
    frame(8192, quantize(x), 0x1FFF, 0, "full-scale")
    x, active = ofdm_symbol(rng, 8192)
    frame(8192, x, SCHEDULE_8K, 0, "ofdm", active=active)
    x, active = ofdm_symbol(rng, 4096)
    frame(4096, x, SCHEDULE_4K, 1, "ofdm", active=active, discard_at=[(0, 1)])
    bubble()
    x = gaussian(rng, 4096, 8192)
    frame(4096, x, safe_schedule(rng, x, random_scale()), 0, "noise", preset_cut=True)
    x = gaussian(rng, 8192, 4096)
    frame(8192, x, safe_schedule(rng, x, random_scale()), 1, "noise")
    x, active = ofdm_symbol(rng, 4096)
    frame(4096, x, SCHEDULE_4K, 0, "ofdm", active=active, discard_at=[(LATENCY + 2000, 0)])
    x = gaussian(rng, 4096, 8192)
    frame(4096, x, safe_schedule(rng, x, random_scale()), 1, "noise", cut_at=[4095])
    x = np.zeros(4096, complex)
    x[4095] = -32768 + 32767j
    frame(4096, x, safe_schedule(rng, x, random_scale()), 0, "impulse")
    x = gaussian(rng, 4096, 1024)
    frame(4096, x, safe_schedule(rng, x, random_scale()), 1, "noise")

    # Recommended schedules, with and without the tone
    for size, tone_db, channel in ((4096, None, 0), (8192, TONE_DB, 1), (8192, None, 0), (4096, TONE_DB, 1)):
        schedule, limit = RECOMMENDED[size]
        x, data = ofdm_with_tone(rng, size, tone_db)
        frame(size, x, schedule, channel, "ofdm" if tone_db is None else "ofdm-tone", active=data, limit=limit)
    return plan


def generate(out_dir, seed):
    rng = np.random.default_rng(seed)
    plan = build_plan(rng)
    blocks = sum(1 if f is None else f["size"] // BLOCK for f in plan)
    cycles = blocks * BLOCK + LATENCY + BLOCK
    valid = np.zeros(cycles, int)
    first = np.zeros(cycles, int)
    cut = np.zeros(cycles, int)
    discard = np.zeros(cycles, int)
    sample = np.zeros(cycles, complex)
    tags = np.zeros(cycles, object)
    tags[:] = 0
    frames = []
    start = 0
    for number, f in enumerate(plan):
        if f is None:
            start += BLOCK
            continue
        size = f["size"]
        tag = dict(channel=f["channel"], epoch=number % 16, symbol=1000 + 7 * number,
                   mode=1 if size == 8192 else 0, scale=f["scale"], cfg_bank=number % 2,
                   backoff=(37 * number) % 2048, nco_gen=(3 * number) % 16,
                   cut=1 if f.get("preset_cut") else 0)
        valid[start:start + size] = 1
        first[start] = 1
        sample[start:start + size] = f["data"]
        tags[start] = pack_tag(tag)
        for offset in f.get("cut_at", []):
            cut[start + offset] = 1
        for offset, channel in f.get("discard_at", []):
            discard[start + offset] |= 1 << channel
        np.save(out_dir / f"frame_{number}.npy", f["data"])
        if "active" in f:
            np.save(out_dir / f"active_{number}.npy", f["active"])
        frames.append(dict(number=number, start=start, size=size, kind=f["kind"], tag=tag,
                           cut=bool(f.get("cut_at")), expect_sat=bool(f.get("expect_sat")),
                           limit=f.get("limit", MER_LIMIT)))
        start += size
    with open(out_dir / "stim.txt", "w", encoding="ascii") as handle:
        handle.write(f"{cycles}\n")
        for c in range(cycles):
            handle.write(f"{valid[c]} {first[c]} {cut[c]} {discard[c]} "
                         f"{int(sample[c].real)} {int(sample[c].imag)} {int(tags[c]):x}\n")
    with open(out_dir / "plan.json", "w", encoding="ascii") as handle:
        json.dump(dict(seed=seed, cycles=cycles, frames=frames,
                       discard=[[int(c), int(discard[c])] for c in np.nonzero(discard)[0]]),
                  handle, indent=1)
    print(f"generated {len(frames)} frames over {cycles} cycles")


class Checker:
    def __init__(self):
        self.failures = 0

    def expect(self, condition, message):
        if not condition:
            self.failures += 1
            if self.failures <= 40:
                print(f"  error: {message}")
        return condition


def check(out_dir):
    plan = json.loads((out_dir / "plan.json").read_text())
    rows = np.loadtxt(out_dir / "out.txt", dtype=object, ndmin=2)
    cycle = rows[:, 0].astype(int)
    bin_num = rows[:, 1].astype(int)
    value = rows[:, 2].astype(float) + 1j * rows[:, 3].astype(float)
    flag_first = rows[:, 4].astype(int)
    flag_last = rows[:, 5].astype(int)
    flag_discard = rows[:, 6].astype(int)
    flag_sat = rows[:, 7].astype(int)
    tag_value = [int(t, 16) for t in rows[:, 8]]
    discard_events = plan["discard"]
    chk = Checker()
    print(f"{'frame':>5} {'size':>5} {'kind':>10} {'scale':>6} {'rms err':>8} {'bound':>6} "
          f"{'peak err':>8} {'bound':>6} {'err/signal':>10} {'limit':>8} {'peak bin':>8}")
    expected_cycles = set()
    mer_worst = 0.0
    for f in plan["frames"]:
        size, start, number = f["size"], f["start"], f["number"]
        out_start = start + LATENCY
        span = set(range(out_start, out_start + size))
        expected_cycles |= span
        index = np.searchsorted(cycle, out_start)
        rows_f = slice(index, index + size)
        got_cycles = cycle[rows_f]
        name = f"frame {number}"
        if not chk.expect(len(got_cycles) == size and got_cycles[0] == out_start
                          and got_cycles[-1] == out_start + size - 1,
                          f"{name}: outputs not at cycles {out_start}..{out_start + size - 1}"):
            continue

        # Order, framing and tag
        chk.expect(list(bin_num[rows_f]) == bin_order(size), f"{name}: bin order")
        marks = np.zeros(size, int)
        marks[0] = 1
        chk.expect(np.array_equal(flag_first[rows_f], marks), f"{name}: o_first")
        chk.expect(np.array_equal(flag_last[rows_f], marks[::-1]), f"{name}: o_last")
        tag = dict(f["tag"])
        tag["cut"] = 1 if (tag["cut"] or f["cut"]) else 0
        want_tag = pack_tag(tag)
        chk.expect(all(t == want_tag for t in tag_value[index:index + size]),
                   f"{name}: tag {unpack_tag(tag_value[index])} != {tag}")
        events = [c for c, mask in discard_events if (mask >> tag["channel"]) & 1 and c >= start]
        want_discard = np.array([any(c <= oc - 1 for c in events) for oc in got_cycles], int)
        chk.expect(np.array_equal(flag_discard[rows_f], want_discard), f"{name}: o_discard")
        chk.expect(not any(flag_sat[rows_f][:-1]), f"{name}: o_sat before o_last")

        # Values
        data = np.load(out_dir / f"frame_{number}.npy")
        reference = np.fft.fft(data) / 2.0 ** scale_count(size, f["tag"]["scale"])
        got = np.zeros(size, complex)
        got[bin_num[rows_f]] = value[rows_f]
        if f["expect_sat"]:
            chk.expect(flag_sat[rows_f][-1] == 1, f"{name}: saturation not flagged")
            print(f"{number:5d} {size:5d} {f['kind']:>10} {f['tag']['scale']:6x}  saturated, "
                  f"o_sat={flag_sat[rows_f][-1]}")
            continue
        chk.expect(flag_sat[rows_f][-1] == 0, f"{name}: unexpected saturation")
        error = got - reference
        components = np.concatenate([error.real, error.imag])
        rms = np.sqrt(np.mean(components**2))
        peak = np.abs(components).max()
        ref_rms = np.sqrt(np.mean(np.abs(reference) ** 2) / 2)
        ref_peak = max(np.abs(reference.real).max(), np.abs(reference.imag).max())
        stat_rms, hard_rms, hard_peak = error_bounds(size, f["tag"]["scale"])
        rms_bound = hard_rms + 2.0**-14 * ref_rms
        peak_bound = hard_peak + 2.0**-13 * ref_peak
        if f["kind"] in ("noise", "ofdm"):
            rms_bound = min(rms_bound, stat_rms + 2.0**-14 * ref_rms)
            peak_bound = min(peak_bound, PEAK_FACTOR * rms_bound)
        chk.expect(rms <= rms_bound, f"{name}: rms error {rms:.3f} over {rms_bound:.3f}")
        chk.expect(peak <= peak_bound, f"{name}: peak error {peak:.2f} over {peak_bound:.2f}")
        ratio = ""
        if f["kind"].startswith("ofdm"):
            active = np.load(out_dir / f"active_{number}.npy")
            limit = f["limit"]
            mer = np.mean(np.abs(error[active]) ** 2) / np.mean(np.abs(reference[active]) ** 2)
            mer_worst = max(mer_worst, mer)
            chk.expect(mer <= limit, f"{name}: error/signal {mer:.2e} over {limit:.0e}")
            largest = max(np.abs(got.real).max(), np.abs(got.imag).max())
            ratio = f"{mer:10.2e} {limit:8.0e} {largest:8.0f}"
        print(f"{number:5d} {size:5d} {f['kind']:>10} {f['tag']['scale']:6x} {rms:8.3f} "
              f"{rms_bound:6.2f} {peak:8.2f} {peak_bound:6.1f} {ratio}")

    stray = sorted(set(cycle.tolist()) - expected_cycles)
    chk.expect(not stray, f"{len(stray)} outputs outside any frame, first at cycle "
                          f"{stray[0] if stray else 0}")
    print(f"worst OFDM error/signal {mer_worst:.2e} ({10 * np.log10(max(mer_worst, 1e-30)):.1f} dB)")
    if chk.failures:
        print(f"FAIL test-fft: {chk.failures} check(s) failed")
        return 1
    print(f"PASS test-fft: {len(plan['frames'])} frames")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("step", choices=("gen", "check"))
    parser.add_argument("--dir", type=Path, default=Path("build/fft"))
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()
    args.dir.mkdir(parents=True, exist_ok=True)
    if args.step == "gen":
        generate(args.dir, args.seed)
        return 0
    return check(args.dir)


if __name__ == "__main__":
    sys.exit(main())
