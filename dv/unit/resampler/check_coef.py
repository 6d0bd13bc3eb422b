#!/usr/bin/env python3
"""Check the committed half-band and Farrow tables against their targets."""

import sys

import numpy as np
from scipy import signal

import coef_tables

FS = 409.6e6
BAND = 96.0e6
STOP = 108.8e6
SNR_DB = 45.0

# Limits
HB_STOP_DB = -60.0
HB_PASS_ERR = 2.0e-7
HB_FOLD = 1.0e-8
FARROW_DBC = -60.0


def db(power):
    return 10.0 * np.log10(power)


def check_halfband(report):
    taps = coef_tables.halfband_taps()
    delay = (len(taps) - 1) // 2
    freq = np.linspace(0.0, FS / 2, 40961)
    _, resp = signal.freqz(taps, worN=freq, fs=FS)
    zero_phase = resp * np.exp(2j * np.pi * freq * delay / FS)
    passband = freq <= BAND
    stopband = freq >= STOP
    stop_db = 20.0 * np.log10(np.abs(resp[stopband]).max())
    pass_err = np.mean(np.abs(zero_phase[passband] - 1.0) ** 2)
    pass_peak = np.abs(zero_phase[passband] - 1.0).max()
    # White noise at 45 dB in-band SNR, folded by the 2:1 rate change from 108.8 to 204.8 MHz
    noise = 10.0 ** (-SNR_DB / 10.0)
    folded = noise * np.mean(np.abs(resp[stopband]) ** 2) / np.mean(np.abs(resp[passband]) ** 2)
    report.append(("half-band stopband peak beyond 108.8 MHz", f"{stop_db:.1f} dB", stop_db <= HB_STOP_DB))
    report.append(("half-band passband peak deviation", f"{pass_peak:.2e}", True))
    report.append(("half-band passband error power", f"{pass_err:.2e}", pass_err <= HB_PASS_ERR))
    report.append(("folded white noise at 45 dB SNR", f"{folded:.2e} of signal", folded <= HB_FOLD))

    # The adder tree must hold the sum for full-scale input
    acc_w = coef_tables.rtl_param("jdb_halfband", "ACC_W")
    guard = coef_tables.rtl_param("jdb_halfband", "GUARD")
    limit = 2.0 ** (acc_w - 1 - guard)
    bound = 32768.0 * np.abs(taps).sum()
    report.append(("half-band datapath bound / limit", f"{bound:.0f} / {limit:.0f}", bound < limit))


def check_farrow(report):
    # The Farrow window is eight samples of the grid of whole and half inputs. Tap j is
    # grid sample 2 floor(P) + 3 + b + j, b being the first fraction bit of P, so either
    # parity of the grid can lead. Whole samples are exact, half samples carry the
    # half-phase response G(w), and the output lies at grid position 3 + mu from tap 0.
    coef, _ = coef_tables.farrow_taps()
    half = coef_tables.half_taps()
    order, taps = coef.shape
    omega = 2.0 * np.pi * np.linspace(-BAND, BAND, 481) / FS
    mu = np.linspace(0.0, 1.0, 1000, endpoint=False)
    u = mu - 0.5
    gain = 2.0 * np.cos(np.outer(omega, np.arange(len(half)) + 0.5)) @ half
    half_err = np.abs(gain - 1.0).max()
    powers = u[None, :] ** np.arange(order)[:, None]
    ideal = np.exp(1j * np.outer(omega, (3.5 + u) / 2.0))
    err = []
    for lead in (0, 1):
        grid = np.arange(taps)
        is_half = (3 + lead + grid) % 2 == 1
        samples = np.exp(1j * np.outer(omega, grid / 2.0)) * np.where(is_half[None, :], gain[:, None], 1.0)
        err.append(np.abs((samples @ coef.T) @ powers - ideal) ** 2)
    err = np.concatenate(err, axis=1)
    band_mean = err.mean(axis=0)
    worst = db(band_mean.max())
    peak = db(err.max())
    report.append(("half-phase peak deviation across the band", f"{db(half_err**2):.1f} dB", True))
    report.append(("Farrow band-averaged error, worst mu", f"{worst:.1f} dBc", worst <= FARROW_DBC))
    report.append(("Farrow error averaged over mu and band", f"{db(err.mean()):.1f} dBc", True))
    report.append(("Farrow peak error at any mu and frequency", f"{peak:.1f} dBc", peak <= FARROW_DBC))

    # Sub-filter sums and Horner values must fit the datapath for full-scale input
    acc_w = coef_tables.rtl_param("jdb_resampler", "ACC_W")
    guard = coef_tables.rtl_param("jdb_resampler", "GUARD")
    limit = 2.0 ** (acc_w - 1 - guard)
    bound = 32768.0 * np.abs(coef).sum(axis=1)
    horner = bound[3]
    for m in (2, 1, 0):
        horner = horner / 2.0 + bound[m]
    fits = max(bound.max(), horner) < limit
    report.append(("Farrow datapath bound / limit", f"{max(bound.max(), horner):.0f} / {limit:.0f}", fits))

    # The half-phase sum before saturation
    half_acc_w = coef_tables.rtl_param("jdb_half_phase", "ACC_W")
    half_guard = coef_tables.rtl_param("jdb_half_phase", "GUARD")
    half_limit = 2.0 ** (half_acc_w - 1 - half_guard)
    half_bound = 2.0 * 32768.0 * np.abs(half).sum()
    report.append(("half-phase datapath bound / limit", f"{half_bound:.0f} / {half_limit:.0f}", half_bound < half_limit))


def main():
    report = []
    check_halfband(report)
    check_farrow(report)
    failed = 0
    for name, value, ok in report:
        print(f"  {name:45s} {value:>22s}  {'ok' if ok else 'FAIL'}")
        failed += 0 if ok else 1
    print(f"{'PASS' if failed == 0 else 'FAIL'} resampler-coef")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
