"""Read the committed coefficient packages and RTL constants."""

import re
from pathlib import Path

import numpy as np

RTL = Path("rtl")
LITERAL = re.compile(r"(-?)\s*\d+'sd(\d+)")


def _int_param(text, name):
    match = re.search(rf"localparam\s+int\s+{name}\s*=\s*(\d+)\s*;", text)
    if match is None:
        raise ValueError(f"no localparam {name}")
    return int(match.group(1))


def _literals(text, array):
    body = text[text.index(array) :]
    body = body[body.index("'{") : body.index("};")]
    return [int(sign + "1") * int(value) for sign, value in LITERAL.findall(body)]


def halfband_taps():
    text = (RTL / "jdb_halfband_coef_pkg.sv").read_text()
    taps = _int_param(text, "HB_TAPS")
    frac = _int_param(text, "HB_COEF_FRAC")
    codes = _literals(text, "HB_COEF[")
    centre = (taps - 1) // 2
    full = np.zeros(taps)
    full[centre] = 0.5
    for pair, code in enumerate(codes):
        full[centre + 2 * pair + 1] = code / 2.0**frac
        full[centre - 2 * pair - 1] = code / 2.0**frac
    return full


def farrow_taps():
    """Return c[m][j], sub-filter m and window tap j (input floor(P) + j)."""
    text = (RTL / "jdb_farrow_coef_pkg.sv").read_text()
    taps = _int_param(text, "FARROW_TAPS")
    order = _int_param(text, "FARROW_ORDER")
    frac = _int_param(text, "FARROW_COEF_FRAC")
    codes = np.array(_literals(text, "FARROW_COEF[")).reshape(order + 1, taps // 2)
    full = np.zeros((order + 1, taps))
    half = taps // 2
    for m in range(order + 1):
        for i in range(half):
            value = codes[m, i] / 2.0**frac
            full[m, half + i] = value
            full[m, half - 1 - i] = value if m % 2 == 0 else -value
    return full, codes


def half_taps():
    """Return g[k], the half phase between inputs n and n + 1 taking inputs n - k and n + 1 + k."""
    codes, frac = half_codes()
    return codes / 2.0**frac


def half_codes():
    """Return the integer half-phase codes and their fraction bits."""
    text = (RTL / "jdb_farrow_coef_pkg.sv").read_text()
    return np.array(_literals(text, "HALF_COEF["), dtype=np.int64), _int_param(text, "HALF_COEF_FRAC")


def rtl_param(module, name):
    return _int_param((RTL / f"{module}.sv").read_text(), name)
